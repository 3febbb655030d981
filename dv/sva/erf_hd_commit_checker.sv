// Checker for erf_hd_core: nothing is written after the zero-syndrome commit until the next frame starts
`include "erf_hd_defs.vh"

module erf_hd_commit_checker #(
    parameter int CIRC = 256
) (
    input logic clk,
    input logic rst,
    input logic core_wr_en,
    input logic core_done,
    input logic [1:0] core_stop,
    input logic core_zero,
    input logic [`ERF_HD_WEIGHT_W-1:0] core_weight,
    input logic running,
    input logic zero,
    input logic commit,
    input logic load,
    input logic [16*CIRC-1:0] syndrome
);

  // The zero stop is seen the cycle after the commit that left the syndrome zero. From then until the next load the
  // frame is settled.
  wire  zero_seen = running && zero;
  logic settled_reg;

  always_ff @(posedge clk) begin
    if (rst || load) settled_reg <= 1'b0;
    else if (zero_seen) settled_reg <= 1'b1;
  end

  wire settled = zero_seen || settled_reg;

  assert property (@(posedge clk) disable iff (rst) settled |-> !commit && !core_wr_en)
  else $error("erf_hd_core: commit or decision write after the zero-syndrome commit");

  assert property (@(posedge clk) disable iff (rst) settled |-> syndrome == '0)
  else $error("erf_hd_core: syndrome changed after the zero-syndrome commit");

  assert property (@(posedge clk) disable iff (rst) settled_reg && core_done |->
      core_zero && core_stop == `ERF_HD_STOP_ZERO && core_weight == '0)
  else $error("erf_hd_core: zero-syndrome frame reported stop %0d, weight %0d", core_stop, core_weight);

  cover property (@(posedge clk) disable iff (rst) settled_reg && core_done);

endmodule

bind erf_hd_core erf_hd_commit_checker #(
    .CIRC(CIRC)
) u_erf_hd_commit_checker (
    .clk        (clk),
    .rst        (rst),
    .core_wr_en (core_wr_en),
    .core_done  (core_done),
    .core_stop  (core_stop),
    .core_zero  (core_zero),
    .core_weight(core_weight),
    .running    (u_ctrl.running),
    .zero       (u_ctrl.zero),
    .commit     (u_ctrl.commit),
    .load       (u_synd.load),
    .syndrome   (u_synd.syndrome_reg)
);
