// Pipelined population count, group sums then a total
module erf_ldpc_popcount #(
    parameter BITS  = 256,
    parameter GROUP = 16
) (
    clk,
    in_bits,
    count
);

  localparam GROUPS = (BITS + GROUP - 1) / GROUP;
  localparam GROUP_COUNT_W = $clog2(GROUP + 1);
  localparam COUNT_W = $clog2(BITS + 1);

  input wire clk;
  input wire [BITS-1:0] in_bits;
  output wire [COUNT_W-1:0] count;

  reg [GROUPS*GROUP_COUNT_W-1:0] group_next;
  reg [GROUPS*GROUP_COUNT_W-1:0] group_reg;
  reg [COUNT_W-1:0] total_next;
  reg [COUNT_W-1:0] total_reg;

  integer g;
  integer b;

  // group sums
  always @* begin
    group_next = {(GROUPS * GROUP_COUNT_W) {1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (b = 0; b < GROUP; b = b + 1) begin
        if (g * GROUP + b < BITS) begin
          group_next[g*GROUP_COUNT_W+:GROUP_COUNT_W] = group_next[g*GROUP_COUNT_W+:GROUP_COUNT_W]
                                                     + {{(GROUP_COUNT_W - 1) {1'b0}}, in_bits[g*GROUP+b]};
        end
      end
    end
  end

  // total
  always @* begin
    total_next = {COUNT_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      total_next = total_next + {{(COUNT_W - GROUP_COUNT_W) {1'b0}}, group_reg[g*GROUP_COUNT_W+:GROUP_COUNT_W]};
    end
  end

  always @(posedge clk) begin
    group_reg <= group_next;
    total_reg <= total_next;
  end

  assign count = total_reg;

endmodule
