// Flash channel sequencer: descriptors in, one response per read out

typedef enum int {
  ERF_RESP_GOOD,
  ERF_RESP_FAIL,      // one status beat with TLAST
  ERF_RESP_SHORT,     // TLAST early
  ERF_RESP_LONG,      // extra beats before TLAST
  ERF_RESP_LONG_FAIL  // fail status on the first beat without TLAST
} erf_resp_e;

class erf_read;
  bit        [ 5:0] tag;
  bit               level_sense;
  bit        [ 2:0] level;
  bit        [ 3:0] chan;
  bit        [ 2:0] die;
  bit               plane;
  bit        [ 1:0] ptype;
  bit        [15:0] block;
  bit        [11:0] wl;
  byte              offsets                                     [4];
  bit        [63:0] addr_beat;
  bit        [63:0] offs_beat;
  longint           issue_cycle;
  longint           addr_cycle;  // cycle the address beat was taken
  longint           due_cycle;
  int               epoch;
  erf_resp_e        resp                                             = ERF_RESP_GOOD;
  bit               injected;
  bit               sensed_ok;
  bit               cells[];  // sensed when the descriptor arrives
  int               beats;  // beats to send
  erf_job           job;
  int               job_read;  // 1-based ordinal within its job
  bit               member;  // a stripe member read of a rebuild
  bit               late;  // the model says the job may end with this read out

  function erf_page_key key();
    return erf_nand_model::page_key(chan, die, plane, block, wl);
  endfunction

  function string describe();
    return $sformatf(
        "tag %0d %s ch %0d die %0d pl %0d type %0d blk %0d wl %0d lvl %0d offs %0d/%0d/%0d/%0d",
        tag,
        level_sense ? "sense" : "page",
        chan,
        die,
        plane,
        ptype,
        block,
        wl,
        level,
        offsets[0],
        offsets[1],
        offsets[2],
        offsets[3]
    );
  endfunction
endclass

// A packet fault for one read of one job
class erf_injection;
  bit        [15:0] job_tag;
  int               job_read;  // 1-based read of the job
  erf_resp_e        resp;
  int               beats;  // short: beats sent, long: beats sent before TLAST
  int               delay;  // extra latency, cycles
  bit               used;
endclass

typedef class erf_scoreboard;

