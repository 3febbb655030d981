`include "erf_hd_defs.vh"

// Column table of the hard decoder, held in flops.
// We keep one row of entries per core group, so the core reads a whole row and the input reads a quarter of one, each
// through its own registered port. Only the register block writes, and only while no frame is inside, so no read meets
// a write. The entries are code data and keep their value through reset.
module erf_hd_coltab (
    clk,
    wr_en,
    wr_index,
    wr_entry,
    rd_index,
    rd_entry,
    core_group,
    core_entries,
    in_beat,
    in_entries
);

  parameter CIRC = 256;

  localparam Z = CIRC;
  localparam SHIFT_W = $clog2(Z);
  localparam LAYER_W = `ERF_HD_LAYER_W;
  localparam ENTRY_W = LAYER_W + SHIFT_W;
  localparam ENTRIES = `ERF_HD_ENTRIES;
  localparam INDEX_W = `ERF_HD_ENTRY_IDX_W;
  localparam GROUPS = 9 * Z / 64;
  localparam GROUP_W = $clog2(GROUPS);
  localparam GROUP_ENTRIES = 4096 / Z;
  localparam IN_BEATS = 9 * Z / 16;
  localparam BEAT_W = $clog2(IN_BEATS);
  localparam BEAT_ENTRIES = 1024 / Z;
  localparam ROW_W = GROUP_ENTRIES * ENTRY_W;
  localparam integer LAST_GROUP_INT = GROUPS - 1;
  localparam integer LAST_BEAT_INT = IN_BEATS - 1;
  localparam integer LAST_ENTRY_INT = ENTRIES - 1;
  localparam BEAT_ROW_W = BEAT_ENTRIES * ENTRY_W;

  // register view of an entry, layer in 11:8 and shift in 7:0
  localparam APB_ENTRY_W = 12;
  localparam APB_SHIFT_W = 8;
  localparam APB_LAYER_LSB = 8;

  localparam [GROUP_W-1:0] LAST_GROUP = LAST_GROUP_INT[GROUP_W-1:0];
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_INT[BEAT_W-1:0];
  localparam [INDEX_W-1:0] LAST_ENTRY = LAST_ENTRY_INT[INDEX_W-1:0];

  input wire clk;

  // register block
  input wire wr_en;
  input wire [INDEX_W-1:0] wr_index;
  // The shift is kept modulo Z, so its bits from SHIFT_W up to 7 are dropped below Z = 256.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [APB_ENTRY_W-1:0] wr_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [INDEX_W-1:0] rd_index;
  output wire [APB_ENTRY_W-1:0] rd_entry;

  // core
  input wire [GROUP_W-1:0] core_group;
  output wire [ROW_W-1:0] core_entries;

  // input
  input wire [BEAT_W-1:0] in_beat;
  output wire [BEAT_ROW_W-1:0] in_entries;

  // The table is one flat vector, so synthesis keeps it in flops rather than taking it for a memory.
  reg [ENTRIES*ENTRY_W-1:0] table_reg;
  reg [ENTRY_W-1:0] rd_entry_reg;
  reg [ROW_W-1:0] core_entries_reg;
  reg [BEAT_ROW_W-1:0] in_entries_reg;

  // write
  wire [ENTRY_W-1:0] write_value = {wr_entry[APB_LAYER_LSB+:LAYER_W], wr_entry[SHIFT_W-1:0]};

  genvar g;
  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_write
      localparam [INDEX_W-1:0] INDEX = e;

      always @(posedge clk) begin
        if (wr_en && (wr_index == INDEX)) begin
          table_reg[e*ENTRY_W+:ENTRY_W] <= write_value;
        end
      end
    end
  endgenerate

  // rows by core group and by input beat
  wire [ROW_W-1:0] group_row[0:GROUPS-1];
  wire [BEAT_ROW_W-1:0] beat_row[0:IN_BEATS-1];
  wire [ENTRY_W-1:0] entry[0:ENTRIES-1];

  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_table
      assign entry[e] = table_reg[e*ENTRY_W+:ENTRY_W];
    end

    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      for (e = 0; e < GROUP_ENTRIES; e = e + 1) begin : g_entry
        assign group_row[g][e*ENTRY_W+:ENTRY_W] = entry[g*GROUP_ENTRIES+e];
      end
    end

    for (g = 0; g < IN_BEATS; g = g + 1) begin : g_beat
      for (e = 0; e < BEAT_ENTRIES; e = e + 1) begin : g_entry
        assign beat_row[g][e*ENTRY_W+:ENTRY_W] = entry[g*BEAT_ENTRIES+e];
      end
    end
  endgenerate

  // registered read ports, an index past the table reads zero
  always @(posedge clk) begin
    core_entries_reg <= (core_group <= LAST_GROUP) ? group_row[core_group] : {ROW_W{1'b0}};
    in_entries_reg <= (in_beat <= LAST_BEAT) ? beat_row[in_beat] : {BEAT_ROW_W{1'b0}};
    rd_entry_reg <= (rd_index <= LAST_ENTRY) ? entry[rd_index] : {ENTRY_W{1'b0}};
  end

  assign core_entries = core_entries_reg;
  assign in_entries = in_entries_reg;
  assign rd_entry[APB_ENTRY_W-1:APB_LAYER_LSB] = rd_entry_reg[ENTRY_W-1-:LAYER_W];
  assign rd_entry[SHIFT_W-1:0] = rd_entry_reg[SHIFT_W-1:0];

  // shift zero-extended to eight bits
  generate
    if (SHIFT_W < APB_SHIFT_W) begin : g_shift_pad
      assign rd_entry[APB_SHIFT_W-1:SHIFT_W] = {(APB_SHIFT_W - SHIFT_W) {1'b0}};
    end
  endgenerate

endmodule
