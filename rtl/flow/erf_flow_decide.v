// Decision stage of the flow sequencer's step engine.
// It takes one event with its context record, step word and table values, all registered, and returns the new
// record and every command the event gives rise to. Ending a job, a rerun and any other early exit all take the same
// exit: the generation is incremented and the context's buffers are released.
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
    rec,
    step_word,
    step_ok,
    oset,
    retry,
    reads_used,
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
    buf_setup,
    setup_clear,
    setup_total,
    decode,
    decode_llr_sel,
    decode_reads,
    decode_iter_limit,
    decode_first,
    write,
    write_gen,
    bias,
    alloc_request,
    alloc_release,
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
  input wire [REC_W-1:0] rec;
  input wire [63:0] step_word;
  input wire step_ok;
  input wire [`ERF_OFFSETS_W-1:0] oset;
  input wire [`ERF_OFFSETS_W-1:0] retry;
  input wire [`ERF_BUDGET_W-1:0] reads_used;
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
  output reg buf_setup;
  output reg setup_clear;
  output reg [2:0] setup_total;
  output reg decode;
  output reg [`ERF_LLR_SEL_W-1:0] decode_llr_sel;
  output reg [2:0] decode_reads;
  output reg [`ERF_ITER_W-1:0] decode_iter_limit;
  output reg decode_first;
  output reg write;
  output reg [G-1:0] write_gen;
  output reg bias;
  output reg alloc_request;
  output reg alloc_release;
  output reg retry_write;
  output wire [`ERF_RETRY_IDX_W-1:0] retry_index;
  output reg step_push;
  output reg [`ERF_STEP_W-1:0] step_target;
  output reg cpl_push;
  output reg [255:0] cpl_record;
  output reg bad_job;

  wire [4:0] fail_target = rec[`ERF_FREC_FAIL_TGT];
  wire [`ERF_BUDGET_W-1:0] rec_budget = rec[`ERF_FREC_BUDGET];
  wire one_more_fits = ({1'b0, reads_used} + 7'd1) <= {1'b0, rec_budget};
  wire [`ERF_PHASE_W-1:0] phase = rec[`ERF_FREC_PHASE];
  wire [7:0] steps = rec[`ERF_FREC_STEPS];
  wire [7:0] decodes = rec[`ERF_FREC_DECODES];

  assign gen_next = ev_gen + {{(G - 1) {1'b0}}, act_gen_inc};
  assign retry_index = {
    rec[`ERF_FREC_CHAN], rec[`ERF_FREC_DIE], rec[`ERF_FREC_PLANE], rec[`ERF_FREC_PTYPE]
  };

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

  // early exit from a step that the job survives
  task leave_step;
    begin
      rec_next[`ERF_FREC_BUF_VALID] = 1'b0;
      rec_next[`ERF_FREC_NBUF_VALID] = 1'b0;
      act_gen_inc = 1'b1;
      alloc_release = 1'b1;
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

  // buffer request for the step's reads
  task ask_buffer;
    begin
      if (rec_next[`ERF_FREC_BUF_VALID]) begin
        alloc_release = 1'b1;
      end
      rec_next[`ERF_FREC_BUF_VALID] = 1'b0;
      rec_next[`ERF_FREC_NBUF_VALID] = 1'b0;
      alloc_request = 1'b1;
      rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_WAIT_BUF;
    end
  endtask

  task start_step;
    input [`ERF_STEP_W-1:0] index;
    input fits;
    input [63:0] word;
    input word_ok;
    input [`ERF_OFFSETS_W-1:0] set_offsets;
    begin
      rec_next[`ERF_FREC_STEP] = index;
      rec_next[`ERF_FREC_STEP_WORD] = word;
      rec_next[`ERF_FREC_RERUN] = 1'b0;
      if (!word_ok) begin
        bad_job = 1'b1;
        end_job(`ERF_OUT_BAD_JOB, `ERF_RSN_BAD_STEP);
      end else if (word[`ERF_STEP_OPCODE] == `ERF_OP_END) begin
        end_job(`ERF_OUT_UNCORR, `ERF_RSN_EXHAUSTED);
      end else if (!fits) begin
        trace(`ERF_TRC_BUDGET);
        end_job(`ERF_OUT_UNCORR, `ERF_RSN_BUDGET);
      end else begin
        if (!word[`ERF_STEP_ADAPTIVE]) begin
          rec_next[`ERF_FREC_OFFSETS] = set_offsets;
        end
        ask_buffer;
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
    buf_setup = 1'b0;
    setup_clear = 1'b1;
    setup_total = 3'd1;
    decode = 1'b0;
    decode_llr_sel = `ERF_LLR_HARD;
    decode_reads = 3'd1;
    decode_iter_limit = rec[`ERF_FREC_ITER];
    decode_first = !rec[`ERF_FREC_DECODED];
    write = 1'b0;
    write_gen = ev_gen;
    bias = 1'b0;
    alloc_request = 1'b0;
    alloc_release = 1'b0;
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
          start_step({`ERF_STEP_W{1'b0}}, 1'b1, step_word, step_ok, oset);
        end
      end

      `ERF_EV_STEP: begin
        if (phase == `ERF_PHASE_STEP_WAIT) begin
          start_step(ev_step_index, one_more_fits, step_word, step_ok, oset);
        end
      end

      `ERF_EV_GRANT: begin
        if (phase == `ERF_PHASE_WAIT_BUF) begin
          rec_next[`ERF_FREC_BUF_VALID] = 1'b1;
          rec_next[`ERF_FREC_BUF] = ev_grant_buf0;
          rec_next[`ERF_FREC_NBUF_VALID] = ev_grant_two;
          rec_next[`ERF_FREC_NBUF] = ev_grant_buf1;
          rec_next[`ERF_FREC_ARRIVALS] = 5'd0;
          rec_next[`ERF_FREC_EXPECTED] = 5'd1;
          rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_READING;
          rec_next[`ERF_FREC_STEPS] = (steps == 8'hFF) ? steps : steps + 8'd1;
          rec_next[`ERF_FREC_LAST_STEP] = rec[`ERF_FREC_STEP];
          buf_setup = 1'b1;
          read_group = 1'b1;
        end
      end

      `ERF_EV_RD_DONE: begin
        if (phase == `ERF_PHASE_READING) begin
          case (ev_rd_status)
            `ERF_RDONE_OK: begin
              rec_next[`ERF_FREC_ARRIVALS] = rec[`ERF_FREC_ARRIVALS] + 5'd1;
              if (rec[`ERF_FREC_ARRIVALS] + 5'd1 == rec[`ERF_FREC_EXPECTED]) begin
                decode = 1'b1;
                rec_next[`ERF_FREC_DECODED] = 1'b1;
                rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_DECODING;
              end
            end
            `ERF_RDONE_SHORT, `ERF_RDONE_LONG: begin
              if (!rec[`ERF_FREC_RERUN]) begin
                if (one_more_fits) begin
                  trace(`ERF_TRC_PACKET_RERUN);
                  rec_next[`ERF_FREC_RERUN] = 1'b1;
                  leave_step;
                  ask_buffer;
                end else begin
                  trace(`ERF_TRC_PACKET_RERUN);
                  trace(`ERF_TRC_BUDGET);
                  end_job(`ERF_OUT_UNCORR, `ERF_RSN_BUDGET);
                end
              end else begin
                trace(`ERF_TRC_PACKET_FAIL);
                leave_step;
                take_target(fail_target);
              end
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
              escalate;
            end
          endcase
        end
      end

      `ERF_EV_BUDGET_CUT: begin
        trace(`ERF_TRC_BUDGET);
        end_job(`ERF_OUT_UNCORR, `ERF_RSN_BUDGET);
      end

      `ERF_EV_DECODE: begin
        if (ev_ghost) begin
          write = 1'b1;
        end else if (phase == `ERF_PHASE_DECODING) begin
          rec_next[`ERF_FREC_ITERS]   = ev_dd_iters;
          rec_next[`ERF_FREC_CNT01]   = ev_dd_cnt01;
          rec_next[`ERF_FREC_CNT10]   = ev_dd_cnt10;
          rec_next[`ERF_FREC_DECODES] = (decodes == 8'hFF) ? decodes : decodes + 8'd1;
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
          take_target(fail_target);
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
        if ((phase == `ERF_PHASE_WAIT_BUF) || (phase == `ERF_PHASE_READING) || (phase == `ERF_PHASE_DECODING)) begin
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
