// Output stream sink and port monitor

class erf_hd_tb_sink;
  virtual erf_hd_tb_out_if        vif;
  virtual erf_hd_tb_in_if         in_vif;
  virtual erf_hd_tb_ctl_if        ctl;
  erf_hd_tb_rng                   rng;
  mailbox #(erf_hd_tb_out_beat_t) beats;

  // chance of TREADY in percent, and a hold that keeps it low
  int                             ready_percent      = 100;
  bit                             hold;

  // reset count, and mid-packet at the output after the last beat taken
  int                             phase;
  bit                             in_packet;

  // cycle counts as the statistics define them, cleared like the counters
  longint                         in_stall;
  longint                         out_hold;
  longint                         in_taken;
  longint                         first_taken_cycle;
  longint                         last_taken_cycle;

  // per packet: last input beat, first and last output beat
  longint                         last_in_cycles     [$];
  longint                         first_out_cycles   [$];
  longint                         last_out_cycles    [$];

  function new(virtual erf_hd_tb_out_if vif, virtual erf_hd_tb_in_if in_vif, virtual erf_hd_tb_ctl_if ctl,
               erf_hd_tb_rng rng);
    this.vif = vif;
    this.in_vif = in_vif;
    this.ctl = ctl;
    this.rng = rng;
    beats = new();
    first_taken_cycle = -1;
  endfunction

  function void clear_counts();
    in_stall = 0;
    out_hold = 0;
  endfunction

  task run();
    erf_hd_tb_out_beat_t beat;
    forever begin
      @(posedge vif.clk);
      vif.tready <= !hold && (ready_percent >= 100 || rng.chance(ready_percent));
      @(negedge vif.clk);
      if (ctl.rst !== 1'b0) continue;
      if (in_vif.tvalid === 1'b1 && in_vif.tready !== 1'b1) in_stall++;
      if (vif.tvalid === 1'b1 && vif.tready !== 1'b1) out_hold++;
      if (in_vif.tvalid === 1'b1 && in_vif.tready === 1'b1) begin
        in_taken++;
        if (first_taken_cycle < 0) first_taken_cycle = ctl.cycle;
        last_taken_cycle = ctl.cycle;
        if (in_vif.tlast === 1'b1) last_in_cycles.push_back(ctl.cycle);
      end
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
        if (!in_packet) first_out_cycles.push_back(ctl.cycle);
        if (vif.tlast === 1'b1) last_out_cycles.push_back(ctl.cycle);
        beat.phase = phase;
        beat.last  = vif.tlast;
        beat.user  = vif.tuser;
        beat.data  = vif.tdata;
        in_packet  = !vif.tlast;
        beats.put(beat);
      end
    end
  endtask
endclass
