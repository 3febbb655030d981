// Suhl-ERF top-level testbench
`timescale 1ns / 1ps

module erf_tb_top;
  import erf_tb_pkg::*;

  parameter int CIRC = 64;
  parameter int CONTEXTS = 8;
  parameter int SOFT_BITS = 3;
  parameter int STRIPE_MAX = 4;

  logic clk;
  initial clk = 1'b0;
  always #1.11 clk = !clk;

  erf_tb_ctl_if ctl (.clk(clk));
  erf_apb_if apb (.clk(clk));
  erf_axis_source_if #(64, 1) job (.clk(clk));
  erf_axis_if #(64, 1) cpl (.clk(clk));
  erf_axis_if #(64, 1) rd (.clk(clk));
  erf_axis_if #(128, 8) rdat (.clk(clk));
  erf_axi_wr_if axi (.clk(clk));

  initial begin
    ctl.rst = 1'b1;
    ctl.rst_por = 1'b1;
    ctl.cycle = 0;
  end

  always @(posedge clk) ctl.cycle <= ctl.cycle + 1;

  erf_top #(
      .CIRC(CIRC),
      .CONTEXTS(CONTEXTS),
      .SOFT_BITS(SOFT_BITS),
      .STRIPE_MAX(STRIPE_MAX)
  ) dut (
      .clk(clk),
      .rst(ctl.rst),
      .rst_por(ctl.rst_por),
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
      .s_job_tvalid(job.tvalid),
      .s_job_tready(job.tready),
      .s_job_tlast(job.tlast),
      .s_job_tdata(job.tdata),
      .m_cpl_tvalid(cpl.tvalid),
      .m_cpl_tready(cpl.tready),
      .m_cpl_tlast(cpl.tlast),
      .m_cpl_tdata(cpl.tdata),
      .m_rd_tvalid(rd.tvalid),
      .m_rd_tready(rd.tready),
      .m_rd_tlast(rd.tlast),
      .m_rd_tdata(rd.tdata),
      .s_rdat_tvalid(rdat.tvalid),
      .s_rdat_tready(rdat.tready),
      .s_rdat_tlast(rdat.tlast),
      .s_rdat_tdata(rdat.tdata),
      .s_rdat_tuser(rdat.tuser),
      .m_axi_awvalid(axi.awvalid),
      .m_axi_awready(axi.awready),
      .m_axi_awaddr(axi.awaddr),
      .m_axi_awid(axi.awid),
      .m_axi_awlen(axi.awlen),
      .m_axi_awsize(axi.awsize),
      .m_axi_awburst(axi.awburst),
      .m_axi_awcache(axi.awcache),
      .m_axi_awprot(axi.awprot),
      .m_axi_wvalid(axi.wvalid),
      .m_axi_wready(axi.wready),
      .m_axi_wlast(axi.wlast),
      .m_axi_wdata(axi.wdata),
      .m_axi_wstrb(axi.wstrb),
      .m_axi_bvalid(axi.bvalid),
      .m_axi_bready(axi.bready),
      .m_axi_bid(axi.bid),
      .m_axi_bresp(axi.bresp),
      .irq(ctl.irq)
  );

  // watchdog
  longint max_cycles;
  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 3_000_000;
  end

  always @(posedge clk) begin
    if (ctl.cycle == max_cycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", max_cycles);
      $error("TEST FAILED: watchdog after %0d cycles", max_cycles);
      $finish;
    end
  end

  // test
  `include "erf_tests.svh"

  erf_env   env;
  erf_tests tests;

  // ready holds, for the completion bound
  always @(negedge clk) if (env != null) env.note_holds();

  initial begin
    string name;
    longint unsigned seed;
    string case_dir;
    bit passed;
    if (!$value$plusargs("TEST=%s", name)) name = "registers";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) case_dir = "";
    $display("[tb] test %s seed %0d CIRC %0d CONTEXTS %0d SOFT_BITS %0d STRIPE_MAX %0d", name, seed, CIRC, CONTEXTS,
             SOFT_BITS, STRIPE_MAX);
    env = new(ctl, apb, job, cpl, rd, rdat, axi, CIRC, CONTEXTS, SOFT_BITS, STRIPE_MAX, seed);
    env.case_dir = case_dir;
    env.configure();
    tests = new(env);
    env.start();
    env.reset(1'b1, 10);
    tests.run(name);
    passed = env.finish(name);
    if (dut.u_erf_port_checker.failures != 0) begin
      $display("[tb] %0d port checker failures", dut.u_erf_port_checker.failures);
      passed = 0;
    end
    if (passed) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %s, %0d errors", name, erf_log::errors);
      $error("TEST FAILED: %s", name);
    end
    $finish;
  end
endmodule
