// Checker for erf_flow_engine: one event per context in the stages, kills and ends step the generation
`include "erf_flow_defs.vh"

module erf_flow_engine_checker #(
    parameter int CTX_W = 5
) (
    input logic clk,
    input logic rst,
    input logic ev_valid,
    input logic ev_ghost,
    input logic [3:0] ev_type,
    input logic [CTX_W-1:0] ev_ctx,
    input logic p2_valid,
    input logic p2_ghost,
    input logic [CTX_W-1:0] p2_ctx,
    input logic p3_valid,
    input logic p3_ghost,
    input logic [3:0] p3_type,
    input logic [CTX_W-1:0] p3_ctx,
    input logic [`ERF_PHASE_W-1:0] p3_phase,
    input logic p3_running,
    input logic p4_valid,
    input logic p4_ghost,
    input logic [CTX_W-1:0] p4_ctx,
    input logic kill_gen_inc,
    input logic dc_push,
    input logic dc_room,
    input logic wr_push,
    input logic wr_room,
    input logic cq_push,
    input logic cq_room,
    input logic dc_valid,
    input logic dc_ready,
    input logic [CTX_W-1:0] dc_ctx,
    input logic wr_valid,
    input logic wr_ready,
    input logic [CTX_W-1:0] wr_ctx,
    input logic cq_valid,
    input logic cq_ready,
    input logic [255:0] cq_record
);

  logic s1;
  logic s2;
  logic s3;
  logic s4;

  assign s1 = ev_valid && !ev_ghost;
  assign s2 = p2_valid && !p2_ghost;
  assign s3 = p3_valid && !p3_ghost;
  assign s4 = p4_valid && !p4_ghost;

  // at most one event of a context in the stages
  assert property (@(posedge clk) disable iff (rst)
                   !(s1 && s2 && ev_ctx == p2_ctx) && !(s1 && s3 && ev_ctx == p3_ctx) &&
                   !(s1 && s4 && ev_ctx == p4_ctx) && !(s2 && s3 && p2_ctx == p3_ctx) &&
                   !(s2 && s4 && p2_ctx == p4_ctx) && !(s3 && s4 && p3_ctx == p4_ctx))
  else $error("erf_flow_engine: two events of one context in flight");

  // a ghost event is a stale decode result and touches no record
  assert property (@(posedge clk) disable iff (rst) ev_valid && ev_ghost |-> ev_type == `ERF_EV_DECODE)
  else $error("erf_flow_engine: stale event other than a decode result entered the stages");

  assert property (@(posedge clk) disable iff (rst) p3_valid && !p3_ghost && p3_type == `ERF_EV_KILL |=> kill_gen_inc)
  else $error("erf_flow_engine: deadline or abort left the generation unchanged");

  // budget cuts
  assert property (@(posedge clk) disable iff (rst) s3 && p3_type == `ERF_EV_BUDGET_CUT |->
                   p3_running && p3_phase inside {`ERF_PHASE_READING, `ERF_PHASE_RAID_ROUND})
  else $error("erf_flow_engine: budget cut of context %0d in phase %0d or after its job", p3_ctx, p3_phase);

  assert property (@(posedge clk) disable iff (rst) s3 && p3_type == `ERF_EV_NONE |=> !kill_gen_inc)
  else $error("erf_flow_engine: a dropped budget cut stepped the generation");

  // command queues hold one entry per context and never overflow
  assert property (@(posedge clk) disable iff (rst) dc_push |-> dc_room)
  else $error("erf_flow_engine: decode queue overflow");

  assert property (@(posedge clk) disable iff (rst) wr_push |-> wr_room)
  else $error("erf_flow_engine: write queue overflow");

  assert property (@(posedge clk) disable iff (rst) cq_push |-> cq_room)
  else $error("erf_flow_engine: completion queue overflow");

  // handshakes
  assert property (@(posedge clk) disable iff (rst) dc_valid && !dc_ready |=> dc_valid && $stable(
      dc_ctx
  ))
  else $error("erf_flow_engine: decode command changed under backpressure");

  assert property (@(posedge clk) disable iff (rst) wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_ctx
  ))
  else $error("erf_flow_engine: write request changed under backpressure");

  assert property (@(posedge clk) disable iff (rst) cq_valid && !cq_ready |=> cq_valid && $stable(
      cq_record
  ))
  else $error("erf_flow_engine: completion record changed under backpressure");

endmodule

bind erf_flow_engine erf_flow_engine_checker #(
    .CTX_W(CTX_W)
) u_erf_flow_engine_checker (
    .clk         (clk),
    .rst         (rst),
    .ev_valid    (ev_valid),
    .ev_ghost    (ev_ghost),
    .ev_type     (ev_type),
    .ev_ctx      (ev_ctx),
    .p2_valid    (p2_valid),
    .p2_ghost    (u_fetch.p2_ghost),
    .p2_ctx      (u_fetch.p2_ctx),
    .p3_valid    (p3_valid),
    .p3_ghost    (p3_ghost),
    .p3_type     (p3_type),
    .p3_ctx      (p3_ctx),
    .p3_phase    (p3_rec[`ERF_FREC_PHASE]),
    .p3_running  (ctx_running[p3_ctx]),
    .p4_valid    (p4_valid),
    .p4_ghost    (u_act.p4_ghost),
    .p4_ctx      (p4_ctx),
    .kill_gen_inc(act_valid && act_gen_inc),
    .dc_push     (dc_push),
    .dc_room     (u_act.dc_room),
    .wr_push     (wr_push),
    .wr_room     (u_act.wr_room),
    .cq_push     (u_act.live && u_act.p4_cpl_push),
    .cq_room     (u_act.cq_room),
    .dc_valid    (dc_valid),
    .dc_ready    (dc_ready),
    .dc_ctx      (dc_ctx),
    .wr_valid    (wr_valid),
    .wr_ready    (wr_ready),
    .wr_ctx      (wr_ctx),
    .cq_valid    (cq_valid),
    .cq_ready    (cq_ready),
    .cq_record   (cq_record)
);
