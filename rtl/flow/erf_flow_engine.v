// Step engine of the flow sequencer.
// One event enters per cycle and passes four stages: table reads, table values and the step's read plan, decision and
// actions. The context record is read in the first stage and written back in the last, and the context stays locked in
// between, so two events of one context are never in flight while events of different contexts overlap. Decode, write
// and completion commands leave through queues that hold one entry per context.
module erf_flow_engine (
    clk,
    rst,
    retry_loaded,
    ev_valid,
    ev_type,
    ev_ctx,
    ev_gen,
    ev_ghost,
    ev_job,
    ev_rd_status,
    ev_rd_slot,
    ev_dd_converged,
    ev_dd_crc_ok,
    ev_dd_early,
    ev_dd_iters,
    ev_dd_weight,
    ev_dd_cnt01,
    ev_dd_cnt10,
    ev_dd_slot,
    ev_dd_folded,
    ev_bias_offsets,
    ev_wr_ok,
    ev_grant_two,
    ev_grant_buf0,
    ev_grant_buf1,
    ev_step_prog,
    ev_step_index,
    ev_kill_abort,
    ev_fit_offset,
    ev_fit_edge,
    ev_raid,
    raid_steps,
    prog_rd_en,
    prog_rd_addr,
    prog_rd_data,
    oset_index,
    oset_data,
    retry_rd_en,
    retry_rd_addr,
    retry_rd_data,
    retry_wr_en,
    retry_wr_addr,
    retry_wr_data,
    reads_used,
    ctx_running,
    act_valid,
    act_ctx,
    act_start,
    act_end,
    act_gen_inc,
    act_write_pending,
    act_cpl_done,
    step_push,
    step_ctx,
    step_gen,
    step_prog,
    step_index,
    alloc_req_valid,
    alloc_req_ctx,
    alloc_req_gen,
    alloc_req_two,
    alloc_req_keep,
    alloc_release_valid,
    alloc_release_ctx,
    cpl_room,
    bad_job,
    job_start_valid,
    job_start_ctx,
    job_start_budget,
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
    buf_setup_valid,
    buf_setup_buf,
    buf_setup_clear,
    buf_setup_neighbor,
    buf_setup_ones,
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
    dc_push,
    dc_push_ctx,
    wr_valid,
    wr_ready,
    wr_ctx,
    wr_gen,
    wr_slot,
    wr_addr,
    wr_push,
    wr_push_ctx,
    bias_req_valid,
    bias_req_ctx,
    bias_req_gen,
    bias_req_ptype,
    bias_req_offsets,
    bias_req_cnt01,
    bias_req_cnt10,
    fit_req_valid,
    fit_req_ctx,
    fit_req_gen,
    fit_req_offset,
    fit_req_step,
    llr_req_valid,
    llr_req_ctx,
    llr_req_gen,
    llr_req_buf,
    cq_valid,
    cq_ready,
    cq_record
);

  `include "erf_defs.vh"
  `include "erf_flow_defs.vh"
  `include "erf_flow_decide_defs.vh"

  parameter CONTEXTS = 32;
  parameter SOFT_BITS = 3;

  localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam G = `ERF_GEN_W;
  localparam REC_W = `ERF_FREC_W;
  localparam PROG_ADDR_W = `ERF_PROG_W + `ERF_STEP_W;
  localparam OSET_ADDR_W = `ERF_OSET_W + `ERF_PTYPE_W;
  localparam MEMBER_W = 5;
  localparam PROG_WORDS = `ERF_PROGRAMS * `ERF_STEPS;
  localparam PAY_W = `ERF_FJOB_W + `ERF_RDONE_W + 3 + `ERF_ITER_W + `ERF_WEIGHT_W + 2 * `ERF_COUNT_W + 1 +
      `ERF_OFFSETS_W + 1 + 1 + 2 * `ERF_BUF_W + `ERF_STEP_W + 1 + `ERF_OFFSET_W + 1 + 2 + `ERF_FRAID_W;


  input wire clk;
  input wire rst;
  input wire retry_loaded;
  input wire ev_valid;
  input wire [`ERF_EV_W-1:0] ev_type;
  input wire [CTX_W-1:0] ev_ctx;
  input wire [G-1:0] ev_gen;
  input wire ev_ghost;
  input wire [`ERF_FJOB_W-1:0] ev_job;
  input wire [`ERF_RDONE_W-1:0] ev_rd_status;
  input wire ev_rd_slot;
  input wire ev_dd_converged;
  input wire ev_dd_crc_ok;
  input wire ev_dd_early;
  input wire [`ERF_ITER_W-1:0] ev_dd_iters;
  input wire [`ERF_WEIGHT_W-1:0] ev_dd_weight;
  input wire [`ERF_COUNT_W-1:0] ev_dd_cnt01;
  input wire [`ERF_COUNT_W-1:0] ev_dd_cnt10;
  input wire ev_dd_slot;
  input wire ev_dd_folded;
  input wire [`ERF_OFFSETS_W-1:0] ev_bias_offsets;
  input wire ev_wr_ok;
  input wire ev_grant_two;
  input wire [`ERF_BUF_W-1:0] ev_grant_buf0;
  input wire [`ERF_BUF_W-1:0] ev_grant_buf1;
  input wire [`ERF_PROG_W-1:0] ev_step_prog;
  input wire [`ERF_STEP_W-1:0] ev_step_index;
  input wire ev_kill_abort;
  input wire [`ERF_OFFSET_W-1:0] ev_fit_offset;
  input wire ev_fit_edge;
  input wire [`ERF_FRAID_W-1:0] ev_raid;
  input wire [PROG_WORDS-1:0] raid_steps;
  output wire prog_rd_en;
  output wire [PROG_ADDR_W-1:0] prog_rd_addr;
  input wire [63:0] prog_rd_data;
  output wire [OSET_ADDR_W-1:0] oset_index;
  input wire [`ERF_OFFSETS_W-1:0] oset_data;
  output wire retry_rd_en;
  output wire [`ERF_RETRY_IDX_W-1:0] retry_rd_addr;
  input wire [`ERF_OFFSETS_W-1:0] retry_rd_data;
  output wire retry_wr_en;
  output wire [`ERF_RETRY_IDX_W-1:0] retry_wr_addr;
  output wire [`ERF_OFFSETS_W-1:0] retry_wr_data;
  input wire [CONTEXTS*`ERF_BUDGET_W-1:0] reads_used;
  input wire [CONTEXTS-1:0] ctx_running;
  output wire act_valid;
  output wire [CTX_W-1:0] act_ctx;
  output wire act_start;
  output wire act_end;
  output wire act_gen_inc;
  output wire act_write_pending;
  output wire act_cpl_done;
  output wire step_push;
  output wire [CTX_W-1:0] step_ctx;
  output wire [G-1:0] step_gen;
  output wire [`ERF_PROG_W-1:0] step_prog;
  output wire [`ERF_STEP_W-1:0] step_index;
  output wire alloc_req_valid;
  output wire [CTX_W-1:0] alloc_req_ctx;
  output wire [G-1:0] alloc_req_gen;
  output wire alloc_req_two;
  output wire alloc_req_keep;
  output wire alloc_release_valid;
  output wire [CTX_W-1:0] alloc_release_ctx;
  output wire cpl_room;
  output wire bad_job;
  output wire job_start_valid;
  output wire [CTX_W-1:0] job_start_ctx;
  output wire [`ERF_BUDGET_W-1:0] job_start_budget;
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
  output wire rc_valid;
  output wire [1:0] rc_kind;
  output wire [CTX_W-1:0] rc_ctx;
  output wire [G-1:0] rc_gen;
  output wire rc_acc;
  output wire [MEMBER_W-1:0] rc_index;
  output wire [`ERF_CHAN_W-1:0] rc_chan;
  output wire [`ERF_DIE_W-1:0] rc_die;
  output wire [`ERF_PLANE_W-1:0] rc_plane;
  output wire [`ERF_PTYPE_W-1:0] rc_ptype;
  output wire [`ERF_BUDGET_W-1:0] rc_left;
  output wire buf_setup_valid;
  output wire [`ERF_BUF_W-1:0] buf_setup_buf;
  output wire buf_setup_clear;
  output wire buf_setup_neighbor;
  output wire buf_setup_ones;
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
  output wire [MEMBER_W-1:0] dc_index;
  output wire dc_src_acc;
  output wire dc_push;
  output wire [CTX_W-1:0] dc_push_ctx;
  output wire wr_valid;
  input wire wr_ready;
  output wire [CTX_W-1:0] wr_ctx;
  output wire [G-1:0] wr_gen;
  output wire wr_slot;
  output wire [`ERF_ADDR_W-1:0] wr_addr;
  output wire wr_push;
  output wire [CTX_W-1:0] wr_push_ctx;
  output wire bias_req_valid;
  output wire [CTX_W-1:0] bias_req_ctx;
  output wire [G-1:0] bias_req_gen;
  output wire [`ERF_PTYPE_W-1:0] bias_req_ptype;
  output wire [`ERF_OFFSETS_W-1:0] bias_req_offsets;
  output wire [`ERF_COUNT_W-1:0] bias_req_cnt01;
  output wire [`ERF_COUNT_W-1:0] bias_req_cnt10;
  output wire fit_req_valid;
  output wire [CTX_W-1:0] fit_req_ctx;
  output wire [G-1:0] fit_req_gen;
  output wire [`ERF_OFFSET_W-1:0] fit_req_offset;
  output wire [7:0] fit_req_step;
  output wire llr_req_valid;
  output wire [CTX_W-1:0] llr_req_ctx;
  output wire [G-1:0] llr_req_gen;
  output wire [`ERF_BUF_W-1:0] llr_req_buf;
  output wire cq_valid;
  input wire cq_ready;
  output wire [255:0] cq_record;

  // stages 1 and 2, table reads and values
  wire [PAY_W-1:0] ev_payload = {
    ev_job,
    ev_rd_status,
    ev_rd_slot,
    ev_dd_converged,
    ev_dd_crc_ok,
    ev_dd_early,
    ev_dd_iters,
    ev_dd_weight,
    ev_dd_cnt01,
    ev_dd_cnt10,
    ev_dd_slot,
    ev_dd_folded,
    ev_bias_offsets,
    ev_wr_ok,
    ev_grant_two,
    ev_grant_buf0,
    ev_grant_buf1,
    ev_step_index,
    ev_kill_abort,
    ev_fit_offset,
    ev_fit_edge,
    ev_raid
  };

  wire p2_valid;
  wire [`ERF_EV_W-1:0] p2_type;
  wire p3_valid;
  wire [`ERF_EV_W-1:0] p3_type;
  wire [`ERF_DKIND_W-1:0] p3_kind;
  wire [CTX_W-1:0] p3_ctx;
  wire [G-1:0] p3_gen;
  wire [G-1:0] p3_gen_stepped;
  wire p3_ghost;
  wire [PAY_W-1:0] p3_payload;
  wire [REC_W-1:0] p3_rec;
  wire [63:0] p3_step_word;
  wire p3_step_ok;
  wire [`ERF_OFFSETS_W-1:0] p3_oset;
  wire [`ERF_OFFSETS_W-1:0] p3_retry;
  wire [`ERF_BUDGET_W-1:0] p3_used;
  wire p3_plan_extend;
  wire [5:0] p3_plan_count;
  wire [5:0] p3_plan_full;
  wire [3:0] p3_plan_mask;
  wire p3_raid_valid;
  wire [`ERF_STEP_W-1:0] p3_raid_index;
  wire p4_valid;
  wire p4_rec_write;
  wire [CTX_W-1:0] p4_ctx;
  wire [REC_W-1:0] p4_rec;

  erf_flow_engine_fetch #(
      .CONTEXTS (CONTEXTS),
      .SOFT_BITS(SOFT_BITS),
      .PAY_W    (PAY_W)
  ) u_fetch (
      .clk           (clk),
      .rst           (rst),
      .ev_valid      (ev_valid),
      .ev_type       (ev_type),
      .ev_ctx        (ev_ctx),
      .ev_gen        (ev_gen),
      .ev_ghost      (ev_ghost),
      .ev_job        (ev_job),
      .ev_step_prog  (ev_step_prog),
      .ev_step_index (ev_step_index),
      .ev_raid       (ev_raid),
      .ev_payload    (ev_payload),
      .raid_steps    (raid_steps),
      .prog_rd_en    (prog_rd_en),
      .prog_rd_addr  (prog_rd_addr),
      .prog_rd_data  (prog_rd_data),
      .oset_index    (oset_index),
      .oset_data     (oset_data),
      .retry_rd_en   (retry_rd_en),
      .retry_rd_addr (retry_rd_addr),
      .retry_rd_data (retry_rd_data),
      .reads_used    (reads_used),
      .ctx_running   (ctx_running),
      .p4_valid      (p4_valid),
      .p4_rec_write  (p4_rec_write),
      .p4_ctx        (p4_ctx),
      .p4_rec        (p4_rec),
      .p2_valid      (p2_valid),
      .p2_type       (p2_type),
      .p3_valid      (p3_valid),
      .p3_type       (p3_type),
      .p3_kind       (p3_kind),
      .p3_ctx        (p3_ctx),
      .p3_gen        (p3_gen),
      .p3_gen_stepped(p3_gen_stepped),
      .p3_ghost      (p3_ghost),
      .p3_payload    (p3_payload),
      .p3_rec        (p3_rec),
      .p3_step_word  (p3_step_word),
      .p3_step_ok    (p3_step_ok),
      .p3_oset       (p3_oset),
      .p3_retry      (p3_retry),
      .p3_used       (p3_used),
      .p3_plan_extend(p3_plan_extend),
      .p3_plan_count (p3_plan_count),
      .p3_plan_full  (p3_plan_full),
      .p3_plan_mask  (p3_plan_mask),
      .p3_raid_valid (p3_raid_valid),
      .p3_raid_index (p3_raid_index)
  );

  // stage 3, decision
  wire [`ERF_FJOB_W-1:0] d_job;
  wire [`ERF_RDONE_W-1:0] d_rd_status;
  wire d_rd_slot;
  wire d_dd_folded;
  wire [`ERF_FRAID_W-1:0] d_raid;
  wire d_dd_converged;
  wire d_dd_crc_ok;
  wire d_dd_early;
  wire [`ERF_ITER_W-1:0] d_dd_iters;
  wire [`ERF_WEIGHT_W-1:0] d_dd_weight;
  wire [`ERF_COUNT_W-1:0] d_dd_cnt01;
  wire [`ERF_COUNT_W-1:0] d_dd_cnt10;
  wire d_dd_slot;
  wire [`ERF_OFFSETS_W-1:0] d_bias_offsets;
  wire d_wr_ok;
  wire d_grant_two;
  wire [`ERF_BUF_W-1:0] d_grant_buf0;
  wire [`ERF_BUF_W-1:0] d_grant_buf1;
  wire [`ERF_STEP_W-1:0] d_step_index;
  wire d_kill_abort;
  wire [`ERF_OFFSET_W-1:0] d_fit_offset;
  wire d_fit_edge;

  assign {d_job, d_rd_status, d_rd_slot, d_dd_converged, d_dd_crc_ok, d_dd_early, d_dd_iters, d_dd_weight,
          d_dd_cnt01, d_dd_cnt10, d_dd_slot, d_dd_folded, d_bias_offsets, d_wr_ok, d_grant_two, d_grant_buf0,
          d_grant_buf1, d_step_index, d_kill_abort, d_fit_offset, d_fit_edge, d_raid} = p3_payload;

  wire d_rec_write;
  wire [REC_W-1:0] d_rec_next;
  wire d_act_start;
  wire d_act_end;
  wire d_act_gen_inc;
  wire d_act_write_pending;
  wire d_act_cpl_done;
  wire [G-1:0] d_gen_next;
  wire d_job_start;
  wire d_read_group;
  wire d_group_kind;
  wire [2:0] d_group_level;
  wire [1:0] d_group_series;
  wire [4:0] d_group_first;
  wire [4:0] d_group_count;
  wire [7:0] d_group_delta;
  wire [`ERF_FOLD_W-1:0] d_group_fold;
  wire d_group_own_page;
  wire [`ERF_OFFSETS_W-1:0] d_group_offsets;
  wire [`ERF_BUF_W-1:0] d_group_buf;
  wire [`ERF_WL_W-1:0] d_group_wl;
  wire d_buf_setup;
  wire [`ERF_BUF_W-1:0] d_setup_buf;
  wire d_setup_clear;
  wire d_setup_neighbor;
  wire d_setup_ones;
  wire d_decode;
  wire [`ERF_BUF_W-1:0] d_decode_buf;
  wire [`ERF_BUF_W-1:0] d_decode_nbuf;
  wire [`ERF_LLR_SEL_W-1:0] d_decode_llr_sel;
  wire [2:0] d_decode_reads;
  wire [`ERF_ITER_W-1:0] d_decode_iter_limit;
  wire d_decode_first;
  wire d_write;
  wire [G-1:0] d_write_gen;
  wire d_bias;
  wire d_alloc_request;
  wire d_alloc_two;
  wire d_alloc_keep;
  wire d_alloc_release;
  wire d_fit_request;
  wire [`ERF_OFFSET_W-1:0] d_fit_req_offset;
  wire [7:0] d_fit_step;
  wire d_llr_request;
  wire d_retry_write;
  wire [`ERF_RETRY_IDX_W-1:0] d_retry_index;
  wire d_step_push;
  wire [`ERF_STEP_W-1:0] d_step_target;
  wire d_cpl_push;
  wire [255:0] d_cpl_record;
  wire d_bad_job;
  wire [`ERF_CHAN_W-1:0] d_group_chan;
  wire [`ERF_DIE_W-1:0] d_group_die;
  wire [`ERF_CHAN_W-1:0] d_group_chan1;
  wire [`ERF_DIE_W-1:0] d_group_die1;
  wire [`ERF_OFFSETS_W-1:0] d_group_offsets1;
  wire [`ERF_BUF_W-1:0] d_group_buf1;
  wire d_raid_cmd;
  wire [1:0] d_raid_kind;
  wire d_raid_acc;
  wire [MEMBER_W-1:0] d_raid_index;
  wire [`ERF_BUDGET_W-1:0] d_raid_left;
  wire d_decode_member;
  wire d_decode_parity;
  wire d_decode_acc;
  wire [MEMBER_W-1:0] d_decode_index;
  wire d_decode_src_acc;
  wire [1:0] d_decode_defect;
  wire d_decode_output;

  erf_flow_decide u_decide (
      .ev_valid         (p3_valid),
      .ev_kind          (p3_kind),
      .ev_gen           (p3_gen),
      .ev_gen_stepped   (p3_gen_stepped),
      .ev_ghost         (p3_ghost),
      .ev_job           (d_job),
      .ev_rd_status     (d_rd_status),
      .ev_rd_slot       (d_rd_slot),
      .ev_dd_converged  (d_dd_converged),
      .ev_dd_crc_ok     (d_dd_crc_ok),
      .ev_dd_early      (d_dd_early),
      .ev_dd_iters      (d_dd_iters),
      .ev_dd_weight     (d_dd_weight),
      .ev_dd_cnt01      (d_dd_cnt01),
      .ev_dd_cnt10      (d_dd_cnt10),
      .ev_dd_slot       (d_dd_slot),
      .ev_dd_folded     (d_dd_folded),
      .ev_bias_offsets  (d_bias_offsets),
      .ev_wr_ok         (d_wr_ok),
      .ev_grant_two     (d_grant_two),
      .ev_grant_buf0    (d_grant_buf0),
      .ev_grant_buf1    (d_grant_buf1),
      .ev_step_index    (d_step_index),
      .ev_kill_abort    (d_kill_abort),
      .ev_fit_offset    (d_fit_offset),
      .ev_fit_edge      (d_fit_edge),
      .ev_raid          (d_raid),
      .raid_step_valid  (p3_raid_valid),
      .raid_step_index  (p3_raid_index),
      .rec              (p3_rec),
      .step_word        (p3_step_word),
      .step_ok          (p3_step_ok),
      .oset             (p3_oset),
      .retry            (p3_retry),
      .reads_used       (p3_used),
      .plan_extend      (p3_plan_extend),
      .plan_count       (p3_plan_count),
      .plan_full        (p3_plan_full),
      .plan_mask        (p3_plan_mask),
      .retry_loaded     (retry_loaded),
      .rec_write        (d_rec_write),
      .rec_next         (d_rec_next),
      .act_start        (d_act_start),
      .act_end          (d_act_end),
      .act_gen_inc      (d_act_gen_inc),
      .act_write_pending(d_act_write_pending),
      .act_cpl_done     (d_act_cpl_done),
      .gen_next         (d_gen_next),
      .job_start        (d_job_start),
      .read_group       (d_read_group),
      .group_kind       (d_group_kind),
      .group_level      (d_group_level),
      .group_series     (d_group_series),
      .group_first      (d_group_first),
      .group_count      (d_group_count),
      .group_delta      (d_group_delta),
      .group_fold       (d_group_fold),
      .group_own_page   (d_group_own_page),
      .group_offsets    (d_group_offsets),
      .group_buf        (d_group_buf),
      .group_wl         (d_group_wl),
      .group_chan       (d_group_chan),
      .group_die        (d_group_die),
      .group_chan1      (d_group_chan1),
      .group_die1       (d_group_die1),
      .group_offsets1   (d_group_offsets1),
      .group_buf1       (d_group_buf1),
      .raid_cmd         (d_raid_cmd),
      .raid_kind        (d_raid_kind),
      .raid_acc         (d_raid_acc),
      .raid_index       (d_raid_index),
      .raid_left        (d_raid_left),
      .buf_setup        (d_buf_setup),
      .setup_buf        (d_setup_buf),
      .setup_clear      (d_setup_clear),
      .setup_neighbor   (d_setup_neighbor),
      .setup_ones       (d_setup_ones),
      .decode           (d_decode),
      .decode_buf       (d_decode_buf),
      .decode_nbuf      (d_decode_nbuf),
      .decode_llr_sel   (d_decode_llr_sel),
      .decode_reads     (d_decode_reads),
      .decode_iter_limit(d_decode_iter_limit),
      .decode_first     (d_decode_first),
      .decode_member    (d_decode_member),
      .decode_parity    (d_decode_parity),
      .decode_acc       (d_decode_acc),
      .decode_index     (d_decode_index),
      .decode_src_acc   (d_decode_src_acc),
      .decode_defect    (d_decode_defect),
      .decode_output    (d_decode_output),
      .write            (d_write),
      .write_gen        (d_write_gen),
      .bias             (d_bias),
      .alloc_request    (d_alloc_request),
      .alloc_two        (d_alloc_two),
      .alloc_keep       (d_alloc_keep),
      .alloc_release    (d_alloc_release),
      .fit_request      (d_fit_request),
      .fit_offset       (d_fit_req_offset),
      .fit_step         (d_fit_step),
      .llr_request      (d_llr_request),
      .retry_write      (d_retry_write),
      .retry_index      (d_retry_index),
      .step_push        (d_step_push),
      .step_target      (d_step_target),
      .cpl_push         (d_cpl_push),
      .cpl_record       (d_cpl_record),
      .bad_job          (d_bad_job)
  );

  // stage 4, actions
  erf_flow_engine_act #(
      .CONTEXTS(CONTEXTS)
  ) u_act (
      .clk                (clk),
      .rst                (rst),
      .ev_valid           (ev_valid),
      .ev_type            (ev_type),
      .p2_valid           (p2_valid),
      .p2_type            (p2_type),
      .p3_valid           (p3_valid),
      .p3_type            (p3_type),
      .p3_ctx             (p3_ctx),
      .p3_ghost           (p3_ghost),
      .d_rec_write        (d_rec_write),
      .d_rec_next         (d_rec_next),
      .d_act_start        (d_act_start),
      .d_act_end          (d_act_end),
      .d_act_gen_inc      (d_act_gen_inc),
      .d_act_write_pending(d_act_write_pending),
      .d_act_cpl_done     (d_act_cpl_done),
      .d_gen_next         (d_gen_next),
      .d_job_start        (d_job_start),
      .d_read_group       (d_read_group),
      .d_group_kind       (d_group_kind),
      .d_group_level      (d_group_level),
      .d_group_series     (d_group_series),
      .d_group_first      (d_group_first),
      .d_group_count      (d_group_count),
      .d_group_delta      (d_group_delta),
      .d_group_fold       (d_group_fold),
      .d_group_own_page   (d_group_own_page),
      .d_group_offsets    (d_group_offsets),
      .d_group_buf        (d_group_buf),
      .d_group_wl         (d_group_wl),
      .d_buf_setup        (d_buf_setup),
      .d_setup_buf        (d_setup_buf),
      .d_setup_clear      (d_setup_clear),
      .d_setup_neighbor   (d_setup_neighbor),
      .d_setup_ones       (d_setup_ones),
      .d_decode           (d_decode),
      .d_decode_buf       (d_decode_buf),
      .d_decode_nbuf      (d_decode_nbuf),
      .d_decode_llr_sel   (d_decode_llr_sel),
      .d_decode_reads     (d_decode_reads),
      .d_decode_iter_limit(d_decode_iter_limit),
      .d_decode_first     (d_decode_first),
      .d_write            (d_write),
      .d_write_gen        (d_write_gen),
      .d_bias             (d_bias),
      .d_alloc_request    (d_alloc_request),
      .d_alloc_two        (d_alloc_two),
      .d_alloc_keep       (d_alloc_keep),
      .d_alloc_release    (d_alloc_release),
      .d_fit_request      (d_fit_request),
      .d_fit_req_offset   (d_fit_req_offset),
      .d_fit_step         (d_fit_step),
      .d_llr_request      (d_llr_request),
      .d_retry_write      (d_retry_write),
      .d_retry_index      (d_retry_index),
      .d_step_push        (d_step_push),
      .d_step_target      (d_step_target),
      .d_cpl_push         (d_cpl_push),
      .d_cpl_record       (d_cpl_record),
      .d_bad_job          (d_bad_job),
      .d_group_chan       (d_group_chan),
      .d_group_die        (d_group_die),
      .d_group_chan1      (d_group_chan1),
      .d_group_die1       (d_group_die1),
      .d_group_offsets1   (d_group_offsets1),
      .d_group_buf1       (d_group_buf1),
      .d_raid_cmd         (d_raid_cmd),
      .d_raid_kind        (d_raid_kind),
      .d_raid_acc         (d_raid_acc),
      .d_raid_index       (d_raid_index),
      .d_raid_left        (d_raid_left),
      .d_decode_member    (d_decode_member),
      .d_decode_parity    (d_decode_parity),
      .d_decode_acc       (d_decode_acc),
      .d_decode_index     (d_decode_index),
      .d_decode_src_acc   (d_decode_src_acc),
      .d_decode_defect    (d_decode_defect),
      .d_decode_output    (d_decode_output),
      .d_dd_slot          (d_dd_slot),
      .d_dd_cnt01         (d_dd_cnt01),
      .d_dd_cnt10         (d_dd_cnt10),
      .p4_valid           (p4_valid),
      .p4_rec_write       (p4_rec_write),
      .p4_ctx             (p4_ctx),
      .p4_rec             (p4_rec),
      .retry_wr_en        (retry_wr_en),
      .retry_wr_addr      (retry_wr_addr),
      .retry_wr_data      (retry_wr_data),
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

endmodule
