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
    buf_setup_total,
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
    llr_req_neighbor,
    cq_valid,
    cq_ready,
    cq_record,
    cq_accept_time
);

  `include "erf_defs.vh"
  `include "erf_flow_defs.vh"

  parameter CONTEXTS = 32;
  parameter SOFT_BITS = 3;

  localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam G = `ERF_GEN_W;
  localparam REC_W = `ERF_FREC_W;
  localparam PROG_ADDR_W = `ERF_PROG_W + `ERF_STEP_W;
  localparam OSET_ADDR_W = `ERF_OSET_W + `ERF_PTYPE_W;
  localparam MEMBER_W = 5;
  localparam PROG_WORDS = `ERF_PROGRAMS * `ERF_STEPS;
  localparam DC_W = CTX_W + G + 2 * `ERF_BUF_W + `ERF_LLR_SEL_W + 3 + `ERF_ITER_W + 1 + 2 + 1 + 3 + MEMBER_W + 1;
  localparam WR_W = CTX_W + G + 1 + `ERF_ADDR_W;
  localparam WR_DEPTH = CONTEXTS + 2;
  localparam CQ_W = 256 + 32;
  localparam CQ_DEPTH = 4;
  localparam [3:0] CQ_SPARE = CQ_DEPTH - 1;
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
  output wire [2:0] buf_setup_total;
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
  output wire llr_req_neighbor;
  output wire cq_valid;
  input wire cq_ready;
  output wire [255:0] cq_record;
  output wire [31:0] cq_accept_time;

  // stage 1, table reads
  wire ev_job_good = (ev_type == `ERF_EV_JOB) && !ev_job[`ERF_FJOB_BAD];
  wire ev_step = (ev_type == `ERF_EV_STEP);
  wire ev_needs_record = !ev_ghost && (ev_type != `ERF_EV_JOB);
  wire ev_member = (ev_type == `ERF_EV_RAID) && ev_raid[`ERF_FRAID_MEMBER] && !ev_raid[`ERF_FRAID_NONE];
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

  assign prog_rd_en = !rst && ev_valid && (ev_job_good || ev_step);
  assign prog_rd_addr = ev_step ? {ev_step_prog, ev_step_index} : {ev_job[`ERF_FJOB_PROG], {`ERF_STEP_W{1'b0}}};
  // a stripe member reads at the retry state of its own die
  assign retry_rd_en = !rst && ev_valid && (ev_job_good || ev_member);
  assign retry_rd_addr = ev_member ? {
    ev_raid[`ERF_FRAID_CHAN], ev_raid[`ERF_FRAID_DIE], ev_raid[`ERF_FRAID_PLANE], ev_raid[`ERF_FRAID_PTYPE]
  } : {
    ev_job[`ERF_FJOB_CHAN], ev_job[`ERF_FJOB_DIE], ev_job[`ERF_FJOB_PLANE], ev_job[`ERF_FJOB_PTYPE]
  };

  wire [REC_W-1:0] rec_rd_data;
  reg p4_valid;
  reg p4_rec_write;
  reg [CTX_W-1:0] p4_ctx;
  reg [REC_W-1:0] p4_rec;

  erf_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH(REC_W)
  ) u_records (
      .clk    (clk),
      .rd_en  (!rst && ev_valid && ev_needs_record),
      .rd_addr(ev_ctx),
      .rd_data(rec_rd_data),
      .wr_en  (!rst && p4_valid && p4_rec_write),
      .wr_addr(p4_ctx),
      .wr_data(p4_rec)
  );

  reg p2_valid;
  reg [`ERF_PTYPE_W-1:0] p2_job_ptype;
  reg [`ERF_WL_W-1:0] p2_job_wl;
  reg [`ERF_PROG_W-1:0] p2_job_prog;
  reg [`ERF_EV_W-1:0] p2_type;
  reg [CTX_W-1:0] p2_ctx;
  reg [G-1:0] p2_gen;
  reg p2_ghost;
  reg [PAY_W-1:0] p2_payload;

  always @(posedge clk) begin
    if (rst) begin
      p2_valid <= 1'b0;
    end else begin
      p2_valid <= ev_valid;
    end
    p2_type <= ev_type;
    p2_ctx <= ev_ctx;
    p2_gen <= ev_gen;
    p2_ghost <= ev_ghost;
    p2_payload <= ev_payload;
    p2_job_ptype <= ev_job[`ERF_FJOB_PTYPE];
    p2_job_wl <= ev_job[`ERF_FJOB_WL];
    p2_job_prog <= ev_job[`ERF_FJOB_PROG];
  end

  // stage 2, table values
  wire [`ERF_PTYPE_W-1:0] p2_ptype = (p2_type == `ERF_EV_JOB) ? p2_job_ptype : rec_rd_data[`ERF_FREC_PTYPE];
  wire step_low_ok;
  wire step_high_ok;

  assign oset_index = {prog_rd_data[`ERF_STEP_OSET], p2_ptype};

  erf_flow_step_check #(
      .SOFT_BITS(SOFT_BITS)
  ) u_step_check (
      .step_word(prog_rd_data),
      .low_ok   (step_low_ok),
      .high_ok  (step_high_ok)
  );

  // read plan of a starting step; a new job holds no buffer
  wire p2_job = (p2_type == `ERF_EV_JOB);
  wire plan_extend;
  wire [5:0] plan_count;
  wire [5:0] plan_full;
  wire [3:0] plan_mask;

  erf_flow_step_plan u_step_plan (
      .step_word (prog_rd_data),
      .held_reads(p2_job ? 3'd0 : rec_rd_data[`ERF_FREC_HELD_READS]),
      .held_delta(rec_rd_data[`ERF_FREC_HELD_DELTA]),
      .center    (rec_rd_data[`ERF_FREC_CENTER]),
      .offsets   (rec_rd_data[`ERF_FREC_OFFSETS]),
      .ptype     (p2_ptype),
      .wl        (p2_job ? p2_job_wl : rec_rd_data[`ERF_FREC_WL]),
      .extend    (plan_extend),
      .count     (plan_count),
      .full      (plan_full),
      .sweep_mask(plan_mask)
  );

  // first RAID step of the job's program, for a dead-die escalation
  wire [`ERF_PROG_W-1:0] p2_prog = p2_job ? p2_job_prog : rec_rd_data[`ERF_FREC_PROG];
  wire [`ERF_STEPS-1:0] p2_raid_steps = raid_steps[{p2_prog, {`ERF_STEP_W{1'b0}}}+:`ERF_STEPS];
  reg [`ERF_STEP_W-1:0] p2_raid_index;
  integer r;

  always @* begin
    p2_raid_index = {`ERF_STEP_W{1'b0}};
    for (r = `ERF_STEPS - 1; r >= 0; r = r - 1) begin
      if (p2_raid_steps[r]) begin
        p2_raid_index = r[`ERF_STEP_W-1:0];
      end
    end
  end

  wire [`ERF_BUDGET_W-1:0] used_of[0:CONTEXTS-1];

  generate
    genvar k;
    for (k = 0; k < CONTEXTS; k = k + 1) begin : g_used
      assign used_of[k] = reads_used[k*`ERF_BUDGET_W+:`ERF_BUDGET_W];
    end
  endgenerate

  reg p3_valid;
  reg [`ERF_EV_W-1:0] p3_type;
  reg [CTX_W-1:0] p3_ctx;
  reg [G-1:0] p3_gen;
  reg p3_ghost;
  reg [PAY_W-1:0] p3_payload;
  reg [REC_W-1:0] p3_rec;
  reg [63:0] p3_step_word;
  reg p3_step_ok;
  reg [`ERF_OFFSETS_W-1:0] p3_oset;
  reg [`ERF_OFFSETS_W-1:0] p3_retry;
  reg [`ERF_BUDGET_W-1:0] p3_used;
  reg p3_plan_extend;
  reg [5:0] p3_plan_count;
  reg [5:0] p3_plan_full;
  reg [3:0] p3_plan_mask;
  reg p3_raid_valid;
  reg [`ERF_STEP_W-1:0] p3_raid_index;

  always @(posedge clk) begin
    if (rst) begin
      p3_valid <= 1'b0;
    end else begin
      p3_valid <= p2_valid;
    end
    p3_type <= p2_type;
    p3_ctx <= p2_ctx;
    p3_gen <= p2_gen;
    p3_ghost <= p2_ghost;
    p3_payload <= p2_payload;
    p3_rec <= rec_rd_data;
    p3_step_word <= prog_rd_data;
    p3_step_ok <= step_low_ok && step_high_ok;
    p3_oset <= oset_data;
    p3_retry <= retry_rd_data;
    p3_used <= used_of[p2_ctx];
    p3_plan_extend <= plan_extend;
    p3_plan_count <= plan_count;
    p3_plan_full <= plan_full;
    p3_plan_mask <= plan_mask;
    p3_raid_valid <= |p2_raid_steps;
    p3_raid_index <= p2_raid_index;
  end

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
  wire [2:0] d_setup_total;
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
  wire d_llr_neighbor;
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
      .ev_type          (p3_type),
      .ev_gen           (p3_gen),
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
      .setup_total      (d_setup_total),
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
      .llr_neighbor     (d_llr_neighbor),
      .retry_write      (d_retry_write),
      .retry_index      (d_retry_index),
      .step_push        (d_step_push),
      .step_target      (d_step_target),
      .cpl_push         (d_cpl_push),
      .cpl_record       (d_cpl_record),
      .bad_job          (d_bad_job)
  );

  // stage 4, actions
  reg p4_ghost;
  reg [G-1:0] p4_gen_next;
  reg p4_act_start;
  reg p4_act_end;
  reg p4_act_gen_inc;
  reg p4_act_write_pending;
  reg p4_act_cpl_done;
  reg p4_job_start;
  reg p4_read_group;
  reg p4_group_kind;
  reg [2:0] p4_group_level;
  reg [1:0] p4_group_series;
  reg [4:0] p4_group_first;
  reg [4:0] p4_group_count;
  reg [7:0] p4_group_delta;
  reg [`ERF_FOLD_W-1:0] p4_group_fold;
  reg p4_group_own_page;
  reg [`ERF_OFFSETS_W-1:0] p4_group_offsets;
  reg [`ERF_BUF_W-1:0] p4_group_buf;
  reg [`ERF_WL_W-1:0] p4_group_wl;
  reg p4_buf_setup;
  reg [`ERF_BUF_W-1:0] p4_setup_buf;
  reg p4_setup_clear;
  reg [2:0] p4_setup_total;
  reg p4_setup_neighbor;
  reg p4_setup_ones;
  reg p4_decode;
  reg [`ERF_BUF_W-1:0] p4_decode_buf;
  reg [`ERF_BUF_W-1:0] p4_decode_nbuf;
  reg [`ERF_LLR_SEL_W-1:0] p4_decode_llr_sel;
  reg [2:0] p4_decode_reads;
  reg [`ERF_ITER_W-1:0] p4_decode_iter_limit;
  reg p4_decode_first;
  reg p4_write;
  reg [G-1:0] p4_write_gen;
  reg p4_write_slot;
  reg p4_bias;
  reg [`ERF_COUNT_W-1:0] p4_cnt01;
  reg [`ERF_COUNT_W-1:0] p4_cnt10;
  reg p4_alloc_request;
  reg p4_alloc_two;
  reg p4_alloc_keep;
  reg p4_alloc_release;
  reg p4_fit_request;
  reg [`ERF_OFFSET_W-1:0] p4_fit_offset;
  reg [7:0] p4_fit_step;
  reg p4_llr_request;
  reg p4_llr_neighbor;
  reg p4_retry_write;
  reg [`ERF_RETRY_IDX_W-1:0] p4_retry_index;
  reg p4_step_push;
  reg [`ERF_STEP_W-1:0] p4_step_target;
  reg p4_cpl_push;
  reg [255:0] p4_cpl_record;
  reg p4_bad_job;
  reg [`ERF_CHAN_W-1:0] p4_group_chan;
  reg [`ERF_DIE_W-1:0] p4_group_die;
  reg [`ERF_CHAN_W-1:0] p4_group_chan1;
  reg [`ERF_DIE_W-1:0] p4_group_die1;
  reg [`ERF_OFFSETS_W-1:0] p4_group_offsets1;
  reg [`ERF_BUF_W-1:0] p4_group_buf1;
  reg p4_raid_cmd;
  reg [1:0] p4_raid_kind;
  reg p4_raid_acc;
  reg [MEMBER_W-1:0] p4_raid_index;
  reg [`ERF_BUDGET_W-1:0] p4_raid_left;
  reg p4_decode_member;
  reg p4_decode_parity;
  reg p4_decode_acc;
  reg [MEMBER_W-1:0] p4_decode_index;
  reg p4_decode_src_acc;
  reg [1:0] p4_decode_defect;
  reg p4_decode_output;

  always @(posedge clk) begin
    if (rst) begin
      p4_valid <= 1'b0;
    end else begin
      p4_valid <= p3_valid;
    end
    p4_ctx <= p3_ctx;
    p4_ghost <= p3_ghost;
    p4_rec_write <= d_rec_write;
    p4_rec <= d_rec_next;
    p4_gen_next <= d_gen_next;
    p4_act_start <= d_act_start;
    p4_act_end <= d_act_end;
    p4_act_gen_inc <= d_act_gen_inc;
    p4_act_write_pending <= d_act_write_pending;
    p4_act_cpl_done <= d_act_cpl_done;
    p4_job_start <= d_job_start;
    p4_read_group <= d_read_group;
    p4_group_kind <= d_group_kind;
    p4_group_level <= d_group_level;
    p4_group_series <= d_group_series;
    p4_group_first <= d_group_first;
    p4_group_count <= d_group_count;
    p4_group_delta <= d_group_delta;
    p4_group_fold <= d_group_fold;
    p4_group_own_page <= d_group_own_page;
    p4_group_offsets <= d_group_offsets;
    p4_group_buf <= d_group_buf;
    p4_group_wl <= d_group_wl;
    p4_buf_setup <= d_buf_setup;
    p4_setup_buf <= d_setup_buf;
    p4_setup_clear <= d_setup_clear;
    p4_setup_total <= d_setup_total;
    p4_setup_neighbor <= d_setup_neighbor;
    p4_setup_ones <= d_setup_ones;
    p4_decode <= d_decode;
    p4_decode_buf <= d_decode_buf;
    p4_decode_nbuf <= d_decode_nbuf;
    p4_decode_llr_sel <= d_decode_llr_sel;
    p4_decode_reads <= d_decode_reads;
    p4_decode_iter_limit <= d_decode_iter_limit;
    p4_decode_first <= d_decode_first;
    p4_write <= d_write;
    p4_write_gen <= d_write_gen;
    p4_write_slot <= d_dd_slot;
    p4_bias <= d_bias;
    p4_cnt01 <= d_dd_cnt01;
    p4_cnt10 <= d_dd_cnt10;
    p4_alloc_request <= d_alloc_request;
    p4_alloc_two <= d_alloc_two;
    p4_alloc_keep <= d_alloc_keep;
    p4_alloc_release <= d_alloc_release;
    p4_fit_request <= d_fit_request;
    p4_fit_offset <= d_fit_req_offset;
    p4_fit_step <= d_fit_step;
    p4_llr_request <= d_llr_request;
    p4_llr_neighbor <= d_llr_neighbor;
    p4_retry_write <= d_retry_write;
    p4_retry_index <= d_retry_index;
    p4_step_push <= d_step_push;
    p4_step_target <= d_step_target;
    p4_cpl_push <= d_cpl_push;
    p4_cpl_record <= d_cpl_record;
    p4_bad_job <= d_bad_job;
    p4_group_chan <= d_group_chan;
    p4_group_die <= d_group_die;
    p4_group_chan1 <= d_group_chan1;
    p4_group_die1 <= d_group_die1;
    p4_group_offsets1 <= d_group_offsets1;
    p4_group_buf1 <= d_group_buf1;
    p4_raid_cmd <= d_raid_cmd;
    p4_raid_kind <= d_raid_kind;
    p4_raid_acc <= d_raid_acc;
    p4_raid_index <= d_raid_index;
    p4_raid_left <= d_raid_left;
    p4_decode_member <= d_decode_member;
    p4_decode_parity <= d_decode_parity;
    p4_decode_acc <= d_decode_acc;
    p4_decode_index <= d_decode_index;
    p4_decode_src_acc <= d_decode_src_acc;
    p4_decode_defect <= d_decode_defect;
    p4_decode_output <= d_decode_output;
  end

  wire live = p4_valid && !p4_ghost;

  assign act_valid = live;
  assign act_ctx = p4_ctx;
  assign act_start = p4_act_start;
  assign act_end = p4_act_end;
  assign act_gen_inc = p4_act_gen_inc;
  assign act_write_pending = p4_act_write_pending;
  assign act_cpl_done = p4_act_cpl_done;
  assign bad_job = live && p4_bad_job;

  // internal commands
  assign step_push = live && p4_step_push;
  assign step_ctx = p4_ctx;
  assign step_gen = p4_gen_next;
  assign step_prog = p4_rec[`ERF_FREC_PROG];
  assign step_index = p4_step_target;
  assign alloc_req_valid = live && p4_alloc_request;
  assign alloc_req_ctx = p4_ctx;
  assign alloc_req_gen = p4_gen_next;
  assign alloc_req_two = p4_alloc_two;
  assign alloc_req_keep = p4_alloc_keep;
  assign alloc_release_valid = live && p4_alloc_release;
  assign alloc_release_ctx = p4_ctx;
  assign retry_wr_en = !rst && live && p4_retry_write;
  assign retry_wr_addr = p4_retry_index;
  assign retry_wr_data = p4_rec[`ERF_FREC_OFFSETS];

  // read issuer
  assign job_start_valid = live && p4_job_start;
  assign job_start_ctx = p4_ctx;
  assign job_start_budget = p4_rec[`ERF_FREC_BUDGET];
  assign rg_valid = live && p4_read_group;
  assign rg_ctx = p4_ctx;
  assign rg_gen = p4_gen_next;
  assign rg_kind = p4_group_kind;
  assign rg_level = p4_group_level;
  assign rg_series = p4_group_series;
  assign rg_first = p4_group_first;
  assign rg_count = p4_group_count;
  assign rg_delta = p4_group_delta;
  assign rg_offsets = p4_group_offsets;
  assign rg_buf = p4_group_buf;
  assign rg_fold = p4_group_fold;
  assign rg_own_page = p4_group_own_page;
  assign rg_chan = p4_group_chan;
  assign rg_die = p4_group_die;
  assign rg_plane = p4_rec[`ERF_FREC_PLANE];
  assign rg_ptype = p4_rec[`ERF_FREC_PTYPE];
  assign rg_block = p4_rec[`ERF_FREC_BLOCK];
  assign rg_wl = p4_group_wl;
  assign rg_chan1 = p4_group_chan1;
  assign rg_die1 = p4_group_die1;
  assign rg_offsets1 = p4_group_offsets1;
  assign rg_buf1 = p4_group_buf1;

  // RAID unit
  assign rc_valid = live && p4_raid_cmd;
  assign rc_kind = p4_raid_kind;
  assign rc_ctx = p4_ctx;
  assign rc_gen = p4_gen_next;
  assign rc_acc = p4_raid_acc;
  assign rc_index = p4_raid_index;
  assign rc_chan = p4_rec[`ERF_FREC_CHAN];
  assign rc_die = p4_rec[`ERF_FREC_DIE];
  assign rc_plane = p4_rec[`ERF_FREC_PLANE];
  assign rc_ptype = p4_rec[`ERF_FREC_PTYPE];
  assign rc_left = p4_raid_left;

  // soft assembler
  assign buf_setup_valid = live && p4_buf_setup;
  assign buf_setup_buf = p4_setup_buf;
  assign buf_setup_clear = p4_setup_clear;
  assign buf_setup_total = p4_setup_total;
  assign buf_setup_neighbor = p4_setup_neighbor;
  assign buf_setup_ones = p4_setup_ones;

  // threshold calibration
  assign bias_req_valid = live && p4_bias;
  assign bias_req_ctx = p4_ctx;
  assign bias_req_gen = p4_gen_next;
  assign bias_req_ptype = p4_rec[`ERF_FREC_PTYPE];
  assign bias_req_offsets = p4_rec[`ERF_FREC_OFFSETS];
  assign bias_req_cnt01 = p4_cnt01;
  assign bias_req_cnt10 = p4_cnt10;
  assign fit_req_valid = live && p4_fit_request;
  assign fit_req_ctx = p4_ctx;
  assign fit_req_gen = p4_gen_next;
  assign fit_req_offset = p4_fit_offset;
  assign fit_req_step = p4_fit_step;

  // LLR calibration
  assign llr_req_valid = live && p4_llr_request;
  assign llr_req_ctx = p4_ctx;
  assign llr_req_gen = p4_gen_next;
  assign llr_req_buf = p4_rec[`ERF_FREC_BUF];
  assign llr_req_neighbor = p4_llr_neighbor;

  // decode commands
  wire [DC_W-1:0] dc_head;
  // queue room and counts are watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire dc_room;
  wire [$clog2(CONTEXTS+1)-1:0] dc_count;
  wire wr_room;
  wire [$clog2(WR_DEPTH+1)-1:0] wr_count;
  wire cq_room;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dc_push = live && p4_decode;
  assign dc_push_ctx = p4_ctx;

  erf_fifo #(
      .WIDTH(DC_W),
      .DEPTH(CONTEXTS)
  ) u_decode_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(dc_push),
      .s_ready(dc_room),
      .s_data({
        p4_ctx,
        p4_gen_next,
        p4_decode_buf,
        p4_decode_nbuf,
        p4_decode_llr_sel,
        p4_decode_reads,
        p4_decode_iter_limit,
        p4_decode_first,
        p4_decode_defect,
        p4_decode_output,
        p4_decode_member,
        p4_decode_parity,
        p4_decode_acc,
        p4_decode_index,
        p4_decode_src_acc
      }),
      .m_valid(dc_valid),
      .m_ready(dc_ready),
      .m_data(dc_head),
      .count(dc_count)
  );

  assign {dc_ctx, dc_gen, dc_buf, dc_nbuf, dc_llr_sel, dc_reads, dc_iter_limit, dc_first, dc_defect, dc_output,
          dc_member, dc_parity, dc_acc, dc_index, dc_src_acc} = dc_head;

  // write requests, stale ones included so the writer can free their slots
  wire [WR_W-1:0] wr_head;

  assign wr_push = p4_valid && p4_write;
  assign wr_push_ctx = p4_ctx;

  erf_fifo #(
      .WIDTH(WR_W),
      .DEPTH(WR_DEPTH)
  ) u_write_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(wr_push),
      .s_ready(wr_room),
      .s_data ({p4_ctx, p4_write_gen, p4_write_slot, p4_rec[`ERF_FREC_DRAM]}),
      .m_valid(wr_valid),
      .m_ready(wr_ready),
      .m_data (wr_head),
      .count  (wr_count)
  );

  assign {wr_ctx, wr_gen, wr_slot, wr_addr} = wr_head;

  // completion records
  wire [$clog2(CQ_DEPTH+1)-1:0] cq_count;
  wire [CQ_W-1:0] cq_head;

  erf_fifo #(
      .WIDTH(CQ_W),
      .DEPTH(CQ_DEPTH)
  ) u_cpl_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(live && p4_cpl_push),
      .s_ready(cq_room),
      .s_data ({p4_rec[`ERF_FREC_ACCEPT], p4_cpl_record}),
      .m_valid(cq_valid),
      .m_ready(cq_ready),
      .m_data (cq_head),
      .count  (cq_count)
  );

  assign cq_record = cq_head[255:0];
  assign cq_accept_time = cq_head[CQ_W-1:256];

  // A completion event is let in only while its record will find room, counting those still in the stages. The room
  // is registered to keep this count off the event selection, so it keeps one entry spare for a completion event
  // chosen in the cycle the count is taken.
  wire [2:0] cpl_in_flight = {2'd0, ev_valid && (ev_type == `ERF_EV_CPL)} +
      {2'd0, p2_valid && (p2_type == `ERF_EV_CPL)} + {2'd0, p3_valid && (p3_type == `ERF_EV_CPL)} +
      {2'd0, p4_valid && p4_cpl_push};
  reg cpl_room_reg;

  always @(posedge clk) begin
    if (rst) begin
      cpl_room_reg <= 1'b0;
    end else begin
      cpl_room_reg <= ({1'b0, cq_count} + {1'b0, cpl_in_flight}) < CQ_SPARE;
    end
  end

  assign cpl_room = cpl_room_reg;

endmodule
