// Unit test of erf_ram_1r1w on the shapes the decoder uses, in flops or in ASAP7 tiles
module erf_ram_1r1w_tb;

  localparam int LANES = 10;

  logic clk;
  int errors[LANES];
  int reads[LANES];
  logic [LANES-1:0] done;

  erf_ram_1r1w_tb_lane #(
      .DEPTH(144),
      .WIDTH(2048)
  ) u_lane0 (
      .clk(clk),
      .errors(errors[0]),
      .reads(reads[0]),
      .done(done[0])
  );
  erf_ram_1r1w_tb_lane #(
      .DEPTH(144),
      .WIDTH(512)
  ) u_lane1 (
      .clk(clk),
      .errors(errors[1]),
      .reads(reads[1]),
      .done(done[1])
  );
  erf_ram_1r1w_tb_lane #(
      .DEPTH(72),
      .WIDTH(2048)
  ) u_lane2 (
      .clk(clk),
      .errors(errors[2]),
      .reads(reads[2]),
      .done(done[2])
  );
  erf_ram_1r1w_tb_lane #(
      .DEPTH(72),
      .WIDTH(512)
  ) u_lane3 (
      .clk(clk),
      .errors(errors[3]),
      .reads(reads[3]),
      .done(done[3])
  );
  erf_ram_1r1w_tb_lane #(
      .DEPTH(16),
      .WIDTH(512)
  ) u_lane4 (
      .clk(clk),
      .errors(errors[4]),
      .reads(reads[4]),
      .done(done[4])
  );
  erf_ram_1r1w_tb_lane #(
      .DEPTH(32),
      .WIDTH(160)
  ) u_lane5 (
      .clk(clk),
      .errors(errors[5]),
      .reads(reads[5]),
      .done(done[5])
  );
  erf_ram_1r1w_tb_lane #(
      .DEPTH(200),
      .WIDTH(100)
  ) u_lane6 (
      .clk(clk),
      .errors(errors[6]),
      .reads(reads[6]),
      .done(done[6])
  );
  erf_ram_1r1w_tb_lane #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_lane7 (
      .clk(clk),
      .errors(errors[7]),
      .reads(reads[7]),
      .done(done[7])
  );
  erf_ram_1r1w_tb_lane #(
      .DEPTH(10),
      .WIDTH(12)
  ) u_lane8 (
      .clk(clk),
      .errors(errors[8]),
      .reads(reads[8]),
      .done(done[8])
  );
  erf_ram_1r1w_tb_lane #(
      .DEPTH(2),
      .WIDTH(3)
  ) u_lane9 (
      .clk(clk),
      .errors(errors[9]),
      .reads(reads[9]),
      .done(done[9])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int total;
    wait (&done);
    repeat (2) @(posedge clk);
    total = 0;
    for (int i = 0; i < LANES; i++) begin
      $display("lane %0d: %0d reads, %0d errors", i, reads[i], errors[i]);
      total += errors[i];
      if (reads[i] < 1000) begin
        total++;
        $error("lane %0d: too few reads to test", i);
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
