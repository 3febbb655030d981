// Job queue master and completion queue slave

typedef enum int {
  ERF_EXPECT_RECORD,   // every field from the model
  ERF_EXPECT_OUTCOME,  // outcome and reason only (timing-dependent jobs)
  ERF_EXPECT_NONE,     // lost in a reset, no record may arrive
  ERF_EXPECT_RECORD_OR_STOP  // the model's record, or one of the stop outcomes in outcome_mask
} erf_expect_e;

class erf_job;
  bit [63:0] beats[$];
  bit lasts[$];
  bit [15:0] tag;
  int index;
  int end_beat = 2;  // the beat whose acceptance ends the job
  longint accept_cycle = -1;
  longint first_valid_cycle = -1;
  longint stop_cycle = -1;  // abort or deadline cycle, for the completion bound
  bit commit_seen;
  int completions;
  int reads_seen;
  int responses_seen;
  longint last_response_cycle = -1;
  bit held;  // the sequencer holds this job's responses
  bit no_bound;  // the test stalls the DRAM beyond what the bound assumes
  erf_expect_e expect_kind = ERF_EXPECT_RECORD;
  bit have_record;
  bit [63:0] exp_record[4];
  bit [63:0] exp_mask[4] = '{default: '1};  // record bits compared
  bit [7:0] outcome_mask = 8'hFF;  // outcomes allowed under ERF_EXPECT_OUTCOME and ERF_EXPECT_RECORD_OR_STOP
  bit check_reason;
  bit [3:0] exp_reason;
  bit have_page;
  byte unsigned exp_page[];
  // the page the job must deliver whether or not the model recovers it (measured cases)
  bit have_true_page;
  byte unsigned true_page[];
  bit [63:0] exp_addr[$];  // expected descriptor beats, tags ignored
  bit [63:0] exp_offs[$];
  bit exp_used[int];
  bit exp_optional[$];  // reads the engine may or may not issue after a step stops early
  bit exp_late[$];  // reads that may still be out when the job ends, so their responses may be stale
  bit loose_reads;  // the model's read count of this job is a lower bound
  longint abnormal_cycle = -1;  // last beat of the abnormal response that last ended a step of the job
  bit unknown_path;  // an earlier job left retry state or read disturb other than the model's
  bit check_desc;
  bit [63:0] got_record[4];
  int member_outstanding;  // stripe member reads issued and not yet answered
  int member_answered;
  longint member_cycles;  // issue to last beat, summed over answered member reads
  longint first_member_cycle = -1;
  // the model's decoder activity for the statistics counters, exp_decodes -1 when unknown
  int exp_decodes = -1;
  int exp_iterations;
  // how many more decodes and iterations the engine may run, where reads and decodes race
  int exp_decodes_extra;
  int exp_iterations_extra;
  int exp_early;
  int exp_stalls_min;
  int exp_stalls_max;

  function bit [2:0] program_field();
    return beats[0][18:16];
  endfunction
  function bit [3:0] chan();
    return beats[0][23:20];
  endfunction
  function bit [2:0] die();
    return beats[0][26:24];
  endfunction
  function bit plane();
    return beats[0][28];
  endfunction
  function bit [1:0] ptype();
    return beats[0][31:30];
  endfunction
  function bit [15:0] block();
    return beats[0][47:32];
  endfunction
  function bit [11:0] wl();
    return beats[0][59:48];
  endfunction
  function bit [31:0] deadline();
    return beats.size() > 1 ? beats[1][31:0] : 32'd0;
  endfunction
  function bit [5:0] budget();
    return beats.size() > 1 ? beats[1][37:32] : 6'd0;
  endfunction
  function bit [47:0] dram_addr();
    return beats.size() > 2 ? beats[2][47:0] : 48'd0;
  endfunction

  // well-formed job from its fields
  static function erf_job make(bit [15:0] tag, bit [2:0] prog, bit [3:0] chan, bit [2:0] die, bit plane,
                               bit [1:0] ptype, bit [15:0] block, bit [11:0] wl, bit [31:0] deadline, bit [5:0] budget,
                               bit [1:0] defect, bit [47:0] dram);
    erf_job job = new();
    bit [63:0] b0, b1, b2;
    b0 = '0;
    b0[15:0] = tag;
    b0[18:16] = prog;
    b0[23:20] = chan;
    b0[26:24] = die;
    b0[28] = plane;
    b0[31:30] = ptype;
    b0[47:32] = block;
    b0[59:48] = wl;
    b1 = '0;
    b1[31:0] = deadline;
    b1[37:32] = budget;
    b1[41:40] = defect;
    b2 = {16'd0, dram};
    job.beats = '{b0, b1, b2};
    job.lasts = '{1'b0, 1'b0, 1'b1};
    job.tag = tag;
    return job;
  endfunction
