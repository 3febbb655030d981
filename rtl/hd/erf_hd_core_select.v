`include "erf_hd_defs.vh"

// Layer select and rotation of the syndrome for every edge slot of a group.
// Slot e carries entry (l, s) of a block column, and cell j of that column sees row (j - s) mod Z of layer l, so we
// pick layer l's rows and rotate them up by s. The select and the low shift bits take the first cycle, the high
// shift bits the second, and the entries travel along for the merge.
module erf_hd_core_select #(
    parameter CIRC = 256
) (
    clk,
    syndrome,
    in_entries,
    seen,
    out_entries
);

  localparam Z = CIRC;
  localparam SHIFT_W = $clog2(Z);
  localparam SPLIT = (SHIFT_W + 1) / 2;
  localparam ENTRY_W = `ERF_HD_LAYER_W + SHIFT_W;
  localparam SLOTS = 4096 / Z;
  localparam SYND_W = `ERF_HD_LAYERS * Z;
  localparam SEEN_W = SLOTS * Z;
  localparam ENTRIES_W = SLOTS * ENTRY_W;

  input wire clk;
  input wire [SYND_W-1:0] syndrome;
  input wire [ENTRIES_W-1:0] in_entries;
  output wire [SEEN_W-1:0] seen;
  output wire [ENTRIES_W-1:0] out_entries;

  reg [ENTRIES_W-1:0] rotate_entries_reg;
  reg [ENTRIES_W-1:0] flip_entries_reg;
  reg [SEEN_W-1:0] partial_reg;
  reg [SEEN_W-1:0] seen_reg;

  wire [Z-1:0] layer_rows[0:`ERF_HD_LAYERS-1];

  genvar l;
  genvar e;
  genvar k;

  generate
    for (l = 0; l < `ERF_HD_LAYERS; l = l + 1) begin : g_layer
      assign layer_rows[l] = syndrome[l*Z+:Z];
    end

    for (e = 0; e < SLOTS; e = e + 1) begin : g_slot
      wire [`ERF_HD_LAYER_W-1:0] layer = in_entries[e*ENTRY_W+SHIFT_W+:`ERF_HD_LAYER_W];
      wire [Z-1:0] level[0:SHIFT_W];

      assign level[0] = layer_rows[layer];

      // rotate up by the shift, low bits before the register
      for (k = 0; k < SHIFT_W; k = k + 1) begin : g_level
        localparam STEP = 1 << k;
        wire [Z-1:0] source;
        wire amount;

        if (k == SPLIT) begin : g_from_register
          assign source = partial_reg[e*Z+:Z];
          assign amount = rotate_entries_reg[e*ENTRY_W+k];
        end else if (k > SPLIT) begin : g_late
          assign source = level[k];
          assign amount = rotate_entries_reg[e*ENTRY_W+k];
        end else begin : g_early
          assign source = level[k];
          assign amount = in_entries[e*ENTRY_W+k];
        end

        assign level[k+1] = amount ? {source[Z-STEP-1:0], source[Z-1:Z-STEP]} : source;
      end

      always @(posedge clk) begin
        partial_reg[e*Z+:Z] <= level[SPLIT];
        seen_reg[e*Z+:Z] <= level[SHIFT_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    rotate_entries_reg <= in_entries;
    flip_entries_reg   <= rotate_entries_reg;
  end

  assign seen = seen_reg;
  assign out_entries = flip_entries_reg;

endmodule
