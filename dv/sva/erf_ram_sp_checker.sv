// Checker for erf_ram_sp, bound to every instance
module erf_ram_sp_checker #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic clk,
    input logic en,
    input logic [ADDR_W-1:0] addr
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

  assert property (@(posedge clk) disable iff (!active) en |-> addr < DEPTH)
  else $error("erf_ram_sp: address %0d past depth %0d", addr, DEPTH);

endmodule

bind erf_ram_sp erf_ram_sp_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_erf_ram_sp_checker (
    .clk (clk),
    .en  (en),
    .addr(addr)
);
