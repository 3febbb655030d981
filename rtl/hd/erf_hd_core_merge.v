`include "erf_hd_defs.vh"

// Back-rotation of a group's flips and their merge into syndrome rows.
// A flip of cell j through entry (l, s) toggles row (j - s) mod Z of layer l, so each edge slot rotates its block
// column's flips down by s. The next stage XORs every slot of one layer into that layer's rows, so several
// contributions to one row merge before the commit.
module erf_hd_core_merge #(
    parameter CIRC  = 256,
    parameter DELAY = 0
) (
    clk,
    in_entries,
    in_flips,
    merged
);

  localparam Z = CIRC;
  localparam SHIFT_W = $clog2(Z);
  localparam ENTRY_W = `ERF_HD_LAYER_W + SHIFT_W;
  localparam SLOTS = 4096 / Z;
  localparam SYND_W = `ERF_HD_LAYERS * Z;
  localparam SLOT_BITS = SLOTS * Z;
  localparam ENTRIES_W = SLOTS * ENTRY_W;
  localparam LAYERS_W = SLOTS * `ERF_HD_LAYER_W;

  input wire clk;
  input wire [ENTRIES_W-1:0] in_entries;
  input wire [`ERF_HD_GROUP_BITS-1:0] in_flips;
  output wire [SYND_W-1:0] merged;

  reg [ENTRIES_W-1:0] back_entries_reg;
  reg [LAYERS_W-1:0] merge_layers_reg;
  reg [SLOT_BITS-1:0] rows_reg;
  reg [`ERF_HD_LAYERS*SLOTS-1:0] match;
  reg [SLOTS-1:0] contributions;
  reg [SYND_W-1:0] merged_next;
  reg [SYND_W-1:0] merged_reg;

  integer l;
  integer m;
  integer r;

  genvar e;
  genvar k;

  // The entries leave the select stage a cycle before the flips are ready, so they take one register here.
  always @(posedge clk) begin
    back_entries_reg <= in_entries;
  end

  // back-rotation per slot
  generate
    for (e = 0; e < SLOTS; e = e + 1) begin : g_slot
      wire [SHIFT_W-1:0] shift = back_entries_reg[e*ENTRY_W+:SHIFT_W];
      wire [Z-1:0] level[0:SHIFT_W];

      assign level[0] = in_flips[(e/`ERF_HD_WEIGHT)*Z+:Z];

      for (k = 0; k < SHIFT_W; k = k + 1) begin : g_level
        localparam STEP = 1 << k;
        assign level[k+1] = shift[k] ? {level[k][STEP-1:0], level[k][Z-1:STEP]} : level[k];
      end

      always @(posedge clk) begin
        rows_reg[e*Z+:Z] <= level[SHIFT_W];
        merge_layers_reg[e*`ERF_HD_LAYER_W+:`ERF_HD_LAYER_W] <= back_entries_reg[e*ENTRY_W+SHIFT_W+:`ERF_HD_LAYER_W];
      end
    end
  endgenerate

  // merge per layer, one balanced XOR per row
  always @* begin
    for (l = 0; l < `ERF_HD_LAYERS; l = l + 1) begin
      for (m = 0; m < SLOTS; m = m + 1) begin
        match[l*SLOTS+m] = (merge_layers_reg[m*`ERF_HD_LAYER_W+:`ERF_HD_LAYER_W] == l[`ERF_HD_LAYER_W-1:0]);
      end
    end
  end

  always @* begin
    merged_next   = {SYND_W{1'b0}};
    contributions = {SLOTS{1'b0}};
    for (l = 0; l < `ERF_HD_LAYERS; l = l + 1) begin
      for (r = 0; r < Z; r = r + 1) begin
        for (m = 0; m < SLOTS; m = m + 1) begin
          contributions[m] = rows_reg[m*Z+r] && match[l*SLOTS+m];
        end
        merged_next[l*Z+r] = ^contributions;
      end
    end
  end

  always @(posedge clk) begin
    merged_reg <= merged_next;
  end

  // pad stages of a stale window above six
  generate
    if (DELAY > 0) begin : g_delay
      reg [SYND_W-1:0] delay_reg[0:DELAY-1];
      integer d;

      always @(posedge clk) begin
        delay_reg[0] <= merged_reg;
        for (d = 1; d < DELAY; d = d + 1) begin
          delay_reg[d] <= delay_reg[d-1];
        end
      end

      assign merged = delay_reg[DELAY-1];
    end else begin : g_direct
      assign merged = merged_reg;
    end
  endgenerate

endmodule
