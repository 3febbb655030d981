// Checker for erf_flow_select: event queues never lose an event, and a read-done head leaves exactly once
`include "erf_flow_defs.vh"

module erf_flow_select_checker #(
    parameter int CONTEXTS = 32,
    parameter int CTX_W = 5,
    parameter int G = 8
) (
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
    input logic [`ERF_EV_W-1:0] ev_type,
    input logic rd_head_valid,
    input logic rd_taken,
    input logic rd_drop,
    input logic rd_stale_valid,
    input logic lock_set_ok,
    input logic stale_ok,
    input logic [CONTEXTS*G-1:0] ctx_gen,
    input logic unlock_valid,
    input logic [CTX_W-1:0] unlock_ctx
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

  // registered generation checks against the direct comparison
  assert property (@(posedge clk) disable iff (rst) stale_ok)
  else $error("erf_flow_select: registered generation check of a queue head is wrong");

  // read-done heads
  // A read-done head leaves its queue either taken by the engine or dropped as stale, never both, and each pop shows
  // in the next cycle as exactly one read-done event or one stale drop.
  assert property (@(posedge clk) disable iff (rst) !(rd_taken && rd_drop))
  else $error("erf_flow_select: read-done head both taken and dropped");

  assert property (@(posedge clk) disable iff (rst) rd_taken || rd_drop |-> rd_head_valid)
  else $error("erf_flow_select: read-done taken or dropped without a head");

  wire rd_event = ev_valid && (ev_type == `ERF_EV_RD_DONE);
  logic rd_pop_before;

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_pop_before <= 1'b0;
    end else begin
      rd_pop_before <= rd_taken || rd_drop;
    end
  end

  assert property (@(posedge clk) disable iff (rst) !(rd_event && rd_stale_valid))
  else $error("erf_flow_select: read-done event and stale drop in one cycle");

  assert property (@(posedge clk) disable iff (rst) (rd_event || rd_stale_valid) == rd_pop_before)
  else $error("erf_flow_select: read-done pop not shown exactly once");

  // The checks made a cycle ahead hold only while a generation steps by one, and only for the context that left the
  // engine in the cycle before.
  logic [CONTEXTS*G-1:0] gen_before;
  logic unlock_valid_before;
  logic [CTX_W-1:0] unlock_ctx_before;
  logic rst_before;

  always_ff @(posedge clk) begin
    gen_before <= ctx_gen;
    unlock_valid_before <= unlock_valid;
    unlock_ctx_before <= unlock_ctx;
    rst_before <= rst;
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_gen_step
    wire [G-1:0] gen = ctx_gen[c*G+:G];
    wire [G-1:0] previous = gen_before[c*G+:G];
    wire stepped_here = unlock_valid_before && unlock_ctx_before == CTX_W'(c) && gen == G'(previous + 1);

    assert property (@(posedge clk) disable iff (rst) !rst_before && gen != previous |-> stepped_here)
    else $error("erf_flow_select: generation of context %0d changed outside an unlock", c);
  end

  cover property (@(posedge clk) disable iff (rst) dd_valid && !dd_ready);

  cover property (@(posedge clk) disable iff (rst) ev_valid);

endmodule

bind erf_flow_select erf_flow_select_checker #(
    .CONTEXTS(CONTEXTS),
    .CTX_W   (CTX_W),
    .G       (G)
) u_erf_flow_select_checker (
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
    .ev_type         (ev_type),
    .rd_head_valid   (head_valid[SRC_RD]),
    .rd_taken        (taken[SRC_RD]),
    .rd_drop         (drop[SRC_RD]),
    .rd_stale_valid  (rd_stale_valid),
    .lock_set_ok     (!(pick_valid && !pick_ghost && lock_reg[pick_ctx])),
    .stale_ok        (&(~head_valid | (stale ^ head_match))),
    .ctx_gen         (ctx_gen),
    .unlock_valid    (unlock_valid),
    .unlock_ctx      (unlock_ctx)
);
