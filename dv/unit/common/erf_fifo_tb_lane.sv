// One erf_fifo under random traffic, checked against a queue
module erf_fifo_tb_lane #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst,
    input logic [1:0] phase,
    output int errors,
    output int pushes,
    output int full_cycles
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic s_valid;
  logic s_ready;
  logic [WIDTH-1:0] s_data;
  logic m_valid;
  logic m_ready;
  logic [WIDTH-1:0] m_data;
  logic [COUNT_W-1:0] count;
  logic [WIDTH-1:0] expected[$];
  logic rst_seen;

  erf_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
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

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    logic [31:0] chunk;
    for (int i = 0; i < WIDTH; i++) begin
      if (i % 32 == 0) chunk = $urandom();
      word[i] = chunk[i%32];
    end
    return word;
  endfunction

  // input and output percentages by phase: fill, drain, balanced, bursty
  function automatic int in_percent(logic [1:0] p);
    case (p)
      2'd0: return 90;
      2'd1: return 15;
      2'd2: return 50;
      default: return 100;
    endcase
  endfunction

  function automatic int out_percent(logic [1:0] p);
    case (p)
      2'd0: return 20;
      2'd1: return 90;
      2'd2: return 50;
      default: return 10;
    endcase
  endfunction

  initial begin
    errors = 0;
    pushes = 0;
    full_cycles = 0;
    s_valid = 1'b0;
    s_data = '0;
    m_ready = 1'b0;
    rst_seen = 1'b0;
  end

  // drivers: a pending word stays put until taken, and the first cycle after reset always offers one
  always @(negedge clk) begin
    if (!(s_valid && !s_ready && !rst)) begin
      s_valid <= ($urandom_range(99) < in_percent(phase)) || (rst_seen && !rst);
      s_data  <= random_word();
    end
    m_ready  <= $urandom_range(99) < out_percent(phase);
    rst_seen <= rst;
  end

  // scoreboard
  always @(posedge clk) begin
    if (rst) begin
      expected.delete();
      if (s_ready) begin
        errors++;
        $error("depth %0d: s_ready high in reset", DEPTH);
      end
    end else begin
      if (s_ready !== (expected.size() < DEPTH) || m_valid !== (expected.size() > 0) || count !== expected.size()) begin
        errors++;
        $error("depth %0d: s_ready %b m_valid %b count %0d with %0d words expected", DEPTH,
               s_ready, m_valid, count, expected.size());
      end
      if (m_valid && m_ready && expected.size() > 0) begin
        if (m_data !== expected[0]) begin
          errors++;
          $error("depth %0d: popped %h, expected %h", DEPTH, m_data, expected[0]);
        end
        void'(expected.pop_front());
      end
      if (s_valid && s_ready) begin
        expected.push_back(s_data);
        pushes++;
      end
      if (!s_ready) begin
        full_cycles++;
      end
    end
  end

endmodule
