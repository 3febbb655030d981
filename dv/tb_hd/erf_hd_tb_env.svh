// Runs a model case through the block

class erf_hd_tb_env;
  // register addresses
  localparam bit [15:0] ID = 16'h000;
  localparam bit [15:0] BUILD = 16'h004;
  localparam bit [15:0] CTRL = 16'h008;
  localparam bit [15:0] STATUS = 16'h00C;
  localparam bit [15:0] CODE_VALID = 16'h010;
  localparam bit [15:0] ITER_CAP = 16'h014;
  localparam bit [15:0] ERR_CAUSE = 16'h020;
  localparam bit [15:0] ERR_MASK = 16'h024;
  localparam bit [15:0] STAT_CLEAR = 16'h028;
  localparam bit [15:0] STAT_IN_STALL = 16'h064;
  localparam bit [15:0] STAT_OUT_HOLD = 16'h068;
  localparam bit [15:0] SCHEDULE = 16'h100;
  localparam bit [15:0] COLUMN = 16'h1000;

  localparam bit [31:0] STATUS_ENABLED = 32'h1;
  localparam bit [31:0] STATUS_EMPTY = 32'h4;
  localparam bit [31:0] CAUSE_TABLE = 32'h1;
  localparam bit [31:0] CAUSE_ACCESS = 32'h8;

  virtual erf_hd_tb_ctl_if ctl;
  virtual erf_hd_tb_in_if  in_vif;
  erf_hd_tb_rng            rng;
  erf_hd_tb_apb            apb;
  erf_hd_tb_source         source;
  erf_hd_tb_sink           sink;
  erf_hd_tb_scoreboard     scoreboard;
  erf_hd_tb_case           test_case;
  int                      circ;

  // options
  string                   reset_at               = "now";
  string                   inject                 = "";
  int                      line_rate_min          = 0;
  bit                      spaced;
  string                   timing_path            = "";
  int                      sync_timeout           = 400000;

  // what the testbench knows of the block
  bit                      enabled;
  int                      phase;
  int                      disabled_cycles;
  bit                      holding_for_injection;
  bit                      injected;

  function new(virtual erf_hd_tb_ctl_if ctl, virtual erf_hd_tb_apb_if apb_vif, virtual erf_hd_tb_in_if in_vif,
               virtual erf_hd_tb_out_if out_vif, int circ, longint unsigned seed);
    this.ctl = ctl;
    this.in_vif = in_vif;
    this.circ = circ;
    rng = new(seed);
    apb = new(apb_vif, ctl, rng);
    source = new(in_vif, ctl, rng);
    sink = new(out_vif, in_vif, ctl, rng);
  endfunction

  function bit load(string folder);
    test_case = new(folder);
    if (!test_case.load()) return 0;
    if (test_case.circ != circ) begin
      erf_hd_tb_log::error($sformatf("%s needs CIRC %0d, the block has %0d", folder, test_case.circ, circ));
      return 0;
    end
    scoreboard = new(test_case.expected);
    erf_hd_tb_log::note($sformatf(
                        "%s: %0d steps, %0d input beats, %0d output beats",
                        folder,
                        test_case.steps.size(),
                        test_case.beats(),
                        test_case.expected.size()
                        ));
    return 1;
  endfunction

  task start();
    apb.idle();
    source.idle();
    fork
      sink.run();
      check_beats();
      watch_ready();
    join_none
  endtask

  task check_beats();
    erf_hd_tb_out_beat_t beat;
    forever begin
      sink.beats.get(beat);
      scoreboard.got(beat);
    end
  endtask

  // While the block is disabled and no packet is open, s_cw_tready must stay low. We allow one cycle after the
  // change that closes the packet, and skip writes to CTRL, since a write may take effect before it completes.
  task watch_ready();
    forever begin
      @(negedge ctl.clk);
      if (apb.busy && apb.busy_write && apb.busy_address == CTRL) disabled_cycles = 0;
      else if (!enabled && !source.packet_open) disabled_cycles++;
      else disabled_cycles = 0;
      if (ctl.rst === 1'b0 && disabled_cycles >= 2) begin
        erf_hd_tb_log::check(in_vif.tready === 1'b0, $sformatf(
                             "s_cw_tready is %b while the block is disabled and no packet is open", in_vif.tready));
      end
    end
  endtask

  task reset_block(int cycles);
    ctl.rst <= 1'b1;
    @(posedge ctl.clk);
    wait (sink.beats.num() == 0);
    phase++;
    scoreboard.reset(phase);
    sink.phase = phase;
    sink.in_packet = 0;
    enabled = 0;
    source.packet_open = 0;
    repeat (cycles) @(posedge ctl.clk);
    ctl.rst <= 1'b0;
    sink.clear_counts();
  endtask

  // The next beat is offered while the block is still disabled, in the first cycle after a reset or a sync. Only
  // register writes may stand between, since they leave the beat's outcome alone.
  task offer_next_beat(int index);
    for (int i = index + 1; i < test_case.steps.size(); i++) begin
      if (test_case.steps[i].kind == STEP_BEAT) begin
        source.offer_early(test_case.steps[i]);
        return;
      end
      if (test_case.steps[i].kind != STEP_APB) return;
    end
  endtask

  task reset_step(int index);
    int waited;
    if (reset_at == "out") begin
      waited = 0;
      while (!sink.in_packet) begin
        @(posedge ctl.clk);
        if (++waited > sync_timeout) begin
          erf_hd_tb_log::error("the output never stood in mid-packet before the reset");
          break;
        end
      end
      erf_hd_tb_log::note(
          $sformatf("reset with output packet %0d cut after %0d beats", scoreboard.packets, scoreboard.beat_in_packet));
    end else begin
      if (reset_at == "random") repeat (rng.range(0, 120)) @(posedge ctl.clk);
      erf_hd_tb_log::note($sformatf(
                          "reset with %0s, output packet %0d after %0d beats",
                          source.packet_open ? "an input packet open" : "no input packet open",
                          scoreboard.packets,
                          scoreboard.beat_in_packet
                          ));
    end
    reset_block(rng.range(1, 4));
    offer_next_beat(index);
  endtask

  task sync();
    bit [31:0] status;
    int waited;
    source.idle();
    waited = 0;
    forever begin
      apb.read(STATUS, status);
      if ((status & STATUS_EMPTY) != 0) break;
      repeat (16) @(posedge ctl.clk);
      waited += 18;
      if (waited > sync_timeout) begin
        erf_hd_tb_log::error($sformatf("sync: STATUS.EMPTY still 0 after %0d cycles (STATUS 0x%08h)", waited, status));
        break;
      end
    end
    wait (sink.beats.num() == 0);
  endtask

  // Tables refused while the block is disabled and holds frames, which the held output keeps inside.
  task inject_table_refused();
    bit [31:0] status;
    bit [31:0] original [3];
    bit [31:0] readback;
    bit [15:0] address  [3];
    address = '{SCHEDULE, COLUMN + 16'd40, CODE_VALID};
    repeat (50) @(posedge ctl.clk);
    apb.read(STATUS, status);
    erf_hd_tb_log::check((status & (STATUS_ENABLED | STATUS_EMPTY)) == 0, $sformatf(
                         "STATUS 0x%08h with the block disabled and frames held inside", status));
    foreach (address[i]) apb.read(address[i], original[i]);
    foreach (address[i]) apb.write(address[i], ~original[i] & 32'h0000_0107, 1'b1);
    foreach (address[i]) begin
      apb.read(address[i], readback);
      erf_hd_tb_log::check(readback == original[i], $sformatf(
                           "refused write changed 0x%04h from 0x%08h to 0x%08h", address[i], original[i], readback));
    end
    apb.read_check(ERR_CAUSE, CAUSE_TABLE, CAUSE_TABLE, "table writes with frames inside");
    apb.write(ERR_CAUSE, CAUSE_TABLE, 1'b0);
    erf_hd_tb_log::note($sformatf("three table writes refused with frames inside (STATUS 0x%08h)", status));
    sink.hold = 0;
    injected  = 1;
  endtask

  // Refused accesses that the stimulus format cannot express
  task inject_apb_rules();
    bit [31:0] cap;
    bit [31:0] unused;
    apb.read(ITER_CAP, cap);
    apb.write(ERR_CAUSE, 32'hF, 1'b0);
    apb.write(ITER_CAP, cap ^ 32'h3, 1'b1, 4'b0111);
    apb.read_check(ITER_CAP, cap, 32'hFFFF_FFFF, "ITER_CAP after a write with partial strobes");
    apb.read_check(ERR_CAUSE, CAUSE_ACCESS, 32'hF, "ERR_CAUSE after a write with partial strobes");
    apb.write(ERR_CAUSE, CAUSE_ACCESS, 1'b0);
    apb.read(16'h0FFC, unused, 1'b1);
    apb.read(COLUMN + 16'd4 * 16'd576, unused, 1'b1);
    apb.read(16'h0180, unused, 1'b1);
    apb.write(BUILD, 32'h0, 1'b1);
    apb.read_check(ERR_CAUSE, CAUSE_ACCESS, 32'hF, "ERR_CAUSE after refused reads and a write to BUILD");
    apb.write(ERR_MASK, 32'h0, 1'b0);
    @(posedge ctl.clk);
    erf_hd_tb_log::check(ctl.irq === 1'b1, "irq low with ERR_CAUSE.BAD_ACCESS set and unmasked");
    apb.write(ERR_MASK, CAUSE_ACCESS, 1'b0);
    @(posedge ctl.clk);
    erf_hd_tb_log::check(ctl.irq === 1'b0, "irq high with the only cause masked");
    apb.write(ERR_CAUSE, CAUSE_ACCESS, 1'b0);
    apb.read_check(ERR_CAUSE, 32'h0, 32'hF, "ERR_CAUSE after clearing");
    apb.read_check(STAT_CLEAR, 32'h0, 32'hFFFF_FFFF, "STAT_CLEAR reads 0");
    erf_hd_tb_log::note("refused accesses checked");
    injected = 1;
  endtask

  // With SPACED, a packet starts only once every earlier packet has left, so each frame finds the core and the
  // output free.
  task wait_for_outputs();
    source.idle();
    wait (sink.last_out_cycles.size() == sink.last_in_cycles.size());
    @(posedge ctl.clk);
  endtask

  task run();
    erf_hd_tb_step_t step;
    bit [31:0] data;
    bit [31:0] expected;
    bit [31:0] mask;
    foreach (test_case.steps[index]) begin
      step = test_case.steps[index];
      if (step.kind != STEP_BEAT) source.idle();
      case (step.kind)
        STEP_APB: begin
          if (inject == "table_refused" && !injected && step.address == CTRL && step.data[0] == 0 && !step.error) begin
            sink.hold = 1;
            holding_for_injection = 1;
          end
          apb.write(step.address, step.data, step.error);
          if (!step.error && step.address == CTRL) enabled = step.data[0];
          if (!step.error && step.address == STAT_CLEAR) sink.clear_counts();
        end
        STEP_BEAT: begin
          if (spaced && step.user[0]) wait_for_outputs();
          source.send(step);
        end
        STEP_SYNC: begin
          if (holding_for_injection && !injected) inject_table_refused();
          sync();
          if (!enabled) offer_next_beat(index);
        end
        STEP_READ: begin
          expected = step.data;
          mask = step.mask;
          if (step.address == STAT_IN_STALL) begin
            expected = 32'(sink.in_stall);
            mask = 32'hFFFF_FFFF;
          end else if (step.address == STAT_OUT_HOLD) begin
            expected = 32'(sink.out_hold);
            mask = 32'hFFFF_FFFF;
          end
          apb.read_check(step.address, expected, mask, $sformatf("stimulus line %0d", index));
        end
        STEP_IRQ: begin
          @(posedge ctl.clk);
          erf_hd_tb_log::check(ctl.irq === step.data[0], $sformatf("irq %b, expected %0d", ctl.irq, step.data[0]));
        end
        STEP_RESET: reset_step(index);
        default: erf_hd_tb_log::error("unknown step");
      endcase
    end
    source.idle();
    sync();

    // the timing counters, against our own counts
    apb.read_check(STAT_IN_STALL, 32'(sink.in_stall), 32'hFFFF_FFFF, "input stall cycles");
    apb.read_check(STAT_OUT_HOLD, 32'(sink.out_hold), 32'hFFFF_FFFF, "output hold cycles");

    if (inject == "apb_rules") inject_apb_rules();

    // nothing more may come out
    repeat (200) @(posedge ctl.clk);
    erf_hd_tb_log::check(source.accepted == test_case.beats(), $sformatf(
                         "%0d of %0d input beats taken", source.accepted, test_case.beats()));
    if (inject != "" && !injected) erf_hd_tb_log::error({"the case gave no point for injection ", inject});
  endtask

  function void write_timing(longint span);
    int handle;
    handle = $fopen(timing_path, "w");
    if (handle == 0) begin
      erf_hd_tb_log::error({"cannot write ", timing_path});
      return;
    end
    $fdisplay(handle, "line %0d %0d", sink.in_taken, span);
    erf_hd_tb_log::check(sink.last_in_cycles.size() == sink.first_out_cycles.size(), $sformatf(
                         "%0d input packets but %0d output packets", sink.last_in_cycles.size(),
                         sink.first_out_cycles.size()));
    foreach (sink.first_out_cycles[i]) begin
      if (i < sink.last_in_cycles.size() && i < sink.last_out_cycles.size()) begin
        $fdisplay(handle, "packet %0d %0d %0d %0d", i, sink.last_in_cycles[i], sink.first_out_cycles[i],
                  sink.last_out_cycles[i]);
      end
    end
    $fclose(handle);
  endfunction

  function void report();
    real rate;
    longint span;
    scoreboard.final_check();
    span = sink.last_taken_cycle - sink.first_taken_cycle + 1;
    rate = span > 0 ? 100.0 * real'(sink.in_taken) / real'(span) : 0.0;
    erf_hd_tb_log::note($sformatf(
                        "%0d output beats matched in %0d packets, %0d dropped by resets, %0d cut packets",
                        scoreboard.matched,
                        scoreboard.packets,
                        scoreboard.skipped,
                        scoreboard.cut_packets
                        ));
    erf_hd_tb_log::note($sformatf(
                        "input took %0d beats in %0d cycles (%.2f %%), %0d stall and %0d hold cycles",
                        sink.in_taken,
                        span,
                        rate,
                        sink.in_stall,
                        sink.out_hold
                        ));
    if (line_rate_min > 0) begin
      erf_hd_tb_log::check(rate >= real'(line_rate_min), $sformatf("line rate %.2f %% below %0d %%", rate, line_rate_min
                           ));
    end
    if (timing_path != "") write_timing(span);
    if (reset_at == "out") begin
      erf_hd_tb_log::check(scoreboard.cut_packets > 0, "no output packet was cut by a reset");
    end
  endfunction
endclass
