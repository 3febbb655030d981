// Checker for erf_hd_top: one output packet per input packet, in input order, between resets
`include "erf_hd_defs.vh"

module erf_hd_order_checker #(
    parameter int CIRC = 256
) (
    input logic clk,
    input logic rst,
    input logic s_cw_tvalid,
    input logic s_cw_tready,
    input logic [`ERF_HD_TAG_W:0] s_cw_tuser,
    input logic m_cw_tvalid,
    input logic m_cw_tready,
    input logic m_cw_tlast,
    input logic [`ERF_HD_REC_W:0] m_cw_tuser
);

  localparam int TAG_W = `ERF_HD_TAG_W;
  localparam int COUNT_W = 4;
  localparam int MAX_OPEN = 6;

  // Checks start with the first reset, because nothing is defined before it.
  logic seen_reset;
  always_ff @(posedge clk) begin
    if (rst) seen_reset <= 1'b1;
    else if (seen_reset !== 1'b1) seen_reset <= 1'b0;
  end

  wire checking = seen_reset === 1'b1;

  wire packet_in = s_cw_tvalid && s_cw_tready && s_cw_tuser[0];
  wire packet_out = m_cw_tvalid && m_cw_tready && m_cw_tlast;
  wire [TAG_W-1:0] tag_in = s_cw_tuser[TAG_W:1];
  wire [TAG_W-1:0] tag_out = m_cw_tuser[TAG_W:1];

  // Packets are numbered from reset on each side, and the tags of the open ones wait in a ring by number.
  logic [COUNT_W-1:0] in_count;
  logic [COUNT_W-1:0] out_count;
  logic [TAG_W-1:0] tags[1<<COUNT_W];

  always_ff @(posedge clk) begin
    if (rst) begin
      in_count  <= '0;
      out_count <= '0;
    end else begin
      in_count  <= in_count + COUNT_W'(packet_in);
      out_count <= out_count + COUNT_W'(packet_out);
    end
    if (packet_in) tags[in_count] <= tag_in;
  end

  wire [COUNT_W-1:0] open_packets = in_count - out_count;

  assert property (@(posedge clk) disable iff (rst || !checking) open_packets <= COUNT_W'(MAX_OPEN))
  else $error("erf_hd_top: %0d packets open, more than %0d", open_packets, MAX_OPEN);

  assert property (@(posedge clk) disable iff (rst || !checking) packet_out |-> open_packets != '0)
  else $error("erf_hd_top: output packet with tag %h without an input packet", tag_out);

  assert property (@(posedge clk) disable iff (rst || !checking) packet_out && open_packets != '0 |->
      tag_out == tags[out_count])
  else $error("erf_hd_top: output packet with tag %h where input order gives %h", tag_out, tags[out_count]);

  cover property (@(posedge clk) disable iff (rst || !checking) open_packets == COUNT_W'(MAX_OPEN));

endmodule

bind erf_hd_top erf_hd_order_checker #(
    .CIRC(CIRC)
) u_erf_hd_order_checker (
    .clk        (clk),
    .rst        (rst),
    .s_cw_tvalid(s_cw_tvalid),
    .s_cw_tready(s_cw_tready),
    .s_cw_tuser (s_cw_tuser),
    .m_cw_tvalid(m_cw_tvalid),
    .m_cw_tready(m_cw_tready),
    .m_cw_tlast (m_cw_tlast),
    .m_cw_tuser (m_cw_tuser)
);
