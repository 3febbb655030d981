// Commands and common exits of the decision pieces, included inside each after its port declarations

reg act_start;
reg act_end;
reg act_gen_inc;
reg act_write_pending;
reg act_cpl_done;
reg job_start;
reg read_group;
reg group_kind;
reg [2:0] group_level;
reg [1:0] group_series;
reg [4:0] group_first;
reg [4:0] group_count;
reg [7:0] group_delta;
reg [`ERF_FOLD_W-1:0] group_fold;
reg group_own_page;
reg [`ERF_OFFSETS_W-1:0] group_offsets;
reg [`ERF_BUF_W-1:0] group_buf;
reg [`ERF_WL_W-1:0] group_wl;
reg [`ERF_CHAN_W-1:0] group_chan;
reg [`ERF_DIE_W-1:0] group_die;
reg [`ERF_CHAN_W-1:0] group_chan1;
reg [`ERF_DIE_W-1:0] group_die1;
reg [`ERF_OFFSETS_W-1:0] group_offsets1;
reg [`ERF_BUF_W-1:0] group_buf1;
reg raid_cmd;
reg [`ERF_RC_W-1:0] raid_kind;
reg [`ERF_MEMBER_W-1:0] raid_index;
reg [`ERF_BUDGET_W-1:0] raid_left;
reg buf_setup;
reg [`ERF_BUF_W-1:0] setup_buf;
reg setup_clear;
reg [2:0] setup_total;
reg setup_neighbor;
reg setup_ones;
reg decode;
reg [`ERF_BUF_W-1:0] decode_buf;
reg [`ERF_BUF_W-1:0] decode_nbuf;
reg [`ERF_LLR_SEL_W-1:0] decode_llr_sel;
reg [2:0] decode_reads;
reg decode_first;
reg decode_member;
reg decode_parity;
reg [`ERF_MEMBER_W-1:0] decode_index;
reg decode_src_acc;
reg [1:0] decode_defect;
reg decode_output;
reg write;
reg bias;
reg alloc_request;
reg alloc_two;
reg alloc_keep;
reg alloc_release;
reg fit_request;
reg llr_request;
reg retry_write;
reg step_push;
reg [`ERF_STEP_W-1:0] step_target;
reg cpl_push;
reg bad_job;

assign commands = `ERF_DCMD_FIELDS;

// Tasks read the record only through rec_next or their arguments, never from the port, so simulation and the netlist
// see the same inputs. Every piece includes the whole set of exits below and none calls all of them, so an unused one
// is not reported.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-subroutine"
// verilog_format: on

// budget left for a number of reads
function fits;
  input [`ERF_BUDGET_W-1:0] used;
  input [5:0] count;
  input [`ERF_BUDGET_W-1:0] budget;
  begin
    fits = ({1'b0, used} + {1'b0, count}) <= {1'b0, budget};
  end
endfunction

// record unchanged, no command
task clear_commands;
  input [`ERF_FREC_W-1:0] record;
  begin
    rec_next = record;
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
    group_offsets = record[`ERF_FREC_OFFSETS];
    group_buf = record[`ERF_FREC_BUF];
    group_wl = record[`ERF_FREC_WL];
    group_chan = record[`ERF_FREC_CHAN];
    group_die = record[`ERF_FREC_DIE];
    group_chan1 = record[`ERF_FREC_CHAN];
    group_die1 = record[`ERF_FREC_DIE];
    group_offsets1 = record[`ERF_FREC_OFFSETS];
    group_buf1 = record[`ERF_FREC_NBUF];
    raid_cmd = 1'b0;
    raid_kind = `ERF_RC_RELEASE;
    raid_index = {`ERF_MEMBER_W{1'b0}};
    raid_left = {`ERF_BUDGET_W{1'b0}};
    buf_setup = 1'b0;
    setup_buf = record[`ERF_FREC_BUF];
    setup_clear = 1'b1;
    setup_total = 3'd1;
    setup_neighbor = 1'b0;
    setup_ones = 1'b0;
    decode = 1'b0;
    decode_buf = record[`ERF_FREC_BUF];
    decode_nbuf = record[`ERF_FREC_BUF];
    decode_llr_sel = `ERF_LLR_HARD;
    decode_reads = 3'd1;
    decode_first = !record[`ERF_FREC_DECODED];
    decode_member = 1'b0;
    decode_parity = 1'b0;
    decode_index = {`ERF_MEMBER_W{1'b0}};
    decode_src_acc = 1'b0;
    decode_defect = record[`ERF_FREC_DEFECT];
    decode_output = 1'b1;
    write = 1'b0;
    bias = 1'b0;
    alloc_request = 1'b0;
    alloc_two = 1'b0;
    alloc_keep = 1'b0;
    alloc_release = 1'b0;
    fit_request = 1'b0;
    llr_request = 1'b0;
    retry_write = 1'b0;
    step_push = 1'b0;
    step_target = {`ERF_STEP_W{1'b0}};
    cpl_push = 1'b0;
    bad_job = 1'b0;
  end
endtask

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

// A grant records the buffers, unless the step keeps those it holds, and checks the budget once more. A rerun is
// checked again here, because reads of its first try may have issued after the check.
task take_grant;
  input two;
  input [`ERF_BUF_W-1:0] buf0;
  input [`ERF_BUF_W-1:0] buf1;
  input [`ERF_BUDGET_W-1:0] used;
  reg [5:0] count;
  begin
    if (!rec_next[`ERF_FREC_BUF_VALID] && (rec_next[`ERF_FREC_OPCODE] != `ERF_OP_SWEEP)) begin
      rec_next[`ERF_FREC_BUF_VALID] = 1'b1;
      rec_next[`ERF_FREC_BUF] = buf0;
      rec_next[`ERF_FREC_NBUF_VALID] = two;
      rec_next[`ERF_FREC_NBUF] = buf1;
    end
    count = (rec_next[`ERF_FREC_OPCODE] == `ERF_OP_SWEEP) ? rec_next[`ERF_FREC_FULL] :
        {1'b0, rec_next[`ERF_FREC_EXPECTED]};
    if (!fits(used, count, rec_next[`ERF_FREC_BUDGET])) begin
      trace(`ERF_TRC_BUDGET);
      end_job(`ERF_OUT_UNCORR, `ERF_RSN_BUDGET);
    end else begin
      count_start;
      rec_next[`ERF_FREC_ARRIVALS] = 5'd0;
    end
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

// iterations, correction counts and the first syndrome weight of a decode result
task count_decode;
  input [`ERF_ITER_W-1:0] iters;
  input [`ERF_WEIGHT_W-1:0] weight;
  input [`ERF_COUNT_W-1:0] cnt01;
  input [`ERF_COUNT_W-1:0] cnt10;
  begin
    rec_next[`ERF_FREC_ITERS] = iters;
    rec_next[`ERF_FREC_CNT01] = cnt01;
    rec_next[`ERF_FREC_CNT10] = cnt10;
    rec_next[`ERF_FREC_DECODES] = (rec_next[`ERF_FREC_DECODES] == 8'hFF) ? rec_next[`ERF_FREC_DECODES] :
        rec_next[`ERF_FREC_DECODES] + 8'd1;
    if (!rec_next[`ERF_FREC_WEIGHT_VALID]) begin
      rec_next[`ERF_FREC_WEIGHT_VALID] = 1'b1;
      rec_next[`ERF_FREC_WEIGHT] = weight;
    end
  end
endtask

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
