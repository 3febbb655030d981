// Protocol rules at the ports of erf_hd_top
`timescale 1ns / 1ps

module erf_hd_top_checker #(
    parameter int CIRC = 256
) (
    input logic         clk,
    input logic         rst,
    input logic         s_apb_psel,
    input logic         s_apb_penable,
    input logic         s_apb_pwrite,
    input logic [ 31:0] s_apb_prdata,
    input logic         s_apb_pready,
    input logic         s_apb_pslverr,
    input logic         s_cw_tvalid,
    input logic         s_cw_tready,
    input logic         m_cw_tvalid,
    input logic         m_cw_tready,
    input logic         m_cw_tlast,
    input logic [255:0] m_cw_tdata,
    input logic [128:0] m_cw_tuser,
    input logic         irq
);

  localparam int OUT_BEATS = CIRC / 2;
  localparam int COUNT_W = $clog2(OUT_BEATS + 1);

  int   failures = 0;

  // Checks start with the first reset, because nothing is defined before it.
  logic seen_reset;
  always_ff @(posedge clk) begin
    if (rst) seen_reset <= 1'b1;
    else if (seen_reset !== 1'b1) seen_reset <= 1'b0;
  end

  wire checking = seen_reset === 1'b1;

  // reset holds every port
  assert property (@(posedge clk) disable iff (!checking) rst |-> !s_cw_tready && !m_cw_tvalid && !s_apb_pready && !irq)
  else begin
    failures++;
    $error("port active while rst is asserted");
  end

  assert property (@(posedge clk) disable iff (!checking) !rst |-> !$isunknown(
      {s_cw_tready, m_cw_tvalid, s_apb_pready, irq}
  ))
  else begin
    failures++;
    $error("handshake or irq unknown");
  end

  // APB completion
  assert property (@(posedge clk) disable iff (!checking)
      !rst && s_apb_psel && s_apb_penable && s_apb_pready |-> !$isunknown(
      s_apb_pslverr
  ))
  else begin
    failures++;
    $error("PSLVERR unknown");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite |-> !$isunknown(
      s_apb_prdata
  ))
  else begin
    failures++;
    $error("APB read data unknown");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pslverr && !s_apb_pwrite |-> s_apb_prdata == '0)
  else begin
    failures++;
    $error("refused read with nonzero PRDATA");
  end

  // output stream
  assert property (@(posedge clk) disable iff (!checking) !rst && m_cw_tvalid |-> !$isunknown(
      {m_cw_tlast, m_cw_tuser, m_cw_tdata}
  ))
  else begin
    failures++;
    $error("output beat unknown");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_cw_tvalid && !m_cw_tready ##1 !rst |->
        m_cw_tvalid && $stable(
      m_cw_tlast
  ) && $stable(
      m_cw_tuser
  ) && $stable(
      m_cw_tdata
  ))
  else begin
    failures++;
    $error("output beat changed or withdrawn before it was taken");
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_cw_tvalid && !m_cw_tlast |-> m_cw_tuser[128:1] == '0)
  else begin
    failures++;
    $error("status bits set on a beat before TLAST");
  end

  // A packet's beats leave back to back while the consumer is ready, because its frame is whole in its buffer.
  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_cw_tvalid && m_cw_tready && !m_cw_tlast ##1 !rst && m_cw_tready |-> m_cw_tvalid)
  else begin
    failures++;
    $error("idle cycle inside an output packet with m_cw_tready high");
  end

  // beats per output packet, restarted by reset
  logic [COUNT_W-1:0] out_count_reg;
  logic [COUNT_W-1:0] out_count_next;

  always_comb begin
    out_count_next = out_count_reg;
    if (m_cw_tvalid && m_cw_tready) out_count_next = m_cw_tlast ? '0 : out_count_reg + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) out_count_reg <= '0;
    else out_count_reg <= out_count_next;
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_cw_tvalid |-> m_cw_tlast == (out_count_reg == COUNT_W'(OUT_BEATS - 1)))
  else begin
    failures++;
    $error("TLAST on output beat %0d of a packet of %0d beats", out_count_reg, OUT_BEATS);
  end

  assert property (@(posedge clk) disable iff (!checking)
      !rst && m_cw_tvalid |-> m_cw_tuser[0] == (out_count_reg == '0))
  else begin
    failures++;
    $error("first-beat flag %b on output beat %0d", m_cw_tuser[0], out_count_reg);
  end

  // cover points: every outcome and stop rule of the status record, and backpressure on both streams
  wire leave = !rst && m_cw_tvalid && m_cw_tready && m_cw_tlast;
  wire [2:0] leave_outcome = m_cw_tuser[19:17];
  wire [1:0] leave_stop = m_cw_tuser[21:20];

  for (genvar o = 0; o < 7; o++) begin : g_outcome
    cover property (@(posedge clk) disable iff (!checking) leave && leave_outcome == 3'(o));
  end

  for (genvar s = 0; s < 4; s++) begin : g_stop
    cover property (@(posedge clk) disable iff (!checking) leave && leave_stop == 2'(s));
  end

  cover property (@(posedge clk) disable iff (!checking) !rst && s_cw_tvalid && !s_cw_tready);
  cover property (@(posedge clk) disable iff (!checking) !rst && m_cw_tvalid && !m_cw_tready && !m_cw_tuser[0] &&
                  !m_cw_tlast);
  cover property (@(posedge clk) disable iff (!checking) !rst && m_cw_tvalid && !m_cw_tready && m_cw_tlast);

endmodule

bind erf_hd_top erf_hd_top_checker #(
    .CIRC(CIRC)
) u_erf_hd_top_checker (
    .clk(clk),
    .rst(rst),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .s_cw_tvalid(s_cw_tvalid),
    .s_cw_tready(s_cw_tready),
    .m_cw_tvalid(m_cw_tvalid),
    .m_cw_tready(m_cw_tready),
    .m_cw_tlast(m_cw_tlast),
    .m_cw_tdata(m_cw_tdata),
    .m_cw_tuser(m_cw_tuser),
    .irq(irq)
);
