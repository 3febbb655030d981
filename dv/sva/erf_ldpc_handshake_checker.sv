// Checker for erf_ldpc_dec: command, result, output-slot and configuration handshakes
module erf_ldpc_handshake_checker #(
    parameter int CTX_W = 5,
    parameter int PAYLOAD_W = 80
) (
    input logic clk,
    input logic rst,
    input logic dc_valid,
    input logic dc_ready,
    input logic dec_busy,
    input logic dd_valid,
    input logic dd_ready,
    input logic [PAYLOAD_W-1:0] dd_payload,
    input logic ob_req,
    input logic ob_gnt,
    input logic ob_wr_valid,
    input logic ob_cancel,
    input logic tally_valid,
    input logic slot_held,
    input logic abort,
    input logic [3:0] state,
    input logic cfg_valid,
    input logic cfg_ready,
    input logic sb_rd_valid,
    input logic map_valid
);

  localparam logic [3:0] S_ABORT = 4'd9;
  localparam logic [3:0] S_FREE = 4'd11;

  // nothing is offered or taken once reset has been seen for a cycle
  assert property (@(posedge clk) rst && $past(
      rst
  ) |-> !dc_ready && !dd_valid && !ob_req && !ob_wr_valid && !ob_cancel && !tally_valid && !cfg_ready && !sb_rd_valid &&
      !map_valid)
  else $error("erf_ldpc_dec: valid or ready output high in reset");

  assert property (@(posedge clk) disable iff (rst) dc_ready |-> !dec_busy)
  else $error("erf_ldpc_dec: command taken while busy");

  assert property (@(posedge clk) disable iff (rst) dd_valid && !dd_ready |=> dd_valid && $stable(dd_payload))
  else $error("erf_ldpc_dec: result withdrawn or changed before dd_ready");

  assert property (@(posedge clk) disable iff (rst) dd_valid |-> dec_busy && !dc_ready)
  else $error("erf_ldpc_dec: result while idle");

  // a slot request is withdrawn only by an abort
  assert property (@(posedge clk) disable iff (rst) ob_req && !ob_gnt |=> ob_req || abort || state == S_ABORT)
  else $error("erf_ldpc_dec: slot request withdrawn");

  assert property (@(posedge clk) disable iff (rst) ob_wr_valid |-> slot_held && state != S_ABORT)
  else $error("erf_ldpc_dec: output column without a slot");

  // a member's slot only held its CRC check and goes back after the fold
  assert property (@(posedge clk) disable iff (rst) ob_cancel |-> slot_held && state inside {S_ABORT, S_FREE})
  else $error("erf_ldpc_dec: slot cancel outside an abort or a member's release");

  assert property (@(posedge clk) disable iff (rst) tally_valid |-> state != S_ABORT)
  else $error("erf_ldpc_dec: tally column of an abandoned decode");

  // every configuration request is answered once, two cycles later
  assert property (@(posedge clk) disable iff (rst) cfg_valid |-> ##2 cfg_ready)
  else $error("erf_ldpc_dec: configuration request not answered");

  assert property (@(posedge clk) disable iff (rst) cfg_ready |-> $past(cfg_valid, 2))
  else $error("erf_ldpc_dec: configuration answer without a request");

endmodule

bind erf_ldpc_dec erf_ldpc_handshake_checker #(
    .CTX_W    (CTX_W),
    .PAYLOAD_W(CTX_W + 8 + 4 + 5 + 16 + 16 + 16)
) u_erf_ldpc_handshake_checker (
    .clk        (clk),
    .rst        (rst),
    .dc_valid   (dc_valid),
    .dc_ready   (dc_ready),
    .dec_busy   (dec_busy),
    .dd_valid   (dd_valid),
    .dd_ready   (dd_ready),
    .dd_payload ({dd_ctx, dd_gen, dd_converged, dd_crc_ok, dd_early, dd_slot, dd_iters, dd_weight, dd_cnt01, dd_cnt10}),
    .ob_req     (ob_req),
    .ob_gnt     (ob_gnt),
    .ob_wr_valid(ob_wr_valid),
    .ob_cancel  (ob_cancel),
    .tally_valid(tally_valid),
    .slot_held  (u_ctrl.slot_held_reg),
    .abort      (u_ctrl.abort_reg),
    .state      (u_ctrl.state_reg),
    .cfg_valid  (cfg_valid),
    .cfg_ready  (cfg_ready),
    .sb_rd_valid(sb_rd_valid),
    .map_valid  (map_valid)
);
