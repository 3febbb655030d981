// Testbench environment: builds the agents and models and holds the common test steps

class erf_env;
  virtual erf_tb_ctl_if ctl;
  erf_rng rng;
  erf_apb_agent apb;
  erf_job_agent job_agent;
  erf_cpl_agent cpl_agent;
  erf_nand_model nand_model;
  erf_sequencer_model seq;
  erf_dram_model dram;
  erf_scoreboard sb;
  int z;
  int contexts;
  int soft_bits;
  int stripe_max;
  string case_dir;

  function new(virtual erf_tb_ctl_if ctl, virtual erf_apb_if apb_vif, virtual erf_axis_source_if #(64, 1) job_vif,
               virtual erf_axis_if #(64, 1) cpl_vif, virtual erf_axis_if #(64, 1) rd_vif,
               virtual erf_axis_if #(128, 8) dat_vif, virtual erf_axi_wr_if axi_vif, int z, int contexts, int soft_bits,
               int stripe_max, longint unsigned seed);
    this.ctl = ctl;
    this.z = z;
    this.contexts = contexts;
    this.soft_bits = soft_bits;
    this.stripe_max = stripe_max;
    rng = new(seed);
    apb = new(apb_vif, ctl);
    apb.stripes = new(stripe_max);
    job_agent = new(job_vif, ctl, rng);
    cpl_agent = new(cpl_vif, ctl, rng);
    nand_model = new(z);
    seq = new(rd_vif, dat_vif, ctl, rng, nand_model, z);
    dram = new(axi_vif, ctl, rng, z);
    sb = new(ctl, dram, z, contexts);
    sb.stripes = apb.stripes;
    seq.sb = sb;
  endfunction

  // Backpressure and latency knobs
  function void configure();
    int value;
    if ($value$plusargs("CPL_READY=%d", value)) cpl_agent.ready_percent = value;
    if ($value$plusargs("RD_READY=%d", value)) seq.ready_percent = value;
    if ($value$plusargs("RDAT_GAP=%d", value)) seq.gap_percent = value;
    if ($value$plusargs("LAT_MIN=%d", value)) seq.latency_min = value;
    if ($value$plusargs("LAT_MAX=%d", value)) seq.latency_max = value;
    if ($value$plusargs("AW_READY=%d", value)) dram.awready_percent = value;
    if ($value$plusargs("W_READY=%d", value)) dram.wready_percent = value;
    if ($value$plusargs("JOB_GAP=%d", value)) job_agent.gap_percent = value;
    if ($test$plusargs("RDAT_REVERSE")) seq.reverse_order = 1;
    if ($value$plusargs("CPL_STALL=%d", value)) cpl_agent.stall_until = value;
    if ($value$plusargs("REBUILD_LIMIT=%d", value)) sb.rebuild_limit = value;
    // the completion bound assumes both held high
    sb.bound_checks = cpl_agent.ready_percent == 100 && dram.wready_percent == 100;
  endfunction

  task start();
    apb.idle();
    fork
      job_agent.run();
      cpl_agent.run();
      seq.run();
      dram.run();
      forward_records();
    join_none
  endtask

  // Notes a cycle in which the engine offers a completion beat, a write address, write data or a descriptor beat that
  // is not taken.
  // The testbench top calls it from a static process, since one forked here would change the random draws of every
  // process started after it.
  function void note_holds();
    if (cpl_agent.vif.tvalid === 1'b1 && cpl_agent.vif.tready !== 1'b1) sb.cpl_held.push_back(ctl.cycle);
    if (dram.vif.awvalid === 1'b1 && dram.vif.awready !== 1'b1) sb.aw_held.push_back(ctl.cycle);
    if (dram.vif.wvalid === 1'b1 && dram.vif.wready !== 1'b1) sb.w_held.push_back(ctl.cycle);
    if (!ctl.rst && seq.rd_vif.tvalid === 1'b1 && seq.rd_vif.tready !== 1'b1) sb.rd_held.push_back(ctl.cycle);
  endfunction

  task forward_records();
    erf_cpl_record record;
    forever begin
      cpl_agent.records.get(record);
      sb.record(record);
    end
  endtask

  task cycles(int count);
    repeat (count) @(posedge ctl.clk);
  endtask

  // Block reset, optionally with the power-on reset. Models outside the block keep their state.
  // Returns at the edge that releases rst, so the caller's next drive lands in the first cycle after it.
  task reset(bit por, int length = 8);
    ctl.rst <= 1'b1;
    ctl.rst_por <= por;
    @(posedge ctl.clk);
    seq.block_reset();
    dram.block_reset();
    sb.block_reset();
    if (por) begin
      seq.pending.delete();
      dram.power_on_reset();
    end
    cycles(length - 1);
    ctl.rst <= 1'b0;
    ctl.rst_por <= 1'b0;
  endtask

  function bit irq_level();
    return ctl.irq === 1'b1;
  endfunction

  // register helpers
  task set_cap(int channel, int value);
    apb.write(16'h0040 + 16'(4 * channel), 32'(value));
    seq.cap[channel] = value;
  endtask

  task set_all_caps(int value);
    for (int c = 0; c < 16; c++) set_cap(c, value);
  endtask

  task enable(bit on);
    apb.write(16'h0008, {31'd0, on});
  endtask

  task abort(bit [15:0] tag);
    apb.write(16'h001C, {16'd0, tag});
  endtask

  task read_err_cause(output bit [31:0] value);
    apb.read(16'h0014, value);
  endtask

  // APB script from the model: one access a line, "W addr data err" or "R addr data mask err", hex
  task play_apb_script(string path);
    int fd;
    int count;
    string kind;
    bit [31:0] addr, data, mask, err;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      erf_log::error($sformatf("cannot open APB script %s", path));
      return;
    end
    count = 0;
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      if (kind == "W") begin
        void'($fscanf(fd, "%h %h %h", addr, data, err));
        apb.write(addr[15:0], data, err[0]);
        if (addr[15:0] >= 16'h0040 && addr[15:0] < 16'h0080 && !err[0]) seq.cap[(addr-32'h40)/4] = data[5:0];
      end else if (kind == "R") begin
        void'($fscanf(fd, "%h %h %h %h", addr, data, mask, err));
        if (err[0]) begin
          bit [31:0] unused;
          apb.read(addr[15:0], unused, 1'b1);
        end else begin
          apb.read_check(addr[15:0], data, mask, "from the script");
        end
      end else begin
        erf_log::error($sformatf("APB script %s: unknown line kind '%s'", path, kind));
        break;
      end
      count++;
    end
    $fclose(fd);
    erf_log::note($sformatf("played %0d APB accesses from %s", count, path));
  endtask

  // Waits until every job that expects a record has one, or the cycle limit passes.
  task wait_completions(int limit);
    int waited = 0;
    while (sb.outstanding_jobs() != 0 && waited < limit) begin
      @(posedge ctl.clk);
      waited++;
    end
    if (sb.outstanding_jobs() != 0)
      erf_log::error($sformatf("%0d jobs still without a completion after %0d cycles", sb.outstanding_jobs(), limit));
  endtask

  function void submit(erf_job job);
    sb.add_job(job);
    void'(job_agent.queue.try_put(job));
  endfunction

  function bit finish(string name);
    sb.final_check();
    erf_log::check(sb.records == sb.expected_records(), $sformatf(
                   "%0d completion records, expected %0d", sb.records, sb.expected_records()));
    $display("[tb] %s: %0d checks, %0d errors, %0d jobs, %0d reads, %0d responses, %0d DRAM bursts", name,
             erf_log::checks, erf_log::errors, sb.order.size(), seq.reads, seq.responses, dram.bursts);
    return erf_log::errors == 0;
  endfunction
endclass
