// Hard decoder block testbench
`timescale 1ns / 1ps

module erf_hd_tb_top;
  import erf_hd_tb_pkg::*;

  parameter int CIRC = 64;

  logic clk;
  initial clk = 1'b0;
  always #1.11 clk = !clk;

  erf_hd_tb_ctl_if ctl (.clk(clk));
  erf_hd_tb_apb_if apb (.clk(clk));
  erf_hd_tb_in_if cw_in (.clk(clk));
  erf_hd_tb_out_if cw_out (.clk(clk));

  initial begin
    ctl.rst = 1'b1;
    ctl.cycle = 0;
    cw_out.tready = 1'b0;
  end

  always @(posedge clk) ctl.cycle <= ctl.cycle + 1;

  erf_hd_top #(
      .CIRC(CIRC)
  ) dut (
      .clk(clk),
      .rst(ctl.rst),
      .s_apb_psel(apb.psel),
      .s_apb_penable(apb.penable),
      .s_apb_pwrite(apb.pwrite),
      .s_apb_paddr(apb.paddr),
      .s_apb_pwdata(apb.pwdata),
      .s_apb_pstrb(apb.pstrb),
      .s_apb_pprot(apb.pprot),
      .s_apb_prdata(apb.prdata),
      .s_apb_pready(apb.pready),
      .s_apb_pslverr(apb.pslverr),
      .s_cw_tvalid(cw_in.tvalid),
      .s_cw_tready(cw_in.tready),
      .s_cw_tdata(cw_in.tdata),
      .s_cw_tlast(cw_in.tlast),
      .s_cw_tuser(cw_in.tuser),
      .m_cw_tvalid(cw_out.tvalid),
      .m_cw_tready(cw_out.tready),
      .m_cw_tdata(cw_out.tdata),
      .m_cw_tlast(cw_out.tlast),
      .m_cw_tuser(cw_out.tuser),
      .irq(ctl.irq)
  );

  // watchdog
  longint max_cycles;
  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 2_000_000;
  end

  always @(posedge clk) begin
    if (ctl.cycle == max_cycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", max_cycles);
      $error("TEST FAILED: watchdog after %0d cycles", max_cycles);
      $finish;
    end
  end

  erf_hd_tb_env env;
  erf_hd_tb_register_map register_map;

  initial begin
    string test;
    string case_dir;
    string reset_at;
    string inject;
    longint unsigned seed;
    int gap_percent;
    int gap_max;
    int ready_percent;
    int line_rate_min;
    string timing_path;
    bit passed;

    // The simulator's own seed sets the timing unless +SEED names one.
    if (!$value$plusargs("SEED=%d", seed)) seed = longint'($urandom);
    if (!$value$plusargs("TEST=%s", test)) test = "";
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) case_dir = "";
    if (!$value$plusargs("IN_GAP=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("GAP_MAX=%d", gap_max)) gap_max = 4;
    if (!$value$plusargs("OUT_READY=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("RESET_AT=%s", reset_at)) reset_at = "now";
    if (!$value$plusargs("INJECT=%s", inject)) inject = "";
    if (!$value$plusargs("LINE_RATE_MIN=%d", line_rate_min)) line_rate_min = 0;
    if (!$value$plusargs("TIMING=%s", timing_path)) timing_path = "";
    $display("[tb] test '%s' case %s CIRC %0d seed %0d input gaps %0d %% output ready %0d %% reset at %s inject '%s'",
             test, case_dir, CIRC, seed, gap_percent, ready_percent, reset_at, inject);

    env = new(ctl, apb, cw_in, cw_out, CIRC, seed);
    env.source.gap_percent = gap_percent;
    env.source.gap_max = gap_max;
    env.sink.ready_percent = ready_percent;
    env.reset_at = reset_at;
    env.inject = inject;
    env.line_rate_min = line_rate_min;
    env.spaced = $test$plusargs("SPACED");
    env.timing_path = timing_path;

    passed = 0;
    if (test == "register_map") begin
      register_map = new(env, ctl, CIRC);
      env.apb.idle();
      env.source.idle();
      fork
        env.sink.run();
      join_none
      repeat (4) @(posedge clk);
      ctl.rst <= 1'b0;
      register_map.run();
      passed = 1;
    end else if (test != "") begin
      erf_hd_tb_log::error({"unknown TEST ", test});
    end else if (case_dir != "" && env.load(case_dir)) begin
      env.start();
      repeat (4) @(posedge clk);
      ctl.rst <= 1'b0;
      env.run();
      env.report();
      passed = 1;
    end else if (case_dir == "") begin
      erf_hd_tb_log::error("no CASE_DIR given");
    end

    if (dut.u_erf_hd_top_checker.failures != 0) begin
      erf_hd_tb_log::error($sformatf("%0d port checker failures", dut.u_erf_hd_top_checker.failures));
    end
    if (erf_hd_tb_log::checks == 0) erf_hd_tb_log::error("no check was made");
    if (passed && erf_hd_tb_log::errors == 0) begin
      $display("[tb] %0d checks", erf_hd_tb_log::checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", erf_hd_tb_log::errors, erf_hd_tb_log::checks);
      $error("TEST FAILED");
    end
    $finish;
  end
endmodule
