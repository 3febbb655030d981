`include "erf_hd_defs.vh"

// Core syndrome register with the commit and the zero test.
// The zero test looks at the syndrome after this cycle's commit, built from the register and the merged flips, and is
// registered, so it never gates the commit of the same cycle.
module erf_hd_core_synd #(
    parameter CIRC = 256
) (
    clk,
    rst,
    load,
    load_syndrome,
    commit,
    merged,
    syndrome,
    zero
);

  localparam SYND_W = `ERF_HD_LAYERS * CIRC;

  input wire clk;
  input wire rst;
  input wire load;
  input wire [SYND_W-1:0] load_syndrome;
  input wire commit;
  input wire [SYND_W-1:0] merged;
  output wire [SYND_W-1:0] syndrome;
  output wire zero;

  reg [SYND_W-1:0] syndrome_reg;
  reg zero_reg;

  wire [SYND_W-1:0] committed = syndrome_reg ^ merged;

  always @(posedge clk) begin
    if (load) begin
      syndrome_reg <= load_syndrome;
    end else if (commit) begin
      syndrome_reg <= committed;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      zero_reg <= 1'b0;
    end else begin
      zero_reg <= commit && !(|committed);
    end
  end

  assign syndrome = syndrome_reg;
  assign zero = zero_reg;

endmodule
