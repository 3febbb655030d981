// Checker for erf_hd_top: a frame's buffer is not written from its zero-syndrome commit until its drain ends

module erf_hd_freeze_checker #(
    parameter int CIRC = 256
) (
    input logic clk,
    input logic rst,
    input logic running,
    input logic zero,
    input logic core_wr_en,
    input logic [1:0] decode_buffer,
    input logic fill_write,
    input logic [1:0] fill_write_buffer,
    input logic drain_busy,
    input logic [1:0] drain_buffer,
    input logic drain_release
);

  // A buffer is settled from the zero stop of its frame, seen the cycle after the commit that left the syndrome zero,
  // until the drain role releases it.
  wire zero_seen = running && zero;
  logic [3:0] settled_reg;
  logic [3:0] settled;

  always_ff @(posedge clk) begin
    for (int b = 0; b < 4; b++) begin
      if (rst) settled_reg[b] <= 1'b0;
      else if (zero_seen && decode_buffer == 2'(b)) settled_reg[b] <= 1'b1;
      else if (drain_release && drain_busy && drain_buffer == 2'(b)) settled_reg[b] <= 1'b0;
    end
  end

  always_comb begin
    for (int b = 0; b < 4; b++) settled[b] = settled_reg[b] || (zero_seen && decode_buffer == 2'(b));
  end

  assert property (@(posedge clk) disable iff (rst) core_wr_en |-> !settled[decode_buffer])
  else $error("erf_hd_top: core write into buffer %0d after its zero-syndrome commit", decode_buffer);

  assert property (@(posedge clk) disable iff (rst) fill_write |-> !settled[fill_write_buffer])
  else $error("erf_hd_top: input write into buffer %0d after its zero-syndrome commit", fill_write_buffer);

  cover property (@(posedge clk) disable iff (rst) settled_reg[drain_buffer] && drain_busy && drain_release);

endmodule

bind erf_hd_top erf_hd_freeze_checker #(
    .CIRC(CIRC)
) u_erf_hd_freeze_checker (
    .clk              (clk),
    .rst              (rst),
    .running          (u_core.u_ctrl.running),
    .zero             (u_core.u_ctrl.zero),
    .core_wr_en       (core_wr_en),
    .decode_buffer    (u_frames.decode_buffer_reg),
    .fill_write       (u_frames.fill_write),
    .fill_write_buffer(u_frames.fill_write_buffer),
    .drain_busy       (u_frames.drain_busy_reg),
    .drain_buffer     (u_frames.drain_buffer_reg),
    .drain_release    (drain_release)
);
