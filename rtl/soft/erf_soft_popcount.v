// Count of ones, built as a balanced tree of adders
module erf_soft_popcount #(
    parameter WIDTH   = 32,
    parameter COUNT_W = 6
) (
    input  wire [  WIDTH-1:0] bits,
    output wire [COUNT_W-1:0] count
);

  localparam LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam LEAVES = 1 << LEVELS;

  // node i has children 2i+1 and 2i+2, leaves from LEAVES-1
  wire [COUNT_W-1:0] node[0:2*LEAVES-2];

  genvar i;
  generate
    for (i = 0; i < LEAVES; i = i + 1) begin : g_leaf
      if (i < WIDTH) begin : g_bit
        assign node[LEAVES-1+i] = {{(COUNT_W - 1) {1'b0}}, bits[i]};
      end else begin : g_pad
        assign node[LEAVES-1+i] = {COUNT_W{1'b0}};
      end
    end

    for (i = 0; i < LEAVES - 1; i = i + 1) begin : g_sum
      assign node[i] = node[2*i+1] + node[2*i+2];
    end
  endgenerate

  assign count = node[0];

endmodule
