`include "erf_defs.vh"

// Final pass, one block column per cycle.
// The decisions are the signs of the final posteriors. They meet the column's bins from the soft buffer and go to
// the LLR mapper's tally, and the information columns go to the output slot when one is held. The corrections
// against the channel hard decisions are counted on the way.
module erf_ldpc_final #(
    parameter CIRC = 256,
    parameter SOFT_BITS = 3
) (
    clk,
    rst,
    start,
    kill,
    issue,
    threshold,
    output_enable,
    output_slot,
    app_rd_data,
    bins_valid,
    fold_in,
    bins_col,
    soft_bins,
    tally_valid,
    tally_start,
    tally_col,
    tally_dec,
    ob_wr_valid,
    ob_wr_slot,
    ob_wr_col,
    ob_wr_data,
    fold_valid,
    fold_col,
    fold_data,
    cnt01,
    cnt10,
    busy
);

  localparam Z = CIRC;
  localparam SB = SOFT_BITS;
  localparam APP_W = `ERF_APP_W;
  localparam COUNT_W = $clog2(Z + 1);
  localparam [`ERF_COL_W-1:0] FIRST_PARITY_COL = `ERF_INFO_COLS;

  input wire clk;
  input wire rst;
  input wire start;
  input wire kill;
  input wire issue;
  input wire [2:0] threshold;
  input wire output_enable;
  input wire output_slot;
  input wire [Z*APP_W-1:0] app_rd_data;
  input wire bins_valid;
  input wire fold_in;
  input wire [`ERF_COL_W-1:0] bins_col;
  input wire [Z*SB-1:0] soft_bins;
  output wire tally_valid;
  output wire tally_start;
  output wire [`ERF_COL_W-1:0] tally_col;
  output wire [Z-1:0] tally_dec;
  output wire ob_wr_valid;
  output wire ob_wr_slot;
  output wire [6:0] ob_wr_col;
  output wire [Z-1:0] ob_wr_data;
  output wire fold_valid;
  output wire [`ERF_COL_W-1:0] fold_col;
  output wire [Z-1:0] fold_data;
  output wire [`ERF_COUNT_W-1:0] cnt01;
  output wire [`ERF_COUNT_W-1:0] cnt10;
  output wire busy;

  reg [3:1] read_reg;
  reg [Z-1:0] decision_reg[2:4];
  reg [Z-1:0] hard;
  reg [Z-1:0] gained;
  reg [Z-1:0] lost;
  reg [2:0] count_valid_reg;
  reg [`ERF_COUNT_W-1:0] cnt01_reg;
  reg [`ERF_COUNT_W-1:0] cnt10_reg;

  wire [COUNT_W-1:0] gained_count;
  wire [COUNT_W-1:0] lost_count;
  wire column_valid;

  integer j;

  // decisions, in step with the bins
  always @(posedge clk) begin
    if (rst) begin
      read_reg <= 3'b000;
    end else begin
      read_reg <= {read_reg[2:1], issue};
    end
  end

  always @(posedge clk) begin
    for (j = 0; j < Z; j = j + 1) begin
      decision_reg[2][j] <= app_rd_data[j*APP_W+APP_W-1];
    end
    decision_reg[3] <= decision_reg[2];
    decision_reg[4] <= decision_reg[3];
  end

  assign column_valid = bins_valid && !kill;

  // tally and output slot
  assign tally_valid = column_valid;
  assign tally_start = (bins_col == {`ERF_COL_W{1'b0}});
  assign tally_col = bins_col;
  assign tally_dec = decision_reg[4];
  assign ob_wr_valid = column_valid && output_enable && (bins_col < FIRST_PARITY_COL);
  assign ob_wr_slot = output_slot;
  assign ob_wr_col = bins_col[6:0];
  assign ob_wr_data = decision_reg[4];

  // member fold, the second pass over the same decisions
  assign fold_valid = fold_in && !kill;
  assign fold_col = bins_col;
  assign fold_data = decision_reg[4];

  // corrections against the channel hard decisions
  always @* begin
    for (j = 0; j < Z; j = j + 1) begin
      hard[j] = ({{(4 - SB) {1'b0}}, soft_bins[j*SB+:SB]} >= {1'b0, threshold});
    end
    gained = decision_reg[4] & ~hard;
    lost   = ~decision_reg[4] & hard;
  end

  erf_ldpc_popcount #(
      .BITS (Z),
      .GROUP(16)
  ) u_count01 (
      .clk    (clk),
      .in_bits(gained),
      .count  (gained_count)
  );

  erf_ldpc_popcount #(
      .BITS (Z),
      .GROUP(16)
  ) u_count10 (
      .clk    (clk),
      .in_bits(lost),
      .count  (lost_count)
  );

  always @(posedge clk) begin
    if (rst || start) begin
      count_valid_reg <= 3'b000;
      cnt01_reg <= {`ERF_COUNT_W{1'b0}};
      cnt10_reg <= {`ERF_COUNT_W{1'b0}};
    end else begin
      count_valid_reg <= {count_valid_reg[1:0], column_valid};
      if (count_valid_reg[1]) begin
        cnt01_reg <= cnt01_reg + {{(`ERF_COUNT_W - COUNT_W) {1'b0}}, gained_count};
        cnt10_reg <= cnt10_reg + {{(`ERF_COUNT_W - COUNT_W) {1'b0}}, lost_count};
      end
    end
  end

  assign cnt01 = cnt01_reg;
  assign cnt10 = cnt10_reg;
  assign busy  = (|read_reg) || (|count_valid_reg);

endmodule
