// Soft assembler: four soft buffers and the fold pipeline that writes read data into them.
// A buffer word holds 256 cells and arrives as two beats. The first beat reads the word and the second writes it back
// folded, so each single-port buffer alternates read and write at one beat per cycle. The decoder reads one block
// column per request from the same ports.

`include "erf_defs.vh"

module erf_soft_asm (
    clk,
    rst,
    ctx_gen,
    fa_valid,
    fa_buf,
    fa_word,
    fa_half,
    fa_data,
    fa_fold,
    fa_ctx,
    fa_gen,
    buf_setup_valid,
    buf_setup_buf,
    buf_setup_clear,
    buf_setup_neighbor,
    buf_setup_ones,
    buf_quiet,
    dec_buf_active,
    sb_rd_valid,
    sb_rd_buf,
    sb_rd_nbuf,
    sb_rd_col,
    sb_rd_bins,
    sb_rd_nbits
);

  parameter CIRC = 256;
  parameter CONTEXTS = 32;
  parameter SOFT_BITS = 3;

  localparam Z = CIRC;
  localparam SB = SOFT_BITS;
  localparam GEN_W = `ERF_GEN_W;
  localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam BUFFERS = `ERF_BUFFERS;
  localparam BUF_W = `ERF_BUF_W;
  localparam FOLD_W = `ERF_FOLD_W;
  localparam BEAT_CELLS = 128;
  localparam WORD_CELLS = 256;
  localparam WORDS = (`ERF_BLOCK_COLS * Z) / WORD_CELLS;
  localparam WORD_W = WORD_CELLS * SB;
  localparam ADDR_W = $clog2(WORDS);
  localparam COLS_PER_WORD = WORD_CELLS / Z;
  localparam COL_SHIFT = (COLS_PER_WORD > 1) ? $clog2(COLS_PER_WORD) : 0;
  localparam [SB-1:0] BIN_MAX = {SB{1'b1}};

  input wire clk;
  input wire rst;
  input wire [CONTEXTS*GEN_W-1:0] ctx_gen;

  input wire fa_valid;
  input wire [BUF_W-1:0] fa_buf;
  input wire [7:0] fa_word;
  input wire fa_half;
  input wire [BEAT_CELLS-1:0] fa_data;
  input wire [FOLD_W-1:0] fa_fold;
  input wire [CTX_W-1:0] fa_ctx;
  input wire [GEN_W-1:0] fa_gen;

  input wire buf_setup_valid;
  input wire [BUF_W-1:0] buf_setup_buf;
  input wire buf_setup_clear;
  input wire buf_setup_neighbor;
  input wire buf_setup_ones;
  output wire [BUFFERS-1:0] buf_quiet;

  input wire [BUFFERS-1:0] dec_buf_active;
  input wire sb_rd_valid;
  input wire [BUF_W-1:0] sb_rd_buf;
  input wire [BUF_W-1:0] sb_rd_nbuf;
  input wire [7:0] sb_rd_col;
  output wire [Z*SB-1:0] sb_rd_bins;
  output wire [Z-1:0] sb_rd_nbits;

  genvar b;
  genvar c;
  genvar j;
  integer i;

  // arrival stage
  reg arr_valid_reg;
  reg [BUF_W-1:0] arr_buf_reg;
  reg [ADDR_W-1:0] arr_word_reg;
  reg arr_half_reg;
  reg [BEAT_CELLS-1:0] arr_data_reg;
  reg [FOLD_W-1:0] arr_fold_reg;
  reg [CTX_W-1:0] arr_ctx_reg;
  reg [GEN_W-1:0] arr_gen_reg;

  // A word past the buffer is dropped rather than folded into a wrapped address.
  wire fa_in_range = ({1'b0, fa_word} < WORDS[8:0]);

  always @(posedge clk) begin
    if (rst) begin
      arr_valid_reg <= 1'b0;
    end else begin
      arr_valid_reg <= fa_valid && fa_in_range;
    end
  end

  always @(posedge clk) begin
    if (fa_valid) begin
      arr_buf_reg  <= fa_buf;
      arr_word_reg <= fa_word[ADDR_W-1:0];
      arr_half_reg <= fa_half;
      arr_data_reg <= fa_data;
      arr_fold_reg <= fa_fold;
      arr_ctx_reg  <= fa_ctx;
      arr_gen_reg  <= fa_gen;
    end
  end

  // The generation is compared in the cycle of the RAM access, so a step left after the intake passed the beat
  // neither reads nor writes its buffer.
  reg [GEN_W-1:0] arr_ctx_gen;

  always @* begin
    arr_ctx_gen = {GEN_W{1'b0}};
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      if (arr_ctx_reg == i[CTX_W-1:0]) begin
        arr_ctx_gen = ctx_gen[i*GEN_W+:GEN_W];
      end
    end
  end
  wire arr_live = arr_valid_reg && (arr_ctx_gen == arr_gen_reg) && (arr_fold_reg != `ERF_FOLD_SWEEP);

  // port owners
  wire [BUFFERS-1:0] dec_use;
  wire [BUFFERS-1:0] fold_blocked;
  wire [ADDR_W-1:0] dec_word = sb_rd_col[7:COL_SHIFT];

  generate
    for (b = 0; b < BUFFERS; b = b + 1) begin : g_dec_use
      assign dec_use[b] = sb_rd_valid && ((sb_rd_buf == b) || (sb_rd_nbuf == b));
    end
  endgenerate

  assign fold_blocked = dec_buf_active | dec_use;

  // pending first beat
  reg pend_valid_reg;
  reg [BUF_W-1:0] pend_buf_reg;
  reg [ADDR_W-1:0] pend_word_reg;
  reg [BEAT_CELLS-1:0] pend_data_reg;
  reg pend_load_reg;

  reg [WORDS-1:0] written_reg[0:BUFFERS-1];

  wire pend_match = pend_valid_reg && (pend_buf_reg == arr_buf_reg) && (pend_word_reg == arr_word_reg);
  wire fold_read_want = arr_live && !arr_half_reg;
  wire fold_write_want = arr_live && arr_half_reg && pend_match;
  wire fold_read = fold_read_want && !fold_blocked[arr_buf_reg];
  wire fold_write = fold_write_want && !fold_blocked[arr_buf_reg];
  wire [WORDS-1:0] buffer_written = written_reg[arr_buf_reg];
  reg word_written;

  always @* begin
    word_written = 1'b0;
    for (i = 0; i < WORDS; i = i + 1) begin
      if (arr_word_reg == i[ADDR_W-1:0]) begin
        word_written = buffer_written[i];
      end
    end
  end
  wire arr_load = !word_written || (arr_fold_reg == `ERF_FOLD_NEIGHBOR);
  wire pend_setup = buf_setup_valid && (buf_setup_buf == pend_buf_reg);
  wire pend_lost = dec_use[pend_buf_reg] || pend_setup;

  always @(posedge clk) begin
    if (rst) begin
      pend_valid_reg <= 1'b0;
    end else if (fold_read) begin
      pend_valid_reg <= 1'b1;
    end else if (fold_write || pend_lost) begin
      pend_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fold_read) begin
      pend_buf_reg  <= arr_buf_reg;
      pend_word_reg <= arr_word_reg;
      pend_data_reg <= arr_data_reg;
      pend_load_reg <= arr_load;
    end
  end

  // written-word map
  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < BUFFERS; i = i + 1) begin
        written_reg[i] <= {WORDS{1'b0}};
      end
    end else begin
      if (fold_write) begin
        written_reg[arr_buf_reg][arr_word_reg] <= 1'b1;
      end
      if (buf_setup_valid && buf_setup_clear) begin
        written_reg[buf_setup_buf] <= {WORDS{1'b0}};
      end
    end
  end

  // fold
  wire [WORD_W-1:0] ram_rdata[0:BUFFERS-1];
  wire [WORD_W-1:0] old_word = ram_rdata[pend_buf_reg];
  wire [WORD_CELLS-1:0] read_bits = {arr_data_reg, pend_data_reg};
  wire [WORD_W-1:0] new_word;

  generate
    for (j = 0; j < WORD_CELLS; j = j + 1) begin : g_fold
      wire [SB-1:0] old_bin = old_word[j*SB+:SB];
      wire add = read_bits[j] && (old_bin != BIN_MAX);

      assign new_word[j*SB+:SB] = pend_load_reg ? {{(SB - 1) {1'b0}}, read_bits[j]} : add ? old_bin + 1'b1 : old_bin;
    end
  endgenerate

  // soft buffers
  wire [BUFFERS-1:0] ram_fold;
  wire [BUFFERS-1:0] ram_en;
  wire [BUFFERS-1:0] ram_we;
  wire [BUFFERS*ADDR_W-1:0] ram_addr;

  generate
    for (b = 0; b < BUFFERS; b = b + 1) begin : g_buffer
      assign ram_fold[b] = (fold_read || fold_write) && (arr_buf_reg == b);
      assign ram_en[b] = ram_fold[b] || dec_use[b];
      assign ram_we[b] = fold_write && (arr_buf_reg == b);
      assign ram_addr[b*ADDR_W+:ADDR_W] = ram_fold[b] ? arr_word_reg : dec_word;

      erf_ram_sp #(
          .DEPTH(WORDS),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en[b]),
          .we   (ram_we[b]),
          .addr (ram_addr[b*ADDR_W+:ADDR_W]),
          .wdata(new_word),
          .rdata(ram_rdata[b])
      );
    end
  endgenerate

  // decoder column read
  reg dec_valid_reg;
  reg [BUF_W-1:0] dec_buf_reg;
  reg [BUF_W-1:0] dec_nbuf_reg;
  reg [Z*SB-1:0] sb_rd_bins_reg;
  reg [Z-1:0] sb_rd_nbits_reg;

  always @(posedge clk) begin
    if (rst) begin
      dec_valid_reg <= 1'b0;
    end else begin
      dec_valid_reg <= sb_rd_valid;
    end
  end

  always @(posedge clk) begin
    if (sb_rd_valid) begin
      dec_buf_reg  <= sb_rd_buf;
      dec_nbuf_reg <= sb_rd_nbuf;
    end
  end

  wire [WORD_W-1:0] dec_word_bins = ram_rdata[dec_buf_reg];
  wire [WORD_W-1:0] dec_word_neighbor = ram_rdata[dec_nbuf_reg];
  wire [Z*SB-1:0] dec_column;
  wire [Z*SB-1:0] dec_neighbor_column;
  wire [Z-1:0] dec_neighbor_bits;

  generate
    if (COLS_PER_WORD > 1) begin : g_columns
      reg [COL_SHIFT-1:0] dec_sel_reg;
      wire [Z*SB-1:0] word_columns[0:COLS_PER_WORD-1];
      wire [Z*SB-1:0] neighbor_columns[0:COLS_PER_WORD-1];

      always @(posedge clk) begin
        if (sb_rd_valid) begin
          dec_sel_reg <= sb_rd_col[COL_SHIFT-1:0];
        end
      end

      for (c = 0; c < COLS_PER_WORD; c = c + 1) begin : g_column
        assign word_columns[c] = dec_word_bins[c*Z*SB+:Z*SB];
        assign neighbor_columns[c] = dec_word_neighbor[c*Z*SB+:Z*SB];
      end

      assign dec_column = word_columns[dec_sel_reg];
      assign dec_neighbor_column = neighbor_columns[dec_sel_reg];
    end else begin : g_one_column
      assign dec_column = dec_word_bins;
      assign dec_neighbor_column = dec_word_neighbor;
    end
  endgenerate

  // Neighbor bits come from bit 0 of a buffer set up for a neighbor read. Any other buffer reads as all zeros, and a
  // neighbor buffer set up without a read (no wordline above) as all ones.
  reg [BUFFERS-1:0] neighbor_read_reg;
  reg [BUFFERS-1:0] neighbor_ones_reg;

  always @(posedge clk) begin
    if (rst) begin
      neighbor_read_reg <= {BUFFERS{1'b0}};
      neighbor_ones_reg <= {BUFFERS{1'b0}};
    end else if (buf_setup_valid) begin
      neighbor_read_reg[buf_setup_buf] <= buf_setup_neighbor && !buf_setup_ones;
      neighbor_ones_reg[buf_setup_buf] <= buf_setup_neighbor && buf_setup_ones;
    end
  end

  wire neighbor_read = neighbor_read_reg[dec_nbuf_reg];
  wire neighbor_ones = neighbor_ones_reg[dec_nbuf_reg];

  generate
    for (j = 0; j < Z; j = j + 1) begin : g_nbits
      assign dec_neighbor_bits[j] = neighbor_read ? dec_neighbor_column[j*SB] : neighbor_ones;
    end
  endgenerate

  always @(posedge clk) begin
    if (dec_valid_reg) begin
      sb_rd_bins_reg  <= dec_column;
      sb_rd_nbits_reg <= dec_neighbor_bits;
    end
  end

  assign sb_rd_bins  = sb_rd_bins_reg;
  assign sb_rd_nbits = sb_rd_nbits_reg;

  // quiet buffers
  // A beat on the fa_* inputs counts as well as one in the arrival stage, so a buffer that is quiet in one cycle has
  // no arrival in the next. The allocator relies on that when it checks kept buffers a cycle ahead of their grant.
  generate
    for (b = 0; b < BUFFERS; b = b + 1) begin : g_quiet
      assign buf_quiet[b] = !(fa_valid && (fa_buf == b)) && !(arr_valid_reg && (arr_buf_reg == b));
    end
  endgenerate

endmodule
