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
  int unsigned warmup_cycles;
  initial warmup_cycles = 0;
  always @(posedge clk) begin
    if (warmup_cycles < 4) begin
      warmup_cycles <= warmup_cycles + 1;
    end
  end

  assert property (@(posedge clk) disable iff (warmup_cycles < 4) en |-> addr < DEPTH)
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
