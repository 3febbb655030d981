// One erf_ram_sp under random reads and writes, checked against an array model
module erf_ram_sp_tb_lane #(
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

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expected_known;
  int cycle;

  erf_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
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
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
  end

  // fill every word first, then mix reads, writes, idles and read-after-write of one address
  always @(negedge clk) begin
    wdata <= random_word();
    if (cycle < DEPTH) begin
      en   <= 1'b1;
      we   <= 1'b1;
      addr <= ADDR_W'(cycle);
    end else if (cycle < DEPTH + CYCLES) begin
      en <= $urandom_range(99) < 70;
      we <= $urandom_range(99) < 40;
      if ($urandom_range(99) < 80) begin
        addr <= ADDR_W'($urandom_range(DEPTH - 1));
      end
    end else begin
      en   <= 1'b0;
      done <= 1'b1;
    end
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    if (expected_known && rdata !== expected) begin
      errors++;
      $error("%0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, expected);
    end
    if (en && we) begin
      model[addr] = wdata;
    end else if (en) begin
      expected <= model[addr];
      expected_known <= 1'b1;
      reads++;
    end
  end

endmodule
