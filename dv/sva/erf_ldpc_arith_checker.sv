// Checker for erf_ldpc_dec: decode mode and the range of the posteriors written
module erf_ldpc_arith_checker #(
    parameter int Z = 64
) (
    input logic clk,
    input logic rst,
    input logic accept,
    input logic [3:0] mode,
    input logic init_wr_en,
    input logic [Z*9-1:0] init_wr_data,
    input logic update_wr_en,
    input logic [Z*9-1:0] update_wr_data
);

  localparam int FINE = 3;

  logic init_bad;
  logic update_bad;

  // Initialization writes g times a 5-bit LLR, and pass 2 saturates to the limit of the mode.
  always_comb begin
    init_bad   = 1'b0;
    update_bad = 1'b0;
    for (int i = 0; i < Z; i++) begin
      logic signed [8:0] init_value;
      logic signed [8:0] update_value;
      init_value   = init_wr_data[i*9+:9];
      update_value = update_wr_data[i*9+:9];
      if (mode[FINE]) begin
        if (init_value[0] || init_value < -32 || init_value > 30) init_bad = 1'b1;
        if (update_value == -9'sd255 - 9'sd1) update_bad = 1'b1;
      end else begin
        if (init_value < -16 || init_value > 15) init_bad = 1'b1;
        if (update_value < -127 || update_value > 127) update_bad = 1'b1;
      end
    end
  end

  // the mode is taken once, when a command is accepted
  assert property (@(posedge clk) disable iff (rst) !$past(accept) |-> $stable(mode))
  else $error("erf_ldpc_dec: decode mode changed during a decode");

  assert property (@(posedge clk) disable iff (rst) init_wr_en |-> !init_bad)
  else $error("erf_ldpc_dec: initialization value outside the channel range of mode %b", mode);

  assert property (@(posedge clk) disable iff (rst) update_wr_en |-> !update_bad)
  else $error("erf_ldpc_dec: pass-2 posterior outside the saturation range of mode %b", mode);

endmodule

bind erf_ldpc_dec erf_ldpc_arith_checker #(
    .Z(CIRC)
) u_erf_ldpc_arith_checker (
    .clk           (clk),
    .rst           (rst),
    .accept        (u_ctrl.accept),
    .mode          (cmd_mode),
    .init_wr_en    (init_wr_live),
    .init_wr_data  (init_wr_data),
    .update_wr_en  (update_wr_live),
    .update_wr_data(update_wr_data)
);
