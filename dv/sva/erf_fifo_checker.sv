// Checker for erf_fifo, bound to every instance
module erf_fifo_checker #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = 3
) (
    input logic clk,
    input logic rst,
    input logic s_valid,
    input logic s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic m_valid,
    input logic m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [COUNT_W-1:0] count
);

  logic push;
  logic pop;
  logic stalled;
  logic [WIDTH-1:0] model[$];
  logic [WIDTH-1:0] model_head;
  int model_size;

  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;
  assign stalled = !rst && m_valid && !m_ready;

  // reference queue
  // The head and size are copied into plain variables in the same clocked block, because a continuous read of a
  // queue is not re-evaluated by every simulator when only a method changes it.
  always @(posedge clk) begin
    if (rst) begin
      model.delete();
    end else begin
      if (pop && model.size() > 0) begin
        void'(model.pop_front());
      end
      if (push) begin
        model.push_back(s_data);
      end
    end
    model_size <= model.size();
    model_head <= (model.size() > 0) ? model[0] : '0;
  end

  // reset
  assert property (@(posedge clk) rst |-> !s_ready && !m_valid)
  else $error("erf_fifo: s_ready or m_valid high in reset");

  assert property (@(posedge clk) $fell(rst) |-> count == 0 && !m_valid)
  else $error("erf_fifo: not empty after reset");

  // occupancy
  assert property (@(posedge clk) !rst |-> count <= DEPTH)
  else $error("erf_fifo: count %0d above depth %0d", count, DEPTH);

  assert property (@(posedge clk) !rst |-> s_ready == (count < DEPTH))
  else $error("erf_fifo: s_ready does not match count %0d", count);

  assert property (@(posedge clk) !rst |-> m_valid == (count != 0))
  else $error("erf_fifo: m_valid does not match count %0d", count);

  assert property (@(posedge clk) !rst |-> count == model_size)
  else $error("erf_fifo: count %0d, %0d words held", count, model_size);

  // no overflow or underflow
  assert property (@(posedge clk) !rst && push |-> count < DEPTH)
  else $error("erf_fifo: push while full");

  assert property (@(posedge clk) !rst && pop |-> count > 0)
  else $error("erf_fifo: pop while empty");

  // order and stall
  assert property (@(posedge clk) !rst && pop |-> m_data == model_head)
  else $error("erf_fifo: popped %h, expected %h", m_data, model_head);

  assert property (@(posedge clk) disable iff (rst) stalled |=> m_valid && $stable(m_data))
  else $error("erf_fifo: output changed while stalled");

endmodule

bind erf_fifo erf_fifo_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_erf_fifo_checker (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
