// One erf_ram_1r1w under random reads and writes on distinct addresses, checked against an array model
module erf_ram_1r1w_tb_lane #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 32,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output int   errors,
    output int   reads,
    output logic done
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expected_known;
  int cycle;

  erf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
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

  initial begin
    errors = 0;
    reads = 0;
    done = 1'b0;
    expected_known = 1'b0;
    cycle = 0;
    rd_en = 1'b0;
    rd_addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
  end

  // fill every word, then read and write at random; a read never names the word written in its cycle, and often
  // names the one written the cycle before
  always @(negedge clk) begin
    logic [ADDR_W-1:0] next_rd_addr;
    logic [ADDR_W-1:0] next_wr_addr;
    logic next_rd_en;
    logic next_wr_en;
    wr_data <= random_word();
    if (cycle < DEPTH) begin
      next_wr_en   = 1'b1;
      next_wr_addr = ADDR_W'(cycle);
      next_rd_en   = 1'b0;
      next_rd_addr = '0;
    end else if (cycle < DEPTH + CYCLES) begin
      next_wr_en   = $urandom_range(99) < 60;
      next_wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      next_rd_en   = $urandom_range(99) < 60;
      next_rd_addr = ($urandom_range(99) < 25) ? wr_addr : ADDR_W'($urandom_range(DEPTH - 1));
      if (next_rd_en && next_wr_en && next_rd_addr == next_wr_addr) begin
        next_wr_en = 1'b0;
      end
    end else begin
      next_wr_en   = 1'b0;
      next_wr_addr = '0;
      next_rd_en   = 1'b0;
      next_rd_addr = '0;
      done <= 1'b1;
    end
    rd_en   <= next_rd_en;
    rd_addr <= next_rd_addr;
    wr_en   <= next_wr_en;
    wr_addr <= next_wr_addr;
    cycle   <= cycle + 1;
  end

  always @(posedge clk) begin
    if (expected_known && rd_data !== expected) begin
      errors++;
      $error("%0dx%0d: rd_data %h, expected %h", DEPTH, WIDTH, rd_data, expected);
    end
    if (rd_en) begin
      expected <= model[rd_addr];
      expected_known <= 1'b1;
      reads++;
    end
    if (wr_en) begin
      model[wr_addr] = wr_data;
    end
  end

endmodule
