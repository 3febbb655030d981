// Checker for erf_raid: accumulator ownership, member bitmap, fold order and the configuration window
module erf_raid_checker #(
    parameter int CTX_W = 5,
    parameter int G = 8
) (
    input logic clk,
    input logic rst,
    input logic cfg_valid,
    input logic cfg_ready,
    input logic re_valid,
    input logic [1:0] owned,
    input logic [CTX_W-1:0] owner_ctx0,
    input logic [CTX_W-1:0] owner_ctx1,
    input logic [G-1:0] owner_gen0,
    input logic [G-1:0] owner_gen1,
    input logic [1:0] grant_acc,
    input logic fold_start,
    input logic fold_take,
    input logic fold_acc,
    input logic [CTX_W-1:0] fold_ctx,
    input logic [G-1:0] fold_gen,
    input logic fold_load,
    input logic [1:0] loaded,
    input logic [4:0] fold_index,
    input logic [7:0] fold_col,
    input logic [31:0] counted0,
    input logic [31:0] counted1,
    input logic acc_rd_valid,
    input logic acc_rd_acc,
    input logic wait_push,
    input logic wait_room
);

  logic cfg_open;

  always_ff @(posedge clk) begin
    if (rst) cfg_open <= 1'b0;
    else if (cfg_valid) cfg_open <= 1'b1;
    else if (cfg_ready) cfg_open <= 1'b0;
  end

  // nothing leaves once reset has been seen for a cycle
  assert property (@(posedge clk) rst && $past(rst) |-> !re_valid && !cfg_ready)
  else $error("erf_raid: event or configuration answer in reset");

  // configuration window, one answer per request
  assert property (@(posedge clk) disable iff (rst) cfg_ready |-> cfg_open)
  else $error("erf_raid: configuration answer without a request");

  assert property (@(posedge clk) disable iff (rst) cfg_valid |-> !cfg_open)
  else $error("erf_raid: configuration request while one is open");

  assert property (@(posedge clk) disable iff (rst) cfg_valid |-> ##[1:4] cfg_ready)
  else $error("erf_raid: configuration request not answered");

  // an accumulator has one owner, and a rebuild owns one accumulator
  assert property (@(posedge clk) disable iff (rst) |grant_acc |-> $onehot(grant_acc) && !(|(grant_acc & owned)))
  else $error("erf_raid: accumulator granted while owned");

  assert property (@(posedge clk) disable iff (rst)
                   &owned |-> !(owner_ctx0 == owner_ctx1 && owner_gen0 == owner_gen1))
  else $error("erf_raid: one rebuild of context %0d owns both accumulators", owner_ctx0);

  // each member is folded in at most once
  assert property (@(posedge clk) disable iff (rst)
                   fold_start |-> !(fold_acc ? counted1[fold_index] : counted0[fold_index]))
  else $error("erf_raid: member %0d folded into accumulator %0d a second time", fold_index, fold_acc);

  // folds reach an accumulator only from its owner, and the first member after a grant loads it
  logic fold_load_first;

  always_ff @(posedge clk) begin
    if (fold_take && fold_col == 8'd0) fold_load_first <= !(fold_acc ? loaded[1] : loaded[0]);
  end

  assert property (@(posedge clk) disable iff (rst) fold_take |-> owned[fold_acc] &&
                   (fold_acc ? owner_ctx1 : owner_ctx0) == fold_ctx && (fold_acc ? owner_gen1 : owner_gen0) == fold_gen)
  else $error("erf_raid: fold into accumulator %0d from context %0d, which does not own it", fold_acc, fold_ctx);

  assert property (@(posedge clk) disable iff (rst) fold_take && fold_col == 8'd0 |->
                   fold_load == !(fold_acc ? loaded[1] : loaded[0]))
  else $error("erf_raid: member %0d into accumulator %0d loads or adds wrongly", fold_index, fold_acc);

  assert property (@(posedge clk) disable iff (rst) fold_take && fold_col != 8'd0 |-> fold_load == fold_load_first)
  else $error("erf_raid: load or add changed inside member %0d", fold_index);

  // a fold runs its columns in order, so each odd column meets the word its even partner read
  assert property (@(posedge clk) disable iff (rst)
                   fold_take && fold_col[0] |-> $past(fold_take) && $past(fold_col) == fold_col - 8'd1)
  else $error("erf_raid: fold column %0d does not follow its even partner", fold_col);

  assert property (@(posedge clk) disable iff (rst) fold_take |-> !(acc_rd_valid && acc_rd_acc == fold_acc))
  else $error("erf_raid: accumulator %0d read and folded in one cycle", fold_acc);

  // the wait queue holds one request per context
  assert property (@(posedge clk) disable iff (rst) wait_push |-> wait_room)
  else $error("erf_raid: rebuild request with the wait queue full");

endmodule

bind erf_raid erf_raid_checker #(
    .CTX_W(CTX_W),
    .G    (G)
) u_erf_raid_checker (
    .clk         (clk),
    .rst         (rst),
    .cfg_valid   (cfg_valid),
    .cfg_ready   (cfg_ready),
    .re_valid    (re_valid),
    .owned       (owned_reg),
    .owner_ctx0  (owner_ctx_reg[0]),
    .owner_ctx1  (owner_ctx_reg[1]),
    .owner_gen0  (owner_gen_reg[0]),
    .owner_gen1  (owner_gen_reg[1]),
    .grant_acc   (grant_acc),
    .fold_start  (fold_start),
    .fold_take   (fold_take),
    .fold_acc    (fold_acc),
    .fold_ctx    (fold_ctx),
    .fold_gen    (fold_gen),
    .fold_load   (fold_load),
    .loaded      (loaded_reg),
    .fold_index  (fold_index),
    .fold_col    (fold_col),
    .counted0    (counted_reg[0]),
    .counted1    (counted_reg[1]),
    .acc_rd_valid(acc_rd_valid),
    .acc_rd_acc  (acc_rd_acc),
    .wait_push   (order_push),
    .wait_room   (wait_room)
);
