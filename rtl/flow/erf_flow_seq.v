// Flow sequencer: accepts jobs into recovery contexts and runs each context's step program.
// Jobs, buffer grants, read results, decode results, bias, fit and calibration results, write results, deadlines and
// aborts become events
// that one pipelined step engine serves for all contexts. Generations kept here in flops make every command of an
// abandoned step or an ended job stale in the units that hold it. Each accepted job leaves exactly one completion.
module erf_flow_seq (
    clk,
    rst,
    rst_por,
    s_job_tvalid,
    s_job_tready,
    s_job_tdata,
    s_job_tlast,
    cfg_valid,
    cfg_write,
    cfg_addr,
    cfg_wdata,
    cfg_ready,
    cfg_rdata,
    cfg_error,
    ctrl_enable,
    table_valid,
    abort_valid,
    abort_tag,
    err_set,
    rsp_taken_valid,
    rsp_taken_status,
    rsp_stale_valid,
    busy_contexts,
    flow_idle,
    cycle_count,
    ctx_gen,
    job_start_valid,
    job_start_ctx,
    job_start_budget,
    reads_used,
    ctx_reads_idle,
    rg_valid,
    rg_ctx,
    rg_gen,
    rg_kind,
    rg_level,
    rg_series,
    rg_first,
    rg_count,
    rg_delta,
    rg_offsets,
    rg_buf,
    rg_fold,
    rg_own_page,
    rg_chan,
    rg_die,
    rg_plane,
    rg_ptype,
    rg_block,
    rg_wl,
    rg_chan1,
    rg_die1,
    rg_offsets1,
    rg_buf1,
    budget_cut_valid,
    budget_cut_ctx,
    budget_cut_gen,
    rd_done_valid,
    rd_done_ctx,
    rd_done_gen,
    rd_done_status,
    rd_done_fold,
    rd_done_index,
    rd_done_ones,
    buf_setup_valid,
    buf_setup_buf,
    buf_setup_clear,
    buf_setup_neighbor,
    buf_setup_ones,
    buf_quiet,
    dec_buf_active,
    dc_valid,
    dc_ready,
    dc_ctx,
    dc_gen,
    dc_buf,
    dc_nbuf,
    dc_llr_sel,
    dc_reads,
    dc_iter_limit,
    dc_first,
    dc_defect,
    dc_output,
    dc_member,
    dc_parity,
    dc_acc,
    dc_index,
    dc_src_acc,
    dd_valid,
    dd_ready,
    dd_ctx,
    dd_gen,
    dd_converged,
    dd_crc_ok,
    dd_early,
    dd_iters,
    dd_weight,
    dd_cnt01,
    dd_cnt10,
    dd_slot,
    dd_folded,
    wr_valid,
    wr_ready,
    wr_ctx,
    wr_gen,
    wr_slot,
    wr_addr,
    commit_req,
    commit_ctx,
    commit_gen,
    commit_ack,
    commit_ok,
    wr_done_valid,
    wr_done_ctx,
    wr_done_gen,
    wr_done_ok,
    cq_valid,
    cq_ready,
    cq_record,
    bias_req_valid,
    bias_req_ctx,
    bias_req_gen,
    bias_req_ptype,
    bias_req_offsets,
    bias_req_cnt01,
    bias_req_cnt10,
    bias_rsp_valid,
    bias_rsp_ctx,
    bias_rsp_gen,
    bias_rsp_offsets,
    fit_req_valid,
    fit_req_ctx,
    fit_req_gen,
    fit_req_offset,
    fit_req_step,
    fit_rsp_valid,
    fit_rsp_ctx,
    fit_rsp_gen,
    fit_rsp_offset,
    fit_rsp_edge,
    llr_req_valid,
    llr_req_ctx,
    llr_req_gen,
    llr_req_buf,
    llr_rsp_valid,
    llr_rsp_ctx,
    llr_rsp_gen,
    rc_valid,
    rc_kind,
    rc_ctx,
    rc_gen,
    rc_acc,
    rc_index,
    rc_chan,
    rc_die,
    rc_plane,
    rc_ptype,
    rc_left,
    re_valid,
    re_ctx,
    re_gen,
    re_data,
    buf_wait
);

  `include "erf_defs.vh"
  `include "erf_flow_defs.vh"

  parameter CIRC = 256;
  parameter CONTEXTS = 32;
  parameter SOFT_BITS = 3;
  parameter STRIPE_MAX = 31;

  localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam G = `ERF_GEN_W;
  localparam NB = `ERF_BUFFERS;

  input wire clk;
  input wire rst;
  input wire rst_por;
  input wire s_job_tvalid;
  output wire s_job_tready;
  input wire [63:0] s_job_tdata;
  input wire s_job_tlast;
  input wire cfg_valid;
  input wire cfg_write;
  input wire [13:0] cfg_addr;
  input wire [31:0] cfg_wdata;
  output wire cfg_ready;
  output wire [31:0] cfg_rdata;
  output wire cfg_error;
  input wire ctrl_enable;
  input wire [7:0] table_valid;
  input wire abort_valid;
  input wire [`ERF_JOB_TAG_W-1:0] abort_tag;
  output wire [5:0] err_set;
  output wire rsp_taken_valid;
  output wire [`ERF_RDONE_W-1:0] rsp_taken_status;
  output wire rsp_stale_valid;
  output wire [7:0] busy_contexts;
  output wire flow_idle;
  output wire [31:0] cycle_count;
  output wire [CONTEXTS*G-1:0] ctx_gen;
  output wire job_start_valid;
  output wire [CTX_W-1:0] job_start_ctx;
  output wire [`ERF_BUDGET_W-1:0] job_start_budget;
  input wire [CONTEXTS*`ERF_BUDGET_W-1:0] reads_used;
  input wire [CONTEXTS-1:0] ctx_reads_idle;
  output wire rg_valid;
  output wire [CTX_W-1:0] rg_ctx;
  output wire [G-1:0] rg_gen;
  output wire rg_kind;
  output wire [2:0] rg_level;
  output wire [1:0] rg_series;
  output wire [4:0] rg_first;
  output wire [4:0] rg_count;
  output wire [7:0] rg_delta;
  output wire [`ERF_OFFSETS_W-1:0] rg_offsets;
  output wire [`ERF_BUF_W-1:0] rg_buf;
  output wire [`ERF_FOLD_W-1:0] rg_fold;
  output wire rg_own_page;
  output wire [`ERF_CHAN_W-1:0] rg_chan;
  output wire [`ERF_DIE_W-1:0] rg_die;
  output wire [`ERF_PLANE_W-1:0] rg_plane;
  output wire [`ERF_PTYPE_W-1:0] rg_ptype;
  output wire [`ERF_BLOCK_W-1:0] rg_block;
  output wire [`ERF_WL_W-1:0] rg_wl;
  output wire [`ERF_CHAN_W-1:0] rg_chan1;
  output wire [`ERF_DIE_W-1:0] rg_die1;
  output wire [`ERF_OFFSETS_W-1:0] rg_offsets1;
  output wire [`ERF_BUF_W-1:0] rg_buf1;
  input wire budget_cut_valid;
  input wire [CTX_W-1:0] budget_cut_ctx;
  input wire [G-1:0] budget_cut_gen;
  input wire rd_done_valid;
  input wire [CTX_W-1:0] rd_done_ctx;
  input wire [G-1:0] rd_done_gen;
  input wire [`ERF_RDONE_W-1:0] rd_done_status;
  input wire [`ERF_FOLD_W-1:0] rd_done_fold;
  input wire [4:0] rd_done_index;
  input wire [15:0] rd_done_ones;
  output wire buf_setup_valid;
  output wire [`ERF_BUF_W-1:0] buf_setup_buf;
  output wire buf_setup_clear;
  output wire buf_setup_neighbor;
  output wire buf_setup_ones;
  input wire [NB-1:0] buf_quiet;
  input wire [NB-1:0] dec_buf_active;
  output wire dc_valid;
  input wire dc_ready;
  output wire [CTX_W-1:0] dc_ctx;
  output wire [G-1:0] dc_gen;
  output wire [`ERF_BUF_W-1:0] dc_buf;
  output wire [`ERF_BUF_W-1:0] dc_nbuf;
  output wire [`ERF_LLR_SEL_W-1:0] dc_llr_sel;
  output wire [2:0] dc_reads;
  output wire [`ERF_ITER_W-1:0] dc_iter_limit;
  output wire dc_first;
  output wire [1:0] dc_defect;
  output wire dc_output;
  output wire dc_member;
  output wire dc_parity;
  output wire dc_acc;
  output wire [4:0] dc_index;
  output wire dc_src_acc;
  input wire dd_valid;
  output wire dd_ready;
  input wire [CTX_W-1:0] dd_ctx;
  input wire [G-1:0] dd_gen;
  input wire dd_converged;
  input wire dd_crc_ok;
  input wire dd_early;
  input wire [`ERF_ITER_W-1:0] dd_iters;
  input wire [`ERF_WEIGHT_W-1:0] dd_weight;
  input wire [`ERF_COUNT_W-1:0] dd_cnt01;
  input wire [`ERF_COUNT_W-1:0] dd_cnt10;
  input wire dd_slot;
  input wire dd_folded;
  output wire wr_valid;
  input wire wr_ready;
  output wire [CTX_W-1:0] wr_ctx;
  output wire [G-1:0] wr_gen;
  output wire wr_slot;
  output wire [`ERF_ADDR_W-1:0] wr_addr;
  input wire commit_req;
  input wire [CTX_W-1:0] commit_ctx;
  input wire [G-1:0] commit_gen;
  output wire commit_ack;
  output wire commit_ok;
  input wire wr_done_valid;
  input wire [CTX_W-1:0] wr_done_ctx;
  input wire [G-1:0] wr_done_gen;
  input wire wr_done_ok;
  output wire cq_valid;
  input wire cq_ready;
  output wire [255:0] cq_record;
  output wire bias_req_valid;
  output wire [CTX_W-1:0] bias_req_ctx;
  output wire [G-1:0] bias_req_gen;
  output wire [`ERF_PTYPE_W-1:0] bias_req_ptype;
  output wire [`ERF_OFFSETS_W-1:0] bias_req_offsets;
  output wire [`ERF_COUNT_W-1:0] bias_req_cnt01;
  output wire [`ERF_COUNT_W-1:0] bias_req_cnt10;
  input wire bias_rsp_valid;
  input wire [CTX_W-1:0] bias_rsp_ctx;
  input wire [G-1:0] bias_rsp_gen;
  input wire [`ERF_OFFSETS_W-1:0] bias_rsp_offsets;
  output wire fit_req_valid;
  output wire [CTX_W-1:0] fit_req_ctx;
  output wire [G-1:0] fit_req_gen;
  output wire [`ERF_OFFSET_W-1:0] fit_req_offset;
  output wire [7:0] fit_req_step;
  input wire fit_rsp_valid;
  input wire [CTX_W-1:0] fit_rsp_ctx;
  input wire [G-1:0] fit_rsp_gen;
  input wire [`ERF_OFFSET_W-1:0] fit_rsp_offset;
  input wire fit_rsp_edge;
  output wire llr_req_valid;
  output wire [CTX_W-1:0] llr_req_ctx;
  output wire [G-1:0] llr_req_gen;
  output wire [`ERF_BUF_W-1:0] llr_req_buf;
  output wire [CONTEXTS-1:0] buf_wait;
  output wire rc_valid;
  output wire [1:0] rc_kind;
  output wire [CTX_W-1:0] rc_ctx;
  output wire [G-1:0] rc_gen;
  output wire rc_acc;
  output wire [4:0] rc_index;
  output wire [`ERF_CHAN_W-1:0] rc_chan;
  output wire [`ERF_DIE_W-1:0] rc_die;
  output wire [`ERF_PLANE_W-1:0] rc_plane;
  output wire [`ERF_PTYPE_W-1:0] rc_ptype;
  output wire [`ERF_BUDGET_W-1:0] rc_left;
  input wire re_valid;
  input wire [CTX_W-1:0] re_ctx;
  input wire [G-1:0] re_gen;
  input wire [`ERF_FRAID_W-1:0] re_data;
  input wire llr_rsp_valid;
  input wire [CTX_W-1:0] llr_rsp_ctx;
  input wire [G-1:0] llr_rsp_gen;

  // cycle counter
  reg [31:0] cycle_reg;

  always @(posedge clk) begin
    if (rst) begin
      cycle_reg <= 32'd0;
    end else begin
      cycle_reg <= cycle_reg + 32'd1;
    end
  end

  assign cycle_count = cycle_reg;

  // job intake
  wire [CONTEXTS-1:0] ctx_alloc;
  wire accept_valid;
  wire [CTX_W-1:0] accept_ctx;
  wire [`ERF_JOB_TAG_W-1:0] accept_tag;
  wire deadline_valid;
  wire [CTX_W-1:0] deadline_ctx;
  wire [31:0] deadline_cycle;
  wire job_valid;
  wire job_ready;
  wire [CTX_W-1:0] job_ctx;
  wire [`ERF_FJOB_W-1:0] job_data;
  wire intake_idle;

  erf_flow_intake #(
      .CIRC    (CIRC),
      .CONTEXTS(CONTEXTS)
  ) u_intake (
      .clk           (clk),
      .rst           (rst),
      .s_job_tvalid  (s_job_tvalid),
      .s_job_tready  (s_job_tready),
      .s_job_tlast   (s_job_tlast),
      .s_job_tdata   (s_job_tdata),
      .ctrl_enable   (ctrl_enable),
      .table_valid   (table_valid),
      .cycle_count   (cycle_reg),
      .ctx_alloc     (ctx_alloc),
      .accept_valid  (accept_valid),
      .accept_ctx    (accept_ctx),
      .accept_tag    (accept_tag),
      .deadline_valid(deadline_valid),
      .deadline_ctx  (deadline_ctx),
      .deadline_cycle(deadline_cycle),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job_ctx       (job_ctx),
      .job_data      (job_data),
      .intake_idle   (intake_idle)
  );

  // context flags and generations
  wire act_valid;
  wire [CTX_W-1:0] act_ctx;
  wire act_start;
  wire act_end;
  wire act_gen_inc;
  wire act_write_pending;
  wire act_cpl_done;
  wire dc_push;
  wire [CTX_W-1:0] dc_push_ctx;
  wire wr_push;
  wire [CTX_W-1:0] wr_push_ctx;
  wire [CONTEXTS-1:0] ctx_lock;
  wire [CONTEXTS-1:0] ctx_started;
  wire [CONTEXTS-1:0] ctx_ended;
  wire [CONTEXTS-1:0] ctx_live;
  wire [CONTEXTS-1:0] write_pending;
  wire [CONTEXTS-1:0] cpl_pending;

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
      .act_gen_inc      (act_gen_inc),
      .act_write_pending(act_write_pending),
      .act_cpl_done     (act_cpl_done),
      .dc_push          (dc_push),
      .dc_push_ctx      (dc_push_ctx),
      .dc_pop           (dc_valid && dc_ready),
      .dc_pop_ctx       (dc_ctx),
      .wr_push          (wr_push),
      .wr_push_ctx      (wr_push_ctx),
      .wr_pop           (wr_valid && wr_ready),
      .wr_pop_ctx       (wr_ctx),
      .ctx_reads_idle   (ctx_reads_idle),
      .ctx_lock         (ctx_lock),
      .ctx_alloc        (ctx_alloc),
      .ctx_started      (ctx_started),
      .ctx_ended        (ctx_ended),
      .ctx_live         (ctx_live),
      .write_pending    (write_pending),
      .cpl_pending      (cpl_pending),
      .ctx_gen          (ctx_gen),
      .busy_count       (busy_contexts)
  );

  // jobs past their job event and not yet ended
  wire [CONTEXTS-1:0] ctx_running = ctx_started & ~ctx_ended;

  // deadlines, aborts and commits
  wire [CONTEXTS-1:0] kill_pending;
  wire [CONTEXTS-1:0] kill_abort;
  wire [CONTEXTS-1:0] committed;

  erf_flow_watch #(
      .CONTEXTS(CONTEXTS)
  ) u_watch (
      .clk           (clk),
      .rst           (rst),
      .cycle_count   (cycle_reg),
      .abort_valid   (abort_valid),
      .abort_tag     (abort_tag),
      .accept_valid  (accept_valid),
      .accept_ctx    (accept_ctx),
      .accept_tag    (accept_tag),
      .deadline_valid(deadline_valid),
      .deadline_ctx  (deadline_ctx),
      .deadline_cycle(deadline_cycle),
      .ctx_live      (ctx_live),
      .write_pending (write_pending),
      .ctx_gen       (ctx_gen),
      .commit_req    (commit_req),
      .commit_ctx    (commit_ctx),
      .commit_gen    (commit_gen),
      .commit_ack    (commit_ack),
      .commit_ok     (commit_ok),
      .kill_pending  (kill_pending),
      .kill_abort    (kill_abort),
      .committed     (committed)
  );

  // soft buffers
  wire alloc_req_valid;
  wire [CTX_W-1:0] alloc_req_ctx;
  wire [G-1:0] alloc_req_gen;
  wire alloc_req_two;
  wire alloc_req_keep;
  wire alloc_release_valid;
  wire [CTX_W-1:0] alloc_release_ctx;
  wire grant_valid;
  wire grant_ready;
  wire [CTX_W-1:0] grant_ctx;
  wire [G-1:0] grant_gen;
  wire grant_two;
  wire [`ERF_BUF_W-1:0] grant_buf0;
  wire [`ERF_BUF_W-1:0] grant_buf1;

  erf_flow_alloc #(
      .CONTEXTS(CONTEXTS)
  ) u_alloc (
      .clk           (clk),
      .rst           (rst),
      .req_valid     (alloc_req_valid),
      .req_ctx       (alloc_req_ctx),
      .req_gen       (alloc_req_gen),
      .req_two       (alloc_req_two),
      .req_keep      (alloc_req_keep),
      .release_valid (alloc_release_valid),
      .release_ctx   (alloc_release_ctx),
      .buf_quiet     (buf_quiet),
      .dec_buf_active(dec_buf_active),
      .grant_valid   (grant_valid),
      .grant_ready   (grant_ready),
      .grant_ctx     (grant_ctx),
      .grant_gen     (grant_gen),
      .grant_two     (grant_two),
      .grant_buf0    (grant_buf0),
      .grant_buf1    (grant_buf1),
      .waiting       (buf_wait)
  );

  // event selection
  wire cpl_room;
  wire step_push;
  wire [CTX_W-1:0] step_ctx;
  wire [G-1:0] step_gen;
  wire [`ERF_PROG_W-1:0] step_prog;
  wire [`ERF_STEP_W-1:0] step_index;
  wire ev_valid;
  wire [`ERF_EV_W-1:0] ev_type;
  wire [CTX_W-1:0] ev_ctx;
  wire [G-1:0] ev_gen;
  wire ev_ghost;
  wire [`ERF_FJOB_W-1:0] ev_job;
  wire [`ERF_RDONE_W-1:0] ev_rd_status;
  wire ev_dd_converged;
  wire ev_dd_crc_ok;
  wire ev_dd_early;
  wire [`ERF_ITER_W-1:0] ev_dd_iters;
  wire [`ERF_WEIGHT_W-1:0] ev_dd_weight;
  wire [`ERF_COUNT_W-1:0] ev_dd_cnt01;
  wire [`ERF_COUNT_W-1:0] ev_dd_cnt10;
  wire ev_dd_slot;
  wire [`ERF_OFFSETS_W-1:0] ev_bias_offsets;
  wire ev_wr_ok;
  wire ev_grant_two;
  wire [`ERF_BUF_W-1:0] ev_grant_buf0;
  wire [`ERF_BUF_W-1:0] ev_grant_buf1;
  wire [`ERF_PROG_W-1:0] ev_step_prog;
  wire [`ERF_STEP_W-1:0] ev_step_index;
  wire ev_kill_abort;
  wire [`ERF_OFFSET_W-1:0] ev_fit_offset;
  wire ev_fit_edge;
  wire ev_rd_slot;
  wire ev_dd_folded;
  wire [`ERF_FRAID_W-1:0] ev_raid;
  wire rd_stale_valid;

  erf_flow_select #(
      .CONTEXTS(CONTEXTS)
  ) u_select (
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
      .grant_valid     (grant_valid),
      .grant_ready     (grant_ready),
      .grant_ctx       (grant_ctx),
      .grant_gen       (grant_gen),
      .grant_two       (grant_two),
      .grant_buf0      (grant_buf0),
      .grant_buf1      (grant_buf1),
      .rd_done_valid   (rd_done_valid),
      .rd_done_ctx     (rd_done_ctx),
      .rd_done_gen     (rd_done_gen),
      .rd_done_status  (rd_done_status),
      .rd_done_slot    (rd_done_index[0]),
      .budget_cut_valid(budget_cut_valid),
      .budget_cut_ctx  (budget_cut_ctx),
      .budget_cut_gen  (budget_cut_gen),
      .dd_valid        (dd_valid),
      .dd_ready        (dd_ready),
      .dd_ctx          (dd_ctx),
      .dd_gen          (dd_gen),
      .dd_converged    (dd_converged),
      .dd_crc_ok       (dd_crc_ok),
      .dd_early        (dd_early),
      .dd_iters        (dd_iters),
      .dd_weight       (dd_weight),
      .dd_cnt01        (dd_cnt01),
      .dd_cnt10        (dd_cnt10),
      .dd_slot         (dd_slot),
      .dd_folded       (dd_folded),
      .raid_ev_valid   (re_valid),
      .raid_ev_ctx     (re_ctx),
      .raid_ev_gen     (re_gen),
      .raid_ev_data    (re_data),
      .bias_rsp_valid  (bias_rsp_valid),
      .bias_rsp_ctx    (bias_rsp_ctx),
      .bias_rsp_gen    (bias_rsp_gen),
      .bias_rsp_offsets(bias_rsp_offsets),
      .fit_rsp_valid   (fit_rsp_valid),
      .fit_rsp_ctx     (fit_rsp_ctx),
      .fit_rsp_gen     (fit_rsp_gen),
      .fit_rsp_offset  (fit_rsp_offset),
      .fit_rsp_edge    (fit_rsp_edge),
      .llr_rsp_valid   (llr_rsp_valid),
      .llr_rsp_ctx     (llr_rsp_ctx),
      .llr_rsp_gen     (llr_rsp_gen),
      .wr_done_valid   (wr_done_valid),
      .wr_done_ctx     (wr_done_ctx),
      .wr_done_gen     (wr_done_gen),
      .wr_done_ok      (wr_done_ok),
      .step_push       (step_push),
      .step_ctx        (step_ctx),
      .step_gen        (step_gen),
      .step_prog       (step_prog),
      .step_index      (step_index),
      .unlock_valid    (act_valid),
      .unlock_ctx      (act_ctx),
      .ctx_lock        (ctx_lock),
      .ev_valid        (ev_valid),
      .ev_type         (ev_type),
      .ev_ctx          (ev_ctx),
      .ev_gen          (ev_gen),
      .ev_ghost        (ev_ghost),
      .ev_job          (ev_job),
      .ev_rd_status    (ev_rd_status),
      .ev_dd_converged (ev_dd_converged),
      .ev_dd_crc_ok    (ev_dd_crc_ok),
      .ev_dd_early     (ev_dd_early),
      .ev_dd_iters     (ev_dd_iters),
      .ev_dd_weight    (ev_dd_weight),
      .ev_dd_cnt01     (ev_dd_cnt01),
      .ev_dd_cnt10     (ev_dd_cnt10),
      .ev_dd_slot      (ev_dd_slot),
      .ev_bias_offsets (ev_bias_offsets),
      .ev_wr_ok        (ev_wr_ok),
      .ev_grant_two    (ev_grant_two),
      .ev_grant_buf0   (ev_grant_buf0),
      .ev_grant_buf1   (ev_grant_buf1),
      .ev_step_prog    (ev_step_prog),
      .ev_step_index   (ev_step_index),
      .ev_kill_abort   (ev_kill_abort),
      .ev_fit_offset   (ev_fit_offset),
      .ev_fit_edge     (ev_fit_edge),
      .ev_rd_slot      (ev_rd_slot),
      .ev_dd_folded    (ev_dd_folded),
      .ev_raid         (ev_raid),
      .rd_stale_valid  (rd_stale_valid)
  );

  // tables
  wire prog_rd_en;
  wire [`ERF_PROG_W+`ERF_STEP_W-1:0] prog_rd_addr;
  wire [63:0] prog_rd_data;
  wire [`ERF_OSET_W+`ERF_PTYPE_W-1:0] oset_index;
  wire [`ERF_OFFSETS_W-1:0] oset_data;
  wire retry_rd_en;
  wire [`ERF_RETRY_IDX_W-1:0] retry_rd_addr;
  wire [`ERF_OFFSETS_W-1:0] retry_rd_data;
  wire retry_wr_en;
  wire [`ERF_RETRY_IDX_W-1:0] retry_wr_addr;
  wire [`ERF_OFFSETS_W-1:0] retry_wr_data;
  wire [`ERF_PROGRAMS*`ERF_STEPS-1:0] raid_steps;

  erf_flow_tables #(
      .SOFT_BITS(SOFT_BITS)
  ) u_tables (
      .clk          (clk),
      .rst          (rst),
      .rst_por      (rst_por),
      .cfg_valid    (cfg_valid),
      .cfg_write    (cfg_write),
      .cfg_addr     (cfg_addr),
      .cfg_wdata    (cfg_wdata),
      .cfg_ready    (cfg_ready),
      .cfg_rdata    (cfg_rdata),
      .cfg_error    (cfg_error),
      .prog_rd_en   (prog_rd_en),
      .prog_rd_addr (prog_rd_addr),
      .prog_rd_data (prog_rd_data),
      .oset_index   (oset_index),
      .oset_data    (oset_data),
      .retry_rd_en  (retry_rd_en),
      .retry_rd_addr(retry_rd_addr),
      .retry_rd_data(retry_rd_data),
      .retry_wr_en  (retry_wr_en),
      .retry_wr_addr(retry_wr_addr),
      .retry_wr_data(retry_wr_data),
      .raid_steps   (raid_steps)
  );

  // step engine
  wire bad_job;

  erf_flow_engine #(
      .CONTEXTS (CONTEXTS),
      .SOFT_BITS(SOFT_BITS)
  ) u_engine (
      .clk                (clk),
      .rst                (rst),
      .retry_loaded       (table_valid[5]),
      .ev_valid           (ev_valid),
      .ev_type            (ev_type),
      .ev_ctx             (ev_ctx),
      .ev_gen             (ev_gen),
      .ev_ghost           (ev_ghost),
      .ev_job             (ev_job),
      .ev_rd_status       (ev_rd_status),
      .ev_dd_converged    (ev_dd_converged),
      .ev_dd_crc_ok       (ev_dd_crc_ok),
      .ev_dd_early        (ev_dd_early),
      .ev_dd_iters        (ev_dd_iters),
      .ev_dd_weight       (ev_dd_weight),
      .ev_dd_cnt01        (ev_dd_cnt01),
      .ev_dd_cnt10        (ev_dd_cnt10),
      .ev_dd_slot         (ev_dd_slot),
      .ev_bias_offsets    (ev_bias_offsets),
      .ev_wr_ok           (ev_wr_ok),
      .ev_grant_two       (ev_grant_two),
      .ev_grant_buf0      (ev_grant_buf0),
      .ev_grant_buf1      (ev_grant_buf1),
      .ev_step_prog       (ev_step_prog),
      .ev_step_index      (ev_step_index),
      .ev_kill_abort      (ev_kill_abort),
      .ev_fit_offset      (ev_fit_offset),
      .ev_fit_edge        (ev_fit_edge),
      .ev_rd_slot         (ev_rd_slot),
      .ev_dd_folded       (ev_dd_folded),
      .ev_raid            (ev_raid),
      .raid_steps         (raid_steps),
      .prog_rd_en         (prog_rd_en),
      .prog_rd_addr       (prog_rd_addr),
      .prog_rd_data       (prog_rd_data),
      .oset_index         (oset_index),
      .oset_data          (oset_data),
      .retry_rd_en        (retry_rd_en),
      .retry_rd_addr      (retry_rd_addr),
      .retry_rd_data      (retry_rd_data),
      .retry_wr_en        (retry_wr_en),
      .retry_wr_addr      (retry_wr_addr),
      .retry_wr_data      (retry_wr_data),
      .reads_used         (reads_used),
      .ctx_running        (ctx_running),
      .act_valid          (act_valid),
      .act_ctx            (act_ctx),
      .act_start          (act_start),
      .act_end            (act_end),
      .act_gen_inc        (act_gen_inc),
      .act_write_pending  (act_write_pending),
      .act_cpl_done       (act_cpl_done),
      .step_push          (step_push),
      .step_ctx           (step_ctx),
      .step_gen           (step_gen),
      .step_prog          (step_prog),
      .step_index         (step_index),
      .alloc_req_valid    (alloc_req_valid),
      .alloc_req_ctx      (alloc_req_ctx),
      .alloc_req_gen      (alloc_req_gen),
      .alloc_req_two      (alloc_req_two),
      .alloc_req_keep     (alloc_req_keep),
      .alloc_release_valid(alloc_release_valid),
      .alloc_release_ctx  (alloc_release_ctx),
      .cpl_room           (cpl_room),
      .bad_job            (bad_job),
      .job_start_valid    (job_start_valid),
      .job_start_ctx      (job_start_ctx),
      .job_start_budget   (job_start_budget),
      .rg_valid           (rg_valid),
      .rg_ctx             (rg_ctx),
      .rg_gen             (rg_gen),
      .rg_kind            (rg_kind),
      .rg_level           (rg_level),
      .rg_series          (rg_series),
      .rg_first           (rg_first),
      .rg_count           (rg_count),
      .rg_delta           (rg_delta),
      .rg_offsets         (rg_offsets),
      .rg_buf             (rg_buf),
      .rg_fold            (rg_fold),
      .rg_own_page        (rg_own_page),
      .rg_chan            (rg_chan),
      .rg_die             (rg_die),
      .rg_plane           (rg_plane),
      .rg_ptype           (rg_ptype),
      .rg_block           (rg_block),
      .rg_wl              (rg_wl),
      .rg_chan1           (rg_chan1),
      .rg_die1            (rg_die1),
      .rg_offsets1        (rg_offsets1),
      .rg_buf1            (rg_buf1),
      .rc_valid           (rc_valid),
      .rc_kind            (rc_kind),
      .rc_ctx             (rc_ctx),
      .rc_gen             (rc_gen),
      .rc_acc             (rc_acc),
      .rc_index           (rc_index),
      .rc_chan            (rc_chan),
      .rc_die             (rc_die),
      .rc_plane           (rc_plane),
      .rc_ptype           (rc_ptype),
      .rc_left            (rc_left),
      .buf_setup_valid    (buf_setup_valid),
      .buf_setup_buf      (buf_setup_buf),
      .buf_setup_clear    (buf_setup_clear),
      .buf_setup_neighbor (buf_setup_neighbor),
      .buf_setup_ones     (buf_setup_ones),
      .dc_valid           (dc_valid),
      .dc_ready           (dc_ready),
      .dc_ctx             (dc_ctx),
      .dc_gen             (dc_gen),
      .dc_buf             (dc_buf),
      .dc_nbuf            (dc_nbuf),
      .dc_llr_sel         (dc_llr_sel),
      .dc_reads           (dc_reads),
      .dc_iter_limit      (dc_iter_limit),
      .dc_first           (dc_first),
      .dc_defect          (dc_defect),
      .dc_output          (dc_output),
      .dc_member          (dc_member),
      .dc_parity          (dc_parity),
      .dc_acc             (dc_acc),
      .dc_index           (dc_index),
      .dc_src_acc         (dc_src_acc),
      .dc_push            (dc_push),
      .dc_push_ctx        (dc_push_ctx),
      .wr_valid           (wr_valid),
      .wr_ready           (wr_ready),
      .wr_ctx             (wr_ctx),
      .wr_gen             (wr_gen),
      .wr_slot            (wr_slot),
      .wr_addr            (wr_addr),
      .wr_push            (wr_push),
      .wr_push_ctx        (wr_push_ctx),
      .bias_req_valid     (bias_req_valid),
      .bias_req_ctx       (bias_req_ctx),
      .bias_req_gen       (bias_req_gen),
      .bias_req_ptype     (bias_req_ptype),
      .bias_req_offsets   (bias_req_offsets),
      .bias_req_cnt01     (bias_req_cnt01),
      .bias_req_cnt10     (bias_req_cnt10),
      .fit_req_valid      (fit_req_valid),
      .fit_req_ctx        (fit_req_ctx),
      .fit_req_gen        (fit_req_gen),
      .fit_req_offset     (fit_req_offset),
      .fit_req_step       (fit_req_step),
      .llr_req_valid      (llr_req_valid),
      .llr_req_ctx        (llr_req_ctx),
      .llr_req_gen        (llr_req_gen),
      .llr_req_buf        (llr_req_buf),
      .cq_valid           (cq_valid),
      .cq_ready           (cq_ready),
      .cq_record          (cq_record)
  );

  // inputs the flow does not look at
  // The calibration unit takes fold mode, read index and ones count of sweep reads straight from the intake, and a
  // member read's index is only its landing slot. The stripe width is the RAID unit's business.
  wire [31:0] unused_stripe_max;
  wire unused_inputs;

  assign unused_stripe_max = STRIPE_MAX;
  assign unused_inputs = (^rd_done_fold) ^ (^rd_done_index[4:1]) ^ (^rd_done_ones);

  // responses taken or dropped as stale
  assign rsp_taken_valid = ev_valid && (ev_type == `ERF_EV_RD_DONE);
  assign rsp_taken_status = ev_rd_status;
  assign rsp_stale_valid = rd_stale_valid;

  // status and error causes
  wire taken_short = rsp_taken_valid && (ev_rd_status == `ERF_RDONE_SHORT);
  wire taken_long = rsp_taken_valid && (ev_rd_status == `ERF_RDONE_LONG);
  wire taken_fail = rsp_taken_valid && (ev_rd_status == `ERF_RDONE_FAIL);

  assign err_set   = {1'b0, bad_job, taken_fail, taken_long, taken_short, 1'b0};
  assign flow_idle = !(|ctx_alloc) && intake_idle;

endmodule
