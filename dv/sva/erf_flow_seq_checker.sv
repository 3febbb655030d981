// Checker for erf_flow_seq: completions, generations, budget, commit and the completion bound
`include "erf_flow_defs.vh"

module erf_flow_seq_checker #(
    parameter int CONTEXTS = 32,
    parameter int CTX_W = 5,
    parameter int G = 8
) (
    input logic clk,
    input logic rst,
    input logic s_job_tvalid,
    input logic s_job_tready,
    input logic s_job_tlast,
    input logic [31:0] s_job_deadline,
    input logic [31:0] cycle_count,
    input logic [CONTEXTS-1:0] ctx_live,
    input logic [CONTEXTS-1:0] kill_abort,
    input logic [CONTEXTS-1:0] ctx_committed,
    input logic accept_valid,
    input logic [CTX_W-1:0] accept_ctx,
    input logic act_valid,
    input logic [CTX_W-1:0] act_ctx,
    input logic act_end,
    input logic act_gen_inc,
    input logic act_cpl_done,
    input logic [2:0] end_outcome,
    input logic [CONTEXTS-1:0] ctx_alloc,
    input logic [CONTEXTS-1:0] ctx_ended,
    input logic [CONTEXTS-1:0] kill_pending,
    input logic [CONTEXTS*G-1:0] ctx_gen,
    input logic job_start_valid,
    input logic [CTX_W-1:0] job_start_ctx,
    input logic [5:0] job_start_budget,
    input logic [CONTEXTS*6-1:0] reads_used,
    input logic rg_valid,
    input logic [CTX_W-1:0] rg_ctx,
    input logic [4:0] rg_count,
    input logic commit_req,
    input logic [CTX_W-1:0] commit_ctx,
    input logic [G-1:0] commit_gen,
    input logic commit_ack,
    input logic commit_ok,
    input logic cq_valid,
    input logic cq_ready,
    input logic dc_valid,
    input logic wr_valid,
    input logic bias_req_valid,
    input logic buf_setup_valid,
    input logic dd_ready,
    input logic cfg_ready,
    input logic [5:0] err_set,
    input logic rsp_taken_valid,
    input logic [2:0] rsp_taken_status,
    input logic rsp_stale_valid,
    input logic [CTX_W-1:0] ev_ctx,
    input logic [G-1:0] ev_gen
);

  localparam int BOUND = 256 + 24 * CONTEXTS;

  logic [CONTEXTS-1:0] owed;
  logic [1:0] job_beat;
  logic [31:0] job_deadline;
  logic [31:0] expiry[CONTEXTS];
  logic [CONTEXTS-1:0] started;
  logic [CONTEXTS-1:0] committed;
  logic [5:0] budget[CONTEXTS];
  int kill_age[CONTEXTS];
  logic [G-1:0] gen_before;
  logic [CTX_W-1:0] act_ctx_q;
  logic gen_check_q;
  logic [CTX_W-1:0] commit_ctx_q;
  logic [G-1:0] commit_gen_q;

  // jobs owed a completion
  always @(posedge clk) begin
    if (rst) begin
      owed <= '0;
      started <= '0;
      committed <= '0;
    end else begin
      if (act_valid && act_cpl_done) begin
        owed[act_ctx] <= 1'b0;
        started[act_ctx] <= 1'b0;
      end
      if (job_start_valid) begin
        started[job_start_ctx] <= 1'b1;
        budget[job_start_ctx]  <= job_start_budget;
      end
      if (commit_ok) begin
        committed[commit_ctx_q] <= 1'b1;
      end
      if (accept_valid) begin
        owed[accept_ctx] <= 1'b1;
        committed[accept_ctx] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    commit_ctx_q <= commit_ctx;
    commit_gen_q <= commit_gen;
  end

  assert property (@(posedge clk) disable iff (rst) accept_valid |-> !owed[accept_ctx] && !ctx_alloc[accept_ctx])
  else $error("erf_flow_seq: job accepted into a context that still owes a completion");

  assert property (@(posedge clk) disable iff (rst) act_valid && act_cpl_done |-> owed[act_ctx])
  else $error("erf_flow_seq: completion of context %0d that owes none", act_ctx);

  assert property (@(posedge clk) disable iff (rst) act_valid && act_end |-> owed[act_ctx])
  else $error("erf_flow_seq: context %0d ended twice", act_ctx);

  assert property (@(posedge clk) disable iff (rst) act_valid && act_end |-> !ctx_ended[act_ctx])
  else $error("erf_flow_seq: context %0d ended a job that had already ended", act_ctx);

  generate
    for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
      assert property (@(posedge clk) disable iff (rst) $fell(ctx_alloc[c]) |-> !owed[c])
      else $error("erf_flow_seq: context %0d freed before its completion", c);

      assert property (@(posedge clk) disable iff (rst) started[c] |-> reads_used[c*6+:6] <= budget[c])
      else
        $error("erf_flow_seq: context %0d used %0d reads of %0d", c, reads_used[c*6+:6], budget[c]);

      // completion bound, counted while the completion queue is not held back
      always @(posedge clk) begin
        if (rst || !owed[c]) begin
          kill_age[c] <= 0;
        end else if (kill_pending[c] || kill_age[c] > 0) begin
          kill_age[c] <= kill_age[c] + ((cq_valid && !cq_ready) ? 0 : 1);
        end
      end

      assert property (@(posedge clk) disable iff (rst) kill_age[c] < BOUND)
      else $error("erf_flow_seq: context %0d not completed %0d cycles after its kill", c, BOUND);
    end
  endgenerate

  // Deadline cycle, from the job beats alone. A job cut short by TLAST never times out, so its expiry is its own
  // acceptance cycle, which no live context can meet.
  always @(posedge clk) begin
    if (rst) begin
      job_beat <= 2'd0;
    end else if (s_job_tvalid && s_job_tready) begin
      job_beat <= s_job_tlast ? 2'd0 : ((job_beat == 2'd3) ? 2'd3 : job_beat + 2'd1);
      if (job_beat == 2'd1) begin
        job_deadline <= s_job_tlast ? 32'd0 : s_job_deadline;
      end
    end
    if (!rst && accept_valid) begin
      expiry[accept_ctx] <= cycle_count + ((job_beat == 2'd2 && s_job_tlast) ? job_deadline : 32'd0);
    end
  end

  generate
    for (genvar c = 0; c < CONTEXTS; c++) begin : g_expiry
      assert property (@(posedge clk) disable iff (rst)
                       ctx_live[c] && !kill_pending[c] && !ctx_committed[c] && cycle_count == expiry[c]
                       |=> kill_pending[c])
      else $error("erf_flow_seq: deadline of context %0d passed without a kill", c);

      assert property (@(posedge clk) disable iff (rst)
                       $rose(kill_pending[c]) && !kill_abort[c] |-> $past(cycle_count) == expiry[c])
      else $error("erf_flow_seq: context %0d timed out away from its deadline", c);
    end
  endgenerate

  // generations
  assert property (@(posedge clk) disable iff (rst) act_valid && act_end |-> act_gen_inc)
  else $error("erf_flow_seq: job ended without a generation step");

  always @(posedge clk) begin
    gen_before  <= ctx_gen[act_ctx*G+:G];
    act_ctx_q   <= act_ctx;
    gen_check_q <= !rst && act_valid && act_gen_inc;
  end

  assert property (@(posedge clk) disable iff (rst) gen_check_q |-> ctx_gen[act_ctx_q*G+:G] == gen_before + 1'b1)
  else $error("erf_flow_seq: generation of context %0d did not step", act_ctx_q);

  // read groups fit in the budget when posted
  assert property (@(posedge clk) disable iff (rst) rg_valid |-> reads_used[rg_ctx*6+:6] + rg_count <= budget[rg_ctx])
  else $error("erf_flow_seq: read group of context %0d passes the budget", rg_ctx);

  // commit handshake
  assert property (@(posedge clk) disable iff (rst) commit_req |=> commit_ack)
  else $error("erf_flow_seq: commit request not answered one cycle later");

  assert property (@(posedge clk) disable iff (rst) commit_ack |-> $past(commit_req))
  else $error("erf_flow_seq: commit answer without a request");

  assert property (@(posedge clk) disable iff (rst)
                   commit_ok |-> commit_gen_q == ctx_gen[commit_ctx_q*G+:G] && owed[commit_ctx_q])
  else $error("erf_flow_seq: commit granted to an old generation");

  assert property (@(posedge clk) disable iff (rst)
                   act_valid && act_end && committed[act_ctx] |-> end_outcome inside {3'd0, 3'd1, 3'd7})
  else $error("erf_flow_seq: committed job of context %0d ended as %0d", act_ctx, end_outcome);

  // responses taken or dropped
  // A taken read-done event belongs to the context's current generation, and its short, long and fail classes raise
  // their error causes in the same cycle. The selection's checker sees that a pop is taken or dropped, never both.
  assert property (@(posedge clk) disable iff (rst) rsp_taken_valid |-> ev_gen == ctx_gen[ev_ctx*G+:G])
  else $error("erf_flow_seq: read-done event of context %0d taken with an old generation", ev_ctx);

  assert property (@(posedge clk) disable iff (rst) err_set[3:1] == {
      rsp_taken_valid && rsp_taken_status == 3'd3,
      rsp_taken_valid && rsp_taken_status == 3'd2,
      rsp_taken_valid && rsp_taken_status == 3'd1
  } && !err_set[0] && !err_set[5])
  else $error("erf_flow_seq: error causes %b differ from the taken read-done event", err_set);

  // reset
  assert property (@(posedge clk) rst && $past(
      rst
  ) |-> !s_job_tready && !cq_valid && !dc_valid && !wr_valid && !rg_valid && !bias_req_valid &&
      !buf_setup_valid && !job_start_valid && !commit_ack && !dd_ready && !cfg_ready && !rsp_taken_valid &&
      !rsp_stale_valid)
  else $error("erf_flow_seq: valid or ready high in reset");

endmodule

bind erf_flow_seq erf_flow_seq_checker #(
    .CONTEXTS(CONTEXTS),
    .CTX_W   (CTX_W),
    .G       (G)
) u_erf_flow_seq_checker (
    .clk             (clk),
    .rst             (rst),
    .s_job_tvalid    (s_job_tvalid),
    .s_job_tready    (s_job_tready),
    .s_job_tlast     (s_job_tlast),
    .s_job_deadline  (s_job_tdata[`ERF_JOB_DEADLINE]),
    .cycle_count     (cycle_reg),
    .ctx_live        (ctx_live),
    .kill_abort      (kill_abort),
    .ctx_committed   (committed),
    .accept_valid    (accept_valid),
    .accept_ctx      (accept_ctx),
    .act_valid       (act_valid),
    .act_ctx         (act_ctx),
    .act_end         (act_end),
    .act_gen_inc     (act_gen_inc),
    .act_cpl_done    (act_cpl_done),
    .end_outcome     (u_engine.p4_rec[`ERF_FREC_OUTCOME]),
    .ctx_alloc       (ctx_alloc),
    .ctx_ended       (ctx_ended),
    .kill_pending    (kill_pending),
    .ctx_gen         (ctx_gen),
    .job_start_valid (job_start_valid),
    .job_start_ctx   (job_start_ctx),
    .job_start_budget(job_start_budget),
    .reads_used      (reads_used),
    .rg_valid        (rg_valid),
    .rg_ctx          (rg_ctx),
    .rg_count        (rg_count),
    .commit_req      (commit_req),
    .commit_ctx      (commit_ctx),
    .commit_gen      (commit_gen),
    .commit_ack      (commit_ack),
    .commit_ok       (commit_ok),
    .cq_valid        (cq_valid),
    .cq_ready        (cq_ready),
    .dc_valid        (dc_valid),
    .wr_valid        (wr_valid),
    .bias_req_valid  (bias_req_valid),
    .buf_setup_valid (buf_setup_valid),
    .dd_ready        (dd_ready),
    .cfg_ready       (cfg_ready),
    .err_set         (err_set),
    .rsp_taken_valid (rsp_taken_valid),
    .rsp_taken_status(rsp_taken_status),
    .rsp_stale_valid (rsp_stale_valid),
    .ev_ctx          (ev_ctx),
    .ev_gen          (ev_gen)
);
