`include "erf_defs.vh"

// First syndrome weight from the channel hard decisions.
// During the first iteration every pass-1 circulant also brings its column's bins from the soft buffer. We turn
// them into hard decisions, rotate them like the posteriors and XOR them into a per-row parity. At the end of each
// layer the odd rows are counted and added to the weight.
module erf_ldpc_synd #(
    parameter CIRC = 256,
    parameter SOFT_BITS = 3
) (
    clk,
    rst,
    start,
    threshold,
    in_valid,
    in_bins,
    in_shift,
    in_last,
    weight,
    weight_done,
    busy
);

  localparam Z = CIRC;
  localparam SB = SOFT_BITS;
  localparam SHIFT_W = (Z > 1) ? $clog2(Z) : 1;
  localparam COUNT_W = $clog2(Z + 1);
  localparam LAYER_COUNT_W = 5;

  input wire clk;
  input wire rst;
  input wire start;
  input wire [2:0] threshold;
  input wire in_valid;
  input wire [Z*SB-1:0] in_bins;
  input wire [SHIFT_W-1:0] in_shift;
  input wire in_last;
  output wire [`ERF_WEIGHT_W-1:0] weight;
  output wire weight_done;
  output wire busy;

  reg [Z-1:0] hard;
  reg [1:0] valid_reg;
  reg [1:0] last_reg;
  reg [Z-1:0] parity_reg;
  reg [Z-1:0] layer_reg;
  reg [2:0] count_valid_reg;
  reg [`ERF_WEIGHT_W-1:0] weight_reg;
  reg [LAYER_COUNT_W-1:0] layers_reg;

  wire [Z-1:0] rotated;
  wire [Z-1:0] parity_next;
  wire [COUNT_W-1:0] odd_rows;

  integer j;

  // hard decisions
  always @* begin
    for (j = 0; j < Z; j = j + 1) begin
      hard[j] = ({{(4 - SB) {1'b0}}, in_bins[j*SB+:SB]} >= {1'b0, threshold});
    end
  end

  erf_ldpc_shifter #(
      .LANES (Z),
      .LANE_W(1),
      .LEFT  (0)
  ) u_rotate (
      .clk     (clk),
      .in_data (hard),
      .in_shift(in_shift),
      .out_data(rotated)
  );

  always @(posedge clk) begin
    if (rst || start) begin
      valid_reg <= 2'b00;
      last_reg  <= 2'b00;
    end else begin
      valid_reg <= {valid_reg[0], in_valid};
      last_reg  <= {last_reg[0], in_valid && in_last};
    end
  end

  // row parity per layer
  assign parity_next = parity_reg ^ rotated;

  always @(posedge clk) begin
    if (rst || start) begin
      parity_reg <= {Z{1'b0}};
    end else if (valid_reg[1]) begin
      parity_reg <= last_reg[1] ? {Z{1'b0}} : parity_next;
    end
  end

  always @(posedge clk) begin
    if (last_reg[1]) begin
      layer_reg <= parity_next;
    end
  end

  erf_ldpc_popcount #(
      .BITS (Z),
      .GROUP(16)
  ) u_count (
      .clk    (clk),
      .in_bits(layer_reg),
      .count  (odd_rows)
  );

  // weight
  always @(posedge clk) begin
    if (rst || start) begin
      count_valid_reg <= 3'b000;
      weight_reg <= {`ERF_WEIGHT_W{1'b0}};
      layers_reg <= {LAYER_COUNT_W{1'b0}};
    end else begin
      count_valid_reg <= {count_valid_reg[1:0], last_reg[1]};
      if (count_valid_reg[2]) begin
        weight_reg <= weight_reg + {{(`ERF_WEIGHT_W - COUNT_W) {1'b0}}, odd_rows};
        layers_reg <= layers_reg + 1'b1;
      end
    end
  end

  assign weight = weight_reg;
  assign weight_done = (layers_reg == `ERF_LAYERS);
  assign busy = (|valid_reg) || (|count_valid_reg);

endmodule
