// Checker across the RAID unit, the decoder and the buffer allocator for a rebuild
module erf_raid_rebuild_checker #(
    parameter int CTX_W = 5,
    parameter int G = 8
) (
    input logic clk,
    input logic rst,
    input logic dec_fold,
    input logic dec_member,
    input logic dec_parity,
    input logic dec_converged,
    input logic dec_crc_seen,
    input logic dec_crc_ok,
    input logic raid_fold,
    input logic fold_current,
    input logic [CTX_W-1:0] fold_ctx,
    input logic [CTX_W-1:0] dc_ctx,
    input logic [1:0] dc_buf,
    input logic dc_take,
    input logic dc_member,
    input logic dc_src_acc,
    input logic [3:0] buf_owned,
    input logic [CTX_W-1:0] buf_owner0,
    input logic [CTX_W-1:0] buf_owner1,
    input logic [CTX_W-1:0] buf_owner2,
    input logic [CTX_W-1:0] buf_owner3,
    input logic acc_rd_valid,
    input logic acc_rd_acc,
    input logic [1:0] acc_owned,
    input logic [CTX_W-1:0] acc_owner0,
    input logic [CTX_W-1:0] acc_owner1,
    input logic [CTX_W-1:0] dec_ctx
);

  logic [CTX_W-1:0] owner[4];
  logic [2:0] fold_ctx_buffers;

  assign owner = '{buf_owner0, buf_owner1, buf_owner2, buf_owner3};

  always_comb begin
    fold_ctx_buffers = '0;
    for (int b = 0; b < 4; b++) fold_ctx_buffers += 3'(buf_owned[b] && owner[b] == fold_ctx);
  end

  // no member reaches the accumulator before its decode is known good
  assert property (@(posedge clk) disable iff (rst)
                   dec_fold |-> dec_member && dec_converged && (dec_parity || (dec_crc_seen && dec_crc_ok)))
  else $error("erf_raid: member folded without a converged decode and a good CRC");

  // the landing buffers stay with the rebuild until its members are folded in
  assert property (@(posedge clk) disable iff (rst) raid_fold && fold_current |-> fold_ctx_buffers == 3'd2)
  else $error("erf_raid: context %0d folds a member holding %0d landing buffers", fold_ctx, fold_ctx_buffers);

  assert property (@(posedge clk) disable iff (rst)
                   dc_take && dc_member |-> buf_owned[dc_buf] && owner[dc_buf] == dc_ctx)
  else $error("erf_raid: member decode of context %0d on buffer %0d it does not hold", dc_ctx, dc_buf);

  // the rebuilt decode reads only the accumulator of its own rebuild
  assert property (@(posedge clk) disable iff (rst)
                   acc_rd_valid |-> acc_owned[acc_rd_acc] && (acc_rd_acc ? acc_owner1 : acc_owner0) == dec_ctx)
  else $error("erf_raid: accumulator %0d read by a decode of context %0d that does not own it", acc_rd_acc, dec_ctx);

  assert property (@(posedge clk) disable iff (rst) dc_take && dc_src_acc |-> !dc_member)
  else $error("erf_raid: member decode from an accumulator");

endmodule

bind erf_top erf_raid_rebuild_checker #(
    .CTX_W(CTX_W),
    .G    (GEN_W)
) u_erf_raid_rebuild_checker (
    .clk          (clk),
    .rst          (rst),
    .dec_fold     (fold_valid),
    .dec_member   (u_dec.u_ctrl.member_reg),
    .dec_parity   (u_dec.u_ctrl.parity_reg),
    .dec_converged(u_dec.u_ctrl.converged_reg),
    .dec_crc_seen (u_dec.u_ctrl.crc_seen_reg),
    .dec_crc_ok   (u_dec.u_ctrl.crc_ok_reg),
    .raid_fold    (u_raid.fold_take),
    .fold_current (ctx_gen[fold_ctx*GEN_W+:GEN_W] == fold_gen),
    .fold_ctx     (fold_ctx),
    .dc_ctx       (dc_ctx),
    .dc_buf       (dc_buf),
    .dc_take      (dc_valid && dc_ready && u_dec.u_ctrl.command_live),
    .dc_member    (dc_member),
    .dc_src_acc   (dc_src_acc),
    .buf_owned    (u_flow.u_alloc.owned_reg),
    .buf_owner0   (u_flow.u_alloc.owner_reg[0]),
    .buf_owner1   (u_flow.u_alloc.owner_reg[1]),
    .buf_owner2   (u_flow.u_alloc.owner_reg[2]),
    .buf_owner3   (u_flow.u_alloc.owner_reg[3]),
    .acc_rd_valid (acc_rd_valid),
    .acc_rd_acc   (acc_rd_acc),
    .acc_owned    (u_raid.owned_reg),
    .acc_owner0   (u_raid.owner_ctx_reg[0]),
    .acc_owner1   (u_raid.owner_ctx_reg[1]),
    .dec_ctx      (dd_ctx)
);
