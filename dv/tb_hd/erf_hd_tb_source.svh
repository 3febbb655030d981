// Codeword stream source

class erf_hd_tb_source;
  virtual erf_hd_tb_in_if  vif;
  virtual erf_hd_tb_ctl_if ctl;
  erf_hd_tb_rng            rng;

  // gap before a beat: chance in percent and longest gap in cycles
  int                      gap_percent    = 0;
  int                      gap_max        = 4;
  int                      timeout        = 20000;

  // a beat driven ahead of its turn, held until taken
  bit                      holding;
  bit                      early_pending;
  bit                      packet_open;
  int                      accepted;

  function new(virtual erf_hd_tb_in_if vif, virtual erf_hd_tb_ctl_if ctl, erf_hd_tb_rng rng);
    this.vif = vif;
    this.ctl = ctl;
    this.rng = rng;
  endfunction

  function void idle();
    if (holding) return;
    vif.tvalid <= 1'b0;
    vif.tlast  <= 1'b0;
    vif.tuser  <= '0;
    vif.tdata  <= '0;
  endfunction

  function void present(erf_hd_tb_step_t step);
    vif.tvalid <= 1'b1;
    vif.tlast  <= step.last;
    vif.tuser  <= step.user;
    vif.tdata  <= step.beat;
  endfunction

  function void taken(erf_hd_tb_step_t step);
    accepted++;
    if (step.user[0]) packet_open = 1;
    if (step.last) packet_open = 0;
  endfunction

  // Drives the beat ahead of its turn, at the current edge, and watches for it to be taken while other steps run.
  task offer_early(erf_hd_tb_step_t step);
    present(step);
    holding = 1;
    early_pending = 1;
    fork
      begin
        forever begin
          @(negedge vif.clk);
          if (vif.tready === 1'b1 && ctl.rst === 1'b0) break;
        end
        @(posedge vif.clk);
        holding = 0;
        vif.tvalid <= 1'b0;
        taken(step);
      end
    join_none
  endtask

  // Starts at a clock edge and returns at the edge that takes the beat.
  task send(erf_hd_tb_step_t step);
    int waited;
    if (early_pending) begin
      wait (!holding);
      early_pending = 0;
      return;
    end
    if (gap_percent > 0 && rng.chance(gap_percent)) begin
      idle();
      repeat (rng.range(1, gap_max)) @(posedge vif.clk);
    end
    present(step);
    waited = 0;
    forever begin
      @(negedge vif.clk);
      if (vif.tready === 1'b1 && ctl.rst === 1'b0) break;
      if (++waited > timeout) begin
        erf_hd_tb_log::error($sformatf("input beat %0d not taken within %0d cycles", accepted, timeout));
        break;
      end
    end
    @(posedge vif.clk);
    taken(step);
  endtask
endclass
