// Unit test of erf_fifo over several depths, with resets in mid-traffic
module erf_fifo_tb;

  localparam int CYCLES = 20000;
  localparam int LANES = 6;

  logic clk;
  logic rst;
  logic [1:0] phase;
  int errors[LANES];
  int pushes[LANES];
  int full_cycles[LANES];

  erf_fifo_tb_lane #(
      .WIDTH(1),
      .DEPTH(1)
  ) u_lane0 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[0]),
      .pushes(pushes[0]),
      .full_cycles(full_cycles[0])
  );
  erf_fifo_tb_lane #(
      .WIDTH(8),
      .DEPTH(2)
  ) u_lane1 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[1]),
      .pushes(pushes[1]),
      .full_cycles(full_cycles[1])
  );
  erf_fifo_tb_lane #(
      .WIDTH(37),
      .DEPTH(3)
  ) u_lane2 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[2]),
      .pushes(pushes[2]),
      .full_cycles(full_cycles[2])
  );
  erf_fifo_tb_lane #(
      .WIDTH(64),
      .DEPTH(5)
  ) u_lane3 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[3]),
      .pushes(pushes[3]),
      .full_cycles(full_cycles[3])
  );
  erf_fifo_tb_lane #(
      .WIDTH(16),
      .DEPTH(8)
  ) u_lane4 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[4]),
      .pushes(pushes[4]),
      .full_cycles(full_cycles[4])
  );
  erf_fifo_tb_lane #(
      .WIDTH(70),
      .DEPTH(17)
  ) u_lane5 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[5]),
      .pushes(pushes[5]),
      .full_cycles(full_cycles[5])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // resets of 1 to 4 cycles fall at random points in the traffic
  initial begin
    int total;
    rst   = 1'b1;
    phase = 2'd0;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle % 250 == 0) begin
        phase <= 2'($urandom_range(3));
      end
      if ($urandom_range(599) == 0) begin
        rst <= 1'b1;
        repeat ($urandom_range(4, 1)) @(posedge clk);
        rst <= 1'b0;
      end
    end
    @(posedge clk);

    total = 0;
    for (int i = 0; i < LANES; i++) begin
      $display("lane %0d: %0d words, %0d full cycles, %0d errors", i, pushes[i], full_cycles[i],
               errors[i]);
      total += errors[i];
      if (pushes[i] < CYCLES / 10 || full_cycles[i] < CYCLES / 100) begin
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
