// Constrained-random traffic: a case the model draws from its seed, replayed with random timing, aborts, short
// deadlines and two block resets

  // Jobs accepted and still owed a record
  function void running_jobs(erf_case drawn, ref erf_job running[$]);
    running.delete();
    foreach (drawn.case_jobs[i]) begin
      erf_job job = drawn.case_jobs[i];
      if (job.accept_cycle >= 0 && job.completions == 0 && job.expect_kind != ERF_EXPECT_NONE) running.push_back(job);
    end
  endfunction

  // A stopped job may still complete with the model's record, because the stop can come after its commit point.
  function void allow_stop(erf_job job, bit [2:0] outcome);
    if (job.expect_kind == ERF_EXPECT_RECORD) begin
      job.expect_kind  = ERF_EXPECT_RECORD_OR_STOP;
      job.outcome_mask = '0;
    end
    job.outcome_mask[outcome] = 1'b1;
  endfunction

  task abort_running(erf_case drawn, ref int aborts);
    erf_job running[$];
    erf_job victim;
    running_jobs(drawn, running);
    if (running.size() == 0) return;
    victim = running[env.rng.range(0, running.size() - 1)];
    allow_stop(victim, 3'd6);
    env.abort(victim.tag);
    victim.stop_cycle = env.ctl.cycle;
    aborts++;
  endtask

  // rst while jobs run. Once the stale responses are in, the tables are made valid again and the quarantine is
  // cleared, so the jobs after the reset see the engine as the model does.
  task traffic_reset(erf_case drawn, ref int lost);
    erf_job running[$];
    bit [31:0] status;
    drawn.paused = 1;
    env.job_agent.wait_idle();
    env.cycles(env.rng.range(0, 300));
    running_jobs(drawn, running);
    lost += running.size();
    env.reset(1'b0, env.rng.range(2, 12));
    env.apb.read(16'h0010, status);
    erf_log::check(status[1] == 1'b1, $sformatf("STATUS 0x%08h lacks QUARANTINE in the first cycle after rst", status));
    // The retry state survives rst and holds the write-backs of the jobs before it, so it is not loaded again.
    play_base_setup(drawn.retry_valid);
    while (env.seq.pending.size() != 0 || env.seq.sending) @(posedge env.ctl.clk);
    env.apb.write(16'h0024, 32'h1);
    erf_log::note($sformatf("rst with %0d jobs running, %0d stale responses so far", running.size(),
                            env.seq.stale_responses));
    drawn.paused = 0;
  endtask

  task random_traffic();
    erf_case drawn;
    int reset_at[2];
    int resets = 0;
    int aborts = 0;
    int lost = 0;
    int short_deadlines = 0;
    int dram_errors = 0;
    int stopped = 0;
    int compared = 0;
    int loose = 0;
    int off_path = 0;
    bit running = 1;
    longint unsigned timing_seed = {$urandom, $urandom};

    // timing comes from the simulator's seed, the case from the model's
    env.rng.reseed(timing_seed);
    env.cpl_agent.ready_percent = env.rng.range(30, 100);
    env.seq.ready_percent = env.rng.range(30, 100);
    env.dram.awready_percent = env.rng.range(30, 100);
    env.dram.wready_percent = env.rng.range(30, 100);
    env.job_agent.gap_percent = env.rng.range(0, 50);
    env.seq.gap_percent = env.rng.range(0, 30);
    env.seq.latency_min = env.rng.range(20, 200);
    env.seq.latency_max = env.seq.latency_min + env.rng.range(50, 1500);
    env.sb.bound_checks = 1;
    $display("[tb] timing seed %0d: ready cpl %0d rd %0d aw %0d w %0d, gaps job %0d rdat %0d, latency %0d to %0d",
             timing_seed, env.cpl_agent.ready_percent, env.seq.ready_percent, env.dram.awready_percent,
             env.dram.wready_percent, env.job_agent.gap_percent, env.seq.gap_percent, env.seq.latency_min,
             env.seq.latency_max);

    drawn = new(env, env.case_dir);
    if (!drawn.load()) return;
    base = drawn;
    drawn.member_pages = 1;
    foreach (drawn.items[i]) begin
      if (drawn.items[i].kind == "job") break;
      if (drawn.items[i].kind == "apb" && drawn.items[i].addr == 16'h000C) drawn.retry_valid = drawn.items[i].data[5];
    end
    drawn.carried_state = drawn.retry_valid || env.nand_model.die_disturb_reads.size() != 0;
    // a delivered page whose write the fabric refuses ends the job as a DRAM error, with the model's reads
    foreach (drawn.case_jobs[i]) begin
      erf_job job = drawn.case_jobs[i];
      if (job.exp_record[0][18:17] == 2'b00 && env.rng.chance(10)) begin
        env.dram.error_pages[job.dram_addr()] = env.rng.chance(50) ? 2'b10 : 2'b11;
        job.expect_kind = ERF_EXPECT_OUTCOME;
        job.outcome_mask = 8'h80;
        job.check_reason = 1;
        job.exp_reason = 4'd0;
        dram_errors++;
      end
    end
    foreach (drawn.case_jobs[i]) begin
      erf_job job = drawn.case_jobs[i];
      if (job.end_beat == 2 && env.rng.chance(8)) begin
        job.beats[1][31:0] = 32'(env.rng.range(500, 30000));
        allow_stop(job, 3'd5);
        short_deadlines++;
      end
    end
    reset_at[0] = env.rng.range(drawn.case_jobs.size() / 5, drawn.case_jobs.size() / 2);
    reset_at[1] = env.rng.range(drawn.case_jobs.size() / 2 + 1, 4 * drawn.case_jobs.size() / 5);

    fork
      begin
        drawn.run();
        running = 0;
      end
      while (running) begin
        env.cycles(env.rng.range(1000, 6000));
        if (!running) break;
        if (resets < 2 && drawn.submitted >= reset_at[resets]) begin
          traffic_reset(drawn, lost);
          resets++;
        end else if (env.rng.chance(20)) begin
          abort_running(drawn, aborts);
        end
      end
    join

    // once the late responses of stopped jobs are in, the engine is idle with nothing quarantined or guarded
    while (env.seq.pending.size() != 0 || env.seq.sending) @(posedge env.ctl.clk);
    env.cycles(200);
    env.apb.read_check(16'h0010, 32'h1, 32'hFFFF, "STATUS at the end of the traffic");
    check_seen_causes("at the end of the traffic");
    compare_stats("at the end of the traffic");

    foreach (drawn.case_jobs[i]) begin
      erf_job job = drawn.case_jobs[i];
      if (job.loose_reads) loose++;
      if (job.completions == 0) continue;
      if (job.unknown_path) off_path++;
      if (job.got_record[0][18:16] == 3'd5 || job.got_record[0][18:16] == 3'd6) stopped++;
      else if (job.expect_kind == ERF_EXPECT_RECORD || job.expect_kind == ERF_EXPECT_RECORD_OR_STOP) compared++;
    end
    erf_log::check(resets == 2, $sformatf("%0d resets in traffic, expected 2", resets));
    $display("[tb] %0d jobs: %0d records compared with the model, %0d stopped, %0d lost in %0d resets",
             drawn.case_jobs.size(), compared, stopped, lost, resets);
    $display("[tb] %0d aborts, %0d short deadlines, %0d DRAM error pages, %0d stale responses", aborts, short_deadlines,
             dram_errors, env.seq.stale_responses);
    $display("[tb] %0d jobs with a read count the model bounds from below, %0d records checked off the model's path",
             loose, off_path);
  endtask
