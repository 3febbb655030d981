// Unit test of erf_rr_arb over several sizes, with resets in mid-traffic
module erf_rr_arb_tb;

  localparam int CYCLES = 20000;
  localparam int LANES = 6;

  logic clk;
  logic rst;
  logic [1:0] phase;
  int errors[LANES];
  int accepts[LANES];
  int wraps[LANES];

  erf_rr_arb_tb_lane #(
      .N(1)
  ) u_lane0 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[0]),
      .accepts(accepts[0]),
      .wraps(wraps[0])
  );
  erf_rr_arb_tb_lane #(
      .N(2)
  ) u_lane1 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[1]),
      .accepts(accepts[1]),
      .wraps(wraps[1])
  );
  erf_rr_arb_tb_lane #(
      .N(5)
  ) u_lane2 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[2]),
      .accepts(accepts[2]),
      .wraps(wraps[2])
  );
  erf_rr_arb_tb_lane #(
      .N(9)
  ) u_lane3 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[3]),
      .accepts(accepts[3]),
      .wraps(wraps[3])
  );
  erf_rr_arb_tb_lane #(
      .N(32)
  ) u_lane4 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[4]),
      .accepts(accepts[4]),
      .wraps(wraps[4])
  );
  erf_rr_arb_tb_lane #(
      .N(64)
  ) u_lane5 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[5]),
      .accepts(accepts[5]),
      .wraps(wraps[5])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int total;
    rst   = 1'b1;
    phase = 2'd0;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle % 300 == 0) begin
        phase <= 2'($urandom_range(3));
      end
      if ($urandom_range(799) == 0) begin
        rst <= 1'b1;
        repeat ($urandom_range(3, 1)) @(posedge clk);
        rst <= 1'b0;
      end
    end
    @(posedge clk);

    total = 0;
    for (int i = 0; i < LANES; i++) begin
      $display("lane %0d: %0d accepts, %0d wraps, %0d errors", i, accepts[i], wraps[i], errors[i]);
      total += errors[i];
      if (accepts[i] < CYCLES / 10 || wraps[i] < 10) begin
        total++;
        $error("lane %0d: too little traffic to test", i);
      end
    end
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
    end
    $finish;
  end

endmodule
