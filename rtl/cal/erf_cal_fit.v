// Valley fit engine: the new offset of one swept threshold from its 16 ones counts.
// The counts become 15 rising differences, a compare tree finds the smallest bin, and a parabola through it and its two
// neighbors places the valley to a sixteenth of a bin. The fraction comes from a restoring divider that takes one step
// per stage, so a request can enter every cycle and answers leave in request order, twelve cycles later.

`include "erf_defs.vh"

module erf_cal_fit (
    clk,
    rst,
    flat_limit,
    fit_valid,
    fit_ctx,
    fit_gen,
    fit_offset,
    fit_step,
    fit_counts,
    fit_rsp_valid,
    fit_rsp_ctx,
    fit_rsp_gen,
    fit_rsp_offset,
    fit_rsp_edge
);

  parameter CONTEXTS = 32;

  localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam G = `ERF_GEN_W;
  localparam OFFSET_W = `ERF_OFFSET_W;
  localparam COUNT_W = `ERF_COUNT_W;
  localparam SENSES = 16;
  localparam BINS = SENSES - 1;
  localparam BIN_W = 4;
  localparam CURVE_W = COUNT_W + 2;
  localparam DIVISOR_W = COUNT_W + 3;
  localparam FRACTION_W = 4;
  localparam DIV_STEPS = FRACTION_W;
  localparam POSITION_W = 8;
  localparam FACTOR_W = POSITION_W + 1;
  localparam PRODUCT_W = OFFSET_W + 1 + FACTOR_W;
  localparam ROUND_SHIFT = FRACTION_W + 1;
  localparam MOVE_W = PRODUCT_W - ROUND_SHIFT;
  localparam SUM_W = MOVE_W + 1;
  localparam TAG_W = CTX_W + G + 2 * OFFSET_W;

  localparam [BIN_W-1:0] FIRST_BIN = 4'd0;
  localparam [BIN_W-1:0] LAST_BIN = 4'd14;
  localparam [BIN_W-1:0] NO_BIN = 4'd15;
  // The sweep center lies 7.5 bins up, which is 240 in doubled sixteenths.
  localparam signed [FACTOR_W:0] CENTER_TWICE = 10'sd240;
  localparam signed [PRODUCT_W-1:0] ROUND_HALF = 16;
  localparam signed [SUM_W-1:0] OFFSET_MAX = 127;
  localparam signed [SUM_W-1:0] OFFSET_MIN = -128;

  input wire clk;
  input wire rst;
  input wire [COUNT_W-1:0] flat_limit;

  input wire fit_valid;
  input wire [CTX_W-1:0] fit_ctx;
  input wire [G-1:0] fit_gen;
  input wire [OFFSET_W-1:0] fit_offset;
  input wire [OFFSET_W-1:0] fit_step;
  input wire [SENSES*COUNT_W-1:0] fit_counts;

  output wire fit_rsp_valid;
  output wire [CTX_W-1:0] fit_rsp_ctx;
  output wire [G-1:0] fit_rsp_gen;
  output wire [OFFSET_W-1:0] fit_rsp_offset;
  output wire fit_rsp_edge;

  genvar j;

  // stage 1, rising differences
  reg hist_valid_reg;
  reg [TAG_W-1:0] hist_tag_reg;
  reg [COUNT_W-1:0] hist_limit_reg;
  reg [BINS*COUNT_W-1:0] hist_reg;
  wire [BINS*COUNT_W-1:0] hist_next;

  generate
    for (j = 0; j < BINS; j = j + 1) begin : g_rise
      wire [COUNT_W:0] rise = {1'b0, fit_counts[(j+1)*COUNT_W+:COUNT_W]} - {1'b0, fit_counts[j*COUNT_W+:COUNT_W]};
      assign hist_next[j*COUNT_W+:COUNT_W] = rise[COUNT_W] ? {COUNT_W{1'b0}} : rise[COUNT_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      hist_valid_reg <= 1'b0;
    end else begin
      hist_valid_reg <= fit_valid;
    end
    hist_tag_reg <= {fit_ctx, fit_gen, fit_offset, fit_step};
    hist_limit_reg <= flat_limit;
    hist_reg <= hist_next;
  end

  // Of two equal bins the left one wins, so the tree gives the lowest index of the smallest value.
  function [COUNT_W+BIN_W-1:0] smaller;
    input [COUNT_W+BIN_W-1:0] left;
    input [COUNT_W+BIN_W-1:0] right;
    begin
      smaller = (right[COUNT_W+BIN_W-1:BIN_W] < left[COUNT_W+BIN_W-1:BIN_W]) ? right : left;
    end
  endfunction

  // stage 2, tree levels 1 and 2
  wire [COUNT_W+BIN_W-1:0] level1[0:7];
  wire [COUNT_W+BIN_W-1:0] level2[0:3];

  generate
    for (j = 0; j < 7; j = j + 1) begin : g_level1
      localparam [BIN_W-1:0] LEFT_BIN = 2 * j;
      localparam [BIN_W-1:0] RIGHT_BIN = 2 * j + 1;
      assign level1[j] = smaller(
          {hist_reg[(2*j)*COUNT_W+:COUNT_W], LEFT_BIN}, {hist_reg[(2*j+1)*COUNT_W+:COUNT_W], RIGHT_BIN}
      );
    end
    for (j = 0; j < 4; j = j + 1) begin : g_level2
      assign level2[j] = smaller(level1[2*j], level1[2*j+1]);
    end
  endgenerate

  assign level1[7] = {hist_reg[(BINS-1)*COUNT_W+:COUNT_W], LAST_BIN};

  reg tree_valid_reg;
  reg [TAG_W-1:0] tree_tag_reg;
  reg [COUNT_W-1:0] tree_limit_reg;
  reg [BINS*COUNT_W-1:0] tree_hist_reg;
  reg [4*(COUNT_W+BIN_W)-1:0] tree_nodes_reg;

  always @(posedge clk) begin
    if (rst) begin
      tree_valid_reg <= 1'b0;
    end else begin
      tree_valid_reg <= hist_valid_reg;
    end
    tree_tag_reg   <= hist_tag_reg;
    tree_limit_reg <= hist_limit_reg;
    tree_hist_reg  <= hist_reg;
    tree_nodes_reg <= {level2[3], level2[2], level2[1], level2[0]};
  end

  // stage 3, tree levels 3 and 4
  localparam NODE_W = COUNT_W + BIN_W;

  wire [NODE_W-1:0] level3_low = smaller(tree_nodes_reg[0*NODE_W+:NODE_W], tree_nodes_reg[1*NODE_W+:NODE_W]);
  wire [NODE_W-1:0] level3_high = smaller(tree_nodes_reg[2*NODE_W+:NODE_W], tree_nodes_reg[3*NODE_W+:NODE_W]);
  wire [NODE_W-1:0] smallest = smaller(level3_low, level3_high);

  reg min_valid_reg;
  reg [TAG_W-1:0] min_tag_reg;
  reg [COUNT_W-1:0] min_limit_reg;
  reg [BINS*COUNT_W-1:0] min_hist_reg;
  reg [BIN_W-1:0] min_bin_reg;
  reg [COUNT_W-1:0] min_value_reg;

  always @(posedge clk) begin
    if (rst) begin
      min_valid_reg <= 1'b0;
    end else begin
      min_valid_reg <= tree_valid_reg;
    end
    min_tag_reg   <= tree_tag_reg;
    min_limit_reg <= tree_limit_reg;
    min_hist_reg  <= tree_hist_reg;
    min_bin_reg   <= smallest[BIN_W-1:0];
    min_value_reg <= smallest[NODE_W-1:BIN_W];
  end

  // stage 4, neighbors and the run of equal bins
  // Bin 15 does not exist and reads as zero, so the neighbors of an edge bin are defined but never used.
  wire [COUNT_W-1:0] padded_hist[0:SENSES-1];
  wire [BIN_W-1:0] left_bin = min_bin_reg - 4'd1;
  wire [BIN_W-1:0] right_bin = min_bin_reg + 4'd1;
  wire [BINS-1:0] equal_bins;

  generate
    for (j = 0; j < BINS; j = j + 1) begin : g_equal
      assign padded_hist[j] = min_hist_reg[j*COUNT_W+:COUNT_W];
      assign equal_bins[j]  = (padded_hist[j] == min_value_reg);
    end
  endgenerate

  assign padded_hist[SENSES-1] = {COUNT_W{1'b0}};

  reg near_valid_reg;
  reg [TAG_W-1:0] near_tag_reg;
  reg [COUNT_W-1:0] near_limit_reg;
  reg [BIN_W-1:0] near_bin_reg;
  reg [COUNT_W-1:0] near_left_reg;
  reg [COUNT_W-1:0] near_middle_reg;
  reg [COUNT_W-1:0] near_right_reg;
  reg [BINS-1:0] near_equal_reg;

  always @(posedge clk) begin
    if (rst) begin
      near_valid_reg <= 1'b0;
    end else begin
      near_valid_reg <= min_valid_reg;
    end
    near_tag_reg <= min_tag_reg;
    near_limit_reg <= min_limit_reg;
    near_bin_reg <= min_bin_reg;
    near_left_reg <= padded_hist[left_bin];
    near_middle_reg <= min_value_reg;
    near_right_reg <= padded_hist[right_bin];
    near_equal_reg <= equal_bins;
  end

  // stage 5, curvature, numerator and run end
  // Bins below the smallest are all larger than it, so the run from the smallest bin upward ends at the first zero of
  // the equal flags once the bits below it are set.
  function [BIN_W-1:0] first_zero;
    input [BINS-1:0] bits;
    integer n;
    begin
      first_zero = NO_BIN;
      for (n = BINS - 1; n >= 0; n = n - 1) begin
        if (!bits[n]) begin
          first_zero = n[BIN_W-1:0];
        end
      end
    end
  endfunction

  wire [BINS:0] below_smallest = (16'd1 << near_bin_reg) - 16'd1;
  wire [CURVE_W-1:0] curvature = {2'b00, near_left_reg} + {2'b00, near_right_reg} - {1'b0, near_middle_reg, 1'b0};
  wire numerator_negative = near_left_reg < near_right_reg;
  wire [COUNT_W-1:0] left_minus_right = near_left_reg - near_right_reg;
  wire [COUNT_W-1:0] right_minus_left = near_right_reg - near_left_reg;

  // stage 5 is index 0 of the divider arrays, and stages 6 to 9 each take one quotient bit
  reg [DIV_STEPS:0] div_valid_reg;
  reg [TAG_W-1:0] div_tag_reg[0:DIV_STEPS];
  reg [COUNT_W-1:0] div_limit_reg[0:DIV_STEPS];
  reg [BIN_W-1:0] div_bin_reg[0:DIV_STEPS];
  reg [BIN_W-1:0] div_run_end_reg[0:DIV_STEPS];
  reg [DIV_STEPS:0] div_edge_reg;
  reg [DIV_STEPS:0] div_negative_reg;
  reg [DIVISOR_W-1:0] div_divisor_reg[0:DIV_STEPS];
  reg [DIVISOR_W-1:0] div_remainder_reg[0:DIV_STEPS];
  reg [FRACTION_W-1:0] div_quotient_reg[0:DIV_STEPS];

  // one restoring step: double the remainder and subtract the divisor where it fits
  function [DIVISOR_W:0] divide_step;
    input [DIVISOR_W-1:0] remainder;
    input [DIVISOR_W-1:0] divisor;
    reg [  DIVISOR_W:0] doubled;
    reg [DIVISOR_W-1:0] reduced;
    begin
      doubled = {remainder, 1'b0};
      reduced = doubled[DIVISOR_W-1:0] - divisor;
      if (doubled >= {1'b0, divisor}) begin
        divide_step = {reduced, 1'b1};
      end else begin
        divide_step = {doubled[DIVISOR_W-1:0], 1'b0};
      end
    end
  endfunction

  wire [DIVISOR_W:0] step_result[1:DIV_STEPS];
  integer s;

  generate
    for (j = 1; j <= DIV_STEPS; j = j + 1) begin : g_divide
      assign step_result[j] = divide_step(div_remainder_reg[j-1], div_divisor_reg[j-1]);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      div_valid_reg <= {(DIV_STEPS + 1) {1'b0}};
    end else begin
      div_valid_reg <= {div_valid_reg[DIV_STEPS-1:0], near_valid_reg};
    end
  end

  always @(posedge clk) begin
    div_tag_reg[0] <= near_tag_reg;
    div_limit_reg[0] <= near_limit_reg;
    div_bin_reg[0] <= near_bin_reg;
    div_run_end_reg[0] <= first_zero(near_equal_reg | below_smallest[BINS-1:0]);
    div_edge_reg[0] <= (near_bin_reg == FIRST_BIN) || (near_bin_reg == LAST_BIN);
    div_negative_reg[0] <= numerator_negative;
    div_divisor_reg[0] <= {curvature, 1'b0};
    div_remainder_reg[0] <= {3'b000, numerator_negative ? right_minus_left : left_minus_right};
    div_quotient_reg[0] <= {FRACTION_W{1'b0}};

    for (s = 1; s <= DIV_STEPS; s = s + 1) begin
      div_tag_reg[s] <= div_tag_reg[s-1];
      div_limit_reg[s] <= div_limit_reg[s-1];
      div_bin_reg[s] <= div_bin_reg[s-1];
      div_run_end_reg[s] <= div_run_end_reg[s-1];
      div_edge_reg[s] <= div_edge_reg[s-1];
      div_negative_reg[s] <= div_negative_reg[s-1];
      div_divisor_reg[s] <= div_divisor_reg[s-1];
      div_remainder_reg[s] <= step_result[s][DIVISOR_W:1];
      div_quotient_reg[s] <= {div_quotient_reg[s-1][FRACTION_W-2:0], step_result[s][0]};
    end
  end

  // stage 10, valley position in sixteenths of a bin, and its distance from the sweep center
  // The curvature rides along in the divisor, so the flat test is made here, off the divider's path.
  wire [BIN_W-1:0] last_bin = div_bin_reg[DIV_STEPS];
  wire [CURVE_W-1:0] last_curve = div_divisor_reg[DIV_STEPS][DIVISOR_W-1:1];
  wire flat = last_curve <= {2'b00, div_limit_reg[DIV_STEPS]};
  wire [POSITION_W-1:0] bin_start = {last_bin, 4'b0000};
  wire [FRACTION_W-1:0] fraction = div_quotient_reg[DIV_STEPS];
  wire [BIN_W:0] run_sum = {1'b0, last_bin} + {1'b0, div_run_end_reg[DIV_STEPS]} - 5'd1;
  wire [POSITION_W-1:0] flat_position = {run_sum, 3'b000};
  wire [POSITION_W-1:0] fit_position = div_negative_reg[DIV_STEPS] ? bin_start - {4'b0000, fraction} :
      bin_start + {4'b0000, fraction};
  wire [POSITION_W-1:0] position = div_edge_reg[DIV_STEPS] ? bin_start : (flat ? flat_position : fit_position);
  wire signed [FACTOR_W:0] position_twice = $signed({1'b0, position, 1'b0});
  wire signed [FACTOR_W:0] factor_wide = position_twice - CENTER_TWICE;

  reg place_valid_reg;
  reg [TAG_W-1:0] place_tag_reg;
  reg place_edge_reg;
  reg signed [FACTOR_W-1:0] place_factor_reg;

  always @(posedge clk) begin
    if (rst) begin
      place_valid_reg <= 1'b0;
    end else begin
      place_valid_reg <= div_valid_reg[DIV_STEPS];
    end
    place_tag_reg <= div_tag_reg[DIV_STEPS];
    place_edge_reg <= div_edge_reg[DIV_STEPS];
    place_factor_reg <= $signed(factor_wide[FACTOR_W-1:0]);
  end

  // stage 11, step times distance
  wire [OFFSET_W-1:0] place_step = place_tag_reg[OFFSET_W-1:0];
  wire signed [PRODUCT_W-1:0] product = $signed({1'b0, place_step}) * place_factor_reg;

  reg scale_valid_reg;
  reg [TAG_W-1:0] scale_tag_reg;
  reg scale_edge_reg;
  reg signed [PRODUCT_W-1:0] scale_product_reg;

  always @(posedge clk) begin
    if (rst) begin
      scale_valid_reg <= 1'b0;
    end else begin
      scale_valid_reg <= place_valid_reg;
    end
    scale_tag_reg <= place_tag_reg;
    scale_edge_reg <= place_edge_reg;
    scale_product_reg <= product;
  end

  // stage 12, round half up, move and saturate
  wire signed [PRODUCT_W-1:0] rounded = scale_product_reg + ROUND_HALF;
  wire signed [MOVE_W-1:0] move = $signed(rounded[PRODUCT_W-1:ROUND_SHIFT]);
  wire [OFFSET_W-1:0] center = scale_tag_reg[OFFSET_W+:OFFSET_W];
  wire signed [SUM_W-1:0] center_wide = $signed({{(SUM_W - OFFSET_W) {center[OFFSET_W-1]}}, center});
  wire signed [SUM_W-1:0] move_wide = $signed({move[MOVE_W-1], move});
  wire signed [SUM_W-1:0] moved = center_wide + move_wide;
  wire [OFFSET_W-1:0] saturated = (moved > OFFSET_MAX) ? 8'h7F : ((moved < OFFSET_MIN) ? 8'h80 : moved[OFFSET_W-1:0]);

  reg out_valid_reg;
  reg [CTX_W+G-1:0] out_id_reg;
  reg [OFFSET_W-1:0] out_offset_reg;
  reg out_edge_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= scale_valid_reg;
    end
    out_id_reg <= scale_tag_reg[TAG_W-1:2*OFFSET_W];
    out_offset_reg <= saturated;
    out_edge_reg <= scale_edge_reg;
  end

  assign fit_rsp_valid = out_valid_reg;
  assign fit_rsp_ctx = out_id_reg[CTX_W+G-1:G];
  assign fit_rsp_gen = out_id_reg[G-1:0];
  assign fit_rsp_offset = out_offset_reg;
  assign fit_rsp_edge = out_edge_reg;

  // The rounding bits and the low tag fields of the last stages are dropped by design.
  wire unused_fit;
  assign unused_fit = &{1'b0, rounded[ROUND_SHIFT-1:0], scale_tag_reg[OFFSET_W-1:0], factor_wide[FACTOR_W],
                        run_sum[BIN_W], below_smallest[BINS],
                        div_remainder_reg[DIV_STEPS]};

endmodule
