// Checker for erf_hd_out: stream rules, read order, credit and the status record
`include "erf_hd_defs.vh"

module erf_hd_out_checker #(
    parameter int CIRC = 256
) (
    input logic clk,
    input logic rst,
    input logic drain_ready,
    input logic [`ERF_HD_BANKS-1:0] out_rd_en,
    input logic drain_release,
    input logic [`ERF_HD_BEAT_BITS-1:0] m_cw_tdata,
    input logic m_cw_tvalid,
    input logic m_cw_tready,
    input logic m_cw_tlast,
    input logic [`ERF_HD_REC_W:0] m_cw_tuser,
    input logic ev_leave,
    input logic active,
    input logic issue,
    input logic parity_issue,
    input logic push,
    input logic push_last,
    input logic fifo_ready,
    input logic crc_valid
);

  localparam int OUT_BEATS = CIRC / 2;
  localparam int PARITY_BEATS = CIRC / 16;

  // stream rules
  assert property (@(posedge clk) rst |-> !m_cw_tvalid)
  else $error("erf_hd_out: output valid in reset");

  assert property (@(posedge clk) disable iff (rst) m_cw_tvalid && !m_cw_tready |=> m_cw_tvalid && $stable(
      m_cw_tdata
  ) && $stable(
      m_cw_tlast
  ) && $stable(
      m_cw_tuser
  ))
  else $error("erf_hd_out: beat withdrawn or changed while held");

  int unsigned beat;
  always @(posedge clk) begin
    if (rst) begin
      beat <= 0;
    end else if (m_cw_tvalid && m_cw_tready) begin
      beat <= m_cw_tlast ? 0 : beat + 1;
    end
  end

  assert property (@(posedge clk) disable iff (rst) m_cw_tvalid |-> m_cw_tlast == (beat == OUT_BEATS - 1))
  else $error("erf_hd_out: TLAST on beat %0d of a packet of %0d", beat, OUT_BEATS);

  assert property (@(posedge clk) disable iff (rst) m_cw_tvalid |-> m_cw_tuser[0] == (beat == 0))
  else $error("erf_hd_out: first-beat flag %0b on beat %0d", m_cw_tuser[0], beat);

  assert property (@(posedge clk) disable iff (rst) m_cw_tvalid && !m_cw_tlast |-> m_cw_tuser[`ERF_HD_REC_W:1] == '0)
  else $error("erf_hd_out: status bits on a beat other than the last");

  assert property (@(posedge clk) disable iff (rst) ev_leave == $past(m_cw_tvalid && m_cw_tready && m_cw_tlast))
  else $error("erf_hd_out: leave event without the last beat accepted the cycle before");

  // reads and credit
  assert property (@(posedge clk) disable iff (rst) (|out_rd_en) || drain_release |-> active && issue)
  else $error("erf_hd_out: read or release with no frame being drained");

  assert property (@(posedge clk) disable iff (rst) drain_release |-> drain_ready)
  else $error("erf_hd_out: release without taking the next frame's record");

  assert property (@(posedge clk) disable iff (rst) $countones(out_rd_en) == (issue ? 1 + parity_issue : 0))
  else $error("erf_hd_out: %0d bank reads in one cycle", $countones(out_rd_en));

  // The FIFO's ready also falls with reset itself, which the disable condition sees a cycle late.
  assert property (@(posedge clk) disable iff (rst) push && !rst |-> fifo_ready)
  else $error("erf_hd_out: push into a full FIFO, the credit is wrong");

  int unsigned reads;
  int unsigned parity_reads;
  always @(posedge clk) begin
    if (rst) begin
      reads <= 0;
      parity_reads <= 0;
    end else if (drain_release) begin
      reads <= 0;
      parity_reads <= 0;
    end else if (issue) begin
      reads <= reads + 1;
      parity_reads <= parity_reads + (parity_issue ? 1 : 0);
    end
  end

  assert property (@(posedge clk) disable iff (rst) drain_release |-> reads == OUT_BEATS - 1 &&
                   parity_reads + (parity_issue ? 1 : 0) == PARITY_BEATS)
  else $error("erf_hd_out: released after %0d info and %0d parity reads", reads + 1, parity_reads);

  // The status comes with the last beat's push, and the one register is free by then.
  assert property (@(posedge clk) disable iff (rst) crc_valid == (push && push_last))
  else $error("erf_hd_out: CRC verdict out of step with the last beat");

  logic status_held;
  always @(posedge clk) begin
    if (rst) begin
      status_held <= 1'b0;
    end else if (crc_valid) begin
      status_held <= 1'b1;
    end else if (m_cw_tvalid && m_cw_tready && m_cw_tlast) begin
      status_held <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (rst) crc_valid |-> !status_held)
  else $error("erf_hd_out: status record overwritten before its packet left");

  assert property (@(posedge clk) disable iff (rst) m_cw_tvalid && m_cw_tlast |-> status_held)
  else $error("erf_hd_out: last beat offered before its status record");

  // cover point: reads of the drain buffer held back because the output FIFO is spoken for
  cover property (@(posedge clk) disable iff (rst) active && !issue);

endmodule

bind erf_hd_out erf_hd_out_checker #(
    .CIRC(CIRC)
) u_erf_hd_out_checker (
    .clk          (clk),
    .rst          (rst),
    .drain_ready  (drain_ready),
    .out_rd_en    (out_rd_en),
    .drain_release(drain_release),
    .m_cw_tdata   (m_cw_tdata),
    .m_cw_tvalid  (m_cw_tvalid),
    .m_cw_tready  (m_cw_tready),
    .m_cw_tlast   (m_cw_tlast),
    .m_cw_tuser   (m_cw_tuser),
    .ev_leave     (ev_leave),
    .active       (active_reg),
    .issue        (issue),
    .parity_issue (parity_issue),
    .push         (push),
    .push_last    (push_entry[ENTRY_W-1]),
    .fifo_ready   (fifo_ready_unused),
    .crc_valid    (crc_valid)
);
