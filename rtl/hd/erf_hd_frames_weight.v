// Pipelined count of ones in the waiting frame's syndrome
module erf_hd_frames_weight #(
    parameter BITS = 4096,
    parameter COUNT_W = 13
) (
    input  wire               clk,
    input  wire               rst,
    input  wire               in_valid,
    input  wire [   BITS-1:0] in_bits,
    output wire               out_valid,
    output wire [COUNT_W-1:0] count
);

  localparam CHUNK = 64;
  localparam CHUNK_W = 7;
  localparam CHUNKS = BITS / CHUNK;
  localparam PER_GROUP = 8;
  localparam GROUPS = (CHUNKS + PER_GROUP - 1) / PER_GROUP;
  localparam GROUP_W = CHUNK_W + 3;

  reg stage1_valid_reg;
  reg stage2_valid_reg;
  reg stage3_valid_reg;
  reg [CHUNKS*CHUNK_W-1:0] chunk_reg;
  reg [GROUPS*GROUP_W-1:0] group_reg;
  reg [COUNT_W-1:0] total_reg;

  // chunk counts
  wire [CHUNKS*CHUNK_W-1:0] chunk_next;
  genvar c;
  generate
    for (c = 0; c < CHUNKS; c = c + 1) begin : g_chunk
      erf_soft_popcount #(
          .WIDTH  (CHUNK),
          .COUNT_W(CHUNK_W)
      ) u_count (
          .bits (in_bits[c*CHUNK+:CHUNK]),
          .count(chunk_next[c*CHUNK_W+:CHUNK_W])
      );
    end
  endgenerate

  // group sums
  reg [GROUPS*GROUP_W-1:0] group_next;
  integer g;
  integer k;
  always @* begin
    group_next = {(GROUPS * GROUP_W) {1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (k = 0; k < PER_GROUP; k = k + 1) begin
        if (g * PER_GROUP + k < CHUNKS) begin
          group_next[g*GROUP_W+:GROUP_W] = group_next[g*GROUP_W+:GROUP_W] +
              {3'b000, chunk_reg[(g*PER_GROUP+k)*CHUNK_W+:CHUNK_W]};
        end
      end
    end
  end

  // total
  reg [COUNT_W-1:0] total_next;
  integer t;
  always @* begin
    total_next = {COUNT_W{1'b0}};
    for (t = 0; t < GROUPS; t = t + 1) begin
      total_next = total_next + {{(COUNT_W - GROUP_W) {1'b0}}, group_reg[t*GROUP_W+:GROUP_W]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
      stage3_valid_reg <= 1'b0;
    end else begin
      stage1_valid_reg <= in_valid;
      stage2_valid_reg <= stage1_valid_reg;
      stage3_valid_reg <= stage2_valid_reg;
    end
  end

  // Each stage holds its value between frames, so the count stays readable while the frame waits.
  always @(posedge clk) begin
    if (in_valid) begin
      chunk_reg <= chunk_next;
    end
    if (stage1_valid_reg) begin
      group_reg <= group_next;
    end
    if (stage2_valid_reg) begin
      total_reg <= total_next;
    end
  end

  assign out_valid = stage3_valid_reg;
  assign count = total_reg;

endmodule
