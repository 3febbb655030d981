// Buffer DRAM write slave

class erf_dram_burst;
  bit     [47:0] addr;
  int            epoch;
  int            beats;
  longint        aw_cycle;
endclass

class erf_dram_model;
  virtual erf_axi_wr_if vif;
  virtual erf_tb_ctl_if ctl;
  erf_rng rng;
  int z;
  int awready_percent = 70;
  int wready_percent = 70;
  int b_latency_min = 1;
  int b_latency_max = 40;

  bit [127:0] memory[bit [47:0]];
  int page_writes[bit [47:0]];  // completed bursts per page address
  longint page_write_cycles[bit [47:0]][$];  // address cycle of each completed burst
  longint page_aw_cycle[bit [47:0]];
  bit [1:0] error_pages[bit [47:0]];  // response for bursts to these pages
  erf_dram_burst open_bursts[$];  // address accepted, data not complete
  longint b_due[$];  // responses owed, in order
  bit [1:0] b_resp[$];
  int b_epoch[$];
  int epoch;
  int bursts;
  int guard_beats;
  int guard_responses;
  longint last_aw_cycle = -1;
  longint page_awvalid_cycle[bit [47:0]];  // first AWVALID, the commit point
  bit hold_aw;
  bit hold_b;
  int w_hold_after = -1;  // beats accepted before WREADY is held low

  function new(virtual erf_axi_wr_if vif, virtual erf_tb_ctl_if ctl, erf_rng rng, int z);
    this.vif = vif;
    this.ctl = ctl;
    this.rng = rng;
    this.z   = z;
  endfunction

  // The fabric is not reset with the block, so it only notes the new epoch.
  function void block_reset();
    epoch++;
  endfunction

  // With the power-on reset the fabric restarts too, so nothing is owed any more.
  function void power_on_reset();
    epoch++;
    open_bursts.delete();
    b_due.delete();
    b_resp.delete();
    b_epoch.delete();
  endfunction

  function int page_bytes();
    return 16 * z;
  endfunction

  function int writes_since(bit [47:0] addr, longint cycle);
    int count = 0;
    longint cycles[$];
    if (!page_write_cycles.exists(addr)) return 0;
    cycles = page_write_cycles[addr];
    foreach (cycles[i]) if (cycles[i] >= cycle) count++;
    return count;
  endfunction

  function bit owes_older_epoch();
    foreach (open_bursts[i]) if (open_bursts[i].epoch != epoch) return 1;
    foreach (b_epoch[i]) if (b_epoch[i] != epoch) return 1;
    return 0;
  endfunction

  function void read_page(bit [47:0] addr, ref byte unsigned data[]);
    data = new[page_bytes()];
    for (int beat = 0; beat < z; beat++) begin
      bit [ 47:0] beat_addr = addr + 48'(beat * 16);
      bit [127:0] word = memory.exists(beat_addr) ? memory[beat_addr] : '0;
      for (int b = 0; b < 16; b++) data[beat*16+b] = word[8*b+:8];
    end
  endfunction

  task run();
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.bid     <= '0;
    vif.bresp   <= '0;
    forever begin
      @(posedge vif.clk);
      drive();
      @(negedge vif.clk);
      sample ();
    end
  endtask

  function void drive();
    vif.awready <= !hold_aw && rng.chance(awready_percent);
    vif.wready  <= open_bursts.size() != 0 && w_hold_after != 0 && rng.chance(wready_percent);
    if (b_due.size() != 0 && b_due[0] <= ctl.cycle + 1 && (!hold_b || vif.bvalid === 1'b1)) begin
      vif.bvalid <= 1'b1;
      vif.bresp  <= b_resp[0];
    end else begin
      vif.bvalid <= 1'b0;
    end
  endfunction

  function void sample ();
    // write address
    if (vif.awvalid === 1'b1 && !ctl.rst && !page_awvalid_cycle.exists(vif.awaddr))
      page_awvalid_cycle[vif.awaddr] = ctl.cycle;
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      erf_dram_burst burst = new();
      erf_log::check(
          !owes_older_epoch(), $sformatf(
          "DRAM address 0x%0h issued while beats or responses of a burst from before rst are owed", vif.awaddr));
      burst.addr = vif.awaddr;
      burst.epoch = epoch;
      burst.aw_cycle = ctl.cycle;
      open_bursts.push_back(burst);
      last_aw_cycle = ctl.cycle;
      page_aw_cycle[vif.awaddr] = ctl.cycle;
    end

    // write data
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
      if (open_bursts.size() == 0) begin
        erf_log::error("DRAM write beat without an open burst");
      end else begin
        erf_dram_burst burst = open_bursts[0];
        bit [47:0] beat_addr = burst.addr + 48'(burst.beats * 16);
        if (burst.epoch != epoch) begin
          erf_log::check(
              vif.wstrb == 16'h0000, $sformatf(
              "owed beat %0d of the burst to 0x%0h after rst has strobes 0x%04h", burst.beats, burst.addr, vif.wstrb));
          guard_beats++;
        end else begin
          erf_log::check(vif.wstrb == 16'hFFFF, $sformatf(
                         "beat %0d of the burst to 0x%0h has strobes 0x%04h", burst.beats, burst.addr, vif.wstrb));
        end
        for (int b = 0; b < 16; b++) begin
          if (vif.wstrb[b]) begin
            bit [127:0] word = memory.exists(beat_addr) ? memory[beat_addr] : '0;
            word[8*b+:8] = vif.wdata[8*b+:8];
            memory[beat_addr] = word;
          end
        end
        erf_log::check(vif.wlast == (burst.beats == z - 1), $sformatf(
                       "WLAST %0d on beat %0d of the burst to 0x%0h", vif.wlast, burst.beats, burst.addr));
        burst.beats++;
        if (w_hold_after > 0) w_hold_after--;
        if (vif.wlast || burst.beats == z) begin
          void'(open_bursts.pop_front());
          bursts++;
          if (burst.epoch == epoch) begin
            if (page_writes.exists(burst.addr)) page_writes[burst.addr]++;
            else page_writes[burst.addr] = 1;
            page_write_cycles[burst.addr].push_back(burst.aw_cycle);
          end
          b_due.push_back(ctl.cycle + longint'(rng.range(b_latency_min, b_latency_max)));
          b_resp.push_back(error_pages.exists(burst.addr) ? error_pages[burst.addr] : 2'b00);
          b_epoch.push_back(burst.epoch);
        end
      end
    end

    // write response
    if (vif.bvalid === 1'b1 && vif.bready === 1'b1 && b_due.size() != 0) begin
      if (b_epoch[0] != epoch) guard_responses++;
      void'(b_due.pop_front());
      void'(b_resp.pop_front());
      void'(b_epoch.pop_front());
    end
  endfunction
endclass
