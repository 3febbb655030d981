`include "erf_defs.vh"

// Check memory: per-layer row state and per-edge signs
module erf_ldpc_chk_mem #(
    parameter CIRC = 256
) (
    clk,
    state_rd_en,
    state_rd_addr,
    state_rd_data,
    state_wr_en,
    state_wr_addr,
    state_wr_data,
    sign_rd_en,
    sign_rd_addr,
    sign_rd_data,
    sign_wr_en,
    sign_wr_addr,
    sign_wr_data
);

  localparam Z = CIRC;
  localparam STATE_W = Z * (2 * (`ERF_MSG_W - 1) + `ERF_POS_W + 1);
  localparam LAYER_W = 4;

  input wire clk;
  input wire state_rd_en;
  input wire [LAYER_W-1:0] state_rd_addr;
  output wire [STATE_W-1:0] state_rd_data;
  input wire state_wr_en;
  input wire [LAYER_W-1:0] state_wr_addr;
  input wire [STATE_W-1:0] state_wr_data;
  input wire sign_rd_en;
  input wire [`ERF_CIRC_IDX_W-1:0] sign_rd_addr;
  output wire [Z-1:0] sign_rd_data;
  input wire sign_wr_en;
  input wire [`ERF_CIRC_IDX_W-1:0] sign_wr_addr;
  input wire [Z-1:0] sign_wr_data;

  // row state: smallest and second magnitude after the offset, index of the smallest, sign product
  erf_ram_1r1w #(
      .DEPTH(`ERF_LAYERS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .clk    (clk),
      .rd_en  (state_rd_en),
      .rd_addr(state_rd_addr),
      .rd_data(state_rd_data),
      .wr_en  (state_wr_en),
      .wr_addr(state_wr_addr),
      .wr_data(state_wr_data)
  );

  // edge signs, one word per circulant
  erf_ram_1r1w #(
      .DEPTH(`ERF_CIRCULANTS),
      .WIDTH(Z)
  ) u_sign_ram (
      .clk    (clk),
      .rd_en  (sign_rd_en),
      .rd_addr(sign_rd_addr),
      .rd_data(sign_rd_data),
      .wr_en  (sign_wr_en),
      .wr_addr(sign_wr_addr),
      .wr_data(sign_wr_data)
  );

endmodule
