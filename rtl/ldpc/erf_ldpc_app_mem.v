`include "erf_defs.vh"

// APP memory: one posterior word of Z cells per block column
module erf_ldpc_app_mem #(
    parameter CIRC = 256
) (
    clk,
    rd_en,
    rd_next_addr,
    rd_addr,
    rd_data,
    init_wr_en,
    init_wr_addr,
    init_wr_data,
    update_wr_en,
    update_wr_addr,
    update_wr_data,
    wr_en,
    wr_addr
);

  localparam WORD_W = CIRC * `ERF_APP_W;
  localparam GROUP_W = 256;
  localparam GROUPS = (WORD_W + GROUP_W - 1) / GROUP_W;
  localparam LAST_W = WORD_W - (GROUPS - 1) * GROUP_W;

  input wire clk;
  input wire rd_en;
  input wire [`ERF_COL_W-1:0] rd_next_addr;
  output wire [`ERF_COL_W-1:0] rd_addr;
  output wire [WORD_W-1:0] rd_data;
  input wire init_wr_en;
  input wire [`ERF_COL_W-1:0] init_wr_addr;
  input wire [WORD_W-1:0] init_wr_data;
  input wire update_wr_en;
  input wire [`ERF_COL_W-1:0] update_wr_addr;
  input wire [WORD_W-1:0] update_wr_data;
  output wire wr_en;
  output wire [`ERF_COL_W-1:0] wr_addr;

  wire [WORD_W-1:0] wr_data;

  // Initialization ends before the first pass-2 write, so the two writers never meet.
  assign wr_en   = init_wr_en || update_wr_en;
  assign wr_addr = init_wr_en ? init_wr_addr : update_wr_addr;
  assign wr_data = init_wr_en ? init_wr_data : update_wr_data;

  // The word is split into slices of 256 bits (eight macro tiles at most), each with its own copy of the read
  // address register. One register cannot drive the address pins of all 72 tiles at full size within the clock,
  // and keep stops synthesis from merging the equal copies again. A word of 9Z bits is a multiple of 256 only at
  // Z = 256, so the last slice takes the remaining 64-bit tile columns.
  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      localparam SLICE_W = (g == GROUPS - 1) ? LAST_W : GROUP_W;

      (* keep *) reg [`ERF_COL_W-1:0] rd_addr_reg;

      always @(posedge clk) begin
        rd_addr_reg <= rd_next_addr;
      end

      erf_ram_1r1w #(
          .DEPTH(`ERF_BLOCK_COLS),
          .WIDTH(SLICE_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_addr_reg),
          .rd_data(rd_data[g*GROUP_W+:SLICE_W]),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data[g*GROUP_W+:SLICE_W])
      );
    end
  endgenerate

  assign rd_addr = g_group[0].rd_addr_reg;

endmodule
