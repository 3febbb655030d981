// Single-port RAM wrapper as a black box, for proofs that take its read data as a free input
(* blackbox *)
module erf_ram_sp (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);
  parameter DEPTH = 64;
  parameter WIDTH = 32;
  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  input wire clk;
  input wire en;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;
endmodule
