// Formal wrapper of erf_fifo: the FIFO must match a shift-register queue word for word
module erf_fifo_formal #(
    parameter int WIDTH = 3,
    parameter int DEPTH = 3
) (
    input logic clk,
    input logic rst,
    input logic s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic m_ready
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic s_ready;
  logic m_valid;
  logic [WIDTH-1:0] m_data;
  logic [COUNT_W-1:0] count;

  erf_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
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

  // start in reset
  logic init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (rst);

  // reference queue, head in slot 0
  logic [WIDTH-1:0] ref_data[DEPTH];
  logic [COUNT_W-1:0] ref_count;
  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  always @(posedge clk) begin
    if (rst) begin
      ref_count <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (pop) begin
          ref_data[i] <= (i + 1 < DEPTH) ? ref_data[i+1] : ref_data[i];
        end
        if (push && (i == int'(ref_count) - int'(pop))) begin
          ref_data[i] <= s_data;
        end
      end
      ref_count <= ref_count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // nothing lost, nothing duplicated, nothing reordered
  always @* if (!init) assert (count == ref_count);
  always @* if (!init && !rst) assert (m_valid == (ref_count != '0));
  always @* if (!init && !rst) assert (s_ready == (ref_count < COUNT_W'(DEPTH)));
  always @* if (!init && !rst && m_valid) assert (m_data == ref_data[0]);

endmodule
