// Checker for erf_flow_select: event queues never lose an event
module erf_flow_select_checker (
    input logic clk,
    input logic rst,
    input logic rd_done_valid,
    input logic rd_room,
    input logic budget_cut_valid,
    input logic cut_room,
    input logic bias_rsp_valid,
    input logic bias_room,
    input logic wr_done_valid,
    input logic wd_room,
    input logic step_push,
    input logic st_room,
    input logic dd_valid,
    input logic dd_ready,
    input logic ev_valid,
    input logic lock_set_ok
);

  assert property (@(posedge clk) disable iff (rst) rd_done_valid |-> rd_room)
  else $error("erf_flow_select: read-done event lost");

  assert property (@(posedge clk) disable iff (rst) budget_cut_valid |-> cut_room)
  else $error("erf_flow_select: budget-cut event lost");

  assert property (@(posedge clk) disable iff (rst) bias_rsp_valid |-> bias_room)
  else $error("erf_flow_select: bias response lost");

  assert property (@(posedge clk) disable iff (rst) wr_done_valid |-> wd_room)
  else $error("erf_flow_select: write-done event lost");

  assert property (@(posedge clk) disable iff (rst) step_push |-> st_room)
  else $error("erf_flow_select: step event lost");

  assert property (@(posedge clk) disable iff (rst) lock_set_ok)
  else $error("erf_flow_select: event selected for a locked context");

  cover property (@(posedge clk) disable iff (rst) dd_valid && !dd_ready);

  cover property (@(posedge clk) disable iff (rst) ev_valid);

endmodule

bind erf_flow_select erf_flow_select_checker u_erf_flow_select_checker (
    .clk             (clk),
    .rst             (rst),
    .rd_done_valid   (rd_done_valid),
    .rd_room         (rd_room),
    .budget_cut_valid(budget_cut_valid),
    .cut_room        (cut_room),
    .bias_rsp_valid  (bias_rsp_valid),
    .bias_room       (bias_room),
    .wr_done_valid   (wr_done_valid),
    .wd_room         (wd_room),
    .step_push       (step_push),
    .st_room         (st_room),
    .dd_valid        (dd_valid),
    .dd_ready        (dd_ready),
    .ev_valid        (ev_valid),
    .lock_set_ok     (!(pick_valid && !pick_ghost && lock_reg[pick_ctx]))
);