class erf_sequencer_model;
  virtual erf_axis_if #(64, 1) rd_vif;
  virtual erf_axis_if #(128, 8) dat_vif;
  virtual erf_tb_ctl_if ctl;
  erf_rng rng;
  erf_nand_model nand_model;
  erf_scoreboard sb;
  int z;
  int page_beats;

  int ready_percent = 80;
  int gap_percent = 5;
  int latency_min = 40;
  int latency_max = 400;
  int cap[16];
  int outstanding[16];
  int max_outstanding[16];
  erf_read pending[$];
  erf_injection injections[$];
  bit [63:0] lone_addr_beat;
  bit have_addr_beat;
  longint lone_addr_cycle;
  int epoch;
  int reads;
  int responses;
  int discarded_addr_beats;
  int stale_responses;  // answers to reads issued before the last rst
  bit sent_kinds[erf_resp_e];  // response classes since the last rst
  bit hold_responses;  // tests freeze the response side
  bit reverse_order;
  bit sending;  // a response is on the port

  function new(virtual erf_axis_if #(64, 1) rd_vif, virtual erf_axis_if #(128, 8) dat_vif, virtual erf_tb_ctl_if ctl,
               erf_rng rng, erf_nand_model nand_model, int z);
    this.rd_vif = rd_vif;
    this.dat_vif = dat_vif;
    this.ctl = ctl;
    this.rng = rng;
    this.nand_model = nand_model;
    this.z = z;
    page_beats = 144 * z / 128;
    foreach (cap[c]) cap[c] = 4;
    sent_kinds.delete();
  endfunction

  // The sequencer keeps its reads over a block reset. Only the credit count restarts.
  function void block_reset();
    epoch++;
    foreach (outstanding[c]) outstanding[c] = 0;
    foreach (cap[c]) cap[c] = 4;
    sent_kinds.delete();
  endfunction

  function int outstanding_total();
    int total = 0;
    foreach (outstanding[c]) total += outstanding[c];
    return total;
  endfunction

  task run();
    fork
      take_descriptors();
      answer();
    join
  endtask

  task take_descriptors();
    rd_vif.tready <= 1'b0;
    forever begin
      @(posedge rd_vif.clk);
      rd_vif.tready <= rng.chance(ready_percent);
      @(negedge rd_vif.clk);
      if (ctl.rst) begin
        // a beat left alone by the reset is dropped when the next address beat arrives
      end else if (rd_vif.tvalid === 1'b1 && rd_vif.tready === 1'b1) begin
        take_beat(rd_vif.tdata, rd_vif.tlast);
      end
    end
  endtask

  function void take_beat(bit [63:0] beat, bit last);
    if (beat[63] == 1'b0) begin
      if (have_addr_beat) discarded_addr_beats++;
      lone_addr_beat = beat;
      have_addr_beat = 1;
      lone_addr_cycle = ctl.cycle;
      if (sb != null) sb.address_beat(beat[6]);
      // credit counts from the address beat
      outstanding[beat[13:10]]++;
      if (outstanding[beat[13:10]] > max_outstanding[beat[13:10]])
        max_outstanding[beat[13:10]] = outstanding[beat[13:10]];
      erf_log::check(
          outstanding[beat[13:10]] <= cap[beat[13:10]], $sformatf(
          "channel %0d has %0d reads outstanding, CAP is %0d", beat[13:10], outstanding[beat[13:10]], cap[beat[13:10]]
          ));
    end else if (!have_addr_beat || beat[5:0] != lone_addr_beat[5:0]) begin
      erf_log::error($sformatf("offsets beat with tag %0d has no address beat", beat[5:0]));
    end else begin
      erf_read read = new();
      have_addr_beat = 0;
      read.addr_beat = lone_addr_beat;
      read.offs_beat = beat;
      read.tag = lone_addr_beat[5:0];
      read.level_sense = lone_addr_beat[6];
      read.level = lone_addr_beat[9:7];
      read.chan = lone_addr_beat[13:10];
      read.die = lone_addr_beat[16:14];
      read.plane = lone_addr_beat[17];
      read.ptype = lone_addr_beat[19:18];
      read.block = lone_addr_beat[35:20];
      read.wl = lone_addr_beat[47:36];
      for (int k = 0; k < 4; k++) read.offsets[k] = byte'(beat[8*k+8+:8]);
      read.issue_cycle = ctl.cycle;
      read.addr_cycle = lone_addr_cycle;
      read.due_cycle = ctl.cycle + longint'(rng.range(latency_min, latency_max));
      read.epoch = epoch;
      reads++;
      foreach (pending[i]) begin
        if (pending[i].tag == read.tag && pending[i].epoch == epoch)
          erf_log::error($sformatf("tag %0d reused while its read is outstanding", read.tag));
      end
      if (sb != null) sb.read_issued(read);
      // the die senses in descriptor order, so read disturb counts reads as they arrive
      read.sensed_ok = nand_model.sense(read.key(), read.level_sense, read.level, read.ptype, read.offsets, read.cells);
      read.resp = read.sensed_ok ? ERF_RESP_GOOD : ERF_RESP_FAIL;
      read.beats = read.sensed_ok ? page_beats : 1;
      classify(read);
      pending.push_back(read);
    end
  endfunction

  function void classify(erf_read read);
    if (read.job == null) return;
    foreach (injections[i]) begin
      erf_injection inj = injections[i];
      if (!inj.used && inj.job_tag == read.job.tag && inj.job_read == read.job_read) begin
        inj.used = 1;
        read.injected = 1;
        read.resp = inj.resp;
        read.due_cycle += inj.delay;
        case (inj.resp)
          ERF_RESP_GOOD: read.beats = page_beats;
          ERF_RESP_FAIL: read.beats = 1;
          ERF_RESP_SHORT: read.beats = inj.beats;
          ERF_RESP_LONG: read.beats = page_beats + inj.beats;
          ERF_RESP_LONG_FAIL: read.beats = inj.beats < 2 ? 2 : inj.beats;
        endcase
      end
    end
  endfunction

  // a response that no descriptor asked for
  function void inject_stray(bit [5:0] tag, int beats);
    erf_read read = new();
    read.tag = tag;
    read.epoch = -1;
    read.beats = beats;
    read.resp = ERF_RESP_GOOD;
    read.due_cycle = ctl.cycle;
    pending.push_back(read);
  endfunction

  // Any read whose latency has passed may answer next. In reverse order the newest such read goes first.
  function int pick_due();
    int due[$];
    int newest;
    foreach (pending[i])
    if (pending[i].due_cycle <= ctl.cycle && (pending[i].job == null || !pending[i].job.held)) due.push_back(i);
    if (due.size() == 0) return -1;
    if (!reverse_order) return due[rng.range(0, due.size()-1)];
    newest = due[0];
    foreach (due[i]) if (pending[due[i]].issue_cycle > pending[newest].issue_cycle) newest = due[i];
    return newest;
  endfunction

  task answer();
    dat_vif.tvalid <= 1'b0;
    dat_vif.tlast  <= 1'b0;
    dat_vif.tdata  <= '0;
    dat_vif.tuser  <= '0;
    forever begin
      int index;
      erf_read read;
      bit cells[];
      @(posedge dat_vif.clk);
      if (hold_responses) continue;
      index = pick_due();
      if (index < 0) continue;
      read = pending[index];
      pending.delete(index);
      if (read.epoch < 0) cells = new[nand_model.n];
      else cells = read.cells;
      send(read, cells);
    end
  endtask

  int dump_fd;

  // +DUMP_READS=file writes every good response for offline comparison with the die model
  function void dump(erf_read read, const ref bit cells[]);
    string path;
    if (dump_fd == 0) begin
      if (!$value$plusargs("DUMP_READS=%s", path)) return;
      dump_fd = $fopen(path, "w");
    end
    $fwrite(dump_fd, "read %016h %016h\n", read.addr_beat, read.offs_beat);
    for (int beat = 0; beat < page_beats; beat++) begin
      bit [127:0] data;
      for (int b = 0; b < 128; b++) data[b] = cells[beat*128+b];
      $fwrite(dump_fd, "%032h\n", data);
    end
  endfunction

  task send(erf_read read, const ref bit cells[]);
    sending = 1;
    if (read.resp == ERF_RESP_GOOD && read.epoch >= 0) dump(read, cells);
    for (int beat = 0; beat < read.beats; beat++) begin
      bit [127:0] data;
      bit [1:0] status;
      bit done;
      data = '0;
      if (read.resp != ERF_RESP_FAIL && beat < page_beats) for (int b = 0; b < 128; b++) data[b] = cells[beat*128+b];
      else if (read.resp != ERF_RESP_FAIL) data = {4{32'hDEAD_0000 | 32'(beat)}};
      status = (read.resp == ERF_RESP_FAIL || read.resp == ERF_RESP_LONG_FAIL) && beat == 0 ? 2'd1 : 2'd0;
      while (beat != 0 && rng.chance(
          gap_percent
      )) begin
        dat_vif.tvalid <= 1'b0;
        @(posedge dat_vif.clk);
      end
      dat_vif.tvalid <= 1'b1;
      dat_vif.tdata  <= data;
      dat_vif.tuser  <= {status, read.tag};
      dat_vif.tlast  <= beat == read.beats - 1;
      done = 0;
      while (!done) begin
        @(negedge dat_vif.clk);
        done = dat_vif.tready === 1'b1;
        @(posedge dat_vif.clk);
      end
    end
    dat_vif.tvalid <= 1'b0;
    dat_vif.tlast  <= 1'b0;
    responses++;
    if (sb != null) sb.response_done(read, read.epoch == epoch);
    if (read.epoch == epoch) begin
      outstanding[read.chan]--;
      sent_kinds[read.resp] = 1;
    end else begin
      stale_responses++;
    end
    if (sb != null) sb.read_answered(read);
    sending = 0;
  endtask
endclass
