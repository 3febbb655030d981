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
    ev_dd_converged,
    ev_dd_crc_ok,
    ev_dd_early,
    ev_dd_iters,
    ev_dd_weight,
    ev_dd_cnt01,
    ev_dd_cnt10,
    ev_dd_slot,
    ev_bias_offsets,
    ev_wr_ok,
    ev_grant_two,
    ev_grant_buf0,
    ev_grant_buf1,
    ev_step_index,
    ev_kill_abort,
    ev_fit_offset,
    ev_fit_edge,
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

  localparam G = `ERF_GEN_W;
  localparam REC_W = `ERF_FREC_W;

  input wire ev_valid;
  input wire [`ERF_EV_W-1:0] ev_type;
  input wire [G-1:0] ev_gen;
  input wire ev_ghost;
  input wire [`ERF_FJOB_W-1:0] ev_job;
  input wire [`ERF_RDONE_W-1:0] ev_rd_status;
  input wire ev_dd_converged;
  input wire ev_dd_crc_ok;
  input wire ev_dd_early;
  input wire [`ERF_ITER_W-1:0] ev_dd_iters;
  input wire [`ERF_WEIGHT_W-1:0] ev_dd_weight;
  input wire [`ERF_COUNT_W-1:0] ev_dd_cnt01;
  input wire [`ERF_COUNT_W-1:0] ev_dd_cnt10;
  input wire ev_dd_slot;
  input wire [`ERF_OFFSETS_W-1:0] ev_bias_offsets;
  input wire ev_wr_ok;
  input wire ev_grant_two;
  input wire [`ERF_BUF_W-1:0] ev_grant_buf0;
  input wire [`ERF_BUF_W-1:0] ev_grant_buf1;
  input wire [`ERF_STEP_W-1:0] ev_step_index;
  input wire ev_kill_abort;
  input wire [`ERF_OFFSET_W-1:0] ev_fit_offset;
  input wire ev_fit_edge;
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

  // a dead-die escalation ends the job while no RAID step runs
  task escalate;
    begin
      end_job(`ERF_OUT_UNCORR, `ERF_RSN_DEAD_DIE);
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
                     step_word, step_ok, oset, plan_extend, plan_count[4:0], plan_full, plan_mask);
        end
      end

      `ERF_EV_STEP: begin
        if (phase == `ERF_PHASE_STEP_WAIT) begin
          start_step(ev_step_index, fits(reads_used, plan_count, rec_budget), step_word, step_ok, oset, plan_extend,
                     plan_count[4:0], plan_full, plan_mask);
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

      `ERF_EV_RD_DONE: begin
        if (phase == `ERF_PHASE_READING) begin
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
              escalate;
            end
            default: begin
              trace(`ERF_TRC_FAIL_STATUS);
              // a neighbor read is not a read of the job's page, so its failure takes the failure target
              if (opcode == `ERF_OP_NEIGHBOR) begin
                leave_step;
                take_target(rec[`ERF_FREC_FAIL_TGT]);
              end else begin
                escalate;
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
          if (ev_dd_early) begin
            trace(`ERF_TRC_EARLY_RAID);
            escalate;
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
          if (ev_wr_ok) begin
            retry_write = retry_loaded;
            end_job(`ERF_OUT_CORRECTED, `ERF_RSN_NONE);
          end else begin
            end_job(`ERF_OUT_DRAM_ERROR, `ERF_RSN_NONE);
          end
        end
      end

      `ERF_EV_KILL: begin
        if ((phase == `ERF_PHASE_WAIT_BUF) || (phase == `ERF_PHASE_READING) || (phase == `ERF_PHASE_DECODING) ||
            (phase == `ERF_PHASE_FITTING) || (phase == `ERF_PHASE_CALIBRATING)) begin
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
