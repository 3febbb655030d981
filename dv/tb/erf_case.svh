// Case files written by the reference model: stimulus, die images, faults and expected results

class erf_case_item;
  string         kind;  // "apb", "job" or "wait"
  bit     [15:0] addr;
  bit     [31:0] data;
  bit            expect_error;
  int            count;
  erf_job        job;
endclass

class erf_case;
  erf_env              env;
  string               dir;
  erf_case_item        items                                       [$];
  erf_job              case_jobs                                   [$];
  bit           [63:0] exp_records                                 [$];
  int                  fault_number                                [$];
  string               fault_kind                                  [$];
  int                  total_completions;
  bit                  serial;  // honor every wait of the stimulus
  bit                  reorder;  // a job may start ahead of an earlier one that waits
  erf_job              waiting                                     [$];
  int                  submitted;
  int                  limit;  // cycles any one wait of the case may take
  bit                  loaded;
  bit                  paused;  // a test holds back the next job, for a reset
  bit                  member_pages;  // a job also waits for a rebuild that may read its page as a member
  bit                  carried_state;  // jobs share retry state and read disturb, so a stopped job changes later ones
  bit                  retry_valid;  // the case sets TABLE_VALID bit 5

  function new(erf_env env, string dir);
    this.env = env;
    this.dir = dir;
    serial   = $test$plusargs("SERIAL");
    reorder  = $test$plusargs("REORDER");
    if (!$value$plusargs("CASE_CYCLES=%d", limit)) limit = 2_000_000;
  endfunction

  function int open_file(string name, output int fd);
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) erf_log::error($sformatf("case file %s/%s is missing (run the model first)", dir, name));
    return fd;
  endfunction

  function bit load();
    int fd;
    string line;
    loaded = 0;
    if (dir == "") begin
      erf_log::error("this test needs +CASE_DIR=<folder of the model's case output>");
      return 0;
    end
    if (!load_dies() || !load_stimulus() || !load_expected()) return 0;
    loaded = 1;
    return 1;
  endfunction

  function bit load_dies();
    int fd;
    string line, word, mode, path;
    int channel, die, plane, block, wl, disturb_reads, disturb_step;
    if (open_file("dies.txt", fd) == 0) return 0;
    while ($fgets(
        line, fd
    )) begin
      if ($sscanf(line, "%s", word) != 1) continue;
      if (word == "die") begin
        void'($sscanf(line, "die %d %d %s %d %d", channel, die, mode, disturb_reads, disturb_step));
        env.nand_model.die_mode[channel * 8 + die] =
            mode == "fail" ? ERF_DIE_FAIL : mode == "zero" ? ERF_DIE_ZERO : ERF_DIE_OK;
        env.nand_model.die_disturb_reads[channel*8+die] = disturb_reads;
        env.nand_model.die_disturb_step[channel*8+die] = disturb_step;
      end else if (word == "image") begin
        void'($sscanf(line, "image %d %d %d %d %d %s", channel, die, plane, block, wl, path));
        if (!env.nand_model.load_image(
                erf_nand_model::page_key(4'(channel), 3'(die), 1'(plane), 16'(block), 12'(wl)), {dir, "/", path}
            ))
          return 0;
      end else begin
        erf_log::error($sformatf("dies.txt: unknown line %s", line));
      end
    end
    $fclose(fd);
    return 1;
  endfunction

  // Groups job beats as the job queue does: TLAST or the third beat ends a job, and after a third
  // beat without TLAST the beats up to the next TLAST are discarded.
  function bit load_stimulus();
    int fd;
    string line, word;
    erf_job current;
    int collected;
    bit discarding;
    int tlast;
    bit [63:0] data;
    current = null;
    collected = 0;
    discarding = 0;
    if (open_file("stimulus.txt", fd) == 0) return 0;
    while ($fgets(
        line, fd
    )) begin
      erf_case_item item;
      if ($sscanf(line, "%s", word) != 1) continue;
      if (word == "apb") begin
        int fields;
        bit [31:0] err;
        item = new();
        item.kind = "apb";
        err = 0;
        fields = $sscanf(line, "apb %h %h %h", item.addr, item.data, err);
        item.expect_error = fields == 3 && err[0];
        items.push_back(item);
      end else if (word == "job") begin
        void'($sscanf(line, "job %d %h", tlast, data));
        if (discarding) begin
          current.beats.push_back(data);
          current.lasts.push_back(tlast[0]);
          if (tlast) begin
            discarding = 0;
            current = null;
          end
          continue;
        end
        if (current == null) begin
          current = new();
          current.tag = data[15:0];
          collected = 0;
          current.end_beat = -1;
          item = new();
          item.kind = "job";
          item.job = current;
          items.push_back(item);
          case_jobs.push_back(current);
        end
        current.beats.push_back(data);
        current.lasts.push_back(tlast[0]);
        collected++;
        if (tlast || collected == 3) begin
          current.end_beat = collected - 1;
          if (!tlast) discarding = 1;
          else current = null;
        end
      end else if (word == "wait") begin
        item = new();
        item.kind = "wait";
        void'($sscanf(line, "wait %d", item.count));
        items.push_back(item);
      end else begin
        erf_log::error($sformatf("stimulus.txt: unknown line %s", line));
      end
    end
    $fclose(fd);
    if (current != null && !discarding) erf_log::error("stimulus.txt ends inside a job");
    return 1;
  endfunction

  function bit load_expected();
    int fd;
    string line;
    bit [63:0] word;
    int index, number, start;
    bit [63:0] addr_beat, offs_beat;
    bit [47:0] page_addr;
    bit [127:0] beat;
    erf_job page_job;
    int page_beat;
    int read_start[$];
    int read_end[$];
    string kind;

    if (open_file("expected_cpl.hex", fd) == 0) return 0;
    while ($fgets(line, fd)) if ($sscanf(line, "%h", word) == 1) exp_records.push_back(word);
    $fclose(fd);
    total_completions = exp_records.size() / 4;
    if (total_completions != case_jobs.size()) begin
      erf_log::error($sformatf("%0d expected records for %0d jobs in the stimulus", total_completions, case_jobs.size()
                     ));
      return 0;
    end
    foreach (case_jobs[i]) begin
      case_jobs[i].have_record = 1;
      for (int b = 0; b < 4; b++) case_jobs[i].exp_record[b] = exp_records[4*i+b];
      if (case_jobs[i].exp_record[0][15:0] != case_jobs[i].tag)
        erf_log::error(
            $sformatf(
            "job %0d has tag 0x%04h, its expected record 0x%04h", i, case_jobs[i].tag, case_jobs[i].exp_record[0][15:0]
            ));
      case_jobs[i].check_desc = 1;
    end

    if (open_file("expected_mask.hex", fd) == 0) return 0;
    index = 0;
    while ($fgets(line, fd)) begin
      if ($sscanf(line, "%h", word) != 1) continue;
      if (index / 4 < case_jobs.size()) case_jobs[index/4].exp_mask[index%4] = word;
      index++;
    end
    $fclose(fd);
    if (index != 4 * case_jobs.size())
      erf_log::error($sformatf("expected_mask.hex has %0d lines for %0d jobs", index, case_jobs.size()));

    if (open_file("expected_reads.txt", fd) == 0) return 0;
    while ($fgets(
        line, fd
    )) begin
      bit optional;
      if ($sscanf(line, "%d %h %h", index, addr_beat, offs_beat) != 3) continue;
      optional = marked(line, "optional");
      if (index < 0 || index >= case_jobs.size()) begin
        erf_log::error($sformatf("expected_reads.txt: read of completion %0d, which the case does not have", index));
        continue;
      end
      case_jobs[index].exp_addr.push_back(addr_beat);
      case_jobs[index].exp_offs.push_back(offs_beat);
      case_jobs[index].exp_optional.push_back(optional);
      case_jobs[index].exp_late.push_back(marked(line, "late"));
      if (optional) case_jobs[index].loose_reads = 1;
    end
    $fclose(fd);

    if (open_file("expected_dram.txt", fd) == 0) return 0;
    page_job = null;
    while ($fgets(
        line, fd
    )) begin
      string word_text;
      if ($sscanf(line, "%s", word_text) != 1) continue;
      if (word_text == "page") begin
        void'($sscanf(line, "page %d %h", index, page_addr));
        if (index < 0 || index >= case_jobs.size()) begin
          erf_log::error($sformatf("expected_dram.txt: page of completion %0d, which the case does not have", index));
          return 0;
        end
        page_job = case_jobs[index];
        page_job.have_page = 1;
        page_job.exp_page = new[16 * env.z];
        page_beat = 0;
      end else if (page_job != null && $sscanf(line, "%h", beat) == 1) begin
        for (int b = 0; b < 16; b++) page_job.exp_page[page_beat*16+b] = beat[8*b+:8];
        page_beat++;
      end
    end
    $fclose(fd);

    fd = $fopen({dir, "/expected_pages.txt"}, "r");
    if (fd != 0) begin
      if (!load_pages(fd)) return 0;
      $fclose(fd);
    end

    // decoder activity per completion, written for the cases whose statistics a test compares
    fd = $fopen({dir, "/decodes.txt"}, "r");
    if (fd != 0) begin
      while ($fgets(
          line, fd
      )) begin
        int decodes, iterations, early, stalls_min, stalls_max, decodes_extra, iterations_extra;
        if ($sscanf(line, "%d %d %d %d %d %d %d %d", index, decodes, iterations, early, stalls_min, stalls_max,
                    decodes_extra, iterations_extra) != 8)
          continue;
        if (index < 0 || index >= case_jobs.size()) begin
          erf_log::error($sformatf("decodes.txt: row of completion %0d, which the case does not have", index));
          continue;
        end
        case_jobs[index].exp_decodes = decodes;
        case_jobs[index].exp_iterations = iterations;
        case_jobs[index].exp_early = early;
        case_jobs[index].exp_stalls_min = stalls_min;
        case_jobs[index].exp_stalls_max = stalls_max;
        case_jobs[index].exp_decodes_extra = decodes_extra;
        case_jobs[index].exp_iterations_extra = iterations_extra;
      end
      $fclose(fd);
    end

    // Fault numbers count the reads over the whole case in job order, without the optional ones.
    start = 0;
    foreach (case_jobs[i]) begin
      read_start.push_back(start);
      for (int k = 0; k < case_jobs[i].exp_optional.size(); k++) if (!case_jobs[i].exp_optional[k]) start++;
      read_end.push_back(start);
    end
    if (open_file("faults.txt", fd) == 0) return 0;
    while ($fgets(
        line, fd
    )) begin
      erf_injection inj;
      int unit;
      if ($sscanf(line, "%d %s", number, kind) != 2) continue;
      unit = -1;
      foreach (case_jobs[i])
      if (number >= read_start[i] && number < read_end[i]) unit = i;
      if (unit < 0) begin
        erf_log::error($sformatf("fault on read %0d belongs to no job", number));
        continue;
      end
      inj = new();
      inj.job_tag = case_jobs[unit].tag;
      inj.job_read = number - read_start[unit] + 1;
      if (kind == "short") begin
        inj.resp  = ERF_RESP_SHORT;
        inj.beats = env.rng.range(1, env.seq.page_beats - 1);
      end else if (kind == "long") begin
        inj.resp  = env.rng.chance(50) ? ERF_RESP_LONG : ERF_RESP_LONG_FAIL;
        inj.beats = inj.resp == ERF_RESP_LONG ? env.rng.range(1, 8) : env.rng.range(2, env.seq.page_beats + 4);
      end else if (kind == "fail") begin
        inj.resp  = ERF_RESP_FAIL;
        inj.beats = 1;
      end else begin
        erf_log::error($sformatf("faults.txt: unknown kind %s", kind));
        continue;
      end
      env.seq.injections.push_back(inj);
    end
    $fclose(fd);
    return 1;
  endfunction

  // A read line that holds a word after its three numbers. A scan for a fourth word would not do, because one
  // simulator answers a missing word with end of input. Neither word is made of hex digits.
  static function bit marked(string line, string word);
    for (int i = 0; i + word.len() <= line.len(); i++)
      if (line.substr(i, i + word.len() - 1) == word) return 1;
    return 0;
  endfunction

  // Pages of a measured case, in the format of expected_dram.txt
  function bit load_pages(int fd);
    string line, word;
    int index, beat_number;
    bit [47:0] page_addr;
    bit [127:0] beat;
    erf_job page_job = null;
    while ($fgets(
        line, fd
    )) begin
      if ($sscanf(line, "%s", word) != 1) continue;
      if (word == "page") begin
        void'($sscanf(line, "page %d %h", index, page_addr));
        if (index < 0 || index >= case_jobs.size() || page_addr != case_jobs[index].dram_addr()) begin
          erf_log::error($sformatf("expected_pages.txt: page %0d at %012h matches no job", index, page_addr));
          return 0;
        end
        page_job = case_jobs[index];
        page_job.have_true_page = 1;
        page_job.true_page = new[16 * env.z];
        beat_number = 0;
      end else if (page_job != null && $sscanf(line, "%h", beat) == 1 && beat_number < env.z) begin
        for (int b = 0; b < 16; b++) page_job.true_page[beat_number*16+b] = beat[8*b+:8];
        beat_number++;
      end
    end
    return 1;
  endfunction

  // A job waits for the jobs before it when the model's result could depend on their order.
  function bit conflicts(erf_job job);
    foreach (case_jobs[i]) begin
      erf_job other = case_jobs[i];
      if (other == job) break;
      if (other.completions != 0 || other.expect_kind == ERF_EXPECT_NONE) continue;
      if (other.beats.size() < 3 || job.beats.size() < 3) return 1;
      if (other.chan() == job.chan() && other.die() == job.die() && other.plane() == job.plane()
          && (other.block() == job.block() || other.ptype() == job.ptype()))
        return 1;
      if (other.dram_addr() == job.dram_addr()) return 1;
      if (member_pages && env.sb.stripes != null && other.plane() == job.plane() && other.block() == job.block()
          && other.wl() == job.wl() && other.ptype() == job.ptype()
          && (env.sb.stripes.is_member(other.chan(), other.die(), job.chan(), job.die())
              || env.sb.stripes.is_member(job.chan(), job.die(), other.chan(), other.die())))
        return 1;
      if (carried_state && reads_entry_of(job, other) || carried_state && reads_entry_of(other, job)) return 1;
    end
    return 0;
  endfunction

  // A job reads the retry-state entry of its own die and, in a rebuild, those of its group's members.
  function bit reads_entry_of(erf_job reader, erf_job writer);
    if (reader.plane() != writer.plane() || reader.ptype() != writer.ptype()) return 0;
    if (reader.chan() == writer.chan() && reader.die() == writer.die()) return 1;
    return env.sb.stripes != null && env.sb.stripes.is_member(reader.chan(), reader.die(), writer.chan(), writer.die());
  endfunction

  function bit disturbed_block(erf_job job);
    int index = job.chan() * 8 + job.die();
    return env.nand_model.die_disturb_reads.exists(index) && env.nand_model.die_disturb_reads[index] > 0;
  endfunction

  // The model's reads of a job include member reads, so it reaches a rebuild
  function bit rebuilds(erf_job job);
    foreach (job.exp_addr[k]) if (job.exp_addr[k][16:10] != {job.die(), job.chan()}) return 1;
    return 0;
  endfunction

  // With carried state, a job that an earlier job left off the model's path is checked for what holds on any path:
  // an allowed outcome, reads within the budget, and a good page if it succeeds. An earlier job leaves the path of
  // a job that reads its retry-state entry when the two may have written back different offsets, which happens when
  // the model's job is corrected and the engine's is lost, stopped or refused its page, or when the earlier job was
  // off the path itself. On a die with read disturb, it leaves the path of the later jobs of its block when its reads
  // may differ from the model's.
  function void mark_path(erf_job job);
    bit [7:0] stops;
    if (!carried_state || job.beats.size() < 3) return;
    foreach (case_jobs[i]) begin
      erf_job other = case_jobs[i];
      bit lost, stopped, model_wrote, engine_wrote, retry_off, reads_off, entry;
      if (other == job) break;
      if (other.beats.size() < 3 || other.accept_cycle < 0) continue;
      lost = other.completions == 0;
      stopped = !lost && (other.got_record[0][18:16] == 3'd5 || other.got_record[0][18:16] == 3'd6);
      model_wrote = other.exp_record[0][18:16] == 3'd0;
      engine_wrote = !lost && other.got_record[0][18:16] == 3'd0;
      retry_off = other.unknown_path ? model_wrote || engine_wrote || lost : model_wrote != engine_wrote || lost;
      reads_off = other.unknown_path || lost || stopped || other.loose_reads;
      entry = other.chan() == job.chan() && other.die() == job.die() && other.plane() == job.plane()
          && other.ptype() == job.ptype() || rebuilds(job) && reads_entry_of(job, other);
      if (retry_off && retry_valid && entry
          || reads_off && disturbed_block(job) && other.chan() == job.chan() && other.die() == job.die()
             && other.plane() == job.plane() && other.block() == job.block())
        job.unknown_path = 1;
    end
    if (!job.unknown_path || job.expect_kind == ERF_EXPECT_NONE) return;
    stops = job.expect_kind == ERF_EXPECT_RECORD_OR_STOP ? job.outcome_mask & 8'h60 : 8'h00;
    // corrected, rebuilt, erased or uncorrectable, or a DRAM error in place of the first two
    job.outcome_mask = 8'h0F | stops;
    if (env.dram.error_pages.exists(job.dram_addr())) job.outcome_mask = 8'h8C | stops;
    job.expect_kind = ERF_EXPECT_OUTCOME;
    job.check_reason = 0;
    job.check_desc = 0;
  endfunction

  function void send(erf_job job);
    mark_path(job);
    env.submit(job);
    submitted++;
  endfunction

  function int completed_of_first(int count);
    int done = 0;
    for (int i = 0; i < count && i < case_jobs.size(); i++)
    if (case_jobs[i].completions != 0 || case_jobs[i].expect_kind == ERF_EXPECT_NONE) done++;
    return done;
  endfunction

  task wait_first(int count, int limit);
    int waited = 0;
    while (completed_of_first(
        count
    ) < count && waited < limit) begin
      @(posedge env.ctl.clk);
      waited++;
    end
    if (completed_of_first(count) < count)
      erf_log::error(
          $sformatf(
          "case %s: %0d of the first %0d jobs complete after %0d cycles", dir, completed_of_first(count), count, limit
          ));
  endtask

  task run();
    submitted = 0;
    waiting.delete();
    foreach (items[i]) begin
      erf_case_item item = items[i];
      if (reorder && item.kind == "apb") begin
        submit_ready(1);
      end
      if (item.kind == "apb") begin
        // table writes must not meet running jobs
        env.job_agent.wait_idle();
        wait_first(submitted, limit);
        env.apb.write(item.addr, item.data, item.expect_error);
        if (item.addr >= 16'h0040 && item.addr < 16'h0080 && !item.expect_error)
          env.seq.cap[(item.addr-16'h0040)/4] = int'(item.data[5:0]);
      end else if (item.kind == "job") begin
        if (reorder && !serial) begin
          waiting.push_back(item.job);
          submit_ready(0);
          continue;
        end
        if (serial) begin
          env.job_agent.wait_idle();
          wait_first(submitted, limit);
        end else begin
          int waited = 0;
          while (conflicts(item.job) && waited < limit) begin
            @(posedge env.ctl.clk);
            waited++;
          end
          if (waited >= limit)
            erf_log::error($sformatf("job 0x%04h still waits for an earlier job after %0d cycles", item.job.tag,
                                     limit));
        end
        while (paused) @(posedge env.ctl.clk);
        send(item.job);
      end else if (serial) begin
        env.job_agent.wait_idle();
        wait_first(item.count, limit);
      end
    end
    submit_ready(1);
    env.job_agent.wait_idle();
    wait_first(case_jobs.size(), limit);
  endtask

  // Sends every waiting job that no unfinished earlier job holds back, and with drain set keeps at it until none is
  // left. The scan is repeated only when a record arrives, because only a completion can free a job.
  task submit_ready(bit drain);
    int records_seen = -1;
    int waited = 0;
    while (waiting.size() != 0) begin
      if (env.sb.records != records_seen) begin
        records_seen = env.sb.records;
        waited = 0;
        for (int k = 0; k < waiting.size(); k++) begin
          if (!conflicts(waiting[k])) begin
            send(waiting[k]);
            waiting.delete(k);
            k--;
          end
        end
      end
      if (!drain || waiting.size() == 0) break;
      @(posedge env.ctl.clk);
      if (++waited >= limit) begin
        erf_log::error($sformatf("%0d jobs still wait for earlier jobs after %0d cycles without a record",
                                 waiting.size(), limit));
        break;
      end
    end
  endtask

  // One line per job of the case from the engine's own record: tag, channel, die, plane, page type, wordline, outcome,
  // reason, reads, latency field and whether the DRAM page equals the page the job must deliver (1 or 0, - when
  // nothing may have been written, ? when the case gives no such page). A job without a record ends in "none".
  function void write_results(string path);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      erf_log::error($sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(fd, "# tag channel die plane page_type wordline outcome reason reads latency page");
    foreach (case_jobs[i]) begin
      erf_job job = case_jobs[i];
      string head = $sformatf("%0d %0d %0d %0d %0d %0d", job.tag, job.chan(), job.die(), job.plane(), job.ptype(),
                              job.wl());
      if (job.completions == 0) begin
        $fdisplay(fd, "%s none", head);
      end else begin
        bit [2:0] outcome = job.got_record[0][18:16];
        string page = "-";
        if (outcome == 3'd0 || outcome == 3'd1) begin
          byte unsigned seen[];
          env.dram.read_page(job.dram_addr(), seen);
          page = job.have_true_page ? "1" : "?";
          if (job.have_true_page) begin
            foreach (seen[k]) begin
              if (seen[k] != job.true_page[k]) page = "0";
            end
          end
        end
        $fdisplay(fd, "%s %0d %0d %0d %0d %s", head, outcome, job.got_record[0][23:20], job.got_record[0][29:24],
                  job.got_record[1][31:0], page);
      end
    end
    $fclose(fd);
    erf_log::note($sformatf("wrote %0d job results to %s", case_jobs.size(), path));
  endfunction
endclass
