// Formal wrapper of erf_flow_select with erf_flow_contexts: a job whose kill is recorded has its completion record
// queued within 24 * CONTEXTS cycles

`include "erf_defs.vh"
`include "erf_flow_defs.vh"

module erf_flow_select_formal #(
    parameter int CONTEXTS = 4,
    parameter int CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1,
    parameter int BOUND = 24 * CONTEXTS
) (
    input logic clk,
    input logic rst,
    input logic accept_valid,
    input logic [CTX_W-1:0] accept_ctx,
    input logic [CONTEXTS-1:0] kill_hit,
    input logic [CONTEXTS-1:0] kill_abort,
    input logic [`ERF_FJOB_W-1:0] job_data,
    input logic bad_job,
    input logic cpl_room,
    input logic [CONTEXTS-1:0] ctx_reads_idle,
    input logic [CTX_W-1:0] watch_ctx
);

  localparam int G = `ERF_GEN_W;

  logic job_ready;
  logic job_valid;
  logic [CTX_W-1:0] job_ctx;
  logic [CONTEXTS-1:0] ctx_lock;
  logic ev_valid;
  logic [`ERF_EV_W-1:0] ev_type;
  logic [CTX_W-1:0] ev_ctx;
  logic ev_ghost;

  logic [CONTEXTS-1:0] ctx_alloc;
  logic [CONTEXTS-1:0] ctx_started;
  logic [CONTEXTS-1:0] ctx_ended;
  logic [CONTEXTS-1:0] ctx_live;
  logic [CONTEXTS-1:0] write_pending;
  logic [CONTEXTS-1:0] cpl_pending;
  logic [CONTEXTS*G-1:0] ctx_gen;
  logic [7:0] busy_count;
  logic [CONTEXTS-1:0] kill_pending;
  wire [CONTEXTS-1:0] committed = '0;

  // The step engine is a fixed pipeline. An event picked in one cycle acts on its context four cycles later and
  // unlocks it then. A kill ends the job, a job event starts it or ends a bad one, and a completion event queues the
  // record. No other event reaches the engine here.
  logic [3:0] stage_valid_reg;
  logic [`ERF_EV_W-1:0] stage_type_reg[4];
  logic [CTX_W-1:0] stage_ctx_reg[4];
  logic [3:0] stage_bad_reg;

  always @(posedge clk) begin
    if (rst) begin
      stage_valid_reg <= '0;
    end else begin
      stage_valid_reg <= {stage_valid_reg[2:0], ev_valid && !ev_ghost};
    end
    stage_type_reg[0] <= ev_type;
    stage_ctx_reg[0] <= ev_ctx;
    stage_bad_reg <= {stage_bad_reg[2:0], bad_job};
    for (int s = 1; s < 4; s++) begin
      stage_type_reg[s] <= stage_type_reg[s-1];
      stage_ctx_reg[s]  <= stage_ctx_reg[s-1];
    end
  end

  wire act_valid = stage_valid_reg[3];
  wire [CTX_W-1:0] act_ctx = stage_ctx_reg[3];
  wire [`ERF_EV_W-1:0] act_type = stage_type_reg[3];
  wire act_start = act_type == `ERF_EV_JOB;
  wire act_end = (act_type == `ERF_EV_KILL) || ((act_type == `ERF_EV_JOB) && stage_bad_reg[3]);
  wire act_cpl_done = act_type == `ERF_EV_CPL;

  erf_flow_contexts #(
      .CONTEXTS(CONTEXTS)
  ) u_contexts (
      .clk              (clk),
      .rst              (rst),
      .accept_valid     (accept_valid),
      .accept_ctx       (accept_ctx),
      .act_valid        (act_valid),
      .act_ctx          (act_ctx),
      .act_start        (act_start),
      .act_end          (act_end),
      .act_gen_inc      (act_end),
      .act_write_pending(1'b0),
      .act_cpl_done     (act_cpl_done),
      .dc_push          (1'b0),
      .dc_push_ctx      ('0),
      .dc_pop           (1'b0),
      .dc_pop_ctx       ('0),
      .wr_push          (1'b0),
      .wr_push_ctx      ('0),
      .wr_pop           (1'b0),
      .wr_pop_ctx       ('0),
      .ctx_reads_idle   (ctx_reads_idle),
      .ctx_lock         (ctx_lock),
      .ctx_alloc        (ctx_alloc),
      .ctx_started      (ctx_started),
      .ctx_ended        (ctx_ended),
      .ctx_live         (ctx_live),
      .write_pending    (write_pending),
      .cpl_pending      (cpl_pending),
      .ctx_gen          (ctx_gen),
      .busy_count       (busy_count)
  );

  erf_flow_select #(
      .CONTEXTS(CONTEXTS)
  ) u_dut (
      .clk             (clk),
      .rst             (rst),
      .ctx_gen         (ctx_gen),
      .ctx_started     (ctx_started),
      .ctx_ended       (ctx_ended),
      .committed       (committed),
      .kill_pending    (kill_pending),
      .kill_abort      (kill_abort),
      .cpl_pending     (cpl_pending),
      .cpl_room        (cpl_room),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job_ctx         (job_ctx),
      .job_data        (job_data),
      .grant_valid     (1'b0),
      .grant_ready     (),
      .grant_ctx       ('0),
      .grant_gen       ('0),
      .grant_two       ('0),
      .grant_buf0      ('0),
      .grant_buf1      ('0),
      .rd_done_valid   (1'b0),
      .rd_done_ctx     ('0),
      .rd_done_gen     ('0),
      .rd_done_status  ('0),
      .rd_done_slot    ('0),
      .budget_cut_valid(1'b0),
      .budget_cut_ctx  ('0),
      .budget_cut_gen  ('0),
      .dd_valid        (1'b0),
      .dd_ready        (),
      .dd_ctx          ('0),
      .dd_gen          ('0),
      .dd_converged    ('0),
      .dd_crc_ok       ('0),
      .dd_early        ('0),
      .dd_iters        ('0),
      .dd_weight       ('0),
      .dd_cnt01        ('0),
      .dd_cnt10        ('0),
      .dd_slot         ('0),
      .dd_folded       ('0),
      .bias_rsp_valid  (1'b0),
      .bias_rsp_ctx    ('0),
      .bias_rsp_gen    ('0),
      .bias_rsp_offsets('0),
      .fit_rsp_valid   (1'b0),
      .fit_rsp_ctx     ('0),
      .fit_rsp_gen     ('0),
      .fit_rsp_offset  ('0),
      .fit_rsp_edge    ('0),
      .llr_rsp_valid   (1'b0),
      .llr_rsp_ctx     ('0),
      .llr_rsp_gen     ('0),
      .wr_done_valid   (1'b0),
      .wr_done_ctx     ('0),
      .wr_done_gen     ('0),
      .wr_done_ok      ('0),
      .raid_ev_valid   (1'b0),
      .raid_ev_ctx     ('0),
      .raid_ev_gen     ('0),
      .raid_ev_data    ('0),
      .step_push       (1'b0),
      .step_ctx        ('0),
      .step_gen        ('0),
      .step_prog       ('0),
      .step_index      ('0),
      .unlock_valid    (act_valid),
      .unlock_ctx      (act_ctx),
      .ctx_lock        (ctx_lock),
      .ev_valid        (ev_valid),
      .ev_type         (ev_type),
      .ev_ctx          (ev_ctx),
      .ev_gen          (),
      .ev_ghost        (ev_ghost),
      .ev_job          (),
      .ev_rd_status    (),
      .ev_rd_slot      (),
      .ev_dd_converged (),
      .ev_dd_crc_ok    (),
      .ev_dd_early     (),
      .ev_dd_iters     (),
      .ev_dd_weight    (),
      .ev_dd_cnt01     (),
      .ev_dd_cnt10     (),
      .ev_dd_slot      (),
      .ev_dd_folded    (),
      .ev_bias_offsets (),
      .ev_wr_ok        (),
      .ev_grant_two    (),
      .ev_grant_buf0   (),
      .ev_grant_buf1   (),
      .ev_step_prog    (),
      .ev_step_index   (),
      .ev_kill_abort   (),
      .ev_fit_offset   (),
      .ev_fit_edge     (),
      .ev_raid         (),
      .rd_stale_valid  ()
  );

  // start in reset
  logic init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (rst);

  wire live = !init && !rst;

  // Jobs are accepted into free contexts only, and wait in arrival order for their job events.
  always @* if (accept_valid) assume (!ctx_alloc[accept_ctx]);

  logic job_room;
  logic [$clog2(CONTEXTS+1)-1:0] job_count;

  erf_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(CONTEXTS)
  ) u_jobs (
      .clk    (clk),
      .rst    (rst),
      .s_valid(accept_valid),
      .s_ready(job_room),
      .s_data (accept_ctx),
      .m_valid(job_valid),
      .m_ready(job_ready),
      .m_data (job_ctx),
      .count  (job_count)
  );

  // Kills are recorded as the watch unit records them: for a running job, once, until the job ends.
  logic [CONTEXTS-1:0] kill_reg;
  always @(posedge clk) begin
    if (rst) begin
      kill_reg <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (accept_valid && (accept_ctx == CTX_W'(c))) kill_reg[c] <= 1'b0;
        else if (!ctx_live[c]) kill_reg[c] <= 1'b0;
        else if (kill_hit[c]) kill_reg[c] <= 1'b1;
      end
    end
  end
  assign kill_pending = kill_reg;

  // The completion queue drains, so it never refuses a record for more than three cycles in a row.
  logic [1:0] full_reg;
  always @(posedge clk) begin
    if (rst || cpl_room) full_reg <= '0;
    else full_reg <= full_reg + 2'd1;
  end
  always @* if (full_reg == 2'd3) assume (cpl_room);

  // One context, chosen freely and held, stands for all of them.
  logic [CTX_W-1:0] watch_reg;
  always @(posedge clk) watch_reg <= watch_ctx;
  always @* if (!init) assume (watch_ctx == watch_reg);

  logic [7:0] since_reg;
  wire done_here = act_valid && act_cpl_done && (act_ctx == watch_ctx);
  always @(posedge clk) begin
    if (rst || !ctx_alloc[watch_ctx] || done_here) since_reg <= '0;
    else if (kill_reg[watch_ctx] || (since_reg != '0)) since_reg <= since_reg + 8'd1;
  end

  // progress
  always @* if (!init) assert (since_reg <= 8'(BOUND));

endmodule
