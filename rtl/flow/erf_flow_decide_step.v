// Reading steps of the decision stage: job and step starts, buffer grants, read results and sweep fits.
// A step start checks the step word and the budget and asks for buffers, and the grant posts the step's reads. Read
// results count arrivals until the step's reads are in, then start the fit, the decode or the next step. Packet errors
// rerun the step once, and a failed or all-zero page escalates to the program's RAID step.
module erf_flow_decide_step (
    is_job,
    is_step,
    is_grant,
    is_read_done,
    is_fit,
    in_step_wait,
    in_wait_buf,
    in_reading,
    in_fitting,
    rerun_fits,
    ev_job,
    ev_rd_status,
    ev_step_index,
    ev_fit_offset,
    ev_fit_edge,
    grant_refused,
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
    defaults,
    rec_next,
    commands,
    requests,
    fit_offset
);

  `include "erf_defs.vh"
  `include "erf_flow_defs.vh"
  `include "erf_raid_defs.vh"
  `include "erf_flow_decide_defs.vh"

  localparam REC_W = `ERF_FREC_W;
  localparam OW = `ERF_OFFSET_W;

  input wire is_job;
  input wire is_step;
  input wire is_grant;
  input wire is_read_done;
  input wire is_fit;
  input wire in_step_wait;
  input wire in_wait_buf;
  input wire in_reading;
  input wire in_fitting;
  input wire rerun_fits;
  input wire [`ERF_FJOB_W-1:0] ev_job;
  input wire [`ERF_RDONE_W-1:0] ev_rd_status;
  input wire [`ERF_STEP_W-1:0] ev_step_index;
  input wire [`ERF_OFFSET_W-1:0] ev_fit_offset;
  input wire ev_fit_edge;
  input wire grant_refused;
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
  input wire [`ERF_DCMD_W-1:0] defaults;
  output reg [REC_W-1:0] rec_next;
  output wire [`ERF_DCMD_W-1:0] commands;
  output wire [`ERF_DREQ_W-1:0] requests;
  output wire [OW-1:0] fit_offset;

  `include "erf_flow_decide_common.vh"

  assign commands = `ERF_DCMD_FIELDS;
  assign requests = `ERF_DREQ_FIELDS;

  wire [`ERF_OP_W-1:0] opcode = rec[`ERF_FREC_OPCODE];
  wire [3:0] sweep_left = rec[`ERF_FREC_SWEEP_LEFT];
  wire [`ERF_BUDGET_W-1:0] rec_budget = rec[`ERF_FREC_BUDGET];
  wire [4:0] arrivals_next = rec[`ERF_FREC_ARRIVALS] + 5'd1;
  wire last_arrival = (arrivals_next == rec[`ERF_FREC_EXPECTED]);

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

  task count_start;
    begin
      rec_next[`ERF_FREC_STEPS] = (rec_next[`ERF_FREC_STEPS] == 8'hFF) ? rec_next[`ERF_FREC_STEPS] :
          rec_next[`ERF_FREC_STEPS] + 8'd1;
      rec_next[`ERF_FREC_LAST_STEP] = rec_next[`ERF_FREC_STEP];
    end
  endtask

  // early exit from a step that the job survives
  task leave_step;
    begin
      drop_buffers;
      act_gen_inc = 1'b1;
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
            rec_next[`ERF_FREC_SWEEP_NEW]  = rec_next[`ERF_FREC_OFFSETS];
            rec_next[`ERF_FREC_SWEEP_EDGE] = 1'b0;
            rec_next[`ERF_FREC_EXPECTED]   = 5'd16;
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

  // Reads of the step, once its buffers are granted. The grant of a RAID step goes to the rebuild piece.
  task post_reads;
    begin
      case (rec_next[`ERF_FREC_OPCODE])
        `ERF_OP_HARD, `ERF_OP_SOFT: begin
          buf_setup = 1'b1;
          setup_buf = rec_next[`ERF_FREC_BUF];
          setup_clear = rec_next[`ERF_FREC_CLEAR];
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
    input rerun_allowed;
    // stage 2 checks the rerun against the budget, so only the read count of a soft step is taken here
    /* verilator lint_off UNUSEDSIGNAL */
    reg [5:0] full;
    /* verilator lint_on UNUSEDSIGNAL */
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
        if (rerun_allowed) begin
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

  assign fit_offset = offset_of(rec[`ERF_FREC_OFFSETS], first_threshold(sweep_left));

  always @* begin
    clear_commands(rec, defaults);

    if (is_job) begin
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
        start_step({`ERF_STEP_W{1'b0}}, fits({`ERF_BUDGET_W{1'b0}}, plan_count, ev_job[`ERF_FJOB_BUDGET]), step_word,
                   step_ok, oset, plan_extend, plan_count[4:0], plan_full, plan_mask, {`ERF_BUDGET_W{1'b0}});
      end
    end else if (is_step) begin
      if (in_step_wait) begin
        start_step(ev_step_index, fits(reads_used, plan_count, rec_budget), step_word, step_ok, oset, plan_extend,
                   plan_count[4:0], plan_full, plan_mask, reads_used);
      end
    end else if (is_grant) begin
      if (in_wait_buf) begin
        if (!grant_refused) begin
          post_reads;
        end
      end
    end else if (is_read_done) begin
      if (in_reading) begin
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
            packet_error(rerun_fits);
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
    end else if (is_fit) begin
      if (in_fitting) begin
        sweep_fitted(ev_fit_offset, ev_fit_edge);
      end
    end
  end

endmodule
