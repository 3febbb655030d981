// Simulation model of the ASAP7 fakeram7_64x25 macro, from its LEF pins
// Read data after a write or a cycle without ce_in is not characterized, so the model drives X there.
module fakeram7_64x25 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [5:0] addr_in,
    input wire [24:0] wd_in,
    output reg [24:0] rd_out
);

  reg [24:0] memory[0:63];

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      memory[addr_in] <= wd_in;
    end else if (ce_in === 1'b1 && we_in !== 1'b0) begin
      memory[addr_in] <= {25{1'bx}};
    end
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= {25{1'bx}};
    end
  end

endmodule
