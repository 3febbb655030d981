// Cyclic lane rotation in two register stages.
// LEFT = 0 gives out lane r = in lane (r + shift) mod LANES, LEFT = 1 the inverse. The low half of the shift bits is
// applied before the middle register, the high half after it.
module erf_ldpc_shifter #(
    parameter LANES  = 256,
    parameter LANE_W = 8,
    parameter LEFT   = 0
) (
    clk,
    in_data,
    in_shift,
    out_data
);

  localparam SHIFT_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam SPLIT = (SHIFT_W + 1) / 2;
  localparam WORD_W = LANES * LANE_W;

  input wire clk;
  input wire [WORD_W-1:0] in_data;
  input wire [SHIFT_W-1:0] in_shift;
  output wire [WORD_W-1:0] out_data;

  reg [WORD_W-1:0] middle_reg;
  reg [SHIFT_W-1:SPLIT] shift_reg;
  reg [WORD_W-1:0] out_reg;

  wire [WORD_W-1:0] level[0:SHIFT_W];

  assign level[0] = in_data;

  genvar k;
  generate
    for (k = 0; k < SHIFT_W; k = k + 1) begin : g_level
      localparam STEP = (1 << k) * LANE_W;
      wire [WORD_W-1:0] source;
      wire amount;
      wire [WORD_W-1:0] rotated;

      if (k == SPLIT) begin : g_from_middle
        assign source = middle_reg;
        assign amount = shift_reg[k];
      end else if (k > SPLIT) begin : g_late
        assign source = level[k];
        assign amount = shift_reg[k];
      end else begin : g_early
        assign source = level[k];
        assign amount = in_shift[k];
      end

      if (LEFT != 0) begin : g_left
        assign rotated = {source[WORD_W-STEP-1:0], source[WORD_W-1:WORD_W-STEP]};
      end else begin : g_right
        assign rotated = {source[STEP-1:0], source[WORD_W-1:STEP]};
      end

      assign level[k+1] = amount ? rotated : source;
    end
  endgenerate

  always @(posedge clk) begin
    middle_reg <= level[SPLIT];
    shift_reg <= in_shift[SHIFT_W-1:SPLIT];
    out_reg <= level[SHIFT_W];
  end

  assign out_data = out_reg;

endmodule
