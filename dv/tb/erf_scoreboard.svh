// Completion, read and DRAM checks against the reference model's expectations

// A response counted by its class, kept until its job's record shows whether a stop came soon after it
class erf_live_response;
  erf_job job;
  int     class_word;
  longint end_cycle;
endclass

class erf_scoreboard;
  // cycles by which the commit point may follow a stop that came too late to prevent it
  localparam int STOP_MARGIN = 4;
  // cycles from an abnormal response's last beat to the last address beat of a read its step still sends, while the
  // descriptor stream is ready
  localparam int STEP_END_MARGIN = 5;
  // cycles by which a response's last beat must come before its job's stop for the response to count
  localparam int STOP_LEAD = 7;
  // Cycles a read-done event may still wait in the engine's queue after STOP_LEAD. The specification gives no bound,
  // so this is the testbench's: 64 events queued ahead, each held up to 16 cycles by its context's lock and the
  // round robin over the event sources.
  localparam int READ_DONE_WAIT = 1024;

  virtual erf_tb_ctl_if ctl;
  erf_dram_model        dram;
  int                   z;
  int                   contexts;
  erf_job               jobs[bit                [15:0]][$];  // every job of a tag, in submission order
  erf_job               order              [$];
  int                   records;
  int                   unexpected_records;
  bit                   bound_checks                     = 1;  // cleared by tests that hold the queues back
  int                   reads_unmatched;
  erf_stripe_map        stripes;
  int                   most_rebuilds_reading;
  int                   rebuild_limit                    = -1;  // cycles a rebuilt job may take, -1 unchecked
  int                   rebuilds_timed;

  // Statistics counters as the testbench counts them since the last rst or clear, indexed by word of the window
  longint               stat                             [40];
  longint               stalls_min;
  longint               stalls_max;
  int                   decodes_unknown;
  // Counts that may be higher than stat by up to this much, where the testbench cannot tell an event
  longint               stat_slack                       [40];
  // Responses that count either by their class or as dropped
  longint               either_dropped;
  // ERR_CAUSE bits provoked since the last rst, and bits that may have been
  bit            [ 5:0] causes;
  bit            [ 5:0] maybe_causes;
  // responses counted by class, and how many of them set each cause
  erf_live_response     live                             [$];
  int                   live_causes                      [6];

  // Cycles in which a completion beat, a write address, write data or a descriptor beat waited for its ready, in
  // cycle order
  longint               cpl_held                         [$];
  longint               aw_held                          [$];
  longint               w_held                           [$];
  longint               rd_held                          [$];

  function new(virtual erf_tb_ctl_if ctl, erf_dram_model dram, int z, int contexts);
    this.ctl = ctl;
    this.dram = dram;
    this.z = z;
    this.contexts = contexts;
  endfunction

  function void add_job(erf_job job);
    job.index = order.size();
    jobs[job.tag].push_back(job);
    order.push_back(job);
  endfunction

  // Several running jobs may share a tag. A record belongs to the one whose acceptance its latency field points at,
  // since no two jobs are accepted in the same cycle. Without such a job the first one still owed a record takes it,
  // so that the checks below report the difference.
  function erf_job job_of_record(erf_cpl_record rec);
    bit [15:0] tag = rec.beats[0][15:0];
    longint accepted = rec.first_valid_cycle - longint'(rec.beats[1][31:0]);
    erf_job owed = null;
    erf_job same_tag[$];
    if (!jobs.exists(tag)) return null;
    same_tag = jobs[tag];
    foreach (same_tag[i]) begin
      erf_job job = same_tag[i];
      if (job.completions == 0 && job.accept_cycle >= 0 && job.accept_cycle == accepted) return job;
      if (owed == null && job.completions == 0 && job.expect_kind != ERF_EXPECT_NONE) owed = job;
    end
    if (owed != null) return owed;
    return same_tag[same_tag.size()-1];
  endfunction

  // running jobs of one tag, those an abort of the tag hits
  function void running_with_tag(bit [15:0] tag, ref erf_job running[$]);
    erf_job same_tag[$];
    running.delete();
    if (!jobs.exists(tag)) return;
    same_tag = jobs[tag];
    foreach (same_tag[i]) begin
      erf_job job = same_tag[i];
      if (job.accept_cycle >= 0 && job.completions == 0 && job.expect_kind != ERF_EXPECT_NONE) running.push_back(job);
    end
  endfunction

  function void stat_clear();
    foreach (stat[i]) stat[i] = 0;
    foreach (stat_slack[i]) stat_slack[i] = 0;
    either_dropped = 0;
    causes = 0;
    maybe_causes = 0;
    live.delete();
    foreach (live_causes[i]) live_causes[i] = 0;
    stalls_min = 0;
    stalls_max = 0;
    decodes_unknown = 0;
  endfunction

  function void address_beat(bit level_sense);
    if (level_sense) stat[2]++;
    else stat[1]++;
  endfunction

  // A response to a read from before the last rst, or to no read, is dropped and sets STALE_TAG. One whose job has
  // completed, or whose step the job has left, is stale: it is dropped and sets no cause. Every other response counts
  // by its class.
  //
  // The first short, long or fail-status response of a step ends the step. A read queued by then belongs to the
  // ended step, and its response is stale. Its address beat comes up to STEP_END_MARGIN cycles after that response's
  // last beat, plus one for every cycle in which a descriptor beat waited for its ready. A failed stripe member is
  // read again and leaves the rebuild running, so member reads neither end a step nor become stale this way. Every
  // response of a stopped job that ends less than STOP_LEAD cycles before the stop, or after it, is stale.
  function void response_done(erf_read read, bit current);
    int class_word;
    bit [5:0] cause;
    bit either;
    longint stop;
    if (!current || read.epoch < 0) begin
      stat[7]++;
      stat[15]++;
      causes[0] = 1'b1;
      return;
    end
    if (read.job != null && read.job.completions != 0) begin
      stat[7]++;
      return;
    end
    case (read.resp)
      ERF_RESP_GOOD: class_word = 3;
      ERF_RESP_SHORT: class_word = 4;
      ERF_RESP_LONG, ERF_RESP_LONG_FAIL: class_word = 5;
      default: class_word = 6;
    endcase
    cause = class_word == 3 ? 6'd0 : 6'(1 << (class_word - 3));
    either = 0;
    if (read.job != null) begin
      erf_job job = read.job;
      stop = stopped_at(job);
      if (stop >= 0 && ctl.cycle > stop - STOP_LEAD) begin
        erf_log::note($sformatf("job 0x%04h read %0d stale: %s response ended at cycle %0d, job stopped at %0d",
                                job.tag, read.job_read, read.resp.name(), ctl.cycle, stop));
        stat[7]++;
        return;
      end
      if (!read.member && job.abnormal_cycle >= 0 && (read.addr_cycle <= job.abnormal_cycle ||
          read.addr_cycle <= job.abnormal_cycle + STEP_END_MARGIN +
          held_between(rd_held, job.abnormal_cycle, read.addr_cycle))) begin
        erf_log::note($sformatf("job 0x%04h read %0d stale: %s response ended at %0d, address beat %0d, step end %0d",
                                job.tag, read.job_read, read.resp.name(), ctl.cycle, read.addr_cycle,
                                job.abnormal_cycle));
        stat[7]++;
        return;
      end
      if (!read.member && class_word != 3) begin
        erf_log::note($sformatf("job 0x%04h read %0d ends its step with a %s response at cycle %0d", job.tag,
                                read.job_read, read.resp.name(), ctl.cycle));
        job.abnormal_cycle = ctl.cycle;
      end
      // A job with optional reads in the model may have left a step early on an erased or all-zero page, which the
      // testbench does not classify, or read its stripe in another order. A late member read may be out when some
      // order of the rebuild ends the job.
      either = job.loose_reads || read.late;
    end
    if (either) begin
      stat_slack[class_word]++;
      either_dropped++;
      maybe_causes |= cause;
      if (class_word != 3) stat_slack[15]++;
      return;
    end
    stat[class_word]++;
    causes |= cause;
    if (class_word != 3) stat[15]++;
    if (read.job != null) begin
      erf_live_response response = new();
      response.job = read.job;
      response.class_word = class_word;
      response.end_cycle = ctl.cycle;
      live.push_back(response);
      if (class_word != 3) live_causes[class_word-3]++;
    end
  endfunction

  // An abort is seen only after the responses that end just before it, so once the job's record shows a timeout or
  // abort, a response counted by its class that ended less than STOP_LEAD cycles before the stop becomes stale. One
  // that ended shortly before that may have waited in the engine's queue until the stop made it stale, so it counts
  // either way.
  function void settle_live(erf_job job, bit stopped);
    longint stop = stopped_at(job);
    for (int i = 0; i < live.size(); i++) begin
      erf_live_response response = live[i];
      int class_word = response.class_word;
      bit stale;
      if (response.job != job) continue;
      live.delete(i);
      i--;
      if (!stopped || stop < 0 || response.end_cycle <= stop - STOP_LEAD - READ_DONE_WAIT) continue;
      stale = response.end_cycle > stop - STOP_LEAD;
      if (stale) begin
        erf_log::note($sformatf("job 0x%04h: the response that ended at cycle %0d is stale after the stop at %0d",
                                job.tag, response.end_cycle, stop));
      end
      stat[class_word]--;
      if (stale) begin
        stat[7]++;
      end else begin
        stat_slack[class_word]++;
        either_dropped++;
      end
      if (class_word == 3) continue;
      stat[15]--;
      if (!stale) stat_slack[15]++;
      live_causes[class_word-3]--;
      if (!stale) maybe_causes[class_word-3] = 1'b1;
      if (live_causes[class_word-3] == 0) causes[class_word-3] = 1'b0;
    end
  endfunction

  // The cycle an abort or the deadline stops a job, whichever comes first, or -1
  function longint stopped_at(erf_job job);
    longint stop = job.stop_cycle;
    if (job.accept_cycle >= 0 && job.deadline() != 0) begin
      longint deadline_cycle = job.accept_cycle + longint'(job.deadline());
      if (stop < 0 || deadline_cycle < stop) stop = deadline_cycle;
    end
    return stop;
  endfunction

  function void count_record(erf_cpl_record rec, erf_job job);
    bit [2:0] outcome = rec.beats[0][18:16];
    longint latency = rec.beats[1][31:0];
    int bin = 0;
    if (job != null && job.accept_cycle >= 0) latency = rec.first_valid_cycle - job.accept_cycle;
    while (bin < 15 && latency >= (longint'(2) << bin)) bin++;
    stat[16+outcome]++;
    stat[24+bin]++;
    if (outcome == 3'd4 || outcome == 3'd7) stat[15]++;
    if (outcome == 3'd4) causes[4] = 1'b1;
    if (outcome == 3'd7) causes[5] = 1'b1;
    if (job != null) settle_live(job, outcome == 3'd5 || outcome == 3'd6);
    if (job == null || job.exp_decodes < 0) begin
      decodes_unknown++;
      return;
    end
    // A job off the model's path may decode any number of times. We allow it one decode per read of its budget and
    // per step, each to the iteration limit.
    if (job.unknown_path) begin
      stat_slack[8] += 16 + job.budget();
      stat_slack[9] += 16 + job.budget();
      stat_slack[10] += 30 * (16 + job.budget());
      stat_slack[12]++;
      stalls_max += job.exp_stalls_max * (16 + job.budget());
      return;
    end
    // a stopped job ran a prefix of the model's decodes
    if (outcome == 3'd5 || outcome == 3'd6) begin
      stat_slack[8] += job.exp_decodes + job.exp_decodes_extra;
      stat_slack[9] += job.exp_decodes + job.exp_decodes_extra;
      stat_slack[10] += job.exp_iterations + job.exp_iterations_extra;
      stat_slack[12] += job.exp_early;
      stalls_max += job.exp_stalls_max;
      return;
    end
    stat[8] += job.exp_decodes;
    stat[9] += job.exp_decodes;
    stat[10] += job.exp_iterations;
    stat_slack[8] += job.exp_decodes_extra;
    stat_slack[9] += job.exp_decodes_extra;
    stat_slack[10] += job.exp_iterations_extra;
    stat[12] += job.exp_early;
    stalls_min += job.exp_stalls_min;
    stalls_max += job.exp_stalls_max;
  endfunction

  // jobs still expecting a record become lost when rst hits them
  function void block_reset();
    stat_clear();
    foreach (order[i]) begin
      if (order[i].completions == 0 && order[i].expect_kind != ERF_EXPECT_NONE) begin
        order[i].expect_kind = ERF_EXPECT_NONE;
      end
    end
  endfunction

  function int expected_records();
    int count = 0;
    foreach (order[i]) if (order[i].expect_kind != ERF_EXPECT_NONE) count++;
    return count;
  endfunction

  function int outstanding_jobs();
    int count = 0;
    foreach (order[i]) if (order[i].expect_kind != ERF_EXPECT_NONE && order[i].completions == 0) count++;
    return count;
  endfunction

  // A read belongs to the running job of its page, to a rebuild whose group holds the die, or for a
  // neighbor read to the job of the wordline below.
  function erf_job match_read(erf_read read);
    erf_job neighbor_of = null;
    erf_job member_of = null;
    foreach (order[i]) begin
      erf_job job = order[i];
      if (job.accept_cycle < 0 || job.completions != 0 || job.expect_kind == ERF_EXPECT_NONE) continue;
      if (!read.level_sense && stripes != null && job.plane() == read.plane && job.block() == read.block
          && job.wl() == read.wl && job.ptype() == read.ptype && stripes.is_member(
              job.chan(), job.die(), read.chan, read.die
          )) begin
        if (member_of != null)
          erf_log::note($sformatf("member read that rebuilds 0x%04h and 0x%04h could both issue", member_of.tag,
                                  job.tag));
        else member_of = job;
      end
      if (job.chan() != read.chan || job.die() != read.die || job.plane() != read.plane || job.block() != read.block)
        continue;
      if (read.wl == job.wl() && (read.level_sense || read.ptype == job.ptype())) begin
        for (int k = i + 1; k < order.size(); k++) begin
          erf_job other = order[k];
          if (other.accept_cycle >= 0 && other.completions == 0 && other.expect_kind != ERF_EXPECT_NONE
              && other.beats[0][59:20] == job.beats[0][59:20])
            erf_log::note($sformatf("read of a page that jobs 0x%04h and 0x%04h both run", job.tag, other.tag));
        end
        return job;
      end
      if (read.wl == job.wl() + 12'd1 && neighbor_of == null) neighbor_of = job;
    end
    if (member_of != null) begin
      read.member = 1;
      return member_of;
    end
    return neighbor_of;
  endfunction

  // Every rebuild reads its members into two landing buffers, and only the two holders of an accumulator read.
  function void member_issued(erf_job job);
    int reading = 0;
    job.member_outstanding++;
    if (job.first_member_cycle < 0) job.first_member_cycle = ctl.cycle;
    erf_log::check(job.member_outstanding <= 2, $sformatf(
                   "job 0x%04h has %0d member reads outstanding, a rebuild has two landing buffers", job.tag,
                   job.member_outstanding));
    foreach (order[i])
    if (order[i].member_outstanding > 0 && order[i].completions == 0 && order[i].stop_cycle < 0) reading++;
    if (reading > most_rebuilds_reading) most_rebuilds_reading = reading;
    erf_log::check(reading <= 2, $sformatf("%0d rebuilds read members at once, there are two accumulators", reading));
  endfunction

  function void read_issued(erf_read read);
    erf_job job = match_read(read);
    if (job == null) begin
      reads_unmatched++;
      erf_log::error($sformatf("read with no running job: %s", read.describe()));
      return;
    end
    read.job = job;
    job.reads_seen++;
    read.job_read = job.reads_seen;
    if (read.member) member_issued(job);
    erf_log::check(job.reads_seen <= int'(job.budget()), $sformatf(
                   "job 0x%04h issued read %0d over its budget of %0d", job.tag, job.reads_seen, job.budget()));
    // the model's reads of one job form a multiset
    if (job.check_desc) begin
      int found = -1;
      foreach (job.exp_addr[k]) begin
        if (found < 0 && !job.exp_used.exists(k) && read.addr_beat[63:6] == job.exp_addr[k][63:6]
            && read.offs_beat[63:6] == job.exp_offs[k][63:6])
          found = k;
      end
      if (found >= 0) begin
        job.exp_used[found] = 1;
        foreach (job.exp_addr[k])
          if (k < job.exp_late.size() && job.exp_late[k] && read.addr_beat[63:6] == job.exp_addr[k][63:6]
              && read.offs_beat[63:6] == job.exp_offs[k][63:6])
            read.late = 1;
      end else
        erf_log::error($sformatf(
                       "job 0x%04h read %0d is not among the model's %0d reads: %s",
                       job.tag,
                       job.reads_seen,
                       job.exp_addr.size(),
                       read.describe()
                       ));
    end
  endfunction

  function void read_answered(erf_read read);
    if (read.job != null && read.member) begin
      read.job.member_outstanding--;
      read.job.member_answered++;
      read.job.member_cycles += ctl.cycle - read.issue_cycle;
    end
    if (read.job != null && read.epoch >= 0) begin
      read.job.responses_seen++;
      read.job.last_response_cycle = ctl.cycle;
    end
  endfunction

  function string field_diff(bit [63:0] got[4], bit [63:0] exp[4]);
    string text = "";
    if (got[0][15:0] != exp[0][15:0]) text = {text, $sformatf(" tag %0h/%0h", got[0][15:0], exp[0][15:0])};
    if (got[0][18:16] != exp[0][18:16]) text = {text, $sformatf(" outcome %0d/%0d", got[0][18:16], exp[0][18:16])};
    if (got[0][23:20] != exp[0][23:20]) text = {text, $sformatf(" reason %0d/%0d", got[0][23:20], exp[0][23:20])};
    if (got[0][29:24] != exp[0][29:24]) text = {text, $sformatf(" reads %0d/%0d", got[0][29:24], exp[0][29:24])};
    if (got[0][36:32] != exp[0][36:32]) text = {text, $sformatf(" iterations %0d/%0d", got[0][36:32], exp[0][36:32])};
    if (got[0][37] != exp[0][37]) text = {text, $sformatf(" weight_valid %0d/%0d", got[0][37], exp[0][37])};
    if (got[0][47:40] != exp[0][47:40]) text = {text, $sformatf(" steps %0d/%0d", got[0][47:40], exp[0][47:40])};
    if (got[0][63:48] != exp[0][63:48]) text = {text, $sformatf(" weight %0d/%0d", got[0][63:48], exp[0][63:48])};
    if (got[1][47:32] != exp[1][47:32]) text = {text, $sformatf(" c01 %0d/%0d", got[1][47:32], exp[1][47:32])};
    if (got[1][63:48] != exp[1][63:48]) text = {text, $sformatf(" c10 %0d/%0d", got[1][63:48], exp[1][63:48])};
    if (got[2][31:0] != exp[2][31:0]) text = {text, $sformatf(" offsets %08h/%08h", got[2][31:0], exp[2][31:0])};
    if (got[2][35:32] != exp[2][35:32]) text = {text, $sformatf(" last_step %0d/%0d", got[2][35:32], exp[2][35:32])};
    if (got[2][47:40] != exp[2][47:40]) text = {text, $sformatf(" decodes %0d/%0d", got[2][47:40], exp[2][47:40])};
    if (got[2][55:48] != exp[2][55:48]) text = {text, $sformatf(" trace_count %0d/%0d", got[2][55:48], exp[2][55:48])};
    if (got[3] != exp[3]) text = {text, $sformatf(" trace %016h/%016h", got[3], exp[3])};
    return text;
  endfunction

  function bit committed(erf_job job);
    return dram.page_awvalid_cycle.exists(job.dram_addr()) && job.accept_cycle >= 0 &&
        dram.page_awvalid_cycle[job.dram_addr()] >= job.accept_cycle;
  endfunction

  // Entries of a list in cycle order that fall in first to last - 1
  function longint held_between(const ref longint held[$], input longint first, input longint last);
    return longint'(first_at(held, last)) - longint'(first_at(held, first));
  endfunction

  function int first_at(const ref longint held[$], input longint cycle);
    int low = 0;
    int high = held.size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (held[middle] < cycle) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  // Every cycle from the stop to the record in which a ready held back the completion queue, the write address or the
  // write data stretches the bound by one.
  function longint completion_bound(erf_job job, longint stop, longint first_valid);
    longint bound = 256 + 24 * contexts;
    if (committed(job)) bound += 2 * (z + 512);
    bound += held_between(cpl_held, stop, first_valid) + held_between(aw_held, stop, first_valid)
        + held_between(w_held, stop, first_valid);
    return bound;
  endfunction

  // The cycle an abort or the deadline stopped a job, or -1
  function longint stop_of(erf_job job);
    longint stop = job.stop_cycle;
    longint deadline_cycle = job.accept_cycle + longint'(job.deadline());
    if (job.outcome_mask[5] && job.expect_kind == ERF_EXPECT_RECORD_OR_STOP && job.accept_cycle >= 0
        && (stop < 0 || deadline_cycle < stop))
      stop = deadline_cycle;
    return stop;
  endfunction

  // A stopped job ends by the phase it was in at the stop. Before the commit point that is the stop outcome, at it
  // the decode outcome, and a record queued before the stop is delivered within the bound.
  function void check_phase(erf_job job, bit [2:0] outcome, longint first_valid);
    longint stop = stop_of(job);
    bit [47:0] addr = job.dram_addr();
    if (stop < 0 || outcome == 3'd5 || outcome == 3'd6) return;
    if (outcome == 3'd0 || outcome == 3'd1 || outcome == 3'd7) begin
      erf_log::check(committed(job) && dram.page_awvalid_cycle[addr] <= stop + STOP_MARGIN, $sformatf(
                     "job 0x%04h stopped at cycle %0d but completed with outcome %0d, commit point %0d", job.tag, stop,
                     outcome, committed(job) ? dram.page_awvalid_cycle[addr] : -1));
    end else begin
      erf_log::check(first_valid - stop <= completion_bound(job, stop, first_valid), $sformatf(
                     "job 0x%04h stopped at cycle %0d, its record of outcome %0d came %0d cycles later, bound %0d",
                     job.tag, stop, outcome, first_valid - stop, completion_bound(job, stop, first_valid)));
    end
  endfunction

  function void record(erf_cpl_record rec);
    bit [15:0] tag = rec.beats[0][15:0];
    bit [2:0] outcome = rec.beats[0][18:16];
    bit [3:0] reason = rec.beats[0][23:20];
    int latency = int'(rec.beats[1][31:0]);
    erf_job job;
    records++;
    job = job_of_record(rec);
    count_record(rec, job);
    if (job == null) begin
      unexpected_records++;
      erf_log::error($sformatf(
                     "completion for unknown tag 0x%04h: %016h %016h %016h %016h",
                     tag,
                     rec.beats[0],
                     rec.beats[1],
                     rec.beats[2],
                     rec.beats[3]
                     ));
      return;
    end
    job.completions++;
    job.got_record = rec.beats;
    job.first_valid_cycle = rec.first_valid_cycle;
    erf_log::note($sformatf(
                  "completion tag 0x%04h outcome %0d reason %0d: %016h %016h %016h %016h",
                  tag,
                  outcome,
                  reason,
                  rec.beats[0],
                  rec.beats[1],
                  rec.beats[2],
                  rec.beats[3]
                  ));
    if (job.completions > 1) begin
      erf_log::error($sformatf("job 0x%04h completed %0d times", tag, job.completions));
      return;
    end
    if (job.expect_kind == ERF_EXPECT_NONE) begin
      erf_log::error($sformatf("job 0x%04h was lost in a reset but completed", tag));
      return;
    end

    // facts the testbench saw itself
    if (job.accept_cycle >= 0)
      erf_log::check(longint'(latency) == rec.first_valid_cycle - job.accept_cycle, $sformatf(
                     "job 0x%04h latency field %0d, seen %0d", tag, latency, rec.first_valid_cycle - job.accept_cycle));
    erf_log::check(int'(rec.beats[0][29:24]) == job.reads_seen, $sformatf(
                   "job 0x%04h reports %0d reads, %0d descriptors seen", tag, rec.beats[0][29:24], job.reads_seen));
    erf_log::check(rec.beats[0][29:24] <= job.budget() || outcome == 3'd4, $sformatf(
                   "job 0x%04h reports %0d reads over its budget %0d", tag, rec.beats[0][29:24], job.budget()));
    if (bound_checks && !job.no_bound && job.accept_cycle >= 0 && job.deadline() != 0) begin
      longint deadline_cycle = job.accept_cycle + longint'(job.deadline());
      longint bound = completion_bound(job, deadline_cycle, rec.first_valid_cycle);
      erf_log::check(longint'(latency) <= longint'(job.deadline()) + bound, $sformatf(
                     "job 0x%04h latency %0d passes deadline %0d plus bound %0d", tag, latency, job.deadline(), bound));
    end
    if (bound_checks && !job.no_bound && job.stop_cycle >= 0 && (outcome == 3'd5 || outcome == 3'd6)) begin
      longint bound = completion_bound(job, job.stop_cycle, rec.first_valid_cycle);
      erf_log::check(rec.first_valid_cycle - job.stop_cycle <= bound, $sformatf(
                     "job 0x%04h completed %0d cycles after its stop, bound %0d", tag,
                     rec.first_valid_cycle - job.stop_cycle, bound));
    end
    if (job.expect_kind == ERF_EXPECT_RECORD_OR_STOP) check_phase(job, outcome, rec.first_valid_cycle);

    // Rebuild time, from the first member read's address beat to the record. A rebuild that ends otherwise has read
    // only part of its stripe, so only rebuilt jobs are bounded.
    if (job.first_member_cycle >= 0) begin
      longint span = rec.first_valid_cycle - job.first_member_cycle;
      real member_time = job.member_answered == 0 ? 0.0 : real'(job.member_cycles) / job.member_answered;
      $display("[tb] rebuild of 0x%04h: outcome %0d, %0d member reads, %0d cycles, mean member read %0.1f cycles", tag,
               outcome, job.member_answered, span, member_time);
      if (rebuild_limit >= 0 && outcome == 3'd1) begin
        rebuilds_timed++;
        erf_log::check(span <= longint'(rebuild_limit), $sformatf(
                       "job 0x%04h rebuilt in %0d cycles, over the limit of %0d", tag, span, rebuild_limit));
      end
    end

    // model expectations
    if (job.expect_kind == ERF_EXPECT_RECORD_OR_STOP && (outcome == 3'd5 || outcome == 3'd6)) begin
      erf_log::check(job.outcome_mask[outcome], $sformatf(
                     "job 0x%04h outcome %0d, but it was neither aborted nor given a short deadline", tag, outcome));
      erf_log::check(reason == 4'd0, $sformatf("job 0x%04h stopped with reason %0d", tag, reason));
    end else if (job.expect_kind == ERF_EXPECT_RECORD || job.expect_kind == ERF_EXPECT_RECORD_OR_STOP) begin
      string diff;
      if (!job.have_record) begin
        erf_log::error($sformatf("job 0x%04h has no model record", tag));
      end else begin
        bit [63:0] got[4], exp[4];
        foreach (got[b]) begin
          got[b] = rec.beats[b] & job.exp_mask[b];
          exp[b] = job.exp_record[b] & job.exp_mask[b];
        end
        diff = field_diff(got, exp);
        erf_log::check(diff == "", $sformatf("job 0x%04h record differs from the model (seen/model):%s", tag, diff));
        if (job.check_desc) check_reads_used(job);
      end
    end else begin
      erf_log::check(job.outcome_mask[outcome], $sformatf(
                     "job 0x%04h outcome %0d not among allowed 0x%02h", tag, outcome, job.outcome_mask));
      if (job.check_reason)
        erf_log::check(reason == job.exp_reason, $sformatf(
                       "job 0x%04h reason %0d, expected %0d", tag, reason, job.exp_reason));
    end
    check_page(job, outcome);
  endfunction

  // Every read the model must issue was seen. Reads that may follow an early stop are optional. A rerun repeats the
  // reads of the attempt it follows, so a seen read may have taken an optional entry of the same descriptor in place
  // of a required one, and the entries are counted by descriptor.
  function void check_reads_used(erf_job job);
    int missing = 0;
    foreach (job.exp_addr[k]) begin
      int required = 0;
      int used = 0;
      bit first = 1;
      foreach (job.exp_addr[j]) begin
        if (job.exp_addr[j][63:6] != job.exp_addr[k][63:6] || job.exp_offs[j][63:6] != job.exp_offs[k][63:6]) continue;
        if (j < k) first = 0;
        if (!(j < job.exp_optional.size() && job.exp_optional[j])) required++;
        if (job.exp_used.exists(j)) used++;
      end
      if (first && used < required) missing += required - used;
    end
    erf_log::check(missing == 0, $sformatf("job 0x%04h did not issue %0d of the model's reads", job.tag, missing));
  endfunction

  function void check_page(erf_job job, bit [2:0] outcome);
    bit [47:0] addr = job.dram_addr();
    int writes = dram.writes_since(addr, job.accept_cycle);
    if (outcome == 3'd0 || outcome == 3'd1) begin
      byte unsigned page[];
      bit [31:0] crc;
      erf_log::check(writes == 1, $sformatf("job 0x%04h succeeded with %0d page writes", job.tag, writes));
      dram.read_page(addr, page);
      crc = erf_crc32c(page, page.size() - 4);
      erf_log::check(crc == {page[page.size()-1], page[page.size()-2], page[page.size()-3], page[page.size()-4]},
                     $sformatf("job 0x%04h succeeded but its DRAM page has a bad CRC", job.tag));
      if (job.have_page) begin
        int wrong = 0;
        int first = -1;
        foreach (page[i])
        if (page[i] != job.exp_page[i]) begin
          wrong++;
          if (first < 0) first = i;
        end
        erf_log::check(wrong == 0, $sformatf(
                       "job 0x%04h DRAM page differs from the model in %0d bytes, first %0d", job.tag, wrong, first));
      end
    end else if (outcome == 3'd7) begin
      erf_log::check(writes == 1 && dram.error_pages.exists(addr), $sformatf(
                     "job 0x%04h DRAM error with %0d writes to a page that answers OKAY", job.tag, writes));
    end else if (outcome != 3'd4) begin
      erf_log::check(writes == 0, $sformatf("job 0x%04h outcome %0d but its page was written", job.tag, outcome));
      erf_log::check(!committed(job), $sformatf(
                     "job 0x%04h outcome %0d after its write address was issued", job.tag, outcome));
    end
  endfunction

  function void final_check();
    if (rebuild_limit >= 0)
      erf_log::check(rebuilds_timed != 0, "a rebuild limit was given, but no job was rebuilt");
    foreach (order[i]) begin
      erf_job job = order[i];
      if (job.expect_kind != ERF_EXPECT_NONE)
        erf_log::check(job.completions == 1, $sformatf(
                       "job 0x%04h completed %0d times, expected once", job.tag, job.completions));
    end
  endfunction
endclass
