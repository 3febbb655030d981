// One erf_rr_arb under random requests, checked against a pointer model
module erf_rr_arb_tb_lane #(
    parameter int N = 8
) (
    input logic clk,
    input logic rst,
    input logic [1:0] phase,
    output int errors,
    output int accepts,
    output int wraps
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] req;
  logic accept;
  logic [N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic grant_valid;
  int pointer;
  int expected_index;
  logic [N-1:0] expected_grant;

  erf_rr_arb #(
      .N(N)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .req        (req),
      .accept     (accept),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  initial begin
    errors = 0;
    accepts = 0;
    wraps = 0;
    req = '0;
    accept = 1'b0;
    pointer = 0;
  end

  // requests: sparse, dense, steady with a few changes, and one requester at a time
  always @(negedge clk) begin
    case (phase)
      2'd0: begin
        for (int i = 0; i < N; i++) req[i] <= $urandom_range(99) < 5;
      end
      2'd1: begin
        for (int i = 0; i < N; i++) req[i] <= $urandom_range(99) < 90;
      end
      2'd2: begin
        for (int i = 0; i < N; i++) begin
          if ($urandom_range(99) < 3) req[i] <= ~req[i];
        end
      end
      default: begin
        req <= '0;
        req[$urandom_range(N-1)] <= $urandom_range(99) < 80;
      end
    endcase
  end

  // accept draws from the same grant the DUT shows this cycle
  always @(negedge clk) begin
    #1;
    accept <= grant_valid && ($urandom_range(99) < 70);
  end

  // model: first request at or above the pointer, cyclically
  always_comb begin
    expected_index = -1;
    for (int k = 0; k < N; k++) begin
      if (expected_index < 0 && req[(pointer+k)%N]) begin
        expected_index = (pointer + k) % N;
      end
    end
    expected_grant = '0;
    if (expected_index >= 0) begin
      expected_grant[expected_index] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pointer <= 0;
    end else begin
      if (grant !== expected_grant || grant_valid !== (expected_index >= 0) ||
          (expected_index >= 0 && grant_index !== INDEX_W'(expected_index))) begin
        errors++;
        $error("N %0d: req %b pointer %0d, grant %b index %0d, expected %b", N, req, pointer,
               grant, grant_index, expected_grant);
      end
      if (accept && expected_index >= 0) begin
        pointer <= (expected_index + 1) % N;
        accepts++;
        if (expected_index + 1 == N || expected_index < pointer) begin
          wraps++;
        end
      end
    end
  end

endmodule
