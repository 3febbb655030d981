// Decision stage of the flow sequencer's step engine.
// It takes one event with its context record, step word, read plan and table values, all registered, and returns the
// new record and every command the event gives rise to. Four pieces work on every event in parallel, one for the
// reading steps, one for decode results, one for rebuild steps and one for the job end. Stage 2 picks the piece from
// the event's type and phase, its changes are merged, and the exits that piece asks for are carried out once, here.
module erf_flow_decide (
    ev_valid,
    ev_kind,
    ev_gen,
    ev_gen_stepped,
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
    ev_step_index,
    ev_kill_abort,
    ev_fit_offset,
    ev_fit_edge,
    ev_raid,
    raid_step_valid,
    raid_step_index,
    rec,
    step_word,
    step_ok,
    oset,
    retry,
    reads_used,
    plan_extend,
    plan_count,
    plan_full,
    plan_mask,
    retry_loaded,
    rec_write,
    rec_next,
    act_start,
    act_end,
    act_gen_inc,
    act_write_pending,
    act_cpl_done,
    gen_next,
    job_start,
    read_group,
    group_kind,
    group_level,
    group_series,
    group_first,
    group_count,
    group_delta,
    group_fold,
    group_own_page,
    group_offsets,
    group_buf,
    group_wl,
    group_chan,
    group_die,
    group_chan1,
    group_die1,
    group_offsets1,
    group_buf1,
    raid_cmd,
    raid_kind,
    raid_acc,
    raid_index,
    raid_left,
    buf_setup,
    setup_buf,
    setup_clear,
    setup_neighbor,
    setup_ones,
    decode,
    decode_buf,
    decode_nbuf,
    decode_llr_sel,
    decode_reads,
    decode_iter_limit,
    decode_first,
    decode_member,
    decode_parity,
    decode_acc,
    decode_index,
    decode_src_acc,
    decode_defect,
    decode_output,
    write,
    write_gen,
    bias,
    alloc_request,
    alloc_two,
    alloc_keep,
    alloc_release,
    fit_request,
    fit_offset,
    fit_step,
    llr_request,
    retry_write,
    retry_index,
    step_push,
    step_target,
    cpl_push,
    cpl_record,
    bad_job
);

  `include "erf_defs.vh"
  `include "erf_flow_defs.vh"
  `include "erf_raid_defs.vh"
  `include "erf_flow_decide_defs.vh"

  localparam G = `ERF_GEN_W;
  localparam REC_W = `ERF_FREC_W;
  localparam MEMBER_W = `ERF_MEMBER_W;
  localparam CMD_W = `ERF_DCMD_W;

  input wire ev_valid;
  input wire [`ERF_DKIND_W-1:0] ev_kind;
  input wire [G-1:0] ev_gen;
  input wire [G-1:0] ev_gen_stepped;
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
  input wire [`ERF_STEP_W-1:0] ev_step_index;
  input wire ev_kill_abort;
  input wire [`ERF_OFFSET_W-1:0] ev_fit_offset;
  input wire ev_fit_edge;
  input wire [`ERF_FRAID_W-1:0] ev_raid;
  input wire raid_step_valid;
  input wire [`ERF_STEP_W-1:0] raid_step_index;
  input wire [REC_W-1:0] rec;
  input wire [63:0] step_word;
  input wire step_ok;
  input wire [`ERF_OFFSETS_W-1:0] oset;
  input wire [`ERF_OFFSETS_W-1:0] retry;
  input wire [`ERF_BUDGET_W-1:0] reads_used;
  input wire plan_extend;
  input wire [5:0] plan_count;
  input wire [5:0] plan_full;
  input wire [3:0] plan_mask;
  input wire retry_loaded;
  output wire rec_write;
  output reg [REC_W-1:0] rec_next;
  output reg act_start;
  output reg act_end;
  output reg act_gen_inc;
  output reg act_write_pending;
  output reg act_cpl_done;
  output wire [G-1:0] gen_next;
  output reg job_start;
  output reg read_group;
  output reg group_kind;
  output reg [2:0] group_level;
  output reg [1:0] group_series;
  output reg [4:0] group_first;
  output reg [4:0] group_count;
  output reg [7:0] group_delta;
  output reg [`ERF_FOLD_W-1:0] group_fold;
  output reg group_own_page;
  output reg [`ERF_OFFSETS_W-1:0] group_offsets;
  output reg [`ERF_BUF_W-1:0] group_buf;
  output reg [`ERF_WL_W-1:0] group_wl;
  output reg [`ERF_CHAN_W-1:0] group_chan;
  output reg [`ERF_DIE_W-1:0] group_die;
  output reg [`ERF_CHAN_W-1:0] group_chan1;
  output reg [`ERF_DIE_W-1:0] group_die1;
  output reg [`ERF_OFFSETS_W-1:0] group_offsets1;
  output reg [`ERF_BUF_W-1:0] group_buf1;
  output reg raid_cmd;
  output reg [`ERF_RC_W-1:0] raid_kind;
  output wire raid_acc;
  output reg [MEMBER_W-1:0] raid_index;
  output reg [`ERF_BUDGET_W-1:0] raid_left;
  output reg buf_setup;
  output reg [`ERF_BUF_W-1:0] setup_buf;
  output reg setup_clear;
  output reg setup_neighbor;
  output reg setup_ones;
  output reg decode;
  output reg [`ERF_BUF_W-1:0] decode_buf;
  output reg [`ERF_BUF_W-1:0] decode_nbuf;
  output reg [`ERF_LLR_SEL_W-1:0] decode_llr_sel;
  output reg [2:0] decode_reads;
  output wire [`ERF_ITER_W-1:0] decode_iter_limit;
  output reg decode_first;
  output reg decode_member;
  output reg decode_parity;
  output wire decode_acc;
  output reg [MEMBER_W-1:0] decode_index;
  output reg decode_src_acc;
  output reg [1:0] decode_defect;
  output reg decode_output;
  output reg write;
  output wire [G-1:0] write_gen;
  output reg bias;
  output reg alloc_request;
  output reg alloc_two;
  output reg alloc_keep;
  output reg alloc_release;
  output reg fit_request;
  output wire [`ERF_OFFSET_W-1:0] fit_offset;
  output wire [7:0] fit_step;
  output reg llr_request;
  output reg retry_write;
  output wire [`ERF_RETRY_IDX_W-1:0] retry_index;
  output reg step_push;
  output reg [`ERF_STEP_W-1:0] step_target;
  output reg cpl_push;
  output wire [255:0] cpl_record;
  output reg bad_job;

  localparam REQ_W = `ERF_DREQ_W;

  // piece of the event, decoded in stage 2
  wire piece_step = ev_kind[`ERF_DKIND_PIECE_STEP];
  wire piece_result = ev_kind[`ERF_DKIND_PIECE_RESULT];
  wire piece_rebuild = ev_kind[`ERF_DKIND_PIECE_REBUILD];

  assign rec_write = ev_valid && ev_kind[`ERF_DKIND_WRITES];

  // default commands, in the field order of the command vector
  wire [CMD_W-1:0] defaults = {
    // job actions
    6'd0,
    // read group
    1'b0,
    `ERF_KIND_PAGE,
    3'd0,
    2'd0,
    5'd0,
    5'd1,
    8'd0,
    `ERF_FOLD_BINS,
    1'b1,
    rec[`ERF_FREC_OFFSETS],
    rec[`ERF_FREC_BUF],
    rec[`ERF_FREC_WL],
    rec[`ERF_FREC_CHAN],
    rec[`ERF_FREC_DIE],
    rec[`ERF_FREC_CHAN],
    rec[`ERF_FREC_DIE],
    rec[`ERF_FREC_OFFSETS],
    rec[`ERF_FREC_NBUF],
    // RAID command
    1'b0,
    `ERF_RC_RELEASE,
    {MEMBER_W{1'b0}},
    {`ERF_BUDGET_W{1'b0}},
    // buffer setup
    1'b0,
    rec[`ERF_FREC_BUF],
    1'b1,
    1'b0,
    1'b0,
    // decode
    1'b0,
    rec[`ERF_FREC_BUF],
    rec[`ERF_FREC_BUF],
    `ERF_LLR_HARD,
    3'd1,
    !rec[`ERF_FREC_DECODED],
    1'b0,
    1'b0,
    {MEMBER_W{1'b0}},
    1'b0,
    rec[`ERF_FREC_DEFECT],
    1'b1,
    // single commands and the step target
    10'd0,
    {`ERF_STEP_W{1'b0}},
    2'd0
  };

  // A grant records the buffers, unless the step keeps those it holds, and checks the budget once more. A rerun is
  // checked again here, because reads of its first try may have issued after the check. The two pieces that take
  // grants see the granted record.
  wire granting = ev_kind[`ERF_DKIND_GRANTING];
  wire sweep_opcode = (rec[`ERF_FREC_OPCODE] == `ERF_OP_SWEEP);
  wire grant_fits = ev_kind[`ERF_DKIND_GRANT_FITS];
  wire grant_refused = granting && !grant_fits;
  reg [REC_W-1:0] granted;

  always @* begin
    granted = rec;
    if (granting) begin
      if (!rec[`ERF_FREC_BUF_VALID] && !sweep_opcode) begin
        granted[`ERF_FREC_BUF_VALID] = 1'b1;
        granted[`ERF_FREC_BUF] = ev_grant_buf0;
        granted[`ERF_FREC_NBUF_VALID] = ev_grant_two;
        granted[`ERF_FREC_NBUF] = ev_grant_buf1;
      end
      if (grant_fits) begin
        granted[`ERF_FREC_STEPS] = (rec[`ERF_FREC_STEPS] == 8'hFF) ? rec[`ERF_FREC_STEPS] : rec[`ERF_FREC_STEPS] + 8'd1;
        granted[`ERF_FREC_LAST_STEP] = rec[`ERF_FREC_STEP];
        granted[`ERF_FREC_ARRIVALS] = 5'd0;
      end
    end
  end

  // pieces
  wire [REC_W-1:0] step_rec;
  wire [CMD_W-1:0] step_commands;
  wire [REQ_W-1:0] step_requests;
  wire [`ERF_PHASE_W-1:0] result_phase;
  wire [`ERF_OFFSETS_W-1:0] result_offsets;
  wire result_slot;
  wire result_tally_valid;
  wire result_cal_valid;
  wire result_raid_final;
  wire result_write;
  wire result_write_pending;
  wire result_raid_release;
  wire result_bias;
  wire [REQ_W-1:0] result_requests;
  wire [`ERF_PHASE_W-1:0] rebuild_phase;
  wire rebuild_decoded;
  wire rebuild_raid_acc;
  wire rebuild_raid_fill;
  wire rebuild_raid_empty;
  wire rebuild_raid_final;
  wire [`ERF_RSLOT_W-1:0] rebuild_raid_slot0;
  wire [`ERF_RSLOT_W-1:0] rebuild_raid_slot1;
  wire [CMD_W-1:0] rebuild_commands;
  wire [REQ_W-1:0] rebuild_requests;
  wire end_retry_write;
  wire end_cpl_push;
  wire end_cpl_done;
  wire [REQ_W-1:0] end_requests;

  erf_flow_decide_step u_step (
      .is_job       (ev_kind[`ERF_DKIND_JOB]),
      .is_step      (ev_kind[`ERF_DKIND_STEP]),
      .is_grant     (ev_kind[`ERF_DKIND_GRANT]),
      .is_read_done (ev_kind[`ERF_DKIND_READ_DONE]),
      .is_fit       (ev_kind[`ERF_DKIND_FIT]),
      .in_step_wait (ev_kind[`ERF_DKIND_STEP_WAIT]),
      .in_wait_buf  (ev_kind[`ERF_DKIND_WAIT_BUF]),
      .in_reading   (ev_kind[`ERF_DKIND_READING]),
      .in_fitting   (ev_kind[`ERF_DKIND_FITTING]),
      .rerun_fits   (ev_kind[`ERF_DKIND_RERUN_FITS]),
      .ev_job       (ev_job),
      .ev_rd_status (ev_rd_status),
      .ev_step_index(ev_step_index),
      .ev_fit_offset(ev_fit_offset),
      .ev_fit_edge  (ev_fit_edge),
      .grant_refused(grant_refused),
      .rec          (granted),
      .step_word    (step_word),
      .step_ok      (step_ok),
      .oset         (oset),
      .retry        (retry),
      .reads_used   (reads_used),
      .plan_extend  (plan_extend),
      .plan_count   (plan_count),
      .plan_full    (plan_full),
      .plan_mask    (plan_mask),
      .retry_loaded (retry_loaded),
      .defaults     (defaults),
      .rec_next     (step_rec),
      .commands     (step_commands),
      .requests     (step_requests),
      .fit_offset   (fit_offset)
  );

  erf_flow_decide_result u_result (
      .is_llr            (ev_kind[`ERF_DKIND_LLR]),
      .is_decode         (ev_kind[`ERF_DKIND_DECODE]),
      .is_bias           (ev_kind[`ERF_DKIND_BIAS]),
      .in_calibrating    (ev_kind[`ERF_DKIND_CALIBRATING]),
      .in_decoding       (ev_kind[`ERF_DKIND_DECODING]),
      .in_biasing        (ev_kind[`ERF_DKIND_BIASING]),
      .ev_ghost          (ev_ghost),
      .ev_dd_converged   (ev_dd_converged),
      .ev_dd_crc_ok      (ev_dd_crc_ok),
      .ev_dd_early       (ev_dd_early),
      .ev_dd_slot        (ev_dd_slot),
      .ev_bias_offsets   (ev_bias_offsets),
      .rec               (rec),
      .defaults          (defaults),
      .phase_next        (result_phase),
      .offsets_next      (result_offsets),
      .slot_next         (result_slot),
      .tally_valid_next  (result_tally_valid),
      .cal_valid_next    (result_cal_valid),
      .raid_final_next   (result_raid_final),
      .write_next        (result_write),
      .write_pending_next(result_write_pending),
      .raid_release_next (result_raid_release),
      .bias_next         (result_bias),
      .requests          (result_requests)
  );

  erf_flow_decide_rebuild u_rebuild (
      .is_grant       (ev_kind[`ERF_DKIND_GRANT]),
      .is_raid        (ev_kind[`ERF_DKIND_RAID]),
      .is_read_done   (ev_kind[`ERF_DKIND_READ_DONE]),
      .is_decode      (ev_kind[`ERF_DKIND_DECODE]),
      .in_wait_buf    (ev_kind[`ERF_DKIND_WAIT_BUF]),
      .in_members     (ev_kind[`ERF_DKIND_MEMBERS]),
      .in_wait_raid   (ev_kind[`ERF_DKIND_WAIT_RAID]),
      .in_walk        (ev_kind[`ERF_DKIND_RAID_WALK]),
      .walk_fits      (ev_kind[`ERF_DKIND_WALK_FITS]),
      .other_decoding (ev_kind[`ERF_DKIND_OTHER_DECODING]),
      .ev_rd_status   (ev_rd_status),
      .ev_rd_slot     (ev_rd_slot),
      .ev_dd_folded   (ev_dd_folded),
      .ev_raid        (ev_raid),
      .grant_refused  (grant_refused),
      .rec            (granted),
      .retry          (retry),
      .retry_loaded   (retry_loaded),
      .defaults       (defaults),
      .phase_next     (rebuild_phase),
      .decoded_next   (rebuild_decoded),
      .raid_acc_next  (rebuild_raid_acc),
      .raid_fill_next (rebuild_raid_fill),
      .raid_empty_next(rebuild_raid_empty),
      .raid_final_next(rebuild_raid_final),
      .raid_slot0_next(rebuild_raid_slot0),
      .raid_slot1_next(rebuild_raid_slot1),
      .commands       (rebuild_commands),
      .requests       (rebuild_requests)
  );

  erf_flow_decide_end u_end (
      .is_budget_cut   (ev_kind[`ERF_DKIND_BUDGET_CUT]),
      .is_write_done   (ev_kind[`ERF_DKIND_WRITE_DONE]),
      .is_kill         (ev_kind[`ERF_DKIND_KILL]),
      .is_completion   (ev_kind[`ERF_DKIND_CPL]),
      .in_writing      (ev_kind[`ERF_DKIND_WRITING]),
      .in_active       (ev_kind[`ERF_DKIND_ACTIVE]),
      .ev_wr_ok        (ev_wr_ok),
      .ev_kill_abort   (ev_kill_abort),
      .rec             (rec),
      .reads_used      (reads_used),
      .retry_loaded    (retry_loaded),
      .defaults        (defaults),
      .retry_write_next(end_retry_write),
      .cpl_push_next   (end_cpl_push),
      .cpl_done_next   (end_cpl_done),
      .requests        (end_requests),
      .cpl_record      (cpl_record)
  );

  // exit requests
  reg [1:0] trace_request;
  reg [`ERF_TRC_W-1:0] trace_result0;
  reg [`ERF_TRC_W-1:0] trace_result1;
  reg end_request;
  reg [`ERF_OUT_W-1:0] end_outcome;
  reg [`ERF_REASON_W-1:0] end_reason;
  reg target_request;
  reg [4:0] target_step;
  reg escalate_request;
  reg drop_request;
  reg decode_request;
  reg [`ERF_LLR_SEL_W-1:0] decode_select;
  reg decode_neighbor;

  // A decode result of the context's own decode counts, and so does a stripe member once the decoder has folded it
  // in. The test stays off the pieces to keep it short.
  wire decode_counted = ev_kind[`ERF_DKIND_COUNTED];

  // trace entries of the event, with the count saturating at 255
  reg [15:0] trace_entries;
  reg [8:0] trace_total;


  // The step piece hands over a whole record, because a job event fills every field, and the others only the fields
  // and commands they change. The exits then run on the merged record in a fixed order. A piece asks for them only
  // where its own steps leave the fields they touch alone, so the order gives the record and commands the pieces
  // would have built in sequence.
  always @* begin
    rec_next = granted;
    `ERF_DCMD_FIELDS = defaults;
    if (piece_step) begin
      rec_next = step_rec;
      `ERF_DCMD_FIELDS = step_commands;
      `ERF_DREQ_FIELDS = step_requests;
    end else if (piece_result) begin
      rec_next[`ERF_FREC_PHASE] = result_phase;
      rec_next[`ERF_FREC_OFFSETS] = result_offsets;
      rec_next[`ERF_FREC_SLOT] = result_slot;
      rec_next[`ERF_FREC_TALLY_VALID] = result_tally_valid;
      rec_next[`ERF_FREC_CAL_VALID] = result_cal_valid;
      rec_next[`ERF_FREC_RAID_FINAL] = result_raid_final;
      write = result_write;
      act_write_pending = result_write_pending;
      raid_cmd = result_raid_release;
      bias = result_bias;
      `ERF_DREQ_FIELDS = result_requests;
    end else if (piece_rebuild) begin
      rec_next[`ERF_FREC_PHASE] = rebuild_phase;
      rec_next[`ERF_FREC_DECODED] = rebuild_decoded;
      rec_next[`ERF_FREC_RAID_ACC] = rebuild_raid_acc;
      rec_next[`ERF_FREC_RAID_FILL] = rebuild_raid_fill;
      rec_next[`ERF_FREC_RAID_EMPTY] = rebuild_raid_empty;
      rec_next[`ERF_FREC_RAID_FINAL] = rebuild_raid_final;
      rec_next[`ERF_FREC_RAID_SLOT0] = rebuild_raid_slot0;
      rec_next[`ERF_FREC_RAID_SLOT1] = rebuild_raid_slot1;
      `ERF_DCMD_FIELDS = rebuild_commands;
      `ERF_DREQ_FIELDS = rebuild_requests;
    end else begin
      retry_write = end_retry_write;
      cpl_push = end_cpl_push;
      act_cpl_done = end_cpl_done;
      `ERF_DREQ_FIELDS = end_requests;
    end

    // a refused grant ends the job before either piece acts on it
    if (grant_refused) begin
      trace_request[0] = 1'b1;
      trace_result0 = `ERF_TRC_BUDGET;
      end_request = 1'b1;
      end_outcome = `ERF_OUT_UNCORR;
      end_reason = `ERF_RSN_BUDGET;
    end

    // a target past the program's end, and an escalation without a RAID step, end the job
    if (target_request && (target_step == `ERF_FAIL_END)) begin
      end_request = 1'b1;
      end_outcome = `ERF_OUT_UNCORR;
      end_reason  = `ERF_RSN_EXHAUSTED;
    end
    if (escalate_request && !raid_step_valid) begin
      end_request = 1'b1;
      end_outcome = `ERF_OUT_UNCORR;
      end_reason  = `ERF_RSN_DEAD_DIE;
    end

    // iterations, correction counts and the first syndrome weight of a decode result
    if (decode_counted) begin
      rec_next[`ERF_FREC_ITERS] = ev_dd_iters;
      rec_next[`ERF_FREC_CNT01] = ev_dd_cnt01;
      rec_next[`ERF_FREC_CNT10] = ev_dd_cnt10;
      rec_next[`ERF_FREC_DECODES] = (rec[`ERF_FREC_DECODES] == 8'hFF) ? rec[`ERF_FREC_DECODES] :
          rec[`ERF_FREC_DECODES] + 8'd1;
      if (!rec[`ERF_FREC_WEIGHT_VALID]) begin
        rec_next[`ERF_FREC_WEIGHT_VALID] = 1'b1;
        rec_next[`ERF_FREC_WEIGHT] = ev_dd_weight;
      end
    end

    // buffers back to the allocator
    if (drop_request || (escalate_request && raid_step_valid)) begin
      if (rec_next[`ERF_FREC_BUF_VALID] || rec_next[`ERF_FREC_NBUF_VALID]) begin
        alloc_release = 1'b1;
      end
      rec_next[`ERF_FREC_BUF_VALID]   = 1'b0;
      rec_next[`ERF_FREC_NBUF_VALID]  = 1'b0;
      rec_next[`ERF_FREC_HELD_READS]  = 3'd0;
      rec_next[`ERF_FREC_TALLY_VALID] = 1'b0;
      rec_next[`ERF_FREC_CAL_VALID]   = 1'b0;
    end

    // decode start
    if (decode_request) begin
      decode = 1'b1;
      decode_llr_sel = decode_select;
      decode_buf = rec_next[`ERF_FREC_BUF];
      decode_nbuf = (decode_neighbor && rec_next[`ERF_FREC_NBUF_VALID]) ? rec_next[`ERF_FREC_NBUF] :
          rec_next[`ERF_FREC_BUF];
      decode_reads = rec_next[`ERF_FREC_HELD_READS];
      rec_next[`ERF_FREC_DECODED] = 1'b1;
      rec_next[`ERF_FREC_TALLY_NEIGHBOR] = decode_neighbor;
      rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_DECODING;
    end

    // trace entries
    trace_entries = trace_request[1] ? {rec_next[`ERF_FREC_STEP], trace_result0, rec_next[`ERF_FREC_STEP], trace_result1} :
        {8'd0, rec_next[`ERF_FREC_STEP], trace_result0};
    trace_total = {1'b0, rec_next[`ERF_FREC_TRACE_COUNT]} + {7'd0, trace_request[1], trace_request[0] && !trace_request[1]};
    if (trace_request[0]) begin
      rec_next[`ERF_FREC_TRACE] = trace_request[1] ? {rec_next[`ERF_FREC_TRACE] << (2 * `ERF_TRACE_ENTRY_W)} | {48'd0, trace_entries} :
          {rec_next[`ERF_FREC_TRACE] << `ERF_TRACE_ENTRY_W} | {48'd0, trace_entries};
      rec_next[`ERF_FREC_TRACE_COUNT] = trace_total[8] ? 8'hFF : trace_total[7:0];
    end

    // The dead-die escalation jumps to the program's first RAID step. The jump leaves the step early, so every read
    // and decode still out for it goes stale.
    if (escalate_request && raid_step_valid) begin
      act_gen_inc = 1'b1;
      step_push = 1'b1;
      step_target = raid_step_index;
      rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_STEP_WAIT;
    end else if (target_request && !end_request) begin
      step_push = 1'b1;
      step_target = target_step[`ERF_STEP_W-1:0];
      rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_STEP_WAIT;
    end

    // job end
    if (end_request) begin
      rec_next[`ERF_FREC_OUTCOME] = end_outcome;
      rec_next[`ERF_FREC_REASON] = end_reason;
      rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_DONE;
      rec_next[`ERF_FREC_BUF_VALID] = 1'b0;
      rec_next[`ERF_FREC_NBUF_VALID] = 1'b0;
      act_end = 1'b1;
      act_gen_inc = 1'b1;
      alloc_release = 1'b1;
      alloc_request = 1'b0;
      step_push = 1'b0;
    end
  end


  // fields that every piece leaves at the record's value
  assign gen_next = act_gen_inc ? ev_gen_stepped : ev_gen;
  assign retry_index = {rec[`ERF_FREC_CHAN], rec[`ERF_FREC_DIE], rec[`ERF_FREC_PLANE], rec[`ERF_FREC_PTYPE]};
  assign raid_acc = rec[`ERF_FREC_RAID_ACC];
  assign decode_iter_limit = rec[`ERF_FREC_ITER];
  assign decode_acc = rec[`ERF_FREC_RAID_ACC];
  assign write_gen = ev_gen;
  assign fit_step = rec[`ERF_FREC_SWEEP_STEP];

endmodule
