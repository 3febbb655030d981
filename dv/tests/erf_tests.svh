// Top-level tests, chosen with +TEST=name

class erf_tests;
  erf_env env;

  function new(erf_env env);
    this.env = env;
  endfunction

  task run(string name);
    case (name)
      "registers": registers();
      "register_map": register_map();
      "stray_response": stray_response();
      "case": model_case();
      "table_rules": table_rules();
      "dram_error_cap": dram_error_cap();
      "dr4_abort_phases": abort_phases();
      "dr4_deadline_phases": deadline_phases();
      "dr12_deadlines_at_once": deadlines_at_once();
      "dr6_reset_quarantine": reset_quarantine();
      "reset_write_guard": reset_write_guard();
      "raid_abort": raid_abort();
      "raid_deadline": raid_deadline();
      "abort_mid_packet": abort_mid_packet();
      "statistics": statistics();
      "dr10_ten_iterations": ten_iterations();
      "soft_step_limits": soft_step_limits();
      "abort_shared_tag", "job_falling_edge", "reset_traffic", "raid_full_load": gaps(name);
      "stale_after_abnormal", "kept_buffer_quiet", "quarantine_por": faults(name);
      "random_traffic": random_traffic();
      default: erf_log::error($sformatf("unknown test %s", name));
    endcase
  endtask

  `include "erf_tests_gaps.svh"
  `include "erf_tests_random.svh"
  `include "erf_tests_register_map.svh"

  erf_case base;
  int next_tag = 16'h1000;
  bit [47:0] next_dram = 48'h4000_0000;

  // Loads a case's tables and dies but leaves its jobs to the test
  function bit load_base();
    base = new(env, env.case_dir);
    return base.load();
  endfunction

  task play_base_setup(bit keep_retry_state = 0);
    foreach (base.items[i]) begin
      if (base.items[i].kind == "job") break;
      if (keep_retry_state && base.items[i].addr >= 16'h1000 && base.items[i].addr < 16'h2000) continue;
      if (base.items[i].kind == "apb") begin
        env.apb.write(base.items[i].addr, base.items[i].data, base.items[i].expect_error);
        if (base.items[i].addr >= 16'h0040 && base.items[i].addr < 16'h0080 && !base.items[i].expect_error)
          env.seq.cap[(base.items[i].addr-16'h0040)/4] = int'(base.items[i].data[5:0]);
      end
    end
  endtask

  // A job of the base case again, under a new tag, deadline and DRAM page. The model's record still
  // holds, because neither field enters it.
  function erf_job clone(int unit, bit [31:0] deadline = 0);
    erf_job source = base.case_jobs[unit];
    erf_job job = new();
    job.beats = source.beats;
    job.lasts = source.lasts;
    job.beats[0][15:0] = 16'(next_tag);
    if (deadline != 0) job.beats[1][31:0] = deadline;
    job.beats[2][47:0] = next_dram;
    job.tag = 16'(next_tag);
    job.have_record = source.have_record;
    job.exp_record = source.exp_record;
    job.exp_mask = source.exp_mask;
    job.exp_record[0][15:0] = job.tag;
    job.have_page = source.have_page;
    job.exp_page = source.exp_page;
    job.exp_addr = source.exp_addr;
    job.exp_offs = source.exp_offs;
    job.exp_optional = source.exp_optional;
    job.exp_late = source.exp_late;
    job.loose_reads = source.loose_reads;
    job.check_desc = 1;
    job.exp_decodes = source.exp_decodes;
    job.exp_iterations = source.exp_iterations;
    job.exp_early = source.exp_early;
    job.exp_stalls_min = source.exp_stalls_min;
    job.exp_stalls_max = source.exp_stalls_max;
    job.exp_decodes_extra = source.exp_decodes_extra;
    job.exp_iterations_extra = source.exp_iterations_extra;
    next_tag++;
    next_dram += 48'h10_0000;
    return job;
  endfunction

  function void expect_outcome(erf_job job, bit [2:0] outcome);
    job.expect_kind  = ERF_EXPECT_OUTCOME;
    job.outcome_mask = 8'(1 << outcome);
    job.check_reason = 1;
    job.exp_reason   = 4'd0;
  endfunction

  task wait_until_reads(erf_job job, int count, int limit = 200000);
    int waited = 0;
    while (job.reads_seen < count && waited++ < limit) @(posedge env.ctl.clk);
    if (job.reads_seen < count) erf_log::error($sformatf("job 0x%04h issued no read", job.tag));
  endtask

  task wait_until_answered(erf_job job, int limit = 200000);
    int waited = 0;
    while (job.responses_seen == 0 && waited++ < limit) @(posedge env.ctl.clk);
    if (job.responses_seen == 0) erf_log::error($sformatf("job 0x%04h got no response", job.tag));
  endtask

  task wait_until_done(erf_job job, int limit = 400000);
    int waited = 0;
    while (job.completions == 0 && waited++ < limit) @(posedge env.ctl.clk);
    if (job.completions == 0) erf_log::error($sformatf("job 0x%04h did not complete", job.tag));
  endtask

  task wait_until_awvalid(erf_job job, int limit = 400000);
    int waited = 0;
    while (!env.sb.committed(job) && waited++ < limit) @(posedge env.ctl.clk);
    if (!env.sb.committed(job)) erf_log::error($sformatf("job 0x%04h never issued its write address", job.tag));
  endtask

  // abort whose cycle is the end of its APB write
  task abort_job(erf_job job);
    env.abort(job.tag);
    job.stop_cycle = env.ctl.cycle;
  endtask

  // ERR_CAUSE against the causes the testbench saw since the last rst. A cause that only a response of uncertain
  // class could have set may read either way.
  task check_seen_causes(string what);
    bit [31:0] value;
    bit [5:0] either = env.sb.maybe_causes & ~env.sb.causes;
    env.read_err_cause(value);
    erf_log::check((value[5:0] & ~either) == env.sb.causes, $sformatf(
                   "ERR_CAUSE %s: 0x%02h, the testbench saw causes 0x%02h and maybe 0x%02h", what, value[5:0],
                   env.sb.causes, either));
  endtask

  task check_err_cause(bit [31:0] expected, string what);
    env.apb.read_check(16'h0014, expected, 32'h3F, what);
  endtask

  // Abort in every phase the ports can reach: reads outstanding, queued for the decoder, decoding,
  // waiting for the writer, after the write address and after the completion.
  task abort_phases();
    erf_job outstanding, long_decode, queued, decoding, first_write, waiting, late;
    if (!load_base()) return;
    play_base_setup();
    env.dram.wready_percent = 100;
    env.cpl_agent.ready_percent = 100;
    env.sb.bound_checks = 1;

    // reads outstanding, then the late response must leave no trace
    outstanding = clone(0);
    outstanding.held = 1;
    expect_outcome(outstanding, 3'd6);
    env.submit(outstanding);
    wait_until_reads(outstanding, 1);
    env.cycles(20);
    abort_job(outstanding);
    wait_until_done(outstanding);
    outstanding.held = 0;
    env.cycles(300);
    check_err_cause(32'h0, "after the response of an aborted read");

    // queued behind a long decode, then the long decode itself
    long_decode = clone(3);
    env.submit(long_decode);
    wait_until_answered(long_decode);
    env.cycles(100);
    queued = clone(0);
    expect_outcome(queued, 3'd6);
    env.submit(queued);
    wait_until_answered(queued);
    env.cycles(30);
    abort_job(queued);
    wait_until_done(queued);
    wait_until_done(long_decode);
    decoding = clone(3);
    expect_outcome(decoding, 3'd6);
    env.submit(decoding);
    wait_until_answered(decoding);
    env.cycles(1500);
    abort_job(decoding);
    wait_until_done(decoding);

    // the writer stalls on its address, so the next page waits before its commit point
    env.dram.hold_aw = 1;
    first_write = clone(1);
    first_write.no_bound = 1;
    env.submit(first_write);
    wait_until_awvalid(first_write);
    waiting = clone(2);
    expect_outcome(waiting, 3'd6);
    env.submit(waiting);
    wait_until_answered(waiting);
    env.cycles(3000);
    erf_log::check(!env.sb.committed(waiting), "second page issued its address while the first was stalled");
    abort_job(waiting);
    wait_until_done(waiting);
    abort_job(first_write);
    first_write.stop_cycle = -1;
    env.cycles(200);
    env.dram.hold_aw = 0;
    wait_until_done(first_write);

    // after the completion the abort has no effect
    late = clone(4);
    env.submit(late);
    wait_until_done(late);
    abort_job(late);
    late.stop_cycle = -1;
    env.cycles(500);
    check_err_cause(32'h0, "at the end");
  endtask

  // The same phases reached by deadlines instead of aborts
  task deadline_phases();
    erf_job outstanding, long_decode, queued, decoding, first_write, waiting;
    if (!load_base()) return;
    play_base_setup();
    env.dram.wready_percent = 100;
    env.cpl_agent.ready_percent = 100;
    env.sb.bound_checks = 1;

    // a deadline of one cycle
    outstanding = clone(0, 1);
    expect_outcome(outstanding, 3'd5);
    env.submit(outstanding);
    env.job_agent.wait_idle();
    outstanding.stop_cycle = outstanding.accept_cycle + 1;
    wait_until_done(outstanding);
    env.cycles(600);

    outstanding = clone(0, 3000);
    outstanding.held = 1;
    expect_outcome(outstanding, 3'd5);
    env.submit(outstanding);
    wait_until_reads(outstanding, 1);
    outstanding.stop_cycle = outstanding.accept_cycle + 3000;
    wait_until_done(outstanding);
    outstanding.held = 0;
    env.cycles(300);
    check_err_cause(32'h0, "after the response of a timed-out read");

    long_decode = clone(3);
    env.submit(long_decode);
    wait_until_answered(long_decode);
    env.cycles(100);
    queued = clone(0, 2500);
    queued.held = 1;
    expect_outcome(queued, 3'd5);
    env.submit(queued);
    wait_until_reads(queued, 1);
    queued.stop_cycle = queued.accept_cycle + 2500;
    while (env.ctl.cycle < queued.stop_cycle - 600) @(posedge env.ctl.clk);
    queued.held = 0;
    wait_until_done(queued);
    wait_until_done(long_decode);

    decoding = clone(3, 6000);
    decoding.held = 1;
    expect_outcome(decoding, 3'd5);
    env.submit(decoding);
    wait_until_reads(decoding, 1);
    decoding.stop_cycle = decoding.accept_cycle + 6000;
    while (env.ctl.cycle < decoding.stop_cycle - 1500) @(posedge env.ctl.clk);
    decoding.held = 0;
    wait_until_done(decoding);

    // a page waiting for the stalled writer times out, the committed one completes as corrected
    env.dram.hold_aw = 1;
    first_write = clone(1, 9000);
    first_write.no_bound = 1;
    env.submit(first_write);
    wait_until_awvalid(first_write);
    waiting = clone(2, 12000);
    expect_outcome(waiting, 3'd5);
    env.submit(waiting);
    wait_until_reads(waiting, 1);
    waiting.stop_cycle = waiting.accept_cycle + 12000;
    wait_until_done(waiting);
    erf_log::check(first_write.completions == 0, "committed page completed while its address was stalled");
    env.dram.hold_aw = 0;
    wait_until_done(first_write);
    check_err_cause(32'h0, "at the end");
  endtask

  // Every context's deadline expires within a few cycles of the others, with the reads held.
  task deadlines_at_once();
    erf_job jobs[$];
    int deadline = 20000;
    if (!load_base()) return;
    play_base_setup();
    env.cpl_agent.ready_percent = 100;
    env.dram.wready_percent = 100;
    env.job_agent.gap_percent = 0;
    env.sb.bound_checks = 1;
    for (int i = 0; i < env.contexts; i++) begin
      erf_job job = clone(0, 32'(deadline - 3 * i));
      job.beats[0][59:48] = 12'(100 + i);
      job.check_desc = 0;
      job.held = 1;
      expect_outcome(job, 3'd5);
      jobs.push_back(job);
      env.submit(job);
    end
    env.job_agent.wait_idle();
    foreach (jobs[i]) jobs[i].stop_cycle = jobs[i].accept_cycle + longint'(jobs[i].deadline());
    foreach (jobs[i]) wait_until_done(jobs[i]);
    foreach (jobs[i]) jobs[i].held = 0;
    env.cycles(2000);
  endtask

  // Reset with reads outstanding. The first cycle after it carries an APB access, a job beat and a
  // stale response. Stale responses are dropped and counted, and a new job reads correct data.
  task reset_quarantine();
    erf_job old_jobs[$];
    erf_job unloaded, fresh;
    bit [31:0] status;
    if (!load_base()) return;
    play_base_setup();
    env.job_agent.gap_percent = 0;
    for (int i = 0; i < 3; i++) begin
      erf_job job = clone(i);
      job.held = 1;
      old_jobs.push_back(job);
      env.submit(job);
    end
    foreach (old_jobs[i]) wait_until_reads(old_jobs[i], 1);
    env.cycles(env.seq.latency_max + 10);

    // the sequencer starts a response inside the reset and holds its first beat through it
    fork
      env.reset(1'b0, 8);
      begin
        env.cycles(2);
        old_jobs[0].held = 0;
      end
    join
    unloaded = clone(0);
    expect_outcome(unloaded, 3'd4);
    unloaded.exp_reason = 4'd8;
    env.submit(unloaded);
    env.apb.read(16'h0010, status);
    erf_log::check(status[1] == 1'b1, $sformatf("STATUS 0x%08h lacks QUARANTINE after rst", status));
    wait_until_done(unloaded);
    old_jobs[1].held = 0;
    env.cycles(400);
    check_err_cause(32'h11, "after stale responses and the unloaded job");

    // tables survive rst, only the valid bits and ENABLE need setting again
    env.apb.write(16'h000C, 32'h1F);
    env.enable(1'b1);
    fresh = clone(0);
    env.submit(fresh);
    wait_until_reads(fresh, 1);
    old_jobs[2].held = 0;
    wait_until_done(fresh);
    env.apb.write(16'h0014, 32'h3F);
    env.apb.write(16'h0024, 32'h1);
    env.apb.read(16'h0010, status);
    erf_log::check(status[1] == 1'b0, $sformatf("STATUS 0x%08h still shows QUARANTINE after QUAR_CLEAR", status));
    erf_log::check(env.seq.stale_responses == 3, $sformatf(
                   "%0d responses crossed the reset, expected 3", env.seq.stale_responses));
  endtask

  // Read-data beats accepted on the response port. Both return on a rising edge, where the agents expect
  // their callers.
  task wait_beats(int count);
    int seen = 0;
    while (seen < count) begin
      @(negedge env.ctl.clk);
      if (env.seq.dat_vif.tvalid === 1'b1 && env.seq.dat_vif.tready === 1'b1) seen++;
    end
    @(posedge env.ctl.clk);
  endtask

  task count_beats_until(longint cycle, output int count);
    count = 0;
    while (env.ctl.cycle < cycle) begin
      @(negedge env.ctl.clk);
      if (env.seq.dat_vif.tvalid === 1'b1 && env.seq.dat_vif.tready === 1'b1) count++;
    end
    @(posedge env.ctl.clk);
  endtask

  // A step abandoned while its packet arrives, by abort and then by deadline. Three held jobs keep the other
  // buffers, so the next job can only get the abandoned one, and its reads must give exactly the model's record.
  task abort_mid_packet();
    erf_job fillers[$];
    erf_job aborted, after_abort, timed_out, after_deadline;
    int beats;
    int deadline = 4000;
    if (!load_base()) return;
    play_base_setup();
    env.dram.wready_percent = 100;
    env.cpl_agent.ready_percent = 100;
    env.job_agent.gap_percent = 0;
    env.sb.bound_checks = 1;
    env.set_cap(2, 8);
    for (int i = 0; i < 3; i++) begin
      erf_job job = clone(i == 0 ? 1 : i == 1 ? 2 : 5);
      job.held = 1;
      fillers.push_back(job);
      env.submit(job);
    end
    foreach (fillers[i]) wait_until_reads(fillers[i], 1);

    // abort after eleven beats, so a word is half folded
    aborted = clone(0);
    aborted.held = 1;
    expect_outcome(aborted, 3'd6);
    env.submit(aborted);
    wait_until_reads(aborted, 1);
    env.cycles(env.seq.latency_max + 10);
    env.seq.gap_percent = 80;
    aborted.held = 0;
    wait_beats(11);
    abort_job(aborted);
    erf_log::check(aborted.responses_seen == 0, "the packet ended before its abort");
    after_abort = clone(4);
    env.submit(after_abort);
    wait_until_done(aborted);
    wait_until_done(after_abort);

    // the deadline passes while the packet arrives
    timed_out = clone(0, deadline);
    timed_out.held = 1;
    expect_outcome(timed_out, 3'd5);
    env.submit(timed_out);
    wait_until_reads(timed_out, 1);
    timed_out.stop_cycle = timed_out.accept_cycle + deadline;
    while (env.ctl.cycle < timed_out.stop_cycle - 60) @(posedge env.ctl.clk);
    timed_out.held = 0;
    count_beats_until(timed_out.stop_cycle, beats);
    erf_log::check(beats > 0 && timed_out.responses_seen == 0, $sformatf(
                   "%0d beats before the deadline, packet done %0d", beats, timed_out.responses_seen));
    after_deadline = clone(4);
    env.submit(after_deadline);
    wait_until_done(timed_out);
    wait_until_done(after_deadline);
    env.seq.gap_percent = 5;

    foreach (fillers[i]) fillers[i].held = 0;
    foreach (fillers[i]) wait_until_done(fillers[i]);
    env.cycles(300);
    check_err_cause(32'h0, "at the end");
  endtask

  // Reset in the middle of a DRAM burst, then in the middle of a write response
  task reset_write_guard();
    erf_job cut, fresh, second_cut, last;
    bit [31:0] status;
    int owed;
    if (!load_base()) return;
    play_base_setup();
    env.dram.wready_percent = 100;
    env.dram.w_hold_after = 5;
    cut = clone(0);
    env.submit(cut);
    while (env.dram.open_bursts.size() == 0 || env.dram.open_bursts[0].beats < 5) @(posedge env.ctl.clk);
    env.cycles(10);
    owed = env.z - env.dram.open_bursts[0].beats;
    env.reset(1'b0, 6);
    env.apb.read(16'h0010, status);
    erf_log::check(status[2] == 1'b1, $sformatf("STATUS 0x%08h lacks GUARD with beats owed", status));
    env.apb.write(16'h0024, 32'h1);
    env.apb.write(16'h000C, 32'h1F);
    env.enable(1'b1);
    fresh = clone(1);
    env.submit(fresh);
    env.cycles(200);
    env.dram.w_hold_after = -1;
    wait_until_done(fresh);
    erf_log::check(env.dram.guard_beats == owed, $sformatf(
                   "%0d beats with zero strobes after rst, %0d owed", env.dram.guard_beats, owed));
    erf_log::check(env.dram.guard_responses == 1, $sformatf(
                   "%0d write responses consumed after rst, expected 1", env.dram.guard_responses));
    env.apb.read(16'h0010, status);
    erf_log::check(status[2] == 1'b0, $sformatf("STATUS 0x%08h still shows GUARD", status));

    // burst complete, response still owed
    env.dram.hold_b = 1;
    second_cut = clone(2);
    env.submit(second_cut);
    while (!env.sb.committed(
        second_cut
    ) || env.dram.open_bursts.size() != 0 || env.dram.b_due.size() == 0)
      @(posedge env.ctl.clk);
    env.cycles(20);
    env.reset(1'b0, 6);
    env.apb.write(16'h0024, 32'h1);
    env.apb.write(16'h000C, 32'h1F);
    env.enable(1'b1);
    last = clone(4);
    env.submit(last);
    env.cycles(300);
    env.dram.hold_b = 0;
    wait_until_done(last);
    erf_log::check(env.dram.guard_responses == 2, $sformatf(
                   "%0d write responses consumed after the resets, expected 2", env.dram.guard_responses));
  endtask

  // A rebuild starts once its own read has failed. Holding its responses from then on keeps its
  // member reads outstanding.
  task wait_until_rebuilding(erf_job job, bit hold);
    wait_until_reads(job, 2);
    job.held = hold;
  endtask

  task wait_until_responses(erf_job job, int count, int limit = 400000);
    int waited = 0;
    while (job.responses_seen < count && waited++ < limit) @(posedge env.ctl.clk);
    if (job.responses_seen < count)
      erf_log::error($sformatf("job 0x%04h got %0d of %0d responses", job.tag, job.responses_seen, count));
  endtask

  // Abort of a rebuild with member reads outstanding, between member reads, near its end, and while
  // it waits for an accumulator behind two others. The waiting job's program starts with its RAID
  // step, because the two rebuilds hold every soft buffer and a first read would wait for one.
  task raid_abort();
    erf_job reading, between, near_end, first, second, waiting;
    if (!load_base()) return;
    play_base_setup();
    env.dram.wready_percent = 100;
    env.cpl_agent.ready_percent = 100;
    env.sb.bound_checks = 1;

    reading = clone(0);
    expect_outcome(reading, 3'd6);
    env.submit(reading);
    wait_until_rebuilding(reading, 1'b1);
    env.cycles(20);
    abort_job(reading);
    wait_until_done(reading);
    reading.held = 0;
    env.cycles(env.seq.latency_max + 300);
    check_err_cause(32'h8, "after the member responses of an aborted rebuild");
    env.apb.write(16'h0014, 32'h3F);

    between = clone(1);
    expect_outcome(between, 3'd6);
    env.submit(between);
    wait_until_reads(between, 4);
    env.cycles(50);
    abort_job(between);
    wait_until_done(between);

    // the accumulator decode may already have finished, so either outcome holds
    near_end = clone(2);
    expect_outcome(near_end, 3'd6);
    near_end.outcome_mask = 8'b0100_0010;
    env.submit(near_end);
    wait_until_responses(near_end, 5);
    env.cycles(400);
    abort_job(near_end);
    wait_until_done(near_end);
    if (near_end.got_record[0][18:16] == 3'd1) near_end.stop_cycle = -1;

    first = clone(0);
    second = clone(1);
    waiting = clone(4);
    expect_outcome(waiting, 3'd6);
    env.submit(first);
    env.submit(second);
    wait_until_rebuilding(first, 1'b1);
    wait_until_rebuilding(second, 1'b1);
    env.submit(waiting);
    env.job_agent.wait_idle();
    env.cycles(500);
    erf_log::check(waiting.reads_seen == 0, $sformatf(
                   "third rebuild issued %0d reads while two others held the accumulators", waiting.reads_seen));
    abort_job(waiting);
    wait_until_done(waiting);
    first.held = 0;
    second.held = 0;
    wait_until_done(first);
    wait_until_done(second);
    erf_log::check(env.sb.most_rebuilds_reading == 2, $sformatf(
                   "at most %0d rebuilds read members at once, expected two", env.sb.most_rebuilds_reading));
  endtask

  // The same rebuild phases ended by deadlines
  task raid_deadline();
    erf_job reading, between, first, second, waiting;
    if (!load_base()) return;
    play_base_setup();
    env.dram.wready_percent = 100;
    env.cpl_agent.ready_percent = 100;
    env.sb.bound_checks = 1;

    reading = clone(0, 20000);
    expect_outcome(reading, 3'd5);
    env.submit(reading);
    wait_until_rebuilding(reading, 1'b1);
    reading.stop_cycle = reading.accept_cycle + 20000;
    wait_until_done(reading);
    reading.held = 0;
    env.cycles(env.seq.latency_max + 300);
    check_err_cause(32'h8, "after the member responses of a timed-out rebuild");
    env.apb.write(16'h0014, 32'h3F);

    // the deadline falls between member reads
    between = clone(1, 30000);
    expect_outcome(between, 3'd5);
    env.submit(between);
    wait_until_reads(between, 4);
    between.held = 1;
    between.stop_cycle = between.accept_cycle + 30000;
    wait_until_done(between);
    between.held = 0;
    env.cycles(env.seq.latency_max + 300);

    first = clone(0);
    second = clone(1);
    waiting = clone(4, 15000);
    expect_outcome(waiting, 3'd5);
    env.submit(first);
    env.submit(second);
    wait_until_rebuilding(first, 1'b1);
    wait_until_rebuilding(second, 1'b1);
    env.submit(waiting);
    env.job_agent.wait_idle();
    waiting.stop_cycle = waiting.accept_cycle + 15000;
    wait_until_done(waiting);
    erf_log::check(waiting.reads_seen == 0, $sformatf(
                   "waiting rebuild issued %0d reads while two others held the accumulators", waiting.reads_seen));
    first.held = 0;
    second.held = 0;
    wait_until_done(first);
    wait_until_done(second);
  endtask

  // Statistics window
  localparam bit [15:0] STAT_BASE = 16'h0100;
  localparam int STAT_WORDS = 40;
  localparam int STAT_RESP_GOOD = 3;
  localparam int STAT_RESP_SHORT = 4;
  localparam int STAT_RESP_LONG = 5;
  localparam int STAT_RESP_FAIL = 6;
  localparam int STAT_RESP_DROPPED = 7;
  localparam int STAT_ITERATIONS = 10;
  localparam int STAT_STALLS = 11;
  localparam int STAT_BUF_WAIT = 13;
  localparam int STAT_BUF_WAIT_SUM = 14;
  localparam int STAT_ERRORS = 15;

  function string stat_name(int index);
    string names[16] = '{
        "STAT_CLEAR",
        "STAT_PAGE_READS",
        "STAT_LEVEL_SENSES",
        "STAT_RESP_GOOD",
        "STAT_RESP_SHORT",
        "STAT_RESP_LONG",
        "STAT_RESP_FAIL",
        "STAT_RESP_DROPPED",
        "STAT_DECODES",
        "STAT_DECODE_RESULTS",
        "STAT_ITERATIONS",
        "STAT_STALLS",
        "STAT_EARLY",
        "STAT_BUF_WAIT",
        "STAT_BUF_WAIT_SUM",
        "STAT_ERRORS"
    };
    if (index < 16) return names[index];
    if (index < 24) return $sformatf("STAT_JOBS[%0d]", index - 16);
    return $sformatf("STAT_LATENCY[%0d]", index - 24);
  endfunction

  task read_stat(int index, output bit [31:0] value);
    env.apb.read(STAT_BASE + 16'(4 * index), value);
  endtask

  // every counter, once the last events have reached them
  task read_stats(output bit [31:0] value[STAT_WORDS]);
    env.cycles(64);
    for (int i = 1; i < STAT_WORDS; i++) read_stat(i, value[i]);
  endtask

  // Every counter against the testbench's own count, once the engine is idle. Buffer waits are not seen at the
  // ports, so only their relation is checked here.
  task compare_stats(string when);
    bit [31:0] value[STAT_WORDS];
    string shown;
    longint slack;
    longint responses;
    longint counted;
    read_stats(value);
    erf_log::check(env.sb.decodes_unknown == 0, $sformatf(
                   "%s: %0d records without the model's decoder activity", when, env.sb.decodes_unknown));
    shown = "";
    for (int i = 1; i < STAT_WORDS; i++) begin
      if (value[i] != 0) shown = {shown, $sformatf(" %s=%0d", stat_name(i), value[i])};
      if (i == STAT_BUF_WAIT || i == STAT_BUF_WAIT_SUM) continue;
      if (i == STAT_STALLS) begin
        erf_log::check(value[i] >= env.sb.stalls_min && value[i] <= env.sb.stalls_max, $sformatf(
                       "%s: STAT_STALLS %0d, model %0d to %0d", when, value[i], env.sb.stalls_min, env.sb.stalls_max));
        continue;
      end
      slack = i == STAT_RESP_DROPPED ? env.sb.either_dropped : env.sb.stat_slack[i];
      if (slack == 0)
        erf_log::check(longint'(value[i]) == env.sb.stat[i], $sformatf(
                       "%s: %s reads %0d, testbench counted %0d", when, stat_name(i), value[i], env.sb.stat[i]));
      else
        erf_log::check(longint'(value[i]) >= env.sb.stat[i] && longint'(value[i]) <= env.sb.stat[i] + slack,
                       $sformatf("%s: %s reads %0d, testbench counted %0d to %0d", when, stat_name(i), value[i],
                                 env.sb.stat[i], env.sb.stat[i] + slack));
    end
    // a response that counts either by its class or as dropped counts once
    responses = 0;
    counted = env.sb.either_dropped;
    for (int i = STAT_RESP_GOOD; i <= STAT_RESP_DROPPED; i++) begin
      responses += value[i];
      counted += env.sb.stat[i];
    end
    erf_log::check(responses == counted, $sformatf(
                   "%s: the response counters add up to %0d, the testbench saw %0d responses", when, responses,
                   counted));
    erf_log::check(value[STAT_BUF_WAIT] <= value[STAT_BUF_WAIT_SUM] &&
                       longint'(value[STAT_BUF_WAIT_SUM]) <= longint'(env.contexts) * longint'(value[STAT_BUF_WAIT]),
                   $sformatf("%s: STAT_BUF_WAIT %0d against STAT_BUF_WAIT_SUM %0d", when, value[STAT_BUF_WAIT],
                             value[STAT_BUF_WAIT_SUM]));
    erf_log::note($sformatf("statistics %s:%s", when, shown));
  endtask

  task wait_responses_drained(int limit = 200000);
    int waited = 0;
    while ((env.seq.pending.size() != 0 || env.seq.sending) && waited++ < limit)
      @(posedge env.ctl.clk);
    if (env.seq.pending.size() != 0) erf_log::error("the sequencer still holds responses");
  endtask

  function void expect_no_decode(erf_job job);
    job.exp_decodes = 0;
    job.exp_iterations = 0;
    job.exp_early = 0;
    job.exp_stalls_min = 0;
    job.exp_stalls_max = 0;
  endfunction

  // A mixed case with every kind of outcome, a stale response after rst and stopped jobs, then soft-buffer waits
  // and STAT_CLEAR. Every counter is compared with the testbench's own count after each phase.
  task statistics();
    erf_case mixed;
    erf_job lost[$];
    erf_job held[$];
    erf_job waiting[$];
    erf_job dram_error, timed_out, aborted, again;
    bit [31:0] valid, first_wait, first_sum, second_wait, second_sum, value, jobs_before;
    longint first_cycle, second_cycle;
    mixed = new(env, env.case_dir);
    if (!mixed.load()) return;
    base = mixed;
    play_base_setup();
    valid = 0;
    foreach (mixed.items[i]) begin
      if (mixed.items[i].kind == "job") break;
      if (mixed.items[i].kind == "apb" && mixed.items[i].addr == 16'h000C) valid = mixed.items[i].data;
    end

    // rst with reads outstanding, their responses after it
    env.job_agent.gap_percent = 0;
    lost.push_back(clone(0));
    lost.push_back(clone(3));
    foreach (lost[i]) begin
      lost[i].held = 1;
      env.submit(lost[i]);
    end
    foreach (lost[i]) wait_until_reads(lost[i], 1);
    env.cycles(env.seq.latency_max + 10);
    env.reset(1'b0, 8);
    env.apb.write(16'h000C, valid);
    env.enable(1'b1);
    env.cycles(50);
    foreach (lost[i]) lost[i].held = 0;
    wait_responses_drained();
    erf_log::check(env.seq.stale_responses == 2, $sformatf(
                   "%0d responses crossed the reset, expected 2", env.seq.stale_responses));
    env.apb.write(16'h0024, 32'h1);
    compare_stats("after the stale responses");
    env.apb.write(16'h0014, 32'h3F);

    // the model's case, which loads its tables again
    env.enable(1'b0);
    mixed.run();
    check_quiet(mixed);
    env.apb.write(16'h0014, 32'h3F);
    compare_stats("after the model's case");

    // outcomes the model does not give: DRAM error, timeout and abort with their responses held
    dram_error = clone(4);
    expect_outcome(dram_error, 3'd7);
    env.dram.error_pages[dram_error.dram_addr()] = 2'b10;
    env.submit(dram_error);
    wait_until_done(dram_error);
    timed_out = clone(5, 3000);
    timed_out.held = 1;
    expect_outcome(timed_out, 3'd5);
    expect_no_decode(timed_out);
    env.submit(timed_out);
    wait_until_reads(timed_out, 1);
    timed_out.stop_cycle = timed_out.accept_cycle + 3000;
    aborted = clone(0);
    aborted.held = 1;
    expect_outcome(aborted, 3'd6);
    expect_no_decode(aborted);
    env.submit(aborted);
    wait_until_reads(aborted, 1);
    env.cycles(20);
    abort_job(aborted);
    wait_until_done(aborted);
    wait_until_done(timed_out);
    timed_out.held = 0;
    aborted.held = 0;
    wait_responses_drained();
    env.apb.write(16'h0014, 32'h3F);
    compare_stats("after the DRAM error, timeout and abort");

    // Four jobs hold the four soft buffers, so the next two wait for a grant in every cycle until one is freed.
    env.set_cap(2, 8);
    foreach (mixed.case_jobs[i]) begin
      if (i == 0 || i == 3 || i == 4 || i == 5) begin
        erf_job job = clone(i);
        job.held = 1;
        held.push_back(job);
        env.submit(job);
      end
    end
    foreach (held[i]) wait_until_reads(held[i], 1);
    waiting.push_back(clone(6));
    waiting.push_back(clone(7));
    foreach (waiting[i]) env.submit(waiting[i]);
    env.job_agent.wait_idle();
    env.cycles(200);
    read_stat(STAT_BUF_WAIT, first_wait);
    first_cycle = env.ctl.cycle;
    read_stat(STAT_BUF_WAIT_SUM, first_sum);
    env.cycles(2000);
    read_stat(STAT_BUF_WAIT, second_wait);
    second_cycle = env.ctl.cycle;
    read_stat(STAT_BUF_WAIT_SUM, second_sum);
    foreach (waiting[i])
    erf_log::check(waiting[i].reads_seen == 0, $sformatf(
                   "job 0x%04h issued a read while four jobs held the four soft buffers", waiting[i].tag));
    erf_log::check(second_wait - first_wait == 32'(second_cycle - first_cycle), $sformatf(
                   "STAT_BUF_WAIT rose by %0d over %0d cycles in which two contexts waited", second_wait - first_wait,
                   second_cycle - first_cycle));
    erf_log::check(second_sum - first_sum == 32'(2 * (second_cycle - first_cycle)), $sformatf(
                   "STAT_BUF_WAIT_SUM rose by %0d over %0d cycles in which two contexts waited",
                   second_sum - first_sum, second_cycle - first_cycle));
    erf_log::note($sformatf("buffer waits over %0d cycles: STAT_BUF_WAIT +%0d, STAT_BUF_WAIT_SUM +%0d",
                            second_cycle - first_cycle, second_wait - first_wait, second_sum - first_sum));
    foreach (held[i]) held[i].held = 0;
    foreach (held[i]) wait_until_done(held[i]);
    foreach (waiting[i]) wait_until_done(waiting[i]);
    compare_stats("after the buffer waits");

    // STAT_CLEAR with bit 0 clear does nothing, with bit 0 set clears all, and the rest of the window refuses writes
    read_stat(16, jobs_before);
    env.apb.write(STAT_BASE, 32'hFFFF_FFFE);
    read_stat(16, value);
    erf_log::check(value == jobs_before && jobs_before != 0, $sformatf(
                   "STAT_JOBS[0] %0d after a STAT_CLEAR write without bit 0, %0d before", value, jobs_before));
    env.apb.read_check(STAT_BASE, 32'h0, '1, "STAT_CLEAR");
    env.apb.write_strobe(STAT_BASE, 32'h1, 4'h1, 1'b1);
    read_stat(16, value);
    erf_log::check(value == jobs_before, "a STAT_CLEAR write with partial strobes cleared the counters");
    env.apb.write(STAT_BASE + 16'h0004, 32'h0, 1'b1);
    env.apb.write(16'h0140, 32'h0, 1'b1);
    env.apb.write(STAT_BASE + 16'h00A0, 32'h0, 1'b1);
    env.apb.write(STAT_BASE + 16'h00FC, 32'h0, 1'b1);
    env.apb.read(STAT_BASE + 16'h00A0, value, 1'b1);
    env.apb.read(STAT_BASE + 16'h00FC, value, 1'b1);
    env.apb.read_check(STAT_BASE + 16'h009C, 32'h0, 32'h0, "STAT_LATENCY[15] is mapped");
    env.apb.write(STAT_BASE, 32'h1);
    env.sb.stat_clear();
    compare_stats("after STAT_CLEAR");

    // counting starts again from zero
    again = clone(0);
    env.submit(again);
    wait_until_done(again);
    again = clone(7);
    env.submit(again);
    wait_until_done(again);
    compare_stats("after two jobs following STAT_CLEAR");
    env.apb.write(16'h0014, 32'h3F);
    $display("[tb] statistics saturate only after 2^32 events, which no simulation reaches, so saturation is not checked");
  endtask

  // Ten decoder iterations against the specification's budget of 6,400 cycles from the last soft beat. The end of
  // each iteration is seen by polling STAT_ITERATIONS, so it is late by at most one poll period.
  task ten_iterations();
    erf_job job;
    longint last_beat, seen_at[11], previous_poll, poll_gap, figure;
    bit [31:0] count, stalls;
    bit watching;
    int polls, waited;
    if (!load_base()) return;
    play_base_setup();
    env.apb.write(STAT_BASE, 32'h1);
    env.sb.stat_clear();
    job = clone(0);
    erf_log::check(job.exp_decodes <= 1, "the measured job decodes more than once");
    env.submit(job);
    last_beat = -1;
    watching = 1;
    fork
      while (watching) begin
        @(negedge env.ctl.clk);
        if (env.seq.dat_vif.tvalid === 1'b1 && env.seq.dat_vif.tready === 1'b1) last_beat = env.ctl.cycle;
      end
    join_none

    count = 0;
    previous_poll = -1;
    poll_gap = 0;
    polls = 0;
    waited = 0;
    foreach (seen_at[k]) seen_at[k] = -1;
    while (count < 10 && waited++ < 400000) begin
      bit [31:0] value;
      read_stat(STAT_ITERATIONS, value);
      polls++;
      if (previous_poll >= 0 && env.ctl.cycle - previous_poll > poll_gap) poll_gap = env.ctl.cycle - previous_poll;
      previous_poll = env.ctl.cycle;
      for (int k = int'(count) + 1; k <= int'(value) && k <= 10; k++) seen_at[k] = env.ctl.cycle;
      count = value;
    end
    watching = 0;
    env.apb.read(STAT_BASE + 16'(4 * STAT_STALLS), stalls);
    wait_until_done(job);
    if (seen_at[10] < 0 || last_beat < 0) begin
      erf_log::error($sformatf("STAT_ITERATIONS reached %0d, last read-data beat at %0d", count, last_beat));
      return;
    end
    erf_log::check(job.responses_seen == 7, $sformatf("%0d responses before the decode, expected 7",
                                                      job.responses_seen));
    erf_log::check(last_beat < seen_at[1], "a read-data beat arrived after the first iteration ended");
    figure = seen_at[10] - last_beat;
    $display("[tb] DR-10: CIRC %0d, ten iterations end %0d cycles after the last soft beat (limit 6400)", env.z,
             figure);
    $display("[tb] DR-10: %0.1f cycles per iteration from the last soft beat, %0.1f between iterations 1 and 10",
             real'(figure) / 10.0, real'(seen_at[10] - seen_at[1]) / 9.0);
    $display("[tb] DR-10: first iteration seen %0d cycles after the last soft beat", seen_at[1] - last_beat);
    $display("[tb] DR-10: STAT_STALLS %0d, model %0d to %0d", stalls, job.exp_stalls_min, job.exp_stalls_max);
    $display("[tb] DR-10: STAT_ITERATIONS polled %0d times, every %0d cycles at most, so each end is seen up to %0d cycles late",
             polls, poll_gap, poll_gap);
    erf_log::check(figure <= 6400, $sformatf("ten iterations took %0d cycles from the last soft beat, limit 6400",
                                             figure));
  endtask

  // Soft step words whose read count does not fit the build's soft bits are refused, then the case runs.
  task soft_step_limits();
    bit [15:0] step_lo;
    bit [31:0] kept;
    int reads[3] = '{3, 5, 7};
    step_lo = 16'h0400 + 16'(((7 * 16 + 15) * 2) * 4);
    env.apb.write(step_lo, 32'h0);
    kept = 32'h0;
    foreach (reads[i]) begin
      bit [31:0] word = 32'd3 | (32'd16 << 4) | (32'd10 << 9) | (32'd1 << 14) | (32'(reads[i]) << 23);
      bit refused = reads[i] > (1 << env.soft_bits) - 1;
      env.apb.write(step_lo, word, refused);
      if (!refused) kept = word;
      env.apb.read_check(step_lo, kept, '1, $sformatf("step half after a soft %0d word", reads[i]));
    end
    env.apb.write(step_lo, 32'h0);
    model_case();
  endtask

  // Expected read-back of a table word from the word last written
  function bit [31:0] readback(bit [15:0] addr, bit [31:0] data);
    if (addr >= 16'h0A00 && addr < 16'h0B00) begin
      bit [31:0] value;
      for (int b = 0; b < 4; b++) value[8*b+:8] = {{3{data[8*b+4]}}, data[8*b+:5]};
      return value;
    end
    if (addr >= 16'h2000 && addr < 16'h3000) return data & 32'h1_FFFF;
    if (addr >= 16'h3000 && addr < 16'h4000) return data & 32'h3F;
    return data;
  endfunction

  // Table load and read-back, the step and code-table write checks, and tables surviving rst
  task table_rules();
    bit [31:0] written[bit [15:0]];
    bit [31:0] value;
    bit [15:0] step_lo, step_hi, code_addr;
    if (!load_base()) return;
    play_base_setup();
    foreach (base.items[i]) begin
      if (base.items[i].kind != "apb" || base.items[i].expect_error) continue;
      if (base.items[i].addr >= 16'h0400) written[base.items[i].addr] = base.items[i].data;
    end
    env.apb.read_check(16'h000C, 32'h1F, 32'hFF, "TABLE_VALID after the load");
    env.apb.read_check(16'h0008, 32'h1, '1, "CTRL after the load");
    foreach (written[addr]) env.apb.read_check(addr, readback(addr, written[addr]), '1, "table word");

    // step words are checked as each half is written; program 7 step 15 is first set to a known word
    step_lo = 16'h0400 + 16'(((7 * 16 + 15) * 2) * 4);
    step_hi = step_lo + 16'd4;
    env.apb.write(step_hi, 32'h0);
    env.apb.write(step_lo, 32'h0);
    env.apb.write(step_lo, 32'h0000_0007, 1'b1);  // opcode 7
    env.apb.write(step_lo, 32'h0000_0B11, 1'b1);  // failure target 17
    env.apb.write(step_lo, 32'h0000_0101, 1'b1);  // hard retry, iteration limit 0
    env.apb.write(step_lo, 32'h0000_3F01, 1'b1);  // iteration limit 31
    env.apb.write(step_lo, 32'h2000_0B01, 1'b1);  // reserved bit 29
    env.apb.read_check(step_lo, 32'h0, '1, "refused step half");
    env.apb.write(step_lo, 32'h0000_0B01 | (32'd16 << 4));  // hard retry, end target, 5 iterations
    env.apb.write(step_hi, 32'h8000_0000, 1'b1);  // reserved bit 63
    env.apb.write(step_hi, 32'h0010_0000, 1'b1);  // reserved bit 52
    env.apb.read_check(step_lo, 32'h0000_0B01 | (32'd16 << 4), '1, "accepted step half");
    env.apb.read_check(step_hi, 32'h0, '1, "step half after refused writes");

    // the code table refuses writes while enabled, and any write clears its valid bit
    code_addr = 16'h2000 + 16'd4 * 16'd5;
    env.apb.write(code_addr, written[code_addr], 1'b1);
    env.apb.read_check(16'h000C, 32'h1F, 32'hFF, "TABLE_VALID after a refused code write");
    env.enable(1'b0);
    env.apb.write(code_addr, 32'd144, 1'b1);  // block column 144
    env.apb.write(code_addr, 32'(env.z) << 8, 1'b1);  // shift of CIRC
    env.apb.write(code_addr, written[code_addr] | 32'h1_0000, 1'b1);  // last-in-layer on index 5
    env.apb.write(code_addr, written[code_addr] | 32'h2_0000, 1'b1);  // reserved bit
    env.apb.write(16'h2000 + 16'd4 * 16'd35, written[16'h2000+16'd4*16'd35] & 32'hFFFF, 1'b1);
    env.apb.write(16'h3000, 32'd36, 1'b1);  // pass-2 position 36
    env.apb.read_check(code_addr, readback(code_addr, written[code_addr]), '1, "refused code word");
    env.apb.write(code_addr, written[code_addr]);
    env.apb.read_check(16'h000C, 32'h1E, 32'hFF, "TABLE_VALID after a code write");

    // unmapped table addresses
    env.apb.read(16'h0A60, value, 1'b1);
    env.apb.read(16'h2900, value, 1'b1);

    // contents survive rst, the valid bits and ENABLE do not
    env.apb.write(16'h000C, 32'h1F);
    env.enable(1'b1);
    env.reset(1'b0, 6);
    env.apb.read_check(16'h000C, 32'h0, '1, "TABLE_VALID after rst");
    env.apb.read_check(16'h0008, 32'h0, '1, "CTRL after rst");
    foreach (written[addr]) env.apb.read_check(addr, readback(addr, written[addr]), '1, "table word after rst");
    env.apb.write(16'h0024, 32'h1);
  endtask

  // SLVERR and DECERR write responses end the job as DRAM error, and CAP at 0 holds a channel's reads.
  task dram_error_cap();
    erf_job slverr, decerr, blocked;
    if (!load_base()) return;
    play_base_setup();
    env.apb.write(16'h0018, 32'h20);
    slverr = clone(0);
    expect_outcome(slverr, 3'd7);
    env.dram.error_pages[slverr.dram_addr()] = 2'b10;
    env.submit(slverr);
    wait_until_done(slverr);
    check_err_cause(32'h20, "after SLVERR");
    erf_log::check(env.irq_level(), "irq low with DRAM set and unmasked");
    env.apb.write(16'h0014, 32'h20);
    decerr = clone(1);
    expect_outcome(decerr, 3'd7);
    env.dram.error_pages[decerr.dram_addr()] = 2'b11;
    env.submit(decerr);
    wait_until_done(decerr);
    check_err_cause(32'h20, "after DECERR");
    env.apb.write(16'h0014, 32'h20);
    env.apb.write(16'h0018, 32'h0);

    env.set_cap(2, 0);
    blocked = clone(2);
    env.submit(blocked);
    env.cycles(3000);
    erf_log::check(blocked.reads_seen == 0, "read issued on a channel whose CAP is 0");
    env.set_cap(2, 4);
    wait_until_done(blocked);
  endtask

  // Every job of a model case, pipelined where the model's result cannot depend on order
  task model_case();
    erf_case test_case = new(env, env.case_dir);
    string results;
    if (!test_case.load()) return;
    test_case.run();
    check_quiet(test_case);
    if ($value$plusargs("RESULTS=%s", results)) test_case.write_results(results);
  endtask

  // After a case the engine is idle and ERR_CAUSE holds exactly the causes the case provoked.
  task check_quiet(erf_case test_case);
    bit [31:0] status, cause, expected, unsure;
    int waited = 0;
    do begin
      env.apb.read(16'h0010, status);
    end while (status != 32'h1 &&
    waited++
    < 200);
    erf_log::check(status == 32'h1, $sformatf("STATUS 0x%08h after every job completed, expected IDLE alone", status));
    expected = 0;
    unsure   = 0;
    if (env.seq.sent_kinds.exists(ERF_RESP_SHORT)) expected[1] = 1;
    if (env.seq.sent_kinds.exists(ERF_RESP_LONG) || env.seq.sent_kinds.exists(ERF_RESP_LONG_FAIL)) expected[2] = 1;
    if (env.seq.sent_kinds.exists(ERF_RESP_FAIL)) expected[3] = 1;
    // a long packet that starts with fail status may also count as a fail status
    if (env.seq.sent_kinds.exists(ERF_RESP_LONG_FAIL)) unsure[3] = 1;
    foreach (test_case.case_jobs[i]) if (test_case.case_jobs[i].exp_record[0][18:16] == 3'd4) expected[4] = 1;
    env.apb.read(16'h0014, cause);
    erf_log::check((cause & ~unsure) == (expected & ~unsure), $sformatf(
                   "ERR_CAUSE 0x%02h after the case, expected 0x%02h (bits 0x%02h either way)", cause, expected, unsure
                   ));
  endtask

  // Reset values, reserved bits, PSLVERR cases and the cycle counter
  task registers();
    bit [31:0] config_value;
    bit [31:0] first, second;
    config_value = 32'(env.z) | (32'(env.contexts) << 10) | (32'(env.soft_bits) << 16) | (32'(env.stripe_max) << 18);
    env.apb.read_check(16'h0000, 32'h4552_4610, '1, "ID");
    env.apb.read_check(16'h0004, config_value, '1, "CONFIG");
    env.apb.read_check(16'h0008, 32'h0, '1, "CTRL");
    env.apb.read_check(16'h000C, 32'h0, '1, "TABLE_VALID");
    env.apb.read_check(16'h0010, 32'h1, '1, "STATUS");
    env.apb.read_check(16'h0014, 32'h0, '1, "ERR_CAUSE");
    env.apb.read_check(16'h0018, 32'h0, '1, "ERR_MASK");
    env.apb.read_check(16'h001C, 32'h0, '1, "ABORT");
    env.apb.read_check(16'h0020, 32'h1_0000, '1, "QUARANTINE");
    env.apb.read_check(16'h0024, 32'h0, '1, "QUAR_CLEAR");
    env.apb.read_check(16'h0028, 32'h200, '1, "ERASED_LIMIT");
    env.apb.read_check(16'h002C, 32'h200, '1, "ZERO_LIMIT");
    env.apb.read_check(16'h0030, 32'hFFFF, '1, "SYND_LIMIT");
    env.apb.read_check(16'h0034, 32'h1, '1, "DEC_OFFSET");
    env.apb.read_check(16'h0038, 32'h0, '1, "FLAT_LIMIT");
    for (int c = 0; c < 16; c++) env.apb.read_check(16'h0040 + 16'(4 * c), 32'h4, '1, $sformatf("CAP[%0d]", c));

    // reserved bits read as zero
    env.apb.write(16'h0018, 32'hFFFF_FFFF);
    env.apb.read_check(16'h0018, 32'h3F, '1, "ERR_MASK reserved bits");
    env.apb.write(16'h0018, 32'h0);
    env.apb.write(16'h0020, 32'hFFFF_FFFF);
    env.apb.read_check(16'h0020, 32'hFF_FFFF, '1, "QUARANTINE reserved bits");
    env.apb.write(16'h0020, 32'h1_0000);
    env.apb.write(16'h0034, 32'hFFFF_FFFF);
    env.apb.read_check(16'h0034, 32'h33, '1, "DEC_OFFSET reserved bits");
    env.apb.write(16'h0034, 32'h1);
    env.apb.write(16'h0040, 32'hFFFF_FFFF);
    env.apb.read_check(16'h0040, 32'h3F, '1, "CAP reserved bits");
    env.apb.write(16'h0040, 32'h4);
    env.apb.write(16'h0028, 32'hFFFF_1234);
    env.apb.read_check(16'h0028, 32'h1234, '1, "ERASED_LIMIT reserved bits");
    env.apb.write(16'h0028, 32'h200);

    // PSLVERR
    env.apb.write(16'h0000, 32'h0, 1'b1);
    env.apb.write(16'h0004, 32'h0, 1'b1);
    env.apb.write(16'h0010, 32'h0, 1'b1);
    env.apb.write(16'h003C, 32'h0, 1'b1);
    env.apb.read(16'h0080, first, 1'b1);
    env.apb.read(16'h03FC, first, 1'b1);
    env.apb.write(16'h0084, 32'h0, 1'b1);
    env.apb.write_strobe(16'h0018, 32'h3F, 4'h7, 1'b1);
    env.apb.read_check(16'h0018, 32'h0, '1, "ERR_MASK after a refused partial write");
    env.apb.write_strobe(16'h0008, 32'h1, 4'h0, 1'b1);
    env.apb.read_check(16'h0008, 32'h0, '1, "CTRL after a refused partial write");

    // cycle counter runs
    env.apb.read(16'h003C, first);
    env.cycles(50);
    env.apb.read(16'h003C, second);
    erf_log::check(second - first >= 50 && second - first < 70, $sformatf(
                   "CYCLE moved by %0d over about 55 cycles", second - first));

    // a job while unloaded is a bad job
  endtask

  // A response on a tag that no read holds is dropped and sets STALE_TAG, which drives irq when unmasked.
  task stray_response();
    bit [31:0] cause;
    env.seq.inject_stray(6'd17, env.seq.page_beats);
    env.cycles(env.seq.page_beats + 40);
    env.apb.read_check(16'h0014, 32'h1, '1, "ERR_CAUSE after a stray response");
    erf_log::check(env.irq_level() == 1'b0, "irq high with ERR_MASK clear");
    env.apb.write(16'h0018, 32'h1);
    env.cycles(2);
    erf_log::check(env.irq_level() == 1'b1, "irq low with STALE_TAG set and unmasked");
    env.apb.write(16'h0014, 32'h1);
    env.apb.read_check(16'h0014, 32'h0, '1, "ERR_CAUSE after write-one-to-clear");
    env.cycles(2);
    erf_log::check(env.irq_level() == 1'b0, "irq high after ERR_CAUSE was cleared");
    env.apb.write(16'h0018, 32'h0);
  endtask

  `include "erf_tests_faults.svh"
endclass
