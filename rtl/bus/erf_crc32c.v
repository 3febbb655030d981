// CRC-32C over DATA_W bits per cycle, in three pipeline stages.
// The data part of the update does not depend on the state, so it is folded in 32-bit chunks in stage 1 and summed in
// stage 2. Only stage 3 closes the loop through the state. The matrices are computed at elaboration by stepping the
// reflected LFSR, bit 0 of a word being the first bit on the wire.

module erf_crc32c #(
    parameter DATA_W = 256
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              flush,
    input  wire              in_valid,
    input  wire              in_first,
    input  wire              in_last,
    input  wire [DATA_W-1:0] in_data,
    output wire              crc_valid,
    output wire              crc_match
);

  localparam [31:0] POLY = 32'h82F63B78;
  localparam [31:0] INIT = 32'hFFFFFFFF;
  localparam CHUNK_W = 32;
  localparam CHUNKS = (DATA_W + CHUNK_W - 1) / CHUNK_W;
  localparam PAD_W = CHUNKS * CHUNK_W;

  // reflected LFSR stepped over zero input bits
  function [31:0] crc_advance;
    input [31:0] value;
    input integer steps;
    integer n;
    reg [31:0] state;
    begin
      state = value;
      for (n = 0; n < steps; n = n + 1) begin
        state = state[0] ? ((state >> 1) ^ POLY) : (state >> 1);
      end
      crc_advance = state;
    end
  endfunction

  // The state after a page whose stored CRC matches its data. Feeding the 32-bit field equals XORing it into the state,
  // so a match leaves the final XOR value advanced by 32 zero bits, whatever the data.
  localparam [31:0] RESIDUE = crc_advance(INIT, 32);
  localparam [31:0] INIT_ADVANCED = crc_advance(INIT, DATA_W);

  reg stage1_valid_reg;
  reg stage1_first_reg;
  reg stage1_last_reg;
  reg [CHUNKS*32-1:0] stage1_partial_reg;
  reg stage2_valid_reg;
  reg stage2_first_reg;
  reg stage2_last_reg;
  reg [31:0] stage2_sum_reg;
  reg done_reg;
  reg [31:0] state_reg;

  wire [PAD_W-1:0] padded = {{(PAD_W - DATA_W) {1'b0}}, in_data};

  // data matrix, one column per input bit
  wire [31:0] data_term[0:PAD_W-1];
  genvar j;
  generate
    for (j = 0; j < PAD_W; j = j + 1) begin : g_data_col
      if (j < DATA_W) begin : g_bit
        localparam [31:0] COLUMN = crc_advance(POLY, DATA_W - 1 - j);
        assign data_term[j] = {32{padded[j]}} & COLUMN;
      end else begin : g_pad
        assign data_term[j] = 32'd0;
      end
    end
  endgenerate

  // state matrix, one column per state bit
  wire [31:0] state_term[0:31];
  genvar k;
  generate
    for (k = 0; k < 32; k = k + 1) begin : g_state_col
      localparam [31:0] UNIT = 32'd1 << k;
      localparam [31:0] COLUMN = crc_advance(UNIT, DATA_W);
      assign state_term[k] = {32{state_reg[k]}} & COLUMN;
    end
  endgenerate

  // stage 1, chunk partials
  reg [CHUNKS*32-1:0] partial;
  integer c;
  integer b;
  always @* begin
    partial = {CHUNKS * 32{1'b0}};
    for (c = 0; c < CHUNKS; c = c + 1) begin
      for (b = 0; b < CHUNK_W; b = b + 1) begin
        partial[c*32+:32] = partial[c*32+:32] ^ data_term[c*CHUNK_W+b];
      end
    end
  end

  // stage 2, chunk sum
  reg [31:0] sum;
  integer s;
  always @* begin
    sum = 32'd0;
    for (s = 0; s < CHUNKS; s = s + 1) begin
      sum = sum ^ stage1_partial_reg[s*32+:32];
    end
  end

  // stage 3, state update
  reg [31:0] advanced;
  integer t;
  always @* begin
    advanced = 32'd0;
    for (t = 0; t < 32; t = t + 1) begin
      advanced = advanced ^ state_term[t];
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      stage1_valid_reg <= in_valid;
      stage2_valid_reg <= stage1_valid_reg;
      done_reg <= stage2_valid_reg && stage2_last_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      stage1_first_reg <= 1'b0;
      stage1_last_reg <= 1'b0;
      stage1_partial_reg <= {CHUNKS * 32{1'b0}};
      stage2_first_reg <= 1'b0;
      stage2_last_reg <= 1'b0;
      stage2_sum_reg <= 32'd0;
      state_reg <= INIT;
    end else begin
      if (in_valid) begin
        stage1_first_reg <= in_first;
        stage1_last_reg <= in_last;
        stage1_partial_reg <= partial;
      end
      if (stage1_valid_reg) begin
        stage2_first_reg <= stage1_first_reg;
        stage2_last_reg  <= stage1_last_reg;
        stage2_sum_reg   <= sum;
      end
      if (stage2_valid_reg && !flush) begin
        state_reg <= (stage2_first_reg ? INIT_ADVANCED : advanced) ^ stage2_sum_reg;
      end
    end
  end

  assign crc_valid = done_reg;
  assign crc_match = (state_reg == RESIDUE);

endmodule
