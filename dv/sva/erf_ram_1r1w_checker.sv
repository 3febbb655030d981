// Checker for erf_ram_1r1w, bound to every instance
module erf_ram_1r1w_checker #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic clk,
    input logic rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic wr_en,
    input logic [ADDR_W-1:0] wr_addr
);

  // The wrappers have no reset, and the logic that drives them holds random values until its own reset has taken
  // effect, so the checks start a few cycles after time zero.
  logic active;

  erf_warmup #(
      .CYCLES(4)
  ) u_warmup (
      .clk   (clk),
      .active(active)
  );

  assert property (@(posedge clk) disable iff (!active) !(rd_en && wr_en && rd_addr == wr_addr))
  else $error("erf_ram_1r1w: read and write of address %0d in one cycle", rd_addr);

  assert property (@(posedge clk) disable iff (!active) rd_en |-> rd_addr < DEPTH)
  else $error("erf_ram_1r1w: read address %0d past depth %0d", rd_addr, DEPTH);

  assert property (@(posedge clk) disable iff (!active) wr_en |-> wr_addr < DEPTH)
  else $error("erf_ram_1r1w: write address %0d past depth %0d", wr_addr, DEPTH);

endmodule

bind erf_ram_1r1w erf_ram_1r1w_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_erf_ram_1r1w_checker (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);
