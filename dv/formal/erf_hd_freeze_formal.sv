// Formal wrapper of erf_hd_top: a frame's buffer is not written from its zero-syndrome commit until its drain ends
`include "erf_hd_defs.vh"

module erf_hd_freeze_formal #(
    parameter int CIRC = 64
) (
    input logic clk,
    input logic rst,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [`ERF_HD_ADDR_W-1:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [3:0] s_apb_pstrb,
    input logic [2:0] s_apb_pprot,
    input logic s_cw_tvalid,
    input logic [`ERF_HD_BEAT_BITS-1:0] s_cw_tdata,
    input logic s_cw_tlast,
    input logic [`ERF_HD_TAG_W:0] s_cw_tuser,
    input logic m_cw_tready
);

  `include "erf_hd_top_formal.svh"

  // roles and ports of the frame buffers
  wire decode_busy = u_dut.u_frames.decode_busy_reg;
  wire drain_busy = u_dut.u_frames.drain_busy_reg;
  wire [1:0] decode_buffer = u_dut.u_frames.decode_buffer_reg;
  wire [1:0] drain_buffer = u_dut.u_frames.drain_buffer_reg;
  wire fill_write = u_dut.u_frames.fill_write;
  wire [1:0] fill_write_buffer = u_dut.u_frames.fill_write_buffer;
  wire core_wr_en = u_dut.core_wr_en;
  wire drain_release = u_dut.drain_release;

  // The zero stop is seen the cycle after the commit that left the syndrome zero. From then until the drain role
  // releases that frame's buffer, the buffer is settled.
  wire zero_seen = u_dut.u_core.u_ctrl.running && u_dut.u_core.u_ctrl.zero;
  logic [3:0] settled_reg;
  logic [3:0] settled;

  always @(posedge clk) begin
    for (int b = 0; b < 4; b++) begin
      if (rst) begin
        settled_reg[b] <= 1'b0;
      end else if (zero_seen && (decode_buffer == 2'(b))) begin
        settled_reg[b] <= 1'b1;
      end else if (drain_release && drain_busy && (drain_buffer == 2'(b))) begin
        settled_reg[b] <= 1'b0;
      end
    end
  end

  always @* begin
    for (int b = 0; b < 4; b++) begin
      settled[b] = live && (settled_reg[b] || (zero_seen && (decode_buffer == 2'(b))));
    end
  end

  // no write into a settled buffer, from the core or the input
  always @* if (live && core_wr_en) assert (!settled[decode_buffer]);
  always @* if (live && fill_write) assert (!settled[fill_write_buffer]);

  // reach the drain of a settled frame
  always @* if (live) cover (settled_reg[drain_buffer] && drain_busy && drain_release);

endmodule
