// Formal wrapper of erf_flow_seq: every accepted job completes exactly once, also through abort, deadline and reset,
// and a read-done event is either taken by the engine or dropped as stale.
// The units around the sequencer are free inputs.

`include "erf_defs.vh"
`include "erf_flow_defs.vh"

module erf_flow_seq_formal #(
    parameter int CIRC = 64,
    parameter int CONTEXTS = 4,
    parameter int SOFT_BITS = 2,
    parameter int STRIPE_MAX = 4,
    parameter int CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input logic clk,
    input logic rst,
    input logic rst_por,
    input logic s_job_tvalid,
    input logic [63:0] s_job_tdata,
    input logic s_job_tlast,
    input logic cfg_valid,
    input logic cfg_write,
    input logic [13:0] cfg_addr,
    input logic [31:0] cfg_wdata,
    input logic ctrl_enable,
    input logic [7:0] table_valid,
    input logic abort_valid,
    input logic [`ERF_JOB_TAG_W-1:0] abort_tag,
    input logic [CONTEXTS*`ERF_BUDGET_W-1:0] reads_used,
    input logic [CONTEXTS-1:0] ctx_reads_idle,
    input logic budget_cut_valid,
    input logic [CTX_W-1:0] budget_cut_ctx,
    input logic [`ERF_GEN_W-1:0] budget_cut_gen,
    input logic rd_done_valid,
    input logic [CTX_W-1:0] rd_done_ctx,
    input logic [`ERF_GEN_W-1:0] rd_done_gen,
    input logic [`ERF_RDONE_W-1:0] rd_done_status,
    input logic [`ERF_FOLD_W-1:0] rd_done_fold,
    input logic [4:0] rd_done_index,
    input logic [15:0] rd_done_ones,
    input logic [`ERF_BUFFERS-1:0] buf_quiet,
    input logic [`ERF_BUFFERS-1:0] dec_buf_active,
    input logic dc_ready,
    input logic dd_valid,
    input logic [CTX_W-1:0] dd_ctx,
    input logic [`ERF_GEN_W-1:0] dd_gen,
    input logic dd_converged,
    input logic dd_crc_ok,
    input logic dd_early,
    input logic [`ERF_ITER_W-1:0] dd_iters,
    input logic [`ERF_WEIGHT_W-1:0] dd_weight,
    input logic [`ERF_COUNT_W-1:0] dd_cnt01,
    input logic [`ERF_COUNT_W-1:0] dd_cnt10,
    input logic dd_slot,
    input logic dd_folded,
    input logic wr_ready,
    input logic commit_req,
    input logic [CTX_W-1:0] commit_ctx,
    input logic [`ERF_GEN_W-1:0] commit_gen,
    input logic wr_done_valid,
    input logic [CTX_W-1:0] wr_done_ctx,
    input logic [`ERF_GEN_W-1:0] wr_done_gen,
    input logic wr_done_ok,
    input logic cq_ready,
    input logic bias_rsp_valid,
    input logic [CTX_W-1:0] bias_rsp_ctx,
    input logic [`ERF_GEN_W-1:0] bias_rsp_gen,
    input logic [`ERF_OFFSETS_W-1:0] bias_rsp_offsets,
    input logic fit_rsp_valid,
    input logic [CTX_W-1:0] fit_rsp_ctx,
    input logic [`ERF_GEN_W-1:0] fit_rsp_gen,
    input logic [`ERF_OFFSET_W-1:0] fit_rsp_offset,
    input logic fit_rsp_edge,
    input logic re_valid,
    input logic [CTX_W-1:0] re_ctx,
    input logic [`ERF_GEN_W-1:0] re_gen,
    input logic [`ERF_FRAID_W-1:0] re_data,
    input logic llr_rsp_valid,
    input logic [CTX_W-1:0] llr_rsp_ctx,
    input logic [`ERF_GEN_W-1:0] llr_rsp_gen
);

  logic s_job_tready;
  logic cfg_ready;
  logic [31:0] cfg_rdata;
  logic cfg_error;
  logic [5:0] err_set;
  logic rsp_taken_valid;
  logic [`ERF_RDONE_W-1:0] rsp_taken_status;
  logic rsp_stale_valid;
  logic [7:0] busy_contexts;
  logic flow_idle;
  logic [31:0] cycle_count;
  logic [CONTEXTS*`ERF_GEN_W-1:0] ctx_gen;
  logic job_start_valid;
  logic [CTX_W-1:0] job_start_ctx;
  logic [`ERF_BUDGET_W-1:0] job_start_budget;
  logic rg_valid;
  logic [CTX_W-1:0] rg_ctx;
  logic [`ERF_GEN_W-1:0] rg_gen;
  logic rg_kind;
  logic [2:0] rg_level;
  logic [1:0] rg_series;
  logic [4:0] rg_first;
  logic [4:0] rg_count;
  logic [7:0] rg_delta;
  logic [`ERF_OFFSETS_W-1:0] rg_offsets;
  logic [`ERF_BUF_W-1:0] rg_buf;
  logic [`ERF_FOLD_W-1:0] rg_fold;
  logic rg_own_page;
  logic [`ERF_CHAN_W-1:0] rg_chan;
  logic [`ERF_DIE_W-1:0] rg_die;
  logic [`ERF_PLANE_W-1:0] rg_plane;
  logic [`ERF_PTYPE_W-1:0] rg_ptype;
  logic [`ERF_BLOCK_W-1:0] rg_block;
  logic [`ERF_WL_W-1:0] rg_wl;
  logic [`ERF_CHAN_W-1:0] rg_chan1;
  logic [`ERF_DIE_W-1:0] rg_die1;
  logic [`ERF_OFFSETS_W-1:0] rg_offsets1;
  logic [`ERF_BUF_W-1:0] rg_buf1;
  logic buf_setup_valid;
  logic [`ERF_BUF_W-1:0] buf_setup_buf;
  logic buf_setup_clear;
  logic buf_setup_neighbor;
  logic buf_setup_ones;
  logic dc_valid;
  logic [CTX_W-1:0] dc_ctx;
  logic [`ERF_GEN_W-1:0] dc_gen;
  logic [`ERF_BUF_W-1:0] dc_buf;
  logic [`ERF_BUF_W-1:0] dc_nbuf;
  logic [`ERF_LLR_SEL_W-1:0] dc_llr_sel;
  logic [2:0] dc_reads;
  logic [`ERF_ITER_W-1:0] dc_iter_limit;
  logic dc_first;
  logic [1:0] dc_defect;
  logic dc_output;
  logic dc_member;
  logic dc_parity;
  logic dc_acc;
  logic [4:0] dc_index;
  logic dc_src_acc;
  logic dd_ready;
  logic wr_valid;
  logic [CTX_W-1:0] wr_ctx;
  logic [`ERF_GEN_W-1:0] wr_gen;
  logic wr_slot;
  logic [`ERF_ADDR_W-1:0] wr_addr;
  logic commit_ack;
  logic commit_ok;
  logic cq_valid;
  logic [255:0] cq_record;
  logic bias_req_valid;
  logic [CTX_W-1:0] bias_req_ctx;
  logic [`ERF_GEN_W-1:0] bias_req_gen;
  logic [`ERF_PTYPE_W-1:0] bias_req_ptype;
  logic [`ERF_OFFSETS_W-1:0] bias_req_offsets;
  logic [`ERF_COUNT_W-1:0] bias_req_cnt01;
  logic [`ERF_COUNT_W-1:0] bias_req_cnt10;
  logic fit_req_valid;
  logic [CTX_W-1:0] fit_req_ctx;
  logic [`ERF_GEN_W-1:0] fit_req_gen;
  logic [`ERF_OFFSET_W-1:0] fit_req_offset;
  logic [7:0] fit_req_step;
  logic llr_req_valid;
  logic [CTX_W-1:0] llr_req_ctx;
  logic [`ERF_GEN_W-1:0] llr_req_gen;
  logic [`ERF_BUF_W-1:0] llr_req_buf;
  logic [CONTEXTS-1:0] buf_wait;
  logic rc_valid;
  logic [1:0] rc_kind;
  logic [CTX_W-1:0] rc_ctx;
  logic [`ERF_GEN_W-1:0] rc_gen;
  logic rc_acc;
  logic [4:0] rc_index;
  logic [`ERF_CHAN_W-1:0] rc_chan;
  logic [`ERF_DIE_W-1:0] rc_die;
  logic [`ERF_PLANE_W-1:0] rc_plane;
  logic [`ERF_PTYPE_W-1:0] rc_ptype;
  logic [`ERF_BUDGET_W-1:0] rc_left;

  erf_flow_seq #(
      .CIRC      (CIRC),
      .CONTEXTS  (CONTEXTS),
      .SOFT_BITS (SOFT_BITS),
      .STRIPE_MAX(STRIPE_MAX)
  ) u_dut (
      .clk               (clk),
      .rst               (rst),
      .rst_por           (rst_por),
      .s_job_tvalid      (s_job_tvalid),
      .s_job_tdata       (s_job_tdata),
      .s_job_tlast       (s_job_tlast),
      .cfg_valid         (cfg_valid),
      .cfg_write         (cfg_write),
      .cfg_addr          (cfg_addr),
      .cfg_wdata         (cfg_wdata),
      .ctrl_enable       (ctrl_enable),
      .table_valid       (table_valid),
      .abort_valid       (abort_valid),
      .abort_tag         (abort_tag),
      .reads_used        (reads_used),
      .ctx_reads_idle    (ctx_reads_idle),
      .budget_cut_valid  (budget_cut_valid),
      .budget_cut_ctx    (budget_cut_ctx),
      .budget_cut_gen    (budget_cut_gen),
      .rd_done_valid     (rd_done_valid),
      .rd_done_ctx       (rd_done_ctx),
      .rd_done_gen       (rd_done_gen),
      .rd_done_status    (rd_done_status),
      .rd_done_fold      (rd_done_fold),
      .rd_done_index     (rd_done_index),
      .rd_done_ones      (rd_done_ones),
      .buf_quiet         (buf_quiet),
      .dec_buf_active    (dec_buf_active),
      .dc_ready          (dc_ready),
      .dd_valid          (dd_valid),
      .dd_ctx            (dd_ctx),
      .dd_gen            (dd_gen),
      .dd_converged      (dd_converged),
      .dd_crc_ok         (dd_crc_ok),
      .dd_early          (dd_early),
      .dd_iters          (dd_iters),
      .dd_weight         (dd_weight),
      .dd_cnt01          (dd_cnt01),
      .dd_cnt10          (dd_cnt10),
      .dd_slot           (dd_slot),
      .dd_folded         (dd_folded),
      .wr_ready          (wr_ready),
      .commit_req        (commit_req),
      .commit_ctx        (commit_ctx),
      .commit_gen        (commit_gen),
      .wr_done_valid     (wr_done_valid),
      .wr_done_ctx       (wr_done_ctx),
      .wr_done_gen       (wr_done_gen),
      .wr_done_ok        (wr_done_ok),
      .cq_ready          (cq_ready),
      .bias_rsp_valid    (bias_rsp_valid),
      .bias_rsp_ctx      (bias_rsp_ctx),
      .bias_rsp_gen      (bias_rsp_gen),
      .bias_rsp_offsets  (bias_rsp_offsets),
      .fit_rsp_valid     (fit_rsp_valid),
      .fit_rsp_ctx       (fit_rsp_ctx),
      .fit_rsp_gen       (fit_rsp_gen),
      .fit_rsp_offset    (fit_rsp_offset),
      .fit_rsp_edge      (fit_rsp_edge),
      .re_valid          (re_valid),
      .re_ctx            (re_ctx),
      .re_gen            (re_gen),
      .re_data           (re_data),
      .llr_rsp_valid     (llr_rsp_valid),
      .llr_rsp_ctx       (llr_rsp_ctx),
      .llr_rsp_gen       (llr_rsp_gen),
      .s_job_tready      (s_job_tready),
      .cfg_ready         (cfg_ready),
      .cfg_rdata         (cfg_rdata),
      .cfg_error         (cfg_error),
      .err_set           (err_set),
      .rsp_taken_valid   (rsp_taken_valid),
      .rsp_taken_status  (rsp_taken_status),
      .rsp_stale_valid   (rsp_stale_valid),
      .busy_contexts     (busy_contexts),
      .flow_idle         (flow_idle),
      .cycle_count       (cycle_count),
      .ctx_gen           (ctx_gen),
      .job_start_valid   (job_start_valid),
      .job_start_ctx     (job_start_ctx),
      .job_start_budget  (job_start_budget),
      .rg_valid          (rg_valid),
      .rg_ctx            (rg_ctx),
      .rg_gen            (rg_gen),
      .rg_kind           (rg_kind),
      .rg_level          (rg_level),
      .rg_series         (rg_series),
      .rg_first          (rg_first),
      .rg_count          (rg_count),
      .rg_delta          (rg_delta),
      .rg_offsets        (rg_offsets),
      .rg_buf            (rg_buf),
      .rg_fold           (rg_fold),
      .rg_own_page       (rg_own_page),
      .rg_chan           (rg_chan),
      .rg_die            (rg_die),
      .rg_plane          (rg_plane),
      .rg_ptype          (rg_ptype),
      .rg_block          (rg_block),
      .rg_wl             (rg_wl),
      .rg_chan1          (rg_chan1),
      .rg_die1           (rg_die1),
      .rg_offsets1       (rg_offsets1),
      .rg_buf1           (rg_buf1),
      .buf_setup_valid   (buf_setup_valid),
      .buf_setup_buf     (buf_setup_buf),
      .buf_setup_clear   (buf_setup_clear),
      .buf_setup_neighbor(buf_setup_neighbor),
      .buf_setup_ones    (buf_setup_ones),
      .dc_valid          (dc_valid),
      .dc_ctx            (dc_ctx),
      .dc_gen            (dc_gen),
      .dc_buf            (dc_buf),
      .dc_nbuf           (dc_nbuf),
      .dc_llr_sel        (dc_llr_sel),
      .dc_reads          (dc_reads),
      .dc_iter_limit     (dc_iter_limit),
      .dc_first          (dc_first),
      .dc_defect         (dc_defect),
      .dc_output         (dc_output),
      .dc_member         (dc_member),
      .dc_parity         (dc_parity),
      .dc_acc            (dc_acc),
      .dc_index          (dc_index),
      .dc_src_acc        (dc_src_acc),
      .dd_ready          (dd_ready),
      .wr_valid          (wr_valid),
      .wr_ctx            (wr_ctx),
      .wr_gen            (wr_gen),
      .wr_slot           (wr_slot),
      .wr_addr           (wr_addr),
      .commit_ack        (commit_ack),
      .commit_ok         (commit_ok),
      .cq_valid          (cq_valid),
      .cq_record         (cq_record),
      .bias_req_valid    (bias_req_valid),
      .bias_req_ctx      (bias_req_ctx),
      .bias_req_gen      (bias_req_gen),
      .bias_req_ptype    (bias_req_ptype),
      .bias_req_offsets  (bias_req_offsets),
      .bias_req_cnt01    (bias_req_cnt01),
      .bias_req_cnt10    (bias_req_cnt10),
      .fit_req_valid     (fit_req_valid),
      .fit_req_ctx       (fit_req_ctx),
      .fit_req_gen       (fit_req_gen),
      .fit_req_offset    (fit_req_offset),
      .fit_req_step      (fit_req_step),
      .llr_req_valid     (llr_req_valid),
      .llr_req_ctx       (llr_req_ctx),
      .llr_req_gen       (llr_req_gen),
      .llr_req_buf       (llr_req_buf),
      .buf_wait          (buf_wait),
      .rc_valid          (rc_valid),
      .rc_kind           (rc_kind),
      .rc_ctx            (rc_ctx),
      .rc_gen            (rc_gen),
      .rc_acc            (rc_acc),
      .rc_index          (rc_index),
      .rc_chan           (rc_chan),
      .rc_die            (rc_die),
      .rc_plane          (rc_plane),
      .rc_ptype          (rc_ptype),
      .rc_left           (rc_left)
  );

  // start in reset
  logic init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (rst);

  wire live = !init && !rst;

  // Tables are loaded before the jobs come, so the configuration port stays idle. What the tables hold is free.
  always @* assume (!cfg_valid);

  // Every answer of a unit names a context that holds a job and carries the generation of a request it was given.
  // Units are reset with the sequencer, nothing is asked of a job before its job event, and nothing is asked with the
  // generation that an ended job leaves behind until the next job starts. So an answer with the current generation
  // comes only between the job event and the end of the job. Budget cuts are left free, because the sequencer checks
  // their generation and phase itself.
  wire [CONTEXTS-1:0] alloc = u_dut.u_contexts.alloc_reg;
  wire [CONTEXTS-1:0] running = u_dut.u_contexts.started_reg & ~u_dut.u_contexts.ended_reg;
  wire [`ERF_GEN_W-1:0] gen_of[CONTEXTS];
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_gen
    assign gen_of[c] = ctx_gen[c*`ERF_GEN_W+:`ERF_GEN_W];
  end

  function automatic logic answer_ok(input logic [CTX_W-1:0] ctx, input logic [`ERF_GEN_W-1:0] gen);
    return alloc[ctx] && (running[ctx] || (gen != gen_of[ctx]));
  endfunction

  always @* if (rd_done_valid) assume (answer_ok(rd_done_ctx, rd_done_gen));
  always @* if (dd_valid) assume (answer_ok(dd_ctx, dd_gen));
  always @* if (commit_req) assume (answer_ok(commit_ctx, commit_gen));
  always @* if (wr_done_valid) assume (answer_ok(wr_done_ctx, wr_done_gen));
  always @* if (bias_rsp_valid) assume (answer_ok(bias_rsp_ctx, bias_rsp_gen));
  always @* if (fit_rsp_valid) assume (answer_ok(fit_rsp_ctx, fit_rsp_gen));
  always @* if (re_valid) assume (answer_ok(re_ctx, re_gen));
  always @* if (llr_rsp_valid) assume (answer_ok(llr_rsp_ctx, llr_rsp_gen));

  // The completion unit takes a record at least once every four cycles.
  logic [1:0] cq_wait_reg;
  always @(posedge clk) begin
    if (rst || cq_ready) cq_wait_reg <= '0;
    else cq_wait_reg <= cq_wait_reg + 2'd1;
  end
  always @* if (cq_wait_reg == 2'd3) assume (cq_ready);

  // jobs owed a completion
  wire accept = u_dut.accept_valid;
  wire [CTX_W-1:0] accept_ctx = u_dut.accept_ctx;
  wire push = u_dut.u_engine.u_act.live && u_dut.u_engine.u_act.p4_cpl_push;
  wire [CTX_W-1:0] push_ctx = u_dut.u_engine.u_act.p4_ctx;

  logic [CONTEXTS-1:0] owed_reg;
  always @(posedge clk) begin
    if (rst) begin
      owed_reg <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (accept && (accept_ctx == CTX_W'(c))) owed_reg[c] <= 1'b1;
        else if (push && (push_ctx == CTX_W'(c))) owed_reg[c] <= 1'b0;
      end
    end
  end

  // nothing lost, nothing duplicated
  always @* if (live && accept) assert (!owed_reg[accept_ctx]);
  always @* if (live && push) assert (owed_reg[push_ctx]);
  always @* if (live && push) assert (u_dut.u_engine.u_act.cq_room);
  always @* if (!init) assert ((owed_reg & ~alloc) == '0);

  // a job ends once
  wire act = u_dut.act_valid;
  wire [CTX_W-1:0] act_ctx = u_dut.act_ctx;
  always @* if (live && act && u_dut.act_end) assert (!u_dut.ctx_ended[act_ctx]);

  // A budget cut reaches the decision only for a running job whose step has reads out.
  wire cut = u_dut.u_engine.p3_valid && !u_dut.u_engine.p3_ghost && (u_dut.u_engine.p3_type == `ERF_EV_BUDGET_CUT);
  wire [CTX_W-1:0] cut_ctx = u_dut.u_engine.p3_ctx;
  wire [`ERF_PHASE_W-1:0] cut_phase = u_dut.u_engine.p3_rec[`ERF_FREC_PHASE];
  wire cut_reads_out = (cut_phase == `ERF_PHASE_READING) || (cut_phase == `ERF_PHASE_RAID_ROUND);
  always @* if (live && cut) assert (u_dut.ctx_running[cut_ctx] && cut_reads_out);

  // A read-done event is taken or dropped as stale, never both, and one that is taken is of the current generation.
  always @* if (live) assert (!(rsp_taken_valid && rsp_stale_valid));
  always @* if (live && rsp_taken_valid) assert (u_dut.ev_gen == gen_of[u_dut.ev_ctx]);

endmodule
