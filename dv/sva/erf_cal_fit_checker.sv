// Checker for erf_cal_fit: latency, and the ranges the fit arithmetic relies on
module erf_cal_fit_checker #(
    parameter int LATENCY = 12
) (
    input logic clk,
    input logic rst,
    input logic fit_valid,
    input logic fit_rsp_valid,
    input logic near_valid,
    input logic [3:0] near_bin,
    input logic [15:0] near_left,
    input logic [15:0] near_middle,
    input logic [15:0] near_right,
    input logic last_valid,
    input logic last_edge,
    input logic [18:0] last_divisor,
    input logic [18:0] last_remainder,
    input logic [3:0] last_fraction,
    input logic [7:0] position
);

  // every request answered a fixed time later, and nothing else
  assert property (@(posedge clk) disable iff (rst) fit_valid |-> ##LATENCY fit_rsp_valid)
  else $error("erf_cal_fit: request not answered %0d cycles later", LATENCY);

  assert property (@(posedge clk) disable iff (rst) fit_rsp_valid |-> $past(fit_valid, LATENCY))
  else $error("erf_cal_fit: answer without a request");

  // The smallest bin is the lowest index of the smallest value, so its left neighbor is strictly larger.
  assert property (@(posedge clk) disable iff (rst) near_valid && near_bin != 4'd0 && near_bin != 4'd14 |->
                   near_left > near_middle && near_right >= near_middle)
  else $error("erf_cal_fit: bin %0d is not the smallest (%0d %0d %0d)", near_bin, near_left, near_middle, near_right);

  // |u| <= C, so the divider ends below its divisor with a fraction of at most one half
  assert property (@(posedge clk) disable iff (rst) last_valid && !last_edge |->
                   last_remainder < last_divisor && last_fraction <= 4'd8)
  else
    $error(
        "erf_cal_fit: divider ended with remainder %0d, divisor %0d, fraction %0d",
        last_remainder,
        last_divisor,
        last_fraction
    );

  assert property (@(posedge clk) disable iff (rst) last_valid |-> position <= 8'd224)
  else $error("erf_cal_fit: valley position %0d past the last bin", position);

endmodule

bind erf_cal_fit erf_cal_fit_checker u_erf_cal_fit_checker (
    .clk           (clk),
    .rst           (rst),
    .fit_valid     (fit_valid),
    .fit_rsp_valid (fit_rsp_valid),
    .near_valid    (near_valid_reg),
    .near_bin      (near_bin_reg),
    .near_left     (near_left_reg),
    .near_middle   (near_middle_reg),
    .near_right    (near_right_reg),
    .last_valid    (div_valid_reg[DIV_STEPS]),
    .last_edge     (div_edge_reg[DIV_STEPS]),
    .last_divisor  (div_divisor_reg[DIV_STEPS]),
    .last_remainder(div_remainder_reg[DIV_STEPS]),
    .last_fraction (div_quotient_reg[DIV_STEPS]),
    .position      (position)
);
