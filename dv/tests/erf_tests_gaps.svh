// Shared-tag abort, jobs queued on a falling edge, resets in traffic and a rebuild under full load

  task gaps(string name);
    case (name)
      "abort_shared_tag": abort_shared_tag();
      "job_falling_edge": job_falling_edge();
      "reset_traffic": reset_traffic();
      "raid_full_load": raid_full_load();
      default: erf_log::error($sformatf("unknown test %s", name));
    endcase
  endtask

  function erf_job clone_tagged(int unit, bit [15:0] tag, bit [31:0] deadline = 0);
    erf_job job = clone(unit, deadline);
    job.beats[0][15:0] = tag;
    job.tag = tag;
    job.exp_record[0][15:0] = tag;
    return job;
  endfunction

  task all_ready();
    env.dram.awready_percent = 100;
    env.dram.wready_percent = 100;
    env.cpl_agent.ready_percent = 100;
    env.seq.ready_percent = 100;
    env.sb.bound_checks = 1;
  endtask

  // An abort hits every running job with its tag and nothing else: not a job of the tag that has completed, not a
  // job of another tag, and not a job of the tag accepted after the abort. Three jobs share the tag, because each
  // holds a soft buffer while its reads are held and the fourth buffer goes to the job of another tag.
  task abort_shared_tag();
    bit [15:0] shared = 16'h2A00;
    int units[3] = '{0, 1, 2};
    erf_job earlier, other, later;
    erf_job hit[$];
    erf_job running[$];
    if (!load_base()) return;
    play_base_setup();
    all_ready();

    earlier = clone_tagged(5, shared);
    env.submit(earlier);
    wait_until_done(earlier);

    foreach (units[i]) begin
      erf_job job = clone_tagged(units[i], shared);
      job.held = 1;
      expect_outcome(job, 3'd6);
      hit.push_back(job);
      env.submit(job);
    end
    other = clone(3);
    other.held = 1;
    env.submit(other);
    foreach (hit[i]) wait_until_reads(hit[i], 1);
    wait_until_reads(other, 1);

    env.sb.running_with_tag(shared, running);
    erf_log::check(running.size() == hit.size(), $sformatf(
                   "%0d running jobs with tag 0x%04h, expected %0d", running.size(), shared, hit.size()));
    env.abort(shared);
    foreach (running[i]) running[i].stop_cycle = env.ctl.cycle;
    foreach (hit[i]) wait_until_done(hit[i]);
    foreach (hit[i]) hit[i].held = 0;
    env.cycles(100);
    erf_log::check(other.completions == 0, "the job of another tag completed while its reads were held");
    other.held = 0;
    wait_until_done(other);

    later = clone_tagged(0, shared);
    env.submit(later);
    wait_until_done(later);
    env.cycles(env.seq.latency_max + 300);
    check_err_cause(32'h0, "after the shared-tag abort");
  endtask

  // Jobs queued on a falling edge, alone and back to back, with and without gaps. Every record must be the model's,
  // so a beat sent twice or skipped shows up as a bad job or a record for an unknown tag.
  task job_falling_edge();
    erf_job jobs[$];
    if (!load_base()) return;
    play_base_setup();
    for (int pass = 0; pass < 2; pass++) begin
      env.job_agent.gap_percent = pass == 0 ? 0 : 50;
      for (int unit = 0; unit < 6; unit++) begin
        erf_job job = clone(unit);
        @(negedge env.ctl.clk);
        env.submit(job);
        wait_until_done(job);
      end
      @(negedge env.ctl.clk);
      jobs.delete();
      foreach (base.case_jobs[unit]) jobs.push_back(clone(unit));
      foreach (jobs[i]) env.submit(jobs[i]);
      foreach (jobs[i]) wait_until_done(jobs[i]);
    end
    erf_log::check(env.job_agent.sent == 24, $sformatf("job agent sent %0d jobs, expected 24", env.job_agent.sent));
  endtask

  // Jobs of the base case, one of them with its reads held so that reads are outstanding at any time
  task start_traffic(ref erf_job jobs[$]);
    int units[4] = '{0, 1, 2, 4};
    jobs.delete();
    foreach (units[i]) jobs.push_back(clone(units[i]));
    jobs[3].held = 1;
    foreach (jobs[i]) env.submit(jobs[i]);
    wait_until_reads(jobs[3], 1);
  endtask

  // rst alone and then rst_por with rst, each in the middle of traffic. The first cycle after each reset carries a
  // job beat, an APB read, a response beat and every sink ready. The response is a stray on tag 33, which the
  // sequencer starts inside the reset and holds until the block takes it. After rst every tag is quarantined and
  // the responses of earlier reads are dropped. After rst_por nothing is quarantined or guarded, and the DRAM fabric,
  // reset with the block, is owed nothing.
  task reset_traffic();
    erf_job jobs[$];
    erf_job unloaded, fresh;
    erf_read kept[$];
    bit [31:0] status;
    if (!load_base()) return;
    play_base_setup();
    all_ready();
    env.job_agent.gap_percent = 0;

    for (int por = 0; por < 2; por++) begin
      start_traffic(jobs);
      begin
        int waited = 0;
        while (env.dram.open_bursts.size() == 0 && waited++ < 200000) @(posedge env.ctl.clk);
        erf_log::check(env.dram.open_bursts.size() != 0, "no DRAM burst open before the reset");
      end
      erf_log::check(env.seq.pending.size() != 0, "no read outstanding before the reset");
      env.seq.hold_responses = 1;
      while (env.seq.sending) @(posedge env.ctl.clk);
      fork
        env.reset(por[0], 8);
        begin
          env.cycles(3);
          kept = env.seq.pending;
          env.seq.pending.delete();
          env.seq.inject_stray(6'd33, env.seq.page_beats);
          env.seq.hold_responses = 0;
        end
      join
      unloaded = clone(0);
      expect_outcome(unloaded, 3'd4);
      unloaded.exp_reason = 4'd8;
      env.submit(unloaded);
      env.apb.read(16'h0010, status);
      if (por) erf_log::check(status[2:1] == 2'b00, $sformatf("STATUS 0x%08h after rst_por", status));
      else erf_log::check(status[1] == 1'b1, $sformatf("STATUS 0x%08h lacks QUARANTINE after rst", status));
      wait_until_done(unloaded);
      while (env.seq.pending.size() != 0 || env.seq.sending) @(posedge env.ctl.clk);
      foreach (kept[i]) env.seq.pending.push_back(kept[i]);
      foreach (jobs[i]) jobs[i].held = 0;

      // tables survive both resets, only the valid bits and ENABLE need setting again
      env.apb.write(16'h000C, 32'h1F);
      env.enable(1'b1);
      if (!por) begin
        int waited = 0;
        while ((env.seq.pending.size() != 0 || env.seq.sending) && waited++ < 200000) @(posedge env.ctl.clk);
        env.cycles(20);
        env.apb.write(16'h0024, 32'h1);
      end
      start_traffic(jobs);
      jobs[3].held = 0;
      foreach (jobs[i]) wait_until_done(jobs[i]);
      env.apb.read(16'h0010, status);
      erf_log::check(status[2:0] == 3'b001, $sformatf("STATUS 0x%08h after the traffic that followed the reset", status));
      check_err_cause(32'h11, "after the reset and the unloaded job");
      env.apb.write(16'h0014, 32'h3F);
    end
    fresh = clone(4);
    env.submit(fresh);
    wait_until_done(fresh);
  endtask

  // Cycles from acceptance to record, and the mean member read from descriptor to last beat
  function void rebuild_times(erf_job rebuild, string label, output longint span, output real member_time);
    span = rebuild.first_valid_cycle - rebuild.accept_cycle;
    member_time = rebuild.member_answered == 0 ? 0.0 : real'(rebuild.member_cycles) / rebuild.member_answered;
    erf_log::check(rebuild.member_answered == 31, $sformatf(
                   "%s: %0d member reads answered, expected 31", label, rebuild.member_answered));
    erf_log::check(span <= longint'(rebuild.deadline()), $sformatf(
                   "%s: rebuild took %0d cycles, past its deadline of %0d", label, span, rebuild.deadline()));
    $display("[tb] rebuild %s: %0d cycles from acceptance to record (deadline %0d, bound %0d), first member read after %0d",
             label, span, rebuild.deadline(), env.sb.completion_bound(rebuild, rebuild.first_valid_cycle, rebuild.first_valid_cycle),
             rebuild.first_member_cycle - rebuild.accept_cycle);
    $display("[tb] rebuild %s: mean member read %0.1f cycles, rebuild %0.1f member-read times", label, member_time,
             member_time == 0.0 ? 0.0 : real'(span) / member_time);
  endfunction

  // A width-31 rebuild alone, and then while every other context holds a job and new jobs keep arriving. The
  // fillers' reads are held for a while, so their contexts stay busy and some wait for a soft buffer, and a new
  // filler is queued for each one released.
  task raid_full_load();
    erf_job alone, rebuild;
    erf_job held[$];
    erf_job fillers[$];
    int next_unit = 1;
    int fillers_during = 0;
    int most_busy = 0;
    longint span;
    real member_time;
    if (!load_base()) return;
    play_base_setup();
    all_ready();
    env.job_agent.gap_percent = 0;

    alone = clone(0);
    env.submit(alone);
    wait_until_done(alone);
    rebuild_times(alone, "alone", span, member_time);

    for (int i = 0; i < env.contexts + 1; i++) begin
      erf_job job = clone(next_unit++);
      job.held = 1;
      held.push_back(job);
      fillers.push_back(job);
      env.submit(job);
      if (i == env.contexts - 2) begin
        env.job_agent.wait_idle();
        rebuild = clone(0);
        env.submit(rebuild);
      end
    end

    while (rebuild.completions == 0) begin
      erf_job job;
      bit [31:0] status;
      env.cycles(env.rng.range(300, 1500));
      env.apb.read(16'h0010, status);
      if (int'(status[15:8]) > most_busy) most_busy = int'(status[15:8]);
      held[0].held = 0;
      void'(held.pop_front());
      job = clone(next_unit);
      next_unit = next_unit == base.case_jobs.size() - 1 ? 1 : next_unit + 1;
      job.held = 1;
      held.push_back(job);
      fillers.push_back(job);
      fillers_during++;
      env.submit(job);
    end
    foreach (held[i]) held[i].held = 0;
    foreach (fillers[i]) wait_until_done(fillers[i]);

    erf_log::check(most_busy == env.contexts, $sformatf(
                   "at most %0d of %0d contexts busy during the rebuild", most_busy, env.contexts));
    rebuild_times(rebuild, "under full load", span, member_time);
    $display("[tb] %0d fillers, %0d of them queued during the rebuild, %0d of %0d contexts busy at most",
             fillers.size(), fillers_during, most_busy, env.contexts);
  endtask
