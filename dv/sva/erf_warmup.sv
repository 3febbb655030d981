// Start of checking for checkers bound to blocks without a reset

module erf_warmup #(
    parameter int CYCLES = 4
) (
    input  logic clk,
    output logic active
);

  // The count starts from an initial value because the block it watches has no reset to start it from.
  int unsigned cycles;
  initial cycles = 0;
  always @(posedge clk) begin
    if (cycles < CYCLES) begin
      cycles <= cycles + 1;
    end
  end

  assign active = (cycles >= CYCLES);

endmodule
