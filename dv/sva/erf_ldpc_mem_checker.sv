// Checker for erf_ldpc_dec: use of the check, sign and Q memories and of the soft-buffer port
module erf_ldpc_mem_checker #(
    parameter int ITER_W = 5
) (
    input logic clk,
    input logic rst,
    input logic dec_busy,
    input logic [3:0] state,
    input logic sb_rd_valid,
    input logic chk_rd_en,
    input logic [3:0] chk_rd_addr,
    input logic chk_wr_en,
    input logic [3:0] chk_wr_addr,
    input logic sign_rd_en,
    input logic [9:0] sign_rd_addr,
    input logic sign_wr_en,
    input logic [9:0] sign_wr_addr,
    input logic q_rd_en,
    input logic [6:0] q_rd_addr,
    input logic q_wr_en,
    input logic [6:0] q_wr_addr,
    input logic launch_valid,
    input logic [ITER_W-1:0] launch_iter,
    input logic [ITER_W-1:0] iter_stop,
    input logic p2_active,
    input logic [5:0] p2_slot,
    input logic iss_valid,
    input logic [ITER_W-1:0] iss_iter,
    input logic iter_counts,
    input logic [ITER_W-1:0] slot_iter,
    input logic first,
    input logic weight_done
);

  localparam logic [3:0] S_INIT = 4'd1;
  localparam logic [3:0] S_ITER = 4'd2;
  localparam logic [3:0] S_FINAL = 4'd5;
  localparam logic [3:0] S_FOLD = 4'd10;

  assert property (@(posedge clk) disable iff (rst) !(chk_rd_en && chk_wr_en && chk_rd_addr == chk_wr_addr))
  else $error("erf_ldpc_dec: check state of layer %0d read and written in one cycle", chk_rd_addr);

  assert property (@(posedge clk) disable iff (rst) !(sign_rd_en && sign_wr_en && sign_rd_addr == sign_wr_addr))
  else $error("erf_ldpc_dec: edge signs of circulant %0d read and written in one cycle", sign_rd_addr);

  assert property (@(posedge clk) disable iff (rst) !(q_rd_en && q_wr_en && q_rd_addr == q_wr_addr))
  else $error("erf_ldpc_dec: Q entry %0d read and written in one cycle", q_rd_addr);

  assert property (@(posedge clk) disable iff (rst) q_rd_en |-> q_rd_addr < 72)
  else $error("erf_ldpc_dec: Q read past the two layers in flight");

  // the soft buffer is read only by initialization, the first iteration, the final pass and a member's fold
  assert property (@(posedge clk) disable iff (rst) sb_rd_valid |-> dec_busy)
  else $error("erf_ldpc_dec: soft-buffer read outside a decode");

  assert property (@(posedge clk) disable iff (rst) iss_valid && iss_iter == 1 |-> state == S_ITER)
  else $error("erf_ldpc_dec: first-iteration issue outside the iterations");

  assert property (@(posedge clk) disable iff (rst) $rose(
      sb_rd_valid
  ) |-> $past(
      state
  ) inside {S_INIT, S_ITER, S_FINAL, S_FOLD})
  else $error("erf_ldpc_dec: soft-buffer read started in state %0d", $past(state));

  // one pass-2 sequence at a time
  assert property (@(posedge clk) disable iff (rst)
                   launch_valid && launch_iter <= iter_stop |-> !p2_active || p2_slot == 6'd35)
  else $error("erf_ldpc_dec: pass-2 launch while slot %0d of the previous layer runs", p2_slot);

  // the weight is complete before iteration 1 is judged
  assert property (@(posedge clk) disable iff (rst) iter_counts && slot_iter == 1 && first |-> weight_done)
  else $error("erf_ldpc_dec: iteration 1 judged before the first syndrome weight was complete");

endmodule

bind erf_ldpc_dec erf_ldpc_mem_checker u_erf_ldpc_mem_checker (
    .clk         (clk),
    .rst         (rst),
    .dec_busy    (dec_busy),
    .state       (u_ctrl.state_reg),
    .sb_rd_valid (sb_rd_valid),
    .chk_rd_en   (chk_rd_live),
    .chk_rd_addr (chk_rd_addr),
    .chk_wr_en   (chk_wr_live),
    .chk_wr_addr (chk_wr_addr),
    .sign_rd_en  (sign_rd_live),
    .sign_rd_addr(iss_index),
    .sign_wr_en  (sign_wr_live),
    .sign_wr_addr(sign_wr_addr),
    .q_rd_en     (q_rd_live),
    .q_rd_addr   (q_rd_addr),
    .q_wr_en     (q_wr_live),
    .q_wr_addr   (q_wr_addr),
    .launch_valid(launch_valid),
    .launch_iter (launch_iter),
    .iter_stop   (iter_stop),
    .p2_active   (u_ctrl.p2_active_reg),
    .p2_slot     (p2_slot),
    .iss_valid   (iss_valid),
    .iss_iter    (iss_iter),
    .iter_counts (u_ctrl.iter_counts),
    .slot_iter   (slot_iter),
    .first       (u_ctrl.first_reg),
    .weight_done (weight_done)
);
