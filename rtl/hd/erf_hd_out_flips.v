`include "erf_hd_defs.vh"

// Counts of cells whose decision differs from the received bit, by direction, over one frame
module erf_hd_out_flips (
    input wire clk,
    input wire rst,

    // one information beat and one parity beat, zero where not read
    input wire                         in_valid,
    input wire                         in_first,
    input wire [`ERF_HD_BEAT_BITS-1:0] info_dec,
    input wire [`ERF_HD_BEAT_BITS-1:0] info_rec,
    input wire [`ERF_HD_BEAT_BITS-1:0] parity_dec,
    input wire [`ERF_HD_BEAT_BITS-1:0] parity_rec,

    // totals three cycles after a beat, including it
    output wire [`ERF_HD_FLIPS_W-1:0] up,
    output wire [`ERF_HD_FLIPS_W-1:0] down
);

  localparam BEAT_BITS = `ERF_HD_BEAT_BITS;
  localparam FLIPS_W = `ERF_HD_FLIPS_W;
  localparam CHUNK = 32;
  localparam CHUNK_W = 6;
  localparam CHUNKS = 2 * BEAT_BITS / CHUNK;
  localparam SUM_W = CHUNK_W + 4;

  // both lanes side by side
  wire [2*BEAT_BITS-1:0] up_bits = {parity_dec & ~parity_rec, info_dec & ~info_rec};
  wire [2*BEAT_BITS-1:0] down_bits = {~parity_dec & parity_rec, ~info_dec & info_rec};

  // chunk counts
  wire [CHUNKS*CHUNK_W-1:0] up_chunk_next;
  wire [CHUNKS*CHUNK_W-1:0] down_chunk_next;
  genvar c;
  generate
    for (c = 0; c < CHUNKS; c = c + 1) begin : g_chunk
      erf_soft_popcount #(
          .WIDTH  (CHUNK),
          .COUNT_W(CHUNK_W)
      ) u_up (
          .bits (up_bits[c*CHUNK+:CHUNK]),
          .count(up_chunk_next[c*CHUNK_W+:CHUNK_W])
      );

      erf_soft_popcount #(
          .WIDTH  (CHUNK),
          .COUNT_W(CHUNK_W)
      ) u_down (
          .bits (down_bits[c*CHUNK+:CHUNK]),
          .count(down_chunk_next[c*CHUNK_W+:CHUNK_W])
      );
    end
  endgenerate

  reg chunk_valid_reg;
  reg chunk_first_reg;
  reg [CHUNKS*CHUNK_W-1:0] up_chunk_reg;
  reg [CHUNKS*CHUNK_W-1:0] down_chunk_reg;
  reg sum_valid_reg;
  reg sum_first_reg;
  reg [SUM_W-1:0] up_sum_reg;
  reg [SUM_W-1:0] down_sum_reg;
  reg [FLIPS_W-1:0] up_total_reg;
  reg [FLIPS_W-1:0] down_total_reg;

  // beat sums
  reg [SUM_W-1:0] up_sum_next;
  reg [SUM_W-1:0] down_sum_next;
  integer k;
  always @* begin
    up_sum_next   = {SUM_W{1'b0}};
    down_sum_next = {SUM_W{1'b0}};
    for (k = 0; k < CHUNKS; k = k + 1) begin
      up_sum_next   = up_sum_next + {4'b0000, up_chunk_reg[k*CHUNK_W+:CHUNK_W]};
      down_sum_next = down_sum_next + {4'b0000, down_chunk_reg[k*CHUNK_W+:CHUNK_W]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      chunk_valid_reg <= 1'b0;
      chunk_first_reg <= 1'b0;
      sum_valid_reg   <= 1'b0;
      sum_first_reg   <= 1'b0;
    end else begin
      chunk_valid_reg <= in_valid;
      chunk_first_reg <= in_valid && in_first;
      sum_valid_reg   <= chunk_valid_reg;
      sum_first_reg   <= chunk_first_reg;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      up_chunk_reg   <= up_chunk_next;
      down_chunk_reg <= down_chunk_next;
    end
    if (chunk_valid_reg) begin
      up_sum_reg   <= up_sum_next;
      down_sum_reg <= down_sum_next;
    end
  end

  // frame totals, restarted by the first beat
  always @(posedge clk) begin
    if (rst) begin
      up_total_reg   <= {FLIPS_W{1'b0}};
      down_total_reg <= {FLIPS_W{1'b0}};
    end else if (sum_valid_reg) begin
      up_total_reg <= (sum_first_reg ? {FLIPS_W{1'b0}} : up_total_reg) + {{(FLIPS_W - SUM_W) {1'b0}}, up_sum_reg};
      down_total_reg <= (sum_first_reg ? {FLIPS_W{1'b0}} : down_total_reg) + {{(FLIPS_W - SUM_W) {1'b0}}, down_sum_reg};
    end
  end

  assign up   = up_total_reg;
  assign down = down_total_reg;

endmodule