endclass

class erf_job_agent;
  virtual erf_axis_source_if #(64, 1) vif;
  virtual erf_tb_ctl_if ctl;
  erf_rng rng;
  mailbox #(erf_job) queue;
  int gap_percent = 20;
  int sent;
  bit busy;
  realtime event_time = -1.0;  // time of the last clocking event

  function new(virtual erf_axis_source_if #(64, 1) vif, virtual erf_tb_ctl_if ctl, erf_rng rng);
    this.vif = vif;
    this.ctl = ctl;
    this.rng = rng;
    queue = new();
  endfunction

  function void idle();
    vif.source_cb.tvalid <= 1'b0;
    vif.source_cb.tlast  <= 1'b0;
    vif.source_cb.tdata  <= '0;
    vif.source_cb.tuser  <= '0;
  endfunction

  // Every drive and sample goes through the clocking block, so a job may be queued at any time. A drive lands at the
  // next clocking event, or at once in a time step whose event has passed, and the agent aligns to the event first
  // unless it knows the event has passed. A caller woken by the same clock edge may run before that event, and
  // without the alignment it would see the event of its own edge as the acceptance. The ready is low throughout
  // rst, so the sampled ready alone tells an accepted beat.
  task run();
    erf_job job;
    idle();
    fork
      forever begin
        @(vif.source_cb);
        event_time = $realtime;
      end
    join_none
    forever begin
      queue.get(job);
      busy = 1;
      if (event_time != $realtime) @(vif.source_cb);
      for (int i = 0; i < job.beats.size(); i++) begin
        bit done;
        while (rng.chance(gap_percent)) @(vif.source_cb);
        vif.source_cb.tvalid <= 1'b1;
        vif.source_cb.tdata  <= job.beats[i];
        vif.source_cb.tlast  <= job.lasts[i];
        done = 0;
        while (!done) begin
          @(vif.source_cb);
          done = vif.source_cb.tready === 1'b1;
          if (done && i == job.end_beat) job.accept_cycle = vif.source_cb.cycle;
        end
        idle();
      end
      sent++;
      busy = 0;
    end
  endtask

  task wait_idle();
    while (busy || queue.num() != 0) @(posedge vif.clk);
  endtask
endclass

class erf_cpl_record;
  bit [63:0] beats[4];
  longint    first_valid_cycle;
  longint    end_cycle;
endclass

class erf_cpl_agent;
  virtual erf_axis_if #(64, 1) vif;
  virtual erf_tb_ctl_if ctl;
  erf_rng rng;
  mailbox #(erf_cpl_record) records;
  int ready_percent = 100;
  longint stall_until;  // TREADY stays low until this cycle
  int received;

  function new(virtual erf_axis_if #(64, 1) vif, virtual erf_tb_ctl_if ctl, erf_rng rng);
    this.vif = vif;
    this.ctl = ctl;
    this.rng = rng;
    records  = new();
  endfunction

  task run();
    int beat;
    longint first_valid;
    erf_cpl_record record;
    beat = 0;
    first_valid = -1;
    record = new();
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      vif.tready <= ctl.cycle >= stall_until && rng.chance(ready_percent);
      @(negedge vif.clk);
      if (ctl.rst) begin
        beat = 0;
        first_valid = -1;
      end else if (vif.tvalid === 1'b1) begin
        if (beat == 0 && first_valid < 0) first_valid = ctl.cycle;
        if (vif.tready === 1'b1) begin
          record.beats[beat] = vif.tdata;
          if (beat == 3) begin
            record.first_valid_cycle = first_valid;
            record.end_cycle = ctl.cycle;
            records.put(record);
            received++;
            record = new();
            beat = 0;
            first_valid = -1;
          end else begin
            beat++;
          end
        end
      end
    end
  endtask
endclass
