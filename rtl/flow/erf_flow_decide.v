// Decision stage of the flow sequencer's step engine.
// It takes one event with its context record, step word, read plan and table values, all registered, and returns the
// new record and every command the event gives rise to. Every reading step starts from a buffer grant, also when it
// keeps the buffers it holds, so a buffer is only ever set up once it is quiet. Ending a job and leaving a step early
// both step the generation, and only a rerun keeps the context's buffers while doing so.
module erf_flow_decide (
    ev_valid,
    ev_type,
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
    setup_total,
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
    llr_neighbor,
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

  localparam G = `ERF_GEN_W;
  localparam REC_W = `ERF_FREC_W;
  localparam MEMBER_W = `ERF_MEMBER_W;
  localparam SLOT_W = `ERF_RSLOT_W;

  input wire ev_valid;
  input wire [`ERF_EV_W-1:0] ev_type;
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
  input wire [`ERF_STEP_W-1:0] ev_step_index;
  input wire ev_kill_abort;
  input wire [`ERF_OFFSET_W-1:0] ev_fit_offset;
  input wire ev_fit_edge;
  // plane and page type of a member only address its retry state, which stage 1 reads
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [`ERF_FRAID_W-1:0] ev_raid;
  /* verilator lint_on UNUSEDSIGNAL */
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
  output reg rec_write;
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
  output reg raid_acc;
  output reg [MEMBER_W-1:0] raid_index;
  output reg [`ERF_BUDGET_W-1:0] raid_left;
  output reg buf_setup;
  output reg [`ERF_BUF_W-1:0] setup_buf;
  output reg setup_clear;
  output reg [2:0] setup_total;
  output reg setup_neighbor;
  output reg setup_ones;
  output reg decode;
  output reg [`ERF_BUF_W-1:0] decode_buf;
  output reg [`ERF_BUF_W-1:0] decode_nbuf;
  output reg [`ERF_LLR_SEL_W-1:0] decode_llr_sel;
  output reg [2:0] decode_reads;
  output reg [`ERF_ITER_W-1:0] decode_iter_limit;
  output reg decode_first;
  output reg decode_member;
  output reg decode_parity;
  output reg decode_acc;
  output reg [MEMBER_W-1:0] decode_index;
  output reg decode_src_acc;
  output reg [1:0] decode_defect;
  output reg decode_output;
  output reg write;
  output reg [G-1:0] write_gen;
  output reg bias;
  output reg alloc_request;
  output reg alloc_two;
  output reg alloc_keep;
  output reg alloc_release;
  output reg fit_request;
  output reg [`ERF_OFFSET_W-1:0] fit_offset;
  output reg [7:0] fit_step;
  output reg llr_request;
  output reg llr_neighbor;
  output reg retry_write;
  output wire [`ERF_RETRY_IDX_W-1:0] retry_index;
  output reg step_push;
  output reg [`ERF_STEP_W-1:0] step_target;
  output reg cpl_push;
  output reg [255:0] cpl_record;
  output reg bad_job;

  localparam OW = `ERF_OFFSET_W;

  // Tasks read the record only through rec_next, which the decision block writes, so simulation and the netlist
  // see the same inputs.
  wire [`ERF_OP_W-1:0] opcode = rec[`ERF_FREC_OPCODE];
  wire [3:0] sweep_left = rec[`ERF_FREC_SWEEP_LEFT];
  wire [5:0] full_count = rec[`ERF_FREC_FULL];
  wire [`ERF_BUDGET_W-1:0] rec_budget = rec[`ERF_FREC_BUDGET];
  wire [`ERF_PHASE_W-1:0] phase = rec[`ERF_FREC_PHASE];
  wire [7:0] decodes = rec[`ERF_FREC_DECODES];
  wire [4:0] arrivals_next = rec[`ERF_FREC_ARRIVALS] + 5'd1;
  wire last_arrival = (arrivals_next == rec[`ERF_FREC_EXPECTED]);

  // landing slot of a read or decode result
  reg [SLOT_W-1:0] rd_slot;
  reg dd_which;

  assign gen_next = ev_gen + {{(G - 1) {1'b0}}, act_gen_inc};
  assign retry_index = {
    rec[`ERF_FREC_CHAN], rec[`ERF_FREC_DIE], rec[`ERF_FREC_PLANE], rec[`ERF_FREC_PTYPE]
  };

  // budget left for a number of reads
  function fits;
    input [`ERF_BUDGET_W-1:0] used;
    input [5:0] count;
    input [`ERF_BUDGET_W-1:0] budget;
    begin
      fits = ({1'b0, used} + {1'b0, count}) <= {1'b0, budget};
    end
  endfunction

  // one threshold's offset
  function [OW-1:0] offset_of;
    input [`ERF_OFFSETS_W-1:0] offsets;
    input [1:0] threshold;
    begin
      case (threshold)
        2'd0: offset_of = offsets[0*OW+:OW];
        2'd1: offset_of = offsets[1*OW+:OW];
        2'd2: offset_of = offsets[2*OW+:OW];
        default: offset_of = offsets[3*OW+:OW];
      endcase
    end
  endfunction

  // lowest threshold still to sweep
  // only thresholds 0 to 2 are ever swept
  function [1:0] first_threshold;
    /* verilator lint_off UNUSEDSIGNAL */
    input [3:0] left;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      if (left[0]) begin
        first_threshold = 2'd0;
      end else if (left[1]) begin
        first_threshold = 2'd1;
      end else begin
        first_threshold = 2'd2;
      end
    end
  endfunction

  // read level of a page type's threshold
  function [2:0] level_of;
    input [`ERF_PTYPE_W-1:0] ptype;
    input [1:0] threshold;
    begin
      case (ptype)
        2'd0: level_of = (threshold == 2'd0) ? 3'd1 : 3'd5;
        2'd1: level_of = (threshold == 2'd0) ? 3'd2 : ((threshold == 2'd1) ? 3'd4 : 3'd6);
        default: level_of = (threshold == 2'd0) ? 3'd3 : 3'd7;
      endcase
    end
  endfunction

  // step after a given one
  function [4:0] step_after;
    input [`ERF_STEP_W-1:0] step;
    begin
      step_after = {1'b0, step} + 5'd1;
    end
  endfunction

  // static table of a read count
  function [`ERF_LLR_SEL_W-1:0] table_of;
    input [2:0] reads;
    begin
      case (reads)
        3'd3: table_of = `ERF_LLR_SOFT3;
        3'd5: table_of = `ERF_LLR_SOFT5;
        3'd7: table_of = `ERF_LLR_SOFT7;
        default: table_of = `ERF_LLR_HARD;
      endcase
    end
  endfunction

  // job end, the common exit
  task end_job;
    input [`ERF_OUT_W-1:0] outcome;
    input [`ERF_REASON_W-1:0] reason;
    begin
      rec_next[`ERF_FREC_OUTCOME] = outcome;
      rec_next[`ERF_FREC_REASON] = reason;
      rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_DONE;
      rec_next[`ERF_FREC_BUF_VALID] = 1'b0;
      rec_next[`ERF_FREC_NBUF_VALID] = 1'b0;
      act_end = 1'b1;
      act_gen_inc = 1'b1;
      alloc_release = 1'b1;
      alloc_request = 1'b0;
      step_push = 1'b0;
    end
  endtask

  // buffers and what they hold go back to the allocator
  task drop_buffers;
    begin
      if (rec_next[`ERF_FREC_BUF_VALID] || rec_next[`ERF_FREC_NBUF_VALID]) begin
        alloc_release = 1'b1;
      end
      rec_next[`ERF_FREC_BUF_VALID] = 1'b0;
      rec_next[`ERF_FREC_NBUF_VALID] = 1'b0;
      rec_next[`ERF_FREC_HELD_READS] = 3'd0;
      rec_next[`ERF_FREC_TALLY_VALID] = 1'b0;
      rec_next[`ERF_FREC_CAL_VALID] = 1'b0;
    end
  endtask

  // early exit from a step that the job survives
  task leave_step;
    begin
      drop_buffers;
      act_gen_inc = 1'b1;
    end
  endtask

  task trace;
    input [`ERF_TRC_W-1:0] result;
    begin
      rec_next[`ERF_FREC_TRACE] = {rec_next[`ERF_FREC_TRACE] << `ERF_TRACE_ENTRY_W} |
          {56'd0, rec_next[`ERF_FREC_STEP], result};
      rec_next[`ERF_FREC_TRACE_COUNT] = rec_next[`ERF_FREC_TRACE_COUNT] +
          {7'd0, rec_next[`ERF_FREC_TRACE_COUNT] != 8'hFF};
    end
  endtask

  task take_target;
    input [4:0] target;
    begin
      if (target == `ERF_FAIL_END) begin
        end_job(`ERF_OUT_UNCORR, `ERF_RSN_EXHAUSTED);
      end else begin
        step_push = 1'b1;
        step_target = target[`ERF_STEP_W-1:0];
        rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_STEP_WAIT;
      end
    end
  endtask

  // A dead-die escalation jumps to the program's first RAID step, or ends the job when it has none. The jump leaves
  // the step early, so every read and decode still out for it goes stale.
  task escalate;
    input raid_present;
    input [`ERF_STEP_W-1:0] raid_step;
    begin
      if (raid_present) begin
        drop_buffers;
        act_gen_inc = 1'b1;
        step_push = 1'b1;
        step_target = raid_step;
        rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_STEP_WAIT;
      end else begin
        end_job(`ERF_OUT_UNCORR, `ERF_RSN_DEAD_DIE);
      end
    end
  endtask

  // Held buffers are asked for again, so the grant waits until they are quiet and free of the decoder.
  task ask_buffers;
    input two;
    input keep;
    begin
      if (!keep) begin
        drop_buffers;
      end
      alloc_request = 1'b1;
      alloc_two = two;
      alloc_keep = keep;
      rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_WAIT_BUF;
    end
  endtask

  task count_start;
    begin
      rec_next[`ERF_FREC_STEPS] = (rec_next[`ERF_FREC_STEPS] == 8'hFF) ? rec_next[`ERF_FREC_STEPS] :
          rec_next[`ERF_FREC_STEPS] + 8'd1;
      rec_next[`ERF_FREC_LAST_STEP] = rec_next[`ERF_FREC_STEP];
    end
  endtask

  // 16 level senses of the lowest threshold left
  task sweep_group;
    reg [1:0] threshold;
    begin
      threshold = first_threshold(rec_next[`ERF_FREC_SWEEP_LEFT]);
      read_group = 1'b1;
      group_kind = `ERF_KIND_LEVEL;
      group_level = level_of(rec_next[`ERF_FREC_PTYPE], threshold);
      group_series = 2'd2;
      group_count = 5'd16;
      group_delta = rec_next[`ERF_FREC_SWEEP_STEP];
      group_offsets = {{(`ERF_OFFSETS_W - OW) {1'b0}}, offset_of(rec_next[`ERF_FREC_OFFSETS], threshold)};
      group_fold = `ERF_FOLD_SWEEP;
      group_own_page = 1'b0;
      rec_next[`ERF_FREC_ARRIVALS] = 5'd0;
      rec_next[`ERF_FREC_EXPECTED] = 5'd16;
      rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_READING;
    end
  endtask

  task start_decode;
    input [`ERF_LLR_SEL_W-1:0] select;
    input neighbor;
    begin
      decode = 1'b1;
      decode_llr_sel = select;
      decode_buf = rec_next[`ERF_FREC_BUF];
      decode_nbuf = (neighbor && rec_next[`ERF_FREC_NBUF_VALID]) ? rec_next[`ERF_FREC_NBUF] : rec_next[`ERF_FREC_BUF];
      decode_reads = rec_next[`ERF_FREC_HELD_READS];
      rec_next[`ERF_FREC_DECODED] = 1'b1;
      rec_next[`ERF_FREC_TALLY_NEIGHBOR] = neighbor;
      rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_DECODING;
    end
  endtask

  task start_step;
    input [`ERF_STEP_W-1:0] index;
    input fits_step;
    input [63:0] word;
    input word_ok;
    input [`ERF_OFFSETS_W-1:0] set_offsets;
    input extend;
    input [4:0] count;
    input [5:0] full;
    input [3:0] sweep_mask;
    input [`ERF_BUDGET_W-1:0] used;
    begin
      rec_next[`ERF_FREC_STEP] = index;
      rec_next[`ERF_FREC_STEP_WORD] = word;
      rec_next[`ERF_FREC_RERUN] = 1'b0;
      rec_next[`ERF_FREC_FIRST] = 3'd0;
      rec_next[`ERF_FREC_CLEAR] = 1'b1;
      rec_next[`ERF_FREC_EXPECTED] = count;
      rec_next[`ERF_FREC_FULL] = full;
      rec_next[`ERF_FREC_ARRIVALS] = 5'd0;
      if (!word_ok) begin
        bad_job = 1'b1;
        end_job(`ERF_OUT_BAD_JOB, `ERF_RSN_BAD_STEP);
      end else if (word[`ERF_STEP_OPCODE] == `ERF_OP_END) begin
        end_job(`ERF_OUT_UNCORR, `ERF_RSN_EXHAUSTED);
      end else if (word[`ERF_STEP_OPCODE] == `ERF_OP_LLR_CAL) begin
        // without a decoded buffer the step is not started and leaves no trace
        if (rec_next[`ERF_FREC_BUF_VALID] && rec_next[`ERF_FREC_TALLY_VALID]) begin
          count_start;
          llr_request = 1'b1;
          rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_CALIBRATING;
        end else begin
          take_target(word[`ERF_STEP_FAIL_TGT]);
        end
      end else if (word[`ERF_STEP_OPCODE] == `ERF_OP_RAID) begin
        // The RAID unit checks the stripe map and the budget, then queues the rebuild for an accumulator.
        drop_buffers;
        raid_cmd = 1'b1;
        raid_kind = `ERF_RC_REBUILD;
        raid_left = rec_next[`ERF_FREC_BUDGET] - used;
        rec_next[`ERF_FREC_RAID_FINAL] = 1'b0;
        rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_WAIT_RAID;
      end else if (!fits_step) begin
        trace(`ERF_TRC_BUDGET);
        end_job(`ERF_OUT_UNCORR, `ERF_RSN_BUDGET);
      end else begin
        rec_next[`ERF_FREC_TALLY_VALID] = 1'b0;
        case (word[`ERF_STEP_OPCODE])
          `ERF_OP_HARD: begin
            if (!word[`ERF_STEP_ADAPTIVE]) begin
              rec_next[`ERF_FREC_OFFSETS] = set_offsets;
            end
            rec_next[`ERF_FREC_CENTER] = rec_next[`ERF_FREC_OFFSETS];
            rec_next[`ERF_FREC_HELD_DELTA] = 8'd0;
            rec_next[`ERF_FREC_HELD_READS] = 3'd0;
            ask_buffers(1'b0, rec_next[`ERF_FREC_BUF_VALID]);
          end
          `ERF_OP_SOFT: begin
            if (extend) begin
              rec_next[`ERF_FREC_FIRST] = rec_next[`ERF_FREC_HELD_READS];
              rec_next[`ERF_FREC_CLEAR] = 1'b0;
            end else begin
              rec_next[`ERF_FREC_CENTER] = rec_next[`ERF_FREC_OFFSETS];
            end
            rec_next[`ERF_FREC_HELD_DELTA] = word[`ERF_STEP_DELTA];
            rec_next[`ERF_FREC_HELD_READS] = 3'd0;
            ask_buffers(1'b0, rec_next[`ERF_FREC_BUF_VALID]);
          end
          `ERF_OP_SWEEP: begin
            rec_next[`ERF_FREC_SWEEP_MASK] = sweep_mask;
            rec_next[`ERF_FREC_SWEEP_LEFT] = sweep_mask;
            rec_next[`ERF_FREC_SWEEP_NEW] = rec_next[`ERF_FREC_OFFSETS];
            rec_next[`ERF_FREC_SWEEP_EDGE] = 1'b0;
            rec_next[`ERF_FREC_EXPECTED] = 5'd16;
            drop_buffers;
            ask_buffers(1'b0, 1'b1);
          end
          default: begin
            ask_buffers(1'b1, 1'b0);
          end
        endcase
      end
    end
  endtask

  // A rebuild lands its members in two slots, one per landing buffer. Each round fills the slots one RAID unit
  // answer at a time, a failed member again and otherwise the next member of the walk, then reads them together.
  task raid_ask;
    input [`ERF_RC_W-1:0] kind;
    input which;
    input [MEMBER_W-1:0] index;
    begin
      raid_cmd = 1'b1;
      raid_kind = kind;
      raid_index = index;
      rec_next[`ERF_FREC_RAID_FILL] = which;
      rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_RAID_WALK;
    end
  endtask

  task raid_fill;
    input from_second;
    reg [SLOT_W-1:0] slot0;
    reg [SLOT_W-1:0] slot1;
    reg asked;
    begin
      slot0 = rec_next[`ERF_FREC_RAID_SLOT0];
      slot1 = rec_next[`ERF_FREC_RAID_SLOT1];
      asked = 1'b0;
      if (!from_second) begin
        if (slot0[`ERF_RSLOT_STATE] == `ERF_RSTATE_FAILED) begin
          raid_ask(`ERF_RC_REPEAT, 1'b0, slot0[`ERF_RSLOT_INDEX]);
          asked = 1'b1;
        end else if (!rec_next[`ERF_FREC_RAID_EMPTY]) begin
          raid_ask(`ERF_RC_NEXT, 1'b0, {MEMBER_W{1'b0}});
          asked = 1'b1;
        end else begin
          slot0[`ERF_RSLOT_STATE] = `ERF_RSTATE_EMPTY;
          rec_next[`ERF_FREC_RAID_SLOT0] = slot0;
        end
      end
      if (!asked) begin
        if (slot1[`ERF_RSLOT_STATE] == `ERF_RSTATE_FAILED) begin
          raid_ask(`ERF_RC_REPEAT, 1'b1, slot1[`ERF_RSLOT_INDEX]);
        end else if (!rec_next[`ERF_FREC_RAID_EMPTY]) begin
          raid_ask(`ERF_RC_NEXT, 1'b1, {MEMBER_W{1'b0}});
        end else begin
          slot1[`ERF_RSLOT_STATE] = `ERF_RSTATE_EMPTY;
          rec_next[`ERF_FREC_RAID_SLOT1] = slot1;
          raid_post;
        end
      end
    end
  endtask

  // reads of a filled round, or the rebuilt decode once no member is left
  task raid_post;
    reg [SLOT_W-1:0] slot0;
    reg [SLOT_W-1:0] slot1;
    reg pend0;
    reg pend1;
    begin
      slot0 = rec_next[`ERF_FREC_RAID_SLOT0];
      slot1 = rec_next[`ERF_FREC_RAID_SLOT1];
      pend0 = (slot0[`ERF_RSLOT_STATE] == `ERF_RSTATE_PENDING);
      pend1 = (slot1[`ERF_RSLOT_STATE] == `ERF_RSTATE_PENDING);
      if (pend0 || pend1) begin
        read_group = 1'b1;
        group_kind = `ERF_KIND_PAGE;
        group_fold = `ERF_FOLD_MEMBER;
        group_own_page = 1'b1;
        group_series = (pend0 && pend1) ? 2'd3 : 2'd0;
        group_first = pend0 ? 5'd0 : 5'd1;
        group_count = (pend0 && pend1) ? 5'd2 : 5'd1;
        group_offsets = pend0 ? slot0[`ERF_RSLOT_OFFSETS] : slot1[`ERF_RSLOT_OFFSETS];
        group_chan = pend0 ? slot0[`ERF_RSLOT_CHAN] : slot1[`ERF_RSLOT_CHAN];
        group_die = pend0 ? slot0[`ERF_RSLOT_DIE] : slot1[`ERF_RSLOT_DIE];
        group_buf = pend0 ? rec_next[`ERF_FREC_BUF] : rec_next[`ERF_FREC_NBUF];
        group_chan1 = slot1[`ERF_RSLOT_CHAN];
        group_die1 = slot1[`ERF_RSLOT_DIE];
        group_offsets1 = slot1[`ERF_RSLOT_OFFSETS];
        group_buf1 = rec_next[`ERF_FREC_NBUF];
        if (pend0) begin
          slot0[`ERF_RSLOT_STATE] = `ERF_RSTATE_READING;
        end
        if (pend1) begin
          slot1[`ERF_RSLOT_STATE] = `ERF_RSTATE_READING;
        end
        rec_next[`ERF_FREC_RAID_SLOT0] = slot0;
        rec_next[`ERF_FREC_RAID_SLOT1] = slot1;
        rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_RAID_ROUND;
      end else begin
        // every surviving member is folded in, so the landing buffers go back
        drop_buffers;
        rec_next[`ERF_FREC_RAID_FINAL] = 1'b1;
        rec_next[`ERF_FREC_DECODED] = 1'b1;
        decode = 1'b1;
        decode_src_acc = 1'b1;
        decode_llr_sel = `ERF_LLR_RAID;
        decode_reads = 3'd1;
        decode_defect = 2'd0;
        decode_first = 1'b0;
        rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_DECODING;
      end
    end
  endtask

  // hard decode of one landed member, checked and then folded by the decoder
  task raid_decode;
    input which;
    reg [SLOT_W-1:0] slot;
    begin
      slot = which ? rec_next[`ERF_FREC_RAID_SLOT1] : rec_next[`ERF_FREC_RAID_SLOT0];
      decode = 1'b1;
      decode_llr_sel = `ERF_LLR_HARD;
      decode_buf = which ? rec_next[`ERF_FREC_NBUF] : rec_next[`ERF_FREC_BUF];
      decode_nbuf = decode_buf;
      decode_reads = 3'd1;
      decode_first = 1'b0;
      decode_member = 1'b1;
      decode_parity = slot[`ERF_RSLOT_PARITY];
      decode_index = slot[`ERF_RSLOT_INDEX];
      decode_defect = 2'd0;
      decode_output = !slot[`ERF_RSLOT_PARITY];
      rec_next[`ERF_FREC_DECODED] = 1'b1;
      slot[`ERF_RSLOT_STATE] = `ERF_RSTATE_DECODING;
      if (which) begin
        rec_next[`ERF_FREC_RAID_SLOT1] = slot;
      end else begin
        rec_next[`ERF_FREC_RAID_SLOT0] = slot;
      end
    end
  endtask

  // a member that fails a second time ends the job
  task raid_failed;
    input which;
    reg [SLOT_W-1:0] slot;
    begin
      slot = which ? rec_next[`ERF_FREC_RAID_SLOT1] : rec_next[`ERF_FREC_RAID_SLOT0];
      if (slot[`ERF_RSLOT_FAILED]) begin
        trace(`ERF_TRC_MEMBER_FAIL);
        end_job(`ERF_OUT_UNCORR, `ERF_RSN_RAID_MEMBER);
      end else begin
        slot[`ERF_RSLOT_STATE] = `ERF_RSTATE_FAILED;
        slot[`ERF_RSLOT_FAILED] = 1'b1;
        if (which) begin
          rec_next[`ERF_FREC_RAID_SLOT1] = slot;
        end else begin
          rec_next[`ERF_FREC_RAID_SLOT0] = slot;
        end
      end
    end
  endtask

  // The context keeps at most one decode in the decoder's queue, so a landed member waits for its partner's result.
  // A round ends when neither slot has a read or decode out.
  task raid_settle;
    reg [`ERF_RSTATE_W-1:0] state0;
    reg [`ERF_RSTATE_W-1:0] state1;
    begin
      if (!act_end) begin
        state0 = rec_next[`ERF_FREC_RAID_STATE0];
        state1 = rec_next[`ERF_FREC_RAID_STATE1];
        if ((state0 != `ERF_RSTATE_DECODING) && (state1 != `ERF_RSTATE_DECODING)) begin
          if (state0 == `ERF_RSTATE_READ_IN) begin
            raid_decode(1'b0);
          end else if (state1 == `ERF_RSTATE_READ_IN) begin
            raid_decode(1'b1);
          end
        end
        state0 = rec_next[`ERF_FREC_RAID_STATE0];
        state1 = rec_next[`ERF_FREC_RAID_STATE1];
        if ((state0 != `ERF_RSTATE_READING) && (state0 != `ERF_RSTATE_READ_IN) &&
            (state0 != `ERF_RSTATE_DECODING) && (state1 != `ERF_RSTATE_READING) &&
            (state1 != `ERF_RSTATE_READ_IN) && (state1 != `ERF_RSTATE_DECODING)) begin
          raid_fill(1'b0);
        end
      end
    end
  endtask

  // a RAID unit answer: the rebuild's accumulator or a refusal, or the member for a slot
  task raid_event;
    input [`ERF_FRAID_W-1:`ERF_FRAID_PARITY] answer;
    input [`ERF_PHASE_W-1:0] now;
    input [`ERF_BUDGET_W-1:0] used;
    input [`ERF_BUDGET_W-1:0] budget;
    input offsets_loaded;
    input [`ERF_OFFSETS_W-1:0] offsets;
    reg which;
    reg [SLOT_W-1:0] slot;
    reg planned;
    begin
      which = rec_next[`ERF_FREC_RAID_FILL];
      slot = which ? rec_next[`ERF_FREC_RAID_SLOT1] : rec_next[`ERF_FREC_RAID_SLOT0];
      planned = which && (rec_next[`ERF_FREC_RAID_STATE0] == `ERF_RSTATE_PENDING);
      if (!answer[`ERF_FRAID_MEMBER]) begin
        if (now == `ERF_PHASE_WAIT_RAID) begin
          case (answer[`ERF_FRAID_ANSWER])
            `ERF_RA_READY: begin
              rec_next[`ERF_FREC_RAID_ACC] = answer[`ERF_FRAID_ACC];
              ask_buffers(1'b1, 1'b0);
            end
            `ERF_RA_BUDGET: begin
              trace(`ERF_TRC_BUDGET);
              end_job(`ERF_OUT_UNCORR, `ERF_RSN_BUDGET);
            end
            `ERF_RA_NOT_IN_GROUP: begin
              bad_job = 1'b1;
              end_job(`ERF_OUT_BAD_JOB, `ERF_RSN_NOT_IN_GROUP);
            end
            default: begin
              trace(`ERF_TRC_MEMBER_FAIL);
              end_job(`ERF_OUT_UNCORR, `ERF_RSN_RAID_MEMBER);
            end
          endcase
        end
      end else if (now == `ERF_PHASE_RAID_WALK) begin
        if (answer[`ERF_FRAID_NONE]) begin
          rec_next[`ERF_FREC_RAID_EMPTY] = 1'b1;
          slot[`ERF_RSLOT_STATE] = `ERF_RSTATE_EMPTY;
        end else if (!fits(used, {5'd0, planned} + 6'd1, budget)) begin
          trace(`ERF_TRC_MEMBER_FAIL);
          end_job(`ERF_OUT_UNCORR, `ERF_RSN_RAID_MEMBER);
        end else begin
          slot[`ERF_RSLOT_FAILED] = (slot[`ERF_RSLOT_STATE] == `ERF_RSTATE_FAILED);
          slot[`ERF_RSLOT_STATE] = `ERF_RSTATE_PENDING;
          slot[`ERF_RSLOT_INDEX] = answer[`ERF_FRAID_INDEX];
          slot[`ERF_RSLOT_CHAN] = answer[`ERF_FRAID_CHAN];
          slot[`ERF_RSLOT_DIE] = answer[`ERF_FRAID_DIE];
          slot[`ERF_RSLOT_PARITY] = answer[`ERF_FRAID_PARITY];
          slot[`ERF_RSLOT_OFFSETS] = offsets_loaded ? offsets : {`ERF_OFFSETS_W{1'b0}};
          buf_setup = 1'b1;
          setup_buf = which ? rec_next[`ERF_FREC_NBUF] : rec_next[`ERF_FREC_BUF];
          setup_clear = 1'b1;
          setup_total = 3'd1;
        end
        if (!act_end) begin
          if (which) begin
            rec_next[`ERF_FREC_RAID_SLOT1] = slot;
            raid_post;
          end else begin
            rec_next[`ERF_FREC_RAID_SLOT0] = slot;
            raid_fill(1'b1);
          end
        end
      end
    end
  endtask

  // reads of the step, once its buffers are granted
  task post_reads;
    begin
      count_start;
      rec_next[`ERF_FREC_ARRIVALS] = 5'd0;
      case (rec_next[`ERF_FREC_OPCODE])
        `ERF_OP_HARD, `ERF_OP_SOFT: begin
          buf_setup = 1'b1;
          setup_buf = rec_next[`ERF_FREC_BUF];
          setup_clear = rec_next[`ERF_FREC_CLEAR];
          setup_total = (rec_next[`ERF_FREC_OPCODE] == `ERF_OP_SOFT) ? rec_next[`ERF_FREC_READS] : 3'd1;
          read_group = 1'b1;
          group_series = (rec_next[`ERF_FREC_OPCODE] == `ERF_OP_SOFT) ? 2'd1 : 2'd0;
          group_first = {2'd0, rec_next[`ERF_FREC_FIRST]};
          group_count = rec_next[`ERF_FREC_EXPECTED];
          group_delta = rec_next[`ERF_FREC_DELTA];
          group_offsets = rec_next[`ERF_FREC_CENTER];
          group_buf = rec_next[`ERF_FREC_BUF];
          rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_READING;
        end
        `ERF_OP_NEIGHBOR: begin
          buf_setup = 1'b1;
          setup_buf = rec_next[`ERF_FREC_NBUF];
          setup_neighbor = 1'b1;
          setup_ones = (rec_next[`ERF_FREC_EXPECTED] == 5'd0);
          if (rec_next[`ERF_FREC_EXPECTED] == 5'd0) begin
            trace(`ERF_TRC_READ_OK);
            take_target(step_after(rec_next[`ERF_FREC_STEP]));
          end else begin
            read_group = 1'b1;
            group_kind = `ERF_KIND_LEVEL;
            group_level = 3'd4;
            group_offsets = {`ERF_OFFSETS_W{1'b0}};
            group_buf = rec_next[`ERF_FREC_NBUF];
            group_wl = rec_next[`ERF_FREC_WL] + 1'b1;
            group_fold = `ERF_FOLD_NEIGHBOR;
            group_own_page = 1'b0;
            rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_READING;
          end
        end
        `ERF_OP_RAID: begin
          rec_next[`ERF_FREC_RAID_EMPTY] = 1'b0;
          rec_next[`ERF_FREC_RAID_SLOT0] = {SLOT_W{1'b0}};
          rec_next[`ERF_FREC_RAID_SLOT1] = {SLOT_W{1'b0}};
          raid_fill(1'b0);
        end
        default: begin
          if (rec_next[`ERF_FREC_SWEEP_LEFT] == 4'd0) begin
            trace(`ERF_TRC_SWEEP_OK);
            take_target(step_after(rec_next[`ERF_FREC_STEP]));
          end else begin
            sweep_group;
          end
        end
      endcase
    end
  endtask

  // decode of a soft or hard step once its reads are in
  task decode_step;
    reg [`ERF_LLR_SEL_W-1:0] select;
    begin
      if (rec_next[`ERF_FREC_OPCODE] == `ERF_OP_SOFT) begin
        rec_next[`ERF_FREC_HELD_READS] = rec_next[`ERF_FREC_READS];
        select = rec_next[`ERF_FREC_LLR_SEL];
        if ((select == `ERF_LLR_CAL) && !rec_next[`ERF_FREC_CAL_VALID]) begin
          select = rec_next[`ERF_FREC_NEIGHBOR] ? `ERF_LLR_NEIGHBOR : table_of(rec_next[`ERF_FREC_READS]);
        end
        start_decode(select, rec_next[`ERF_FREC_NEIGHBOR]);
      end else begin
        rec_next[`ERF_FREC_HELD_READS] = 3'd1;
        start_decode(`ERF_LLR_HARD, 1'b0);
      end
    end
  endtask

  // the new offset of one swept threshold
  task sweep_fitted;
    input [OW-1:0] offset;
    input valley_edge;
    reg [1:0] threshold;
    reg [3:0] left;
    reg [`ERF_OFFSETS_W-1:0] fitted;
    reg edge_seen;
    begin
      threshold = first_threshold(rec_next[`ERF_FREC_SWEEP_LEFT]);
      left = rec_next[`ERF_FREC_SWEEP_LEFT] & ~(4'b0001 << threshold);
      fitted = rec_next[`ERF_FREC_SWEEP_NEW];
      case (threshold)
        2'd0: fitted[0*OW+:OW] = offset;
        2'd1: fitted[1*OW+:OW] = offset;
        default: fitted[2*OW+:OW] = offset;
      endcase
      edge_seen = rec_next[`ERF_FREC_SWEEP_EDGE] || valley_edge;
      rec_next[`ERF_FREC_SWEEP_LEFT] = left;
      rec_next[`ERF_FREC_SWEEP_NEW] = fitted;
      rec_next[`ERF_FREC_SWEEP_EDGE] = edge_seen;
      if (left != 4'd0) begin
        sweep_group;
      end else begin
        rec_next[`ERF_FREC_OFFSETS] = fitted;
        trace(edge_seen ? `ERF_TRC_SWEEP_EDGE : `ERF_TRC_SWEEP_OK);
        take_target(edge_seen ? rec_next[`ERF_FREC_FAIL_TGT] : step_after(rec_next[`ERF_FREC_STEP]));
      end
    end
  endtask

  // A short or long packet reruns the whole step once, in the buffers the step holds.
  task packet_error;
    input [`ERF_BUDGET_W-1:0] used;
    reg [5:0] full;
    begin
      full = rec_next[`ERF_FREC_FULL];
      if (rec_next[`ERF_FREC_RERUN]) begin
        // A hard or soft step keeps its buffers, their calibrated table and the neighbor read, but not the reads.
        trace(`ERF_TRC_PACKET_FAIL);
        if (rec_next[`ERF_FREC_OPCODE] == `ERF_OP_NEIGHBOR) begin
          leave_step;
        end else begin
          rec_next[`ERF_FREC_HELD_READS] = 3'd0;
          rec_next[`ERF_FREC_TALLY_VALID] = 1'b0;
          act_gen_inc = 1'b1;
        end
        take_target(rec_next[`ERF_FREC_FAIL_TGT]);
      end else begin
        trace(`ERF_TRC_PACKET_RERUN);
        if (fits(used, full, rec_next[`ERF_FREC_BUDGET])) begin
          rec_next[`ERF_FREC_RERUN] = 1'b1;
          rec_next[`ERF_FREC_FIRST] = 3'd0;
          rec_next[`ERF_FREC_CLEAR] = 1'b1;
          rec_next[`ERF_FREC_EXPECTED] = (rec_next[`ERF_FREC_OPCODE] == `ERF_OP_SWEEP) ? 5'd16 : full[4:0];
          rec_next[`ERF_FREC_HELD_READS] = 3'd0;
          rec_next[`ERF_FREC_SWEEP_LEFT] = rec_next[`ERF_FREC_SWEEP_MASK];
          rec_next[`ERF_FREC_SWEEP_NEW] = rec_next[`ERF_FREC_OFFSETS];
          rec_next[`ERF_FREC_SWEEP_EDGE] = 1'b0;
          act_gen_inc = 1'b1;
          ask_buffers(1'b0, 1'b1);
        end else begin
          trace(`ERF_TRC_BUDGET);
          end_job(`ERF_OUT_UNCORR, `ERF_RSN_BUDGET);
        end
      end
    end
  endtask

  always @* begin
    rec_next = rec;
    act_start = 1'b0;
    act_end = 1'b0;
    act_gen_inc = 1'b0;
    act_write_pending = 1'b0;
    act_cpl_done = 1'b0;
    job_start = 1'b0;
    read_group = 1'b0;
    group_kind = `ERF_KIND_PAGE;
    group_level = 3'd0;
    group_series = 2'd0;
    group_first = 5'd0;
    group_count = 5'd1;
    group_delta = 8'd0;
    group_fold = `ERF_FOLD_BINS;
    group_own_page = 1'b1;
    group_offsets = rec[`ERF_FREC_OFFSETS];
    group_buf = rec[`ERF_FREC_BUF];
    group_wl = rec[`ERF_FREC_WL];
    group_chan = rec[`ERF_FREC_CHAN];
    group_die = rec[`ERF_FREC_DIE];
    group_chan1 = rec[`ERF_FREC_CHAN];
    group_die1 = rec[`ERF_FREC_DIE];
    group_offsets1 = rec[`ERF_FREC_OFFSETS];
    group_buf1 = rec[`ERF_FREC_NBUF];
    raid_cmd = 1'b0;
    raid_kind = `ERF_RC_RELEASE;
    raid_acc = rec[`ERF_FREC_RAID_ACC];
    raid_index = {MEMBER_W{1'b0}};
    raid_left = {`ERF_BUDGET_W{1'b0}};
    buf_setup = 1'b0;
    setup_buf = rec[`ERF_FREC_BUF];
    setup_clear = 1'b1;
    setup_total = 3'd1;
    setup_neighbor = 1'b0;
    setup_ones = 1'b0;
    decode = 1'b0;
    decode_buf = rec[`ERF_FREC_BUF];
    decode_nbuf = rec[`ERF_FREC_BUF];
    decode_llr_sel = `ERF_LLR_HARD;
    decode_reads = 3'd1;
    decode_iter_limit = rec[`ERF_FREC_ITER];
    decode_first = !rec[`ERF_FREC_DECODED];
    decode_member = 1'b0;
    decode_parity = 1'b0;
    decode_acc = rec[`ERF_FREC_RAID_ACC];
    decode_index = {MEMBER_W{1'b0}};
    decode_src_acc = 1'b0;
    decode_defect = rec[`ERF_FREC_DEFECT];
    decode_output = 1'b1;
    write = 1'b0;
    write_gen = ev_gen;
    bias = 1'b0;
    alloc_request = 1'b0;
    alloc_two = 1'b0;
    alloc_keep = 1'b0;
    alloc_release = 1'b0;
    fit_request = 1'b0;
    fit_offset = offset_of(rec[`ERF_FREC_OFFSETS], first_threshold(sweep_left));
    fit_step = rec[`ERF_FREC_SWEEP_STEP];
    llr_request = 1'b0;
    llr_neighbor = rec[`ERF_FREC_TALLY_NEIGHBOR];
    retry_write = 1'b0;
    step_push = 1'b0;
    step_target = {`ERF_STEP_W{1'b0}};
    cpl_push = 1'b0;
    bad_job = 1'b0;
    rec_write = ev_valid && !ev_ghost && (ev_type != `ERF_EV_CPL);
    rd_slot = rec[`ERF_FREC_RAID_SLOT0];
    dd_which = 1'b0;

    case (ev_type)
      `ERF_EV_JOB: begin
        rec_next = {REC_W{1'b0}};
        rec_next[`ERF_FREC_TAG] = ev_job[`ERF_FJOB_TAG];
        rec_next[`ERF_FREC_PROG] = ev_job[`ERF_FJOB_PROG];
        rec_next[`ERF_FREC_CHAN] = ev_job[`ERF_FJOB_CHAN];
        rec_next[`ERF_FREC_DIE] = ev_job[`ERF_FJOB_DIE];
        rec_next[`ERF_FREC_PLANE] = ev_job[`ERF_FJOB_PLANE];
        rec_next[`ERF_FREC_PTYPE] = ev_job[`ERF_FJOB_PTYPE];
        rec_next[`ERF_FREC_BLOCK] = ev_job[`ERF_FJOB_BLOCK];
        rec_next[`ERF_FREC_WL] = ev_job[`ERF_FJOB_WL];
        rec_next[`ERF_FREC_BUDGET] = ev_job[`ERF_FJOB_BUDGET];
        rec_next[`ERF_FREC_DEFECT] = ev_job[`ERF_FJOB_DEFECT];
        rec_next[`ERF_FREC_DRAM] = ev_job[`ERF_FJOB_DRAM];
        rec_next[`ERF_FREC_ACCEPT] = ev_job[`ERF_FJOB_ACCEPT];
        act_start = 1'b1;
        if (ev_job[`ERF_FJOB_BAD]) begin
          bad_job = 1'b1;
          end_job(`ERF_OUT_BAD_JOB, ev_job[`ERF_FJOB_REASON]);
        end else begin
          job_start = 1'b1;
          rec_next[`ERF_FREC_STARTED] = 1'b1;
          rec_next[`ERF_FREC_OFFSETS] = retry_loaded ? retry : {`ERF_OFFSETS_W{1'b0}};
          start_step({`ERF_STEP_W{1'b0}}, fits({`ERF_BUDGET_W{1'b0}}, plan_count, ev_job[`ERF_FJOB_BUDGET]),
                     step_word, step_ok, oset, plan_extend, plan_count[4:0], plan_full, plan_mask,
                     {`ERF_BUDGET_W{1'b0}});
        end
      end

      `ERF_EV_STEP: begin
        if (phase == `ERF_PHASE_STEP_WAIT) begin
          start_step(ev_step_index, fits(reads_used, plan_count, rec_budget), step_word, step_ok, oset, plan_extend,
                     plan_count[4:0], plan_full, plan_mask, reads_used);
        end
      end

      `ERF_EV_GRANT: begin
        if (phase == `ERF_PHASE_WAIT_BUF) begin
          if (!rec[`ERF_FREC_BUF_VALID] && (opcode != `ERF_OP_SWEEP)) begin
            rec_next[`ERF_FREC_BUF_VALID] = 1'b1;
            rec_next[`ERF_FREC_BUF] = ev_grant_buf0;
            rec_next[`ERF_FREC_NBUF_VALID] = ev_grant_two;
            rec_next[`ERF_FREC_NBUF] = ev_grant_buf1;
          end
          // A rerun is checked again here, because reads of its first try may have issued after the check.
          if (!fits(reads_used, (opcode == `ERF_OP_SWEEP) ? full_count : {1'b0, rec[`ERF_FREC_EXPECTED]},
                    rec_budget)) begin
            trace(`ERF_TRC_BUDGET);
            end_job(`ERF_OUT_UNCORR, `ERF_RSN_BUDGET);
          end else begin
            post_reads;
          end
        end
      end

      `ERF_EV_RAID: begin
        raid_event(ev_raid[`ERF_FRAID_W-1:`ERF_FRAID_PARITY], phase, reads_used, rec_budget, retry_loaded, retry);
      end

      `ERF_EV_RD_DONE: begin
        if (phase == `ERF_PHASE_RAID_ROUND) begin
          rd_slot = ev_rd_slot ? rec[`ERF_FREC_RAID_SLOT1] : rec[`ERF_FREC_RAID_SLOT0];
          if (rd_slot[`ERF_RSLOT_STATE] == `ERF_RSTATE_READING) begin
            if (ev_rd_status == `ERF_RDONE_OK) begin
              rd_slot[`ERF_RSLOT_STATE] = `ERF_RSTATE_READ_IN;
              if (ev_rd_slot) begin
                rec_next[`ERF_FREC_RAID_SLOT1] = rd_slot;
              end else begin
                rec_next[`ERF_FREC_RAID_SLOT0] = rd_slot;
              end
            end else begin
              raid_failed(ev_rd_slot);
            end
            raid_settle;
          end
        end else if (phase == `ERF_PHASE_READING) begin
          case (ev_rd_status)
            `ERF_RDONE_OK: begin
              rec_next[`ERF_FREC_ARRIVALS] = arrivals_next;
              if (last_arrival) begin
                case (opcode)
                  `ERF_OP_SWEEP: begin
                    fit_request = 1'b1;
                    rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_FITTING;
                  end
                  `ERF_OP_NEIGHBOR: begin
                    trace(`ERF_TRC_READ_OK);
                    take_target(step_after(rec[`ERF_FREC_STEP]));
                  end
                  default: begin
                    decode_step;
                  end
                endcase
              end
            end
            `ERF_RDONE_SHORT, `ERF_RDONE_LONG: begin
              packet_error(reads_used);
            end
            `ERF_RDONE_ERASED: begin
              trace(`ERF_TRC_ERASED);
              end_job(`ERF_OUT_ERASED, `ERF_RSN_NONE);
            end
            `ERF_RDONE_ALL_ZERO: begin
              trace(`ERF_TRC_ALL_ZERO);
              escalate(raid_step_valid, raid_step_index);
            end
            default: begin
              trace(`ERF_TRC_FAIL_STATUS);
              // a neighbor read is not a read of the job's page, so its failure takes the failure target
              if (opcode == `ERF_OP_NEIGHBOR) begin
                leave_step;
                take_target(rec[`ERF_FREC_FAIL_TGT]);
              end else begin
                escalate(raid_step_valid, raid_step_index);
              end
            end
          endcase
        end
      end

      `ERF_EV_BUDGET_CUT: begin
        trace(`ERF_TRC_BUDGET);
        end_job(`ERF_OUT_UNCORR, `ERF_RSN_BUDGET);
      end

      `ERF_EV_FIT: begin
        if (phase == `ERF_PHASE_FITTING) begin
          sweep_fitted(ev_fit_offset, ev_fit_edge);
        end
      end

      `ERF_EV_LLR: begin
        if (phase == `ERF_PHASE_CALIBRATING) begin
          trace(`ERF_TRC_CAL_OK);
          rec_next[`ERF_FREC_CAL_VALID] = 1'b1;
          start_decode(`ERF_LLR_CAL, rec[`ERF_FREC_TALLY_NEIGHBOR]);
        end
      end

      `ERF_EV_DECODE: begin
        if (ev_ghost) begin
          write = 1'b1;
        end else if (phase == `ERF_PHASE_DECODING) begin
          rec_next[`ERF_FREC_ITERS]   = ev_dd_iters;
          rec_next[`ERF_FREC_CNT01]   = ev_dd_cnt01;
          rec_next[`ERF_FREC_CNT10]   = ev_dd_cnt10;
          rec_next[`ERF_FREC_DECODES] = (decodes == 8'hFF) ? decodes : decodes + 8'd1;
          rec_next[`ERF_FREC_TALLY_VALID] = 1'b1;
          if (!rec[`ERF_FREC_WEIGHT_VALID]) begin
            rec_next[`ERF_FREC_WEIGHT_VALID] = 1'b1;
            rec_next[`ERF_FREC_WEIGHT] = ev_dd_weight;
          end
          if (rec[`ERF_FREC_RAID_FINAL]) begin
            // the rebuilt page; its accumulator goes back whatever the result
            rec_next[`ERF_FREC_TALLY_VALID] = 1'b0;
            raid_cmd = 1'b1;
            raid_kind = `ERF_RC_RELEASE;
            if (ev_dd_converged && ev_dd_crc_ok) begin
              trace(`ERF_TRC_DECODE_OK);
              rec_next[`ERF_FREC_SLOT] = ev_dd_slot;
              rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_WRITING;
              write = 1'b1;
              act_write_pending = 1'b1;
            end else begin
              trace(ev_dd_converged ? `ERF_TRC_CRC_FAIL : `ERF_TRC_DECODE_FAIL);
              rec_next[`ERF_FREC_RAID_FINAL] = 1'b0;
              take_target(rec[`ERF_FREC_FAIL_TGT]);
            end
          end else if (ev_dd_early) begin
            trace(`ERF_TRC_EARLY_RAID);
            escalate(raid_step_valid, raid_step_index);
          end else if (ev_dd_converged && ev_dd_crc_ok) begin
            trace(`ERF_TRC_DECODE_OK);
            rec_next[`ERF_FREC_SLOT] = ev_dd_slot;
            rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_WRITING;
            write = 1'b1;
            act_write_pending = 1'b1;
          end else begin
            trace(ev_dd_converged ? `ERF_TRC_CRC_FAIL : `ERF_TRC_DECODE_FAIL);
            rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_BIASING;
            bias = 1'b1;
          end
        end else if (phase == `ERF_PHASE_RAID_ROUND) begin
          // a stripe member counts once the decoder has folded it in
          rec_next[`ERF_FREC_ITERS]   = ev_dd_iters;
          rec_next[`ERF_FREC_CNT01]   = ev_dd_cnt01;
          rec_next[`ERF_FREC_CNT10]   = ev_dd_cnt10;
          rec_next[`ERF_FREC_DECODES] = (decodes == 8'hFF) ? decodes : decodes + 8'd1;
          if (!rec[`ERF_FREC_WEIGHT_VALID]) begin
            rec_next[`ERF_FREC_WEIGHT_VALID] = 1'b1;
            rec_next[`ERF_FREC_WEIGHT] = ev_dd_weight;
          end
          rd_slot = rec[`ERF_FREC_RAID_SLOT0];
          dd_which = (rd_slot[`ERF_RSLOT_STATE] != `ERF_RSTATE_DECODING);
          rd_slot = dd_which ? rec[`ERF_FREC_RAID_SLOT1] : rec[`ERF_FREC_RAID_SLOT0];
          if (ev_dd_folded) begin
            rd_slot[`ERF_RSLOT_STATE] = `ERF_RSTATE_DONE;
            if (dd_which) begin
              rec_next[`ERF_FREC_RAID_SLOT1] = rd_slot;
            end else begin
              rec_next[`ERF_FREC_RAID_SLOT0] = rd_slot;
            end
          end else begin
            raid_failed(dd_which);
          end
          raid_settle;
        end
      end

      `ERF_EV_BIAS: begin
        if (phase == `ERF_PHASE_BIASING) begin
          rec_next[`ERF_FREC_OFFSETS] = ev_bias_offsets;
          take_target(rec[`ERF_FREC_FAIL_TGT]);
        end
      end

      `ERF_EV_WR_DONE: begin
        if (phase == `ERF_PHASE_WRITING) begin
          if (ev_wr_ok && rec[`ERF_FREC_RAID_FINAL]) begin
            end_job(`ERF_OUT_REBUILT, `ERF_RSN_NONE);
          end else if (ev_wr_ok) begin
            retry_write = retry_loaded;
            end_job(`ERF_OUT_CORRECTED, `ERF_RSN_NONE);
          end else begin
            end_job(`ERF_OUT_DRAM_ERROR, `ERF_RSN_NONE);
          end
        end
      end

      `ERF_EV_KILL: begin
        if ((phase == `ERF_PHASE_WAIT_BUF) || (phase == `ERF_PHASE_READING) || (phase == `ERF_PHASE_DECODING) ||
            (phase == `ERF_PHASE_FITTING) || (phase == `ERF_PHASE_CALIBRATING) || (phase == `ERF_PHASE_WAIT_RAID) ||
            (phase == `ERF_PHASE_RAID_WALK) || (phase == `ERF_PHASE_RAID_ROUND)) begin
          trace(`ERF_TRC_ABANDONED);
        end
        end_job(ev_kill_abort ? `ERF_OUT_ABORTED : `ERF_OUT_TIMEOUT, `ERF_RSN_NONE);
      end

      `ERF_EV_CPL: begin
        cpl_push = 1'b1;
        act_cpl_done = 1'b1;
      end

      default: begin
        rec_write = 1'b0;
      end
    endcase
  end

  // completion record, beat 0 in bits 63:0
  always @* begin
    cpl_record = 256'd0;
    cpl_record[`ERF_CPL_TAG] = rec[`ERF_FREC_TAG];
    cpl_record[`ERF_CPL_OUTCOME] = rec[`ERF_FREC_OUTCOME];
    cpl_record[`ERF_CPL_REASON] = rec[`ERF_FREC_REASON];
    cpl_record[`ERF_CPL_READS] = rec[`ERF_FREC_STARTED] ? reads_used : {`ERF_BUDGET_W{1'b0}};
    cpl_record[`ERF_CPL_ITERS] = rec[`ERF_FREC_ITERS];
    cpl_record[`ERF_CPL_WEIGHT_VALID] = rec[`ERF_FREC_WEIGHT_VALID];
    cpl_record[`ERF_CPL_STEPS] = rec[`ERF_FREC_STEPS];
    cpl_record[`ERF_CPL_WEIGHT] = rec[`ERF_FREC_WEIGHT];
    cpl_record[64+:64] = {rec[`ERF_FREC_CNT10], rec[`ERF_FREC_CNT01], 32'd0};
    cpl_record[128+:64] = {
      8'd0,
      rec[`ERF_FREC_TRACE_COUNT],
      rec[`ERF_FREC_DECODES],
      4'd0,
      rec[`ERF_FREC_LAST_STEP],
      rec[`ERF_FREC_OFFSETS]
    };
    cpl_record[192+:64] = rec[`ERF_FREC_TRACE];
  end

endmodule
