// Simulation model of the ASAP7 fakeregfile_32x46 register file, from its LEF pins
// A read of the word being written, or a cycle without ren_in, leaves rdata_out X. Bits with wmask_in low keep their
// old value.
module fakeregfile_32x46 (
    input wire rclk,
    input wire ren_in,
    input wire [4:0] raddr_in,
    output reg [45:0] rdata_out,
    input wire wclk,
    input wire wen_in,
    input wire [4:0] waddr_in,
    input wire [45:0] wdata_in,
    input wire [45:0] wmask_in
);

  reg [45:0] memory[0:31];

  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      memory[waddr_in] <= {46{1'bx}};
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !(wen_in !== 1'b0 && waddr_in == raddr_in)) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= {46{1'bx}};
    end
  end

endmodule
