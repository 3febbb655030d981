// Protocol rules at the ports of erf_top
`timescale 1ns / 1ps

module erf_port_checker #(
    parameter int CIRC = 256
) (
    input logic         clk,
    input logic         rst,
    input logic         rst_por,
    input logic         s_apb_psel,
    input logic         s_apb_penable,
    input logic         s_apb_pwrite,
    input logic [15:0]  s_apb_paddr,
    input logic [31:0]  s_apb_pwdata,
    input logic [3:0]   s_apb_pstrb,
    input logic [31:0]  s_apb_prdata,
    input logic         s_apb_pready,
    input logic         s_apb_pslverr,
    input logic         s_job_tvalid,
    input logic         s_job_tready,
    input logic         s_job_tlast,
    input logic [63:0]  s_job_tdata,
    input logic         m_cpl_tvalid,
    input logic         m_cpl_tready,
    input logic         m_cpl_tlast,
    input logic [63:0]  m_cpl_tdata,
    input logic         m_rd_tvalid,
    input logic         m_rd_tready,
    input logic         m_rd_tlast,
    input logic [63:0]  m_rd_tdata,
    input logic         s_rdat_tvalid,
    input logic         s_rdat_tready,
    input logic         s_rdat_tlast,
    input logic [127:0] s_rdat_tdata,
    input logic [7:0]   s_rdat_tuser,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [47:0]  m_axi_awaddr,
    input logic [3:0]   m_axi_awid,
    input logic [7:0]   m_axi_awlen,
    input logic [2:0]   m_axi_awsize,
    input logic [1:0]   m_axi_awburst,
    input logic [3:0]   m_axi_awcache,
    input logic [2:0]   m_axi_awprot,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic         m_axi_wlast,
    input logic [127:0] m_axi_wdata,
    input logic [15:0]  m_axi_wstrb,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic         irq
);

  localparam int PAGE_BYTES_LOG2 = $clog2(16 * CIRC);

  int failures = 0;

  // Checks start with the first reset, because nothing is defined before it.
  logic seen_reset;
  always_ff @(posedge clk) begin
    if (rst) seen_reset <= 1'b1;
    else if (seen_reset !== 1'b1) seen_reset <= 1'b0;
  end

  // Properties take rst from the sampled values themselves, because a disable condition is
  // evaluated on current values and would race the reset edge.
  wire checking = seen_reset === 1'b1;

  // reset holds every port
  assert property (@(posedge clk) disable iff (!checking)
      rst |-> !s_apb_pready && !s_job_tready && !m_cpl_tvalid && !m_rd_tvalid && !s_rdat_tready
              && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !irq)
  else begin
    failures++;
    $error("port active while rst is asserted");
  end

  assert property (@(posedge clk) disable iff (!checking) !rst |-> s_rdat_tready)
  else begin
    failures++;
    $error("s_rdat_tready low outside reset");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst |-> !$isunknown({s_apb_pready, s_job_tready, m_cpl_tvalid, m_rd_tvalid, s_rdat_tready,
                   m_axi_awvalid, m_axi_wvalid, m_axi_bready, irq}))
  else begin
    failures++;
    $error("control output unknown");
  end

  // APB
  assert property (@(posedge clk) disable iff (!checking)
      !rst && s_apb_psel && s_apb_penable && !$past(s_apb_penable) |-> !s_apb_pready)
  else begin
    failures++;
    $error("APB access without a wait state");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite |-> !$isunknown(s_apb_prdata))
  else begin
    failures++;
    $error("APB read data unknown");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && s_apb_psel && s_apb_penable && s_apb_pready |-> !$isunknown(s_apb_pslverr))
  else begin
    failures++;
    $error("APB PSLVERR unknown");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && s_apb_penable |-> s_apb_psel)
  else begin
    failures++;
    $error("APB PENABLE without PSEL");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && s_apb_psel && !s_apb_pready |=> rst || s_apb_psel && $stable(s_apb_paddr) && $stable(s_apb_pwrite)
                                       && $stable(s_apb_pwdata) && $stable(s_apb_pstrb))
  else begin
    failures++;
    $error("APB request changed before PREADY");
  end

  // stream stability
  assert property (@(posedge clk) disable iff (!checking)
      !rst && s_job_tvalid && !s_job_tready |=> rst || s_job_tvalid && $stable(s_job_tdata) && $stable(s_job_tlast))
  else begin
    failures++;
    $error("job beat changed before it was accepted");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_cpl_tvalid && !m_cpl_tready |=> rst || m_cpl_tvalid && $stable(m_cpl_tdata) && $stable(m_cpl_tlast))
  else begin
    failures++;
    $error("completion beat changed before it was accepted");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_rd_tvalid && !m_rd_tready |=> rst || m_rd_tvalid && $stable(m_rd_tdata) && $stable(m_rd_tlast))
  else begin
    failures++;
    $error("descriptor beat changed before it was accepted");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_cpl_tvalid |-> !$isunknown({m_cpl_tdata, m_cpl_tlast}))
  else begin
    failures++;
    $error("completion beat unknown");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_rd_tvalid |-> !$isunknown({m_rd_tdata, m_rd_tlast}))
  else begin
    failures++;
    $error("descriptor beat unknown");
  end

  // completion record framing
  logic [1:0] cpl_beat;
  always_ff @(posedge clk) begin
    if (rst) cpl_beat <= '0;
    else if (m_cpl_tvalid && m_cpl_tready) cpl_beat <= cpl_beat + 2'd1;
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_cpl_tvalid |-> m_cpl_tlast == (cpl_beat == 2'd3))
  else begin
    failures++;
    $error("completion TLAST not on the fourth beat");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_cpl_tvalid && cpl_beat == 2'd0 |-> m_cpl_tdata[19] == 1'b0 && m_cpl_tdata[31:30] == 2'b00
                                            && m_cpl_tdata[39:38] == 2'b00)
  else begin
    failures++;
    $error("completion beat 0 reserved bits set");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_cpl_tvalid && cpl_beat == 2'd2 |-> m_cpl_tdata[39:36] == 4'd0 && m_cpl_tdata[63:56] == 8'd0)
  else begin
    failures++;
    $error("completion beat 2 reserved bits set");
  end

  // descriptor framing
  logic rd_second;
  always_ff @(posedge clk) begin
    if (rst) rd_second <= 1'b0;
    else if (m_rd_tvalid && m_rd_tready) rd_second <= !rd_second;
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_rd_tvalid && !rd_second |-> !m_rd_tlast && !m_rd_tdata[63] && m_rd_tdata[62:48] == '0)
  else begin
    failures++;
    $error("bad descriptor address beat");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_rd_tvalid && rd_second |-> m_rd_tlast && m_rd_tdata[63] && m_rd_tdata[62:40] == '0
                                   && m_rd_tdata[7:6] == 2'b00)
  else begin
    failures++;
    $error("bad descriptor offsets beat");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_rd_tvalid && !rd_second && !m_rd_tdata[6] |-> m_rd_tdata[9:7] == 3'd0)
  else begin
    failures++;
    $error("page read with a read level");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_rd_tvalid && !rd_second && m_rd_tdata[6] |-> m_rd_tdata[9:7] != 3'd0)
  else begin
    failures++;
    $error("level sense without a read level");
  end

  logic [5:0] rd_tag_reg;
  always_ff @(posedge clk) begin
    if (m_rd_tvalid && m_rd_tready && !rd_second) rd_tag_reg <= m_rd_tdata[5:0];
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_rd_tvalid && rd_second |-> m_rd_tdata[5:0] == rd_tag_reg)
  else begin
    failures++;
    $error("descriptor offsets beat tag differs from its address beat");
  end

  // AXI4 write address
  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_axi_awvalid && !m_axi_awready |=> rst || m_axi_awvalid && $stable(m_axi_awaddr) && $stable(m_axi_awlen)
                                          && $stable(m_axi_awid) && $stable(m_axi_awsize)
                                          && $stable(m_axi_awburst))
  else begin
    failures++;
    $error("write address changed before it was accepted");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_axi_awvalid |-> m_axi_awid == 4'd0 && m_axi_awlen == 8'(CIRC - 1) && m_axi_awsize == 3'b100
                        && m_axi_awburst == 2'b01 && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000)
  else begin
    failures++;
    $error("write address attributes differ from the specification");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_axi_awvalid |-> m_axi_awaddr[PAGE_BYTES_LOG2-1:0] == '0)
  else begin
    failures++;
    $error("write address not page-aligned");
  end

  // AXI4 write data
  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_axi_wvalid && !m_axi_wready |=> rst || m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wstrb)
                                        && $stable(m_axi_wlast))
  else begin
    failures++;
    $error("write data changed before it was accepted");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_axi_wvalid |-> m_axi_wstrb == 16'hFFFF || m_axi_wstrb == 16'h0000)
  else begin
    failures++;
    $error("partial write strobes");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_axi_wvalid |-> !$isunknown({m_axi_wlast, m_axi_wstrb}))
  else begin
    failures++;
    $error("write data control unknown");
  end

  // The burst position survives rst, because the guard finishes an open burst after it.
  logic [8:0] w_beat;
  always_ff @(posedge clk) begin
    if (rst_por) w_beat <= '0;
    else if (m_axi_wvalid && m_axi_wready) w_beat <= m_axi_wlast ? 9'd0 : w_beat + 9'd1;
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_axi_wvalid |-> m_axi_wlast == (w_beat == 9'(CIRC - 1)))
  else begin
    failures++;
    $error("WLAST not on beat Z - 1 of the burst");
  end

  // cover points
  cover property (@(posedge clk) disable iff (!checking) !rst && m_cpl_tvalid && !m_cpl_tready);
  cover property (@(posedge clk) disable iff (!checking) !rst && m_rd_tvalid && !m_rd_tready);
  cover property (@(posedge clk) disable iff (!checking) !rst && m_axi_wvalid && !m_axi_wready);
  cover property (@(posedge clk) disable iff (!checking) !rst && m_axi_wvalid && m_axi_wstrb == 16'h0000);
  cover property (@(posedge clk) disable iff (!checking) !rst && s_apb_pready && s_apb_pslverr);
  cover property (@(posedge clk) disable iff (!checking) !rst && irq);

endmodule
