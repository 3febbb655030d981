// Netlist of erf_hd_top from an unknown state through reset
`timescale 1ns / 1ps

`include "erf_hd_defs.vh"

module erf_hd_gate_reset_tb;
  localparam int CIRC = 64;
  localparam int GROUPS = 9 * CIRC / 64;
  localparam int RESET_CYCLES = 10;
  localparam int CHECK_CYCLES = 200;
  localparam int READS = 4;

  logic clk = 1'b0;
  always #1.11 clk = !clk;

  logic rst = 1'b1;
  logic s_apb_psel = 1'b0;
  logic s_apb_penable = 1'b0;
  logic s_apb_pwrite = 1'b0;
  logic [`ERF_HD_ADDR_W-1:0] s_apb_paddr = '0;
  logic [31:0] s_apb_pwdata = '0;
  logic [3:0] s_apb_pstrb = '0;
  logic [2:0] s_apb_pprot = '0;
  logic s_cw_tvalid = 1'b0;
  logic [`ERF_HD_BEAT_BITS-1:0] s_cw_tdata = '0;
  logic s_cw_tlast = 1'b0;
  logic [`ERF_HD_TAG_W:0] s_cw_tuser = '0;
  logic m_cw_tready = 1'b1;

  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire s_cw_tready;
  wire m_cw_tvalid;
  wire [`ERF_HD_BEAT_BITS-1:0] m_cw_tdata;
  wire m_cw_tlast;
  wire [`ERF_HD_REC_W:0] m_cw_tuser;
  wire irq;

  erf_hd_top #(.CIRC(CIRC)) dut (.*);

  // The block leaves reset disabled with no frame inside, so s_cw_tready, m_cw_tvalid and irq stay low. In reset
  // PREADY is low too.
  int errors = 0;
  int samples = 0;
  int reads_done = 0;

  function automatic void check_outputs(string phase, int cycle, logic [4:0] low);
    logic [4:0] controls = {s_apb_pready, s_apb_pslverr, s_cw_tready, m_cw_tvalid, irq};
    samples++;
    if ($isunknown(controls) || (controls & low) != 5'b0) begin
      errors++;
      if (errors <= 20) begin
        $display("[tb] %s cycle %0d: PREADY %b PSLVERR %b s_cw_tready %b m_cw_tvalid %b irq %b", phase, cycle,
                 s_apb_pready, s_apb_pslverr, s_cw_tready, m_cw_tvalid, irq);
      end
    end
  endfunction

  // registers read from the first cycle after reset, with their reset values
  logic [`ERF_HD_ADDR_W-1:0] read_address[READS] = '{13'h000, 13'h004, 13'h008, 13'h00C};
  logic [31:0] read_expected[READS] = '{32'h4844_4310, CIRC | (32'd6 << 12) | (GROUPS << 16), 32'h0, 32'h4};
  string read_name[READS] = '{"ID", "BUILD", "CTRL", "STATUS"};

  task automatic apb_read(int index);
    int wait_cycles = 0;
    s_apb_psel  = 1'b1;
    s_apb_paddr = read_address[index];
    @(negedge clk);
    s_apb_penable = 1'b1;
    do begin
      @(posedge clk);
      #0.1;
      wait_cycles++;
    end while (s_apb_pready !== 1'b1 && wait_cycles < 100);
    if (s_apb_pready !== 1'b1 || s_apb_pslverr !== 1'b0 || s_apb_prdata !== read_expected[index]) begin
      errors++;
      $display("[tb] read of %s: PREADY %b PSLVERR %b data 0x%08h, expected 0x%08h", read_name[index], s_apb_pready,
               s_apb_pslverr, s_apb_prdata, read_expected[index]);
    end
    reads_done++;
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
  endtask

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5;
    check_outputs("reset", RESET_CYCLES, 5'b10111);

    // A flagged beat is offered from the end of reset on, and the disabled block must not take it.
    @(negedge clk);
    rst = 1'b0;
    s_cw_tvalid = 1'b1;
    s_cw_tuser = {16'h0101, 1'b1};

    fork
      for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
        @(posedge clk);
        #0.5;
        check_outputs("after reset", cycle, 5'b00111);
      end
      for (int i = 0; i < READS; i++) apb_read(i);
    join

    $display("[tb] %0d output samples checked, %0d register reads, %0d errors", samples, reads_done, errors);
    if (errors == 0 && samples == CHECK_CYCLES + 1 && reads_done == READS) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("TEST FAILED");
    end
    $finish;
  end
endmodule
