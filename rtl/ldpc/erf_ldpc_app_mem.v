`include "erf_defs.vh"

// APP memory: one posterior word of Z cells per block column
module erf_ldpc_app_mem #(
    parameter CIRC = 256
) (
    clk,
    rd_en,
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

  input wire clk;
  input wire rd_en;
  input wire [`ERF_COL_W-1:0] rd_addr;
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

  erf_ram_1r1w #(
      .DEPTH(`ERF_BLOCK_COLS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

endmodule
