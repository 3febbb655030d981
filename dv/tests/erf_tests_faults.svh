// Stale responses after an abnormal one, a stale packet at a kept soft buffer, and the quarantine time over rst

  task faults(string name);
    case (name)
      "stale_after_abnormal": stale_after_abnormal();
      "kept_buffer_quiet": kept_buffer_quiet();
      "quarantine_por": quarantine_por();
      default: erf_log::error($sformatf("unknown test %s", name));
    endcase
  endtask

  function void inject(erf_job job, int job_read, erf_resp_e resp, int beats);
    erf_injection injection = new();
    injection.job_tag = job.tag;
    injection.job_read = job_read;
    injection.resp = resp;
    injection.beats = beats;
    env.seq.injections.push_back(injection);
  endfunction

  // Takes the first reads of a job off the sequencer's queue, in issue order, so that the test sends them itself
  function void take_reads(erf_job job, int count, ref erf_read reads[$]);
    reads.delete();
    for (int i = 0; i < env.seq.pending.size() && reads.size() < count; i++) begin
      if (env.seq.pending[i].job == job) begin
        reads.push_back(env.seq.pending[i]);
        env.seq.pending.delete(i);
        i--;
      end
    end
    erf_log::check(reads.size() == count, $sformatf(
                   "job 0x%04h has %0d reads outstanding, expected %0d", job.tag, reads.size(), count));
  endfunction

  // Sends one response through the sequencer model, beats back to back. Called at a rising edge, it puts the first
  // beat on the port for the next cycle, and it returns at the edge where the last beat is taken. A call made at that
  // edge overrides the model's TVALID low, so two calls in a row leave no idle cycle.
  task send_response(erf_read read);
    bit cells[];
    cells = read.cells;
    env.seq.send(read, cells);
  endtask

  task wait_until_cycle(longint cycle);
    while (env.ctl.cycle < cycle) @(posedge env.ctl.clk);
  endtask

  // Cycles in which a read-data beat is taken, noted while watching is set
  longint beat_cycles[$];
  bit watching_beats;

  task watch_beats();
    beat_cycles.delete();
    watching_beats = 1;
    fork
      while (watching_beats) begin
        @(negedge env.ctl.clk);
        if (env.seq.dat_vif.tvalid === 1'b1 && env.seq.dat_vif.tready === 1'b1) beat_cycles.push_back(env.ctl.cycle);
      end
    join_none
  endtask

  task check_stat(bit [31:0] value[STAT_WORDS], int index, longint expected, string what);
    erf_log::check(longint'(value[index]) == expected, $sformatf(
                   "%s: %s reads %0d, expected %0d", what, stat_name(index), value[index], expected));
  endtask

  // Program 0 of the case is one soft step of three reads, answered 600 cycles after their descriptors. The short
  // packet of read 0 ends the step, so the fail status of read 1 in the next cycle and the good page of read 2 right
  // after it are stale. The step runs again and decodes. Only the short packet counts by its class.
  task stale_after_abnormal();
    erf_job job;
    erf_read first_try[$];
    bit [31:0] value[STAT_WORDS];
    int train_beats;
    int reads;
    longint short_end;
    if (!load_base()) return;
    play_base_setup();
    all_ready();
    env.seq.gap_percent = 0;
    env.seq.latency_min = 600;
    env.seq.latency_max = 600;
    env.seq.injections.delete();
    env.apb.write(STAT_BASE, 32'h1);
    env.sb.stat_clear();
    env.apb.write(16'h0014, 32'h3F);

    job = clone(0);
    inject(job, 1, ERF_RESP_SHORT, 7);
    inject(job, 2, ERF_RESP_FAIL, 1);
    env.seq.hold_responses = 1;
    env.submit(job);
    wait_until_reads(job, 3);
    take_reads(job, 3, first_try);
    if (first_try.size() != 3) return;
    wait_until_cycle(first_try[0].issue_cycle + 600);
    watch_beats();
    foreach (first_try[i]) send_response(first_try[i]);
    watching_beats = 0;
    env.seq.hold_responses = 0;

    // the stimulus itself: 7 + 1 + N / 128 beats, none idle
    train_beats = 7 + 1 + env.seq.page_beats;
    erf_log::check(beat_cycles.size() == train_beats && beat_cycles[train_beats-1] - beat_cycles[0] == train_beats - 1,
                   $sformatf("the three responses took %0d beats over %0d cycles, expected %0d beats back to back",
                             beat_cycles.size(), beat_cycles.size() == 0 ? 0 : beat_cycles[$] - beat_cycles[0] + 1,
                             train_beats));
    if (beat_cycles.size() == train_beats) begin
      short_end = beat_cycles[6];
      erf_log::note($sformatf("short packet ends in cycle %0d, fail status in %0d, good page in %0d to %0d", short_end,
                              beat_cycles[7], beat_cycles[8], beat_cycles[train_beats-1]));
    end

    wait_until_done(job);
    wait_responses_drained();
    read_stats(value);
    reads = job.completions == 0 ? 0 : int'(job.got_record[0][29:24]);
    erf_log::check(reads == 6, $sformatf("job 0x%04h reports %0d reads, the step twice is 6", job.tag, reads));
    check_stat(value, STAT_RESP_GOOD, reads - 3, "stale responses after a short packet");
    check_stat(value, STAT_RESP_SHORT, 1, "stale responses after a short packet");
    check_stat(value, STAT_RESP_LONG, 0, "stale responses after a short packet");
    check_stat(value, STAT_RESP_FAIL, 0, "stale responses after a short packet");
    check_stat(value, STAT_RESP_DROPPED, 2, "stale responses after a short packet");
    check_stat(value, STAT_ERRORS, 1, "stale responses after a short packet");
    check_err_cause(32'h2, "after a short packet and two stale responses");
  endtask

  // The same job once for every gap g from 2 to 16 cycles between the end of the short packet of read 0 and the first
  // beat of a short packet of read 1, which the step no longer expects. The context keeps its soft buffer for the
  // rerun while the stale packet arrives, so the stale beats must not reach the buffer or its grant. Read 2 answers
  // after read 1. Each job must give the model's record and page, and only the first short packet counts by class.
  task kept_buffer_quiet();
    erf_job job;
    erf_read first_try[$];
    bit [31:0] earlier[STAT_WORDS];
    bit [31:0] later[STAT_WORDS];
    int stale_beats = 7;
    int short_beats;
    if (!load_base()) return;
    play_base_setup();
    all_ready();
    env.seq.gap_percent = 0;
    env.seq.latency_min = 600;
    env.seq.latency_max = 600;
    env.seq.injections.delete();
    env.apb.write(STAT_BASE, 32'h1);
    env.sb.stat_clear();
    env.apb.write(16'h0014, 32'h3F);
    short_beats = env.seq.page_beats - 8;
    read_stats(earlier);

    for (int gap = 2; gap <= 16; gap++) begin
      string what = $sformatf("stale short packet %0d cycles after the short one", gap);
      int good;
      job = clone(0);
      inject(job, 1, ERF_RESP_SHORT, short_beats);
      inject(job, 2, ERF_RESP_SHORT, stale_beats);
      env.seq.hold_responses = 1;
      env.submit(job);
      wait_until_reads(job, 3);
      take_reads(job, 3, first_try);
      if (first_try.size() != 3) return;
      wait_until_cycle(first_try[0].issue_cycle + 600);
      watch_beats();
      send_response(first_try[0]);
      env.cycles(gap - 1);
      send_response(first_try[1]);
      watching_beats = 0;
      env.seq.pending.push_back(first_try[2]);
      env.seq.hold_responses = 0;
      erf_log::check(beat_cycles.size() == short_beats + stale_beats
                     && beat_cycles[short_beats] - beat_cycles[short_beats-1] == gap,
                     $sformatf("%s: %0d beats, the stale packet began %0d cycles after the short one", what,
                               beat_cycles.size(), beat_cycles.size() <= short_beats ? -1 :
                               beat_cycles[short_beats] - beat_cycles[short_beats-1]));
      wait_until_done(job);
      wait_responses_drained();
      erf_log::note($sformatf("%s: job 0x%04h done, outcome %0d, %0d reads", what, job.tag,
                              job.got_record[0][18:16], job.got_record[0][29:24]));

      read_stats(later);
      good = job.completions == 0 ? 0 : int'(job.got_record[0][29:24]) - 3;
      check_stat(later, STAT_RESP_GOOD, longint'(earlier[STAT_RESP_GOOD]) + good, what);
      check_stat(later, STAT_RESP_SHORT, longint'(earlier[STAT_RESP_SHORT]) + 1, what);
      check_stat(later, STAT_RESP_LONG, longint'(earlier[STAT_RESP_LONG]), what);
      check_stat(later, STAT_RESP_FAIL, longint'(earlier[STAT_RESP_FAIL]), what);
      check_stat(later, STAT_RESP_DROPPED, longint'(earlier[STAT_RESP_DROPPED]) + 2, what);
      check_stat(later, STAT_ERRORS, longint'(earlier[STAT_ERRORS]) + 1, what);
      check_err_cause(32'h2, what);
      env.apb.write(16'h0014, 32'h3F);
      earlier = later;
    end
  endtask

  // QUARANTINE keeps the value firmware wrote over rst. Four hard retries have their reads out when rst is asserted
  // for 3 cycles, and the sequencer answers them 150,000 cycles after their descriptors. The tags stay quarantined
  // for QUARANTINE cycles after the release, so 300 cycles past the reset value of 0x10000 STATUS.QUARANTINE is still
  // set, and 300 cycles past 0x30000 it is clear. The late answers are dropped on their quarantined tags. The
  // power-on reset then restores the reset value.
  task quarantine_por();
    erf_job jobs[$];
    bit [31:0] status;
    bit [31:0] value[STAT_WORDS];
    longint release_cycle;
    int waited;
    if (!load_base()) return;
    play_base_setup();
    all_ready();
    env.job_agent.gap_percent = 0;
    env.apb.write(16'h0020, 32'h3_0000);
    env.apb.read_check(16'h0020, 32'h3_0000, '1, "QUARANTINE as written");

    env.seq.latency_min = 150000;
    env.seq.latency_max = 150000;
    for (int unit = 0; unit < 4; unit++) jobs.push_back(clone(unit));
    foreach (jobs[i]) env.submit(jobs[i]);
    foreach (jobs[i]) wait_until_reads(jobs[i], 1);
    env.cycles(20);
    erf_log::check(env.seq.pending.size() == 4, $sformatf(
                   "%0d reads outstanding before the reset, expected 4", env.seq.pending.size()));

    env.reset(1'b0, 3);
    release_cycle = env.ctl.cycle;
    env.apb.read_check(16'h0020, 32'h3_0000, '1, "QUARANTINE after rst");
    env.apb.read(16'h0010, status);
    erf_log::check(status[1] == 1'b1, $sformatf("STATUS 0x%08h lacks QUARANTINE after rst", status));

    wait_until_cycle(release_cycle + 32'h1_0000 + 300);
    env.apb.read(16'h0010, status);
    erf_log::check(status[1] == 1'b1, $sformatf(
                   "STATUS 0x%08h lacks QUARANTINE %0d cycles after rst with QUARANTINE 0x30000", status,
                   env.ctl.cycle - release_cycle));

    waited = 0;
    while ((env.seq.pending.size() != 0 || env.seq.sending) && waited++ < 200000) @(posedge env.ctl.clk);
    erf_log::check(env.seq.stale_responses == 4, $sformatf(
                   "%0d responses crossed the reset, expected 4", env.seq.stale_responses));
    read_stats(value);
    check_stat(value, STAT_RESP_DROPPED, 4, "after the late answers");
    check_stat(value, STAT_ERRORS, 4, "after the late answers");
    check_stat(value, STAT_RESP_GOOD, 0, "after the late answers");
    check_stat(value, STAT_RESP_SHORT, 0, "after the late answers");
    check_stat(value, STAT_RESP_LONG, 0, "after the late answers");
    check_stat(value, STAT_RESP_FAIL, 0, "after the late answers");
    check_err_cause(32'h1, "after the late answers");
    env.apb.read(16'h0010, status);
    erf_log::check(status[1] == 1'b1, $sformatf(
                   "STATUS 0x%08h lacks QUARANTINE %0d cycles after rst, with 60 tags never answered", status,
                   env.ctl.cycle - release_cycle));

    wait_until_cycle(release_cycle + 32'h3_0000 + 300);
    env.apb.read(16'h0010, status);
    erf_log::check(status[1] == 1'b0, $sformatf(
                   "STATUS 0x%08h still shows QUARANTINE %0d cycles after rst", status, env.ctl.cycle - release_cycle));
    env.apb.write(16'h0014, 32'h3F);

    env.reset(1'b1, 8);
    env.apb.read_check(16'h0020, 32'h1_0000, '1, "QUARANTINE after rst_por");
    env.apb.read_check(16'h0010, 32'h1, '1, "STATUS after rst_por");
    env.seq.latency_min = 40;
    env.seq.latency_max = 400;
  endtask
