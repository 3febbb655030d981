`include "erf_hd_defs.vh"

// Frame buffer arrays and their port steering.
// The roles keep the fill, core and output ports on different buffers, so each port is steered by its buffer index
// alone. Every read is registered once more after the buffer select, and data comes two cycles after the address.
module erf_hd_frames_store #(
    parameter GROUPS  = 36,
    parameter GROUP_W = 6
) (
    input wire clk,
    input wire rst,

    // fill buffer
    input wire                         fill_wr_en,
    input wire [                  1:0] fill_wr_buffer,
    input wire [          GROUP_W-1:0] fill_wr_word,
    input wire [                  1:0] fill_wr_bank,
    input wire [`ERF_HD_BEAT_BITS-1:0] fill_wr_data,

    // decode buffer
    input  wire [                   1:0] core_buffer,
    input  wire                          core_rd_en,
    input  wire [           GROUP_W-1:0] core_rd_word,
    output wire [`ERF_HD_GROUP_BITS-1:0] core_rd_dec,
    output wire [`ERF_HD_GROUP_BITS-1:0] core_rd_rec,
    input  wire                          core_wr_en,
    input  wire [           GROUP_W-1:0] core_wr_word,
    input  wire [`ERF_HD_GROUP_BITS-1:0] core_wr_dec,

    // drain buffer
    input  wire [                      1:0] out_buffer,
    input  wire [        `ERF_HD_BANKS-1:0] out_rd_en,
    input  wire [`ERF_HD_BANKS*GROUP_W-1:0] out_rd_word,
    output wire [   `ERF_HD_GROUP_BITS-1:0] out_rd_dec,
    output wire [   `ERF_HD_GROUP_BITS-1:0] out_rd_rec
);

  localparam BUFFERS = 4;
  localparam BANKS = `ERF_HD_BANKS;
  localparam BEAT_BITS = `ERF_HD_BEAT_BITS;
  localparam WORD_BITS = `ERF_HD_GROUP_BITS;

  // The RAM wrapper keeps an array of 4,096 bits or less in flops, and at CIRC 64 the 32 banks of 2,304 bits would
  // make the unit too large to lay out. In the macro build we deepen such a bank to one row of register-file tiles,
  // and the words past GROUPS are never addressed.
`ifdef ERF_ASAP7_MACROS
  localparam MACRO_BUILD = 1;
`else
  localparam MACRO_BUILD = 0;
`endif
  localparam FLOP_LIMIT_BITS = 4096;
  localparam TILE_DEPTH = 32;
  localparam SMALL_BANK = (GROUPS * BEAT_BITS <= FLOP_LIMIT_BITS) ? 1 : 0;
  localparam BANK_DEPTH = (MACRO_BUILD == 1 && SMALL_BANK == 1) ? TILE_DEPTH : GROUPS;
  localparam BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam ADDR_PAD = BANK_ADDR_W - GROUP_W;

  // bank addresses
  wire [BANK_ADDR_W-1:0] fill_addr;
  wire [BANK_ADDR_W-1:0] core_rd_addr;
  wire [BANK_ADDR_W-1:0] core_wr_addr;
  wire [BANKS*BANK_ADDR_W-1:0] out_rd_addr;

  // RAM read data, buffer b bank k at bits (b * BANKS + k) * BEAT_BITS
  wire [BUFFERS*WORD_BITS-1:0] dec_data;
  wire [BUFFERS*WORD_BITS-1:0] rec_data;

  genvar b;
  genvar k;
  generate
    if (ADDR_PAD > 0) begin : g_addr_pad
      assign fill_addr = {{ADDR_PAD{1'b0}}, fill_wr_word};
      assign core_rd_addr = {{ADDR_PAD{1'b0}}, core_rd_word};
      assign core_wr_addr = {{ADDR_PAD{1'b0}}, core_wr_word};
      for (k = 0; k < BANKS; k = k + 1) begin : g_out
        assign out_rd_addr[k*BANK_ADDR_W+:BANK_ADDR_W] = {{ADDR_PAD{1'b0}}, out_rd_word[k*GROUP_W+:GROUP_W]};
      end
    end else begin : g_addr_fit
      assign fill_addr = fill_wr_word;
      assign core_rd_addr = core_rd_word;
      assign core_wr_addr = core_wr_word;
      assign out_rd_addr = out_rd_word;
    end

    for (b = 0; b < BUFFERS; b = b + 1) begin : g_buffer
      localparam [1:0] INDEX = b;

      wire core_here = (core_buffer == INDEX);
      wire out_here = (out_buffer == INDEX);
      wire fill_here = fill_wr_en && (fill_wr_buffer == INDEX);

      for (k = 0; k < BANKS; k = k + 1) begin : g_bank
        localparam [1:0] BANK = k;

        wire core_read = core_rd_en && core_here;
        wire out_read = out_rd_en[k] && out_here;
        wire fill_write = fill_here && (fill_wr_bank == BANK);
        wire core_write = core_wr_en && core_here;
        wire [BANK_ADDR_W-1:0] read_addr = core_read ? core_rd_addr : out_rd_addr[k*BANK_ADDR_W+:BANK_ADDR_W];
        wire [BANK_ADDR_W-1:0] dec_write_addr = fill_write ? fill_addr : core_wr_addr;
        wire [BEAT_BITS-1:0] dec_write_data = fill_write ? fill_wr_data : core_wr_dec[k*BEAT_BITS+:BEAT_BITS];

        erf_ram_1r1w #(
            .DEPTH(BANK_DEPTH),
            .WIDTH(BEAT_BITS)
        ) u_dec (
            .clk    (clk),
            .rd_en  (core_read || out_read),
            .rd_addr(read_addr),
            .rd_data(dec_data[(b*BANKS+k)*BEAT_BITS+:BEAT_BITS]),
            .wr_en  (fill_write || core_write),
            .wr_addr(dec_write_addr),
            .wr_data(dec_write_data)
        );

        erf_ram_1r1w #(
            .DEPTH(BANK_DEPTH),
            .WIDTH(BEAT_BITS)
        ) u_rec (
            .clk    (clk),
            .rd_en  (core_read || out_read),
            .rd_addr(read_addr),
            .rd_data(rec_data[(b*BANKS+k)*BEAT_BITS+:BEAT_BITS]),
            .wr_en  (fill_write),
            .wr_addr(fill_addr),
            .wr_data(fill_wr_data)
        );
      end
    end
  endgenerate

  // The buffer of each read is kept with it, because the roles may move on while the data is in flight.
  reg core_read_reg;
  reg [1:0] core_select_reg;
  reg [BANKS-1:0] out_read_reg;
  reg [1:0] out_select_reg;

  always @(posedge clk) begin
    if (rst) begin
      core_read_reg <= 1'b0;
      out_read_reg  <= {BANKS{1'b0}};
    end else begin
      core_read_reg <= core_rd_en;
      out_read_reg  <= out_rd_en;
    end
  end

  always @(posedge clk) begin
    if (core_rd_en) begin
      core_select_reg <= core_buffer;
    end
    if (|out_rd_en) begin
      out_select_reg <= out_buffer;
    end
  end

  // buffer select
  reg [WORD_BITS-1:0] core_dec_next;
  reg [WORD_BITS-1:0] core_rec_next;
  reg [WORD_BITS-1:0] out_dec_next;
  reg [WORD_BITS-1:0] out_rec_next;
  integer i;

  always @* begin
    core_dec_next = {WORD_BITS{1'b0}};
    core_rec_next = {WORD_BITS{1'b0}};
    out_dec_next  = {WORD_BITS{1'b0}};
    out_rec_next  = {WORD_BITS{1'b0}};
    for (i = 0; i < BUFFERS; i = i + 1) begin
      if (core_select_reg == i[1:0]) begin
        core_dec_next = dec_data[i*WORD_BITS+:WORD_BITS];
        core_rec_next = rec_data[i*WORD_BITS+:WORD_BITS];
      end
      if (out_select_reg == i[1:0]) begin
        out_dec_next = dec_data[i*WORD_BITS+:WORD_BITS];
        out_rec_next = rec_data[i*WORD_BITS+:WORD_BITS];
      end
    end
  end

  // read registers
  reg [WORD_BITS-1:0] core_dec_reg;
  reg [WORD_BITS-1:0] core_rec_reg;
  reg [WORD_BITS-1:0] out_dec_reg;
  reg [WORD_BITS-1:0] out_rec_reg;

  always @(posedge clk) begin
    if (core_read_reg) begin
      core_dec_reg <= core_dec_next;
      core_rec_reg <= core_rec_next;
    end
  end

  integer bank;
  always @(posedge clk) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (out_read_reg[bank]) begin
        out_dec_reg[bank*BEAT_BITS+:BEAT_BITS] <= out_dec_next[bank*BEAT_BITS+:BEAT_BITS];
        out_rec_reg[bank*BEAT_BITS+:BEAT_BITS] <= out_rec_next[bank*BEAT_BITS+:BEAT_BITS];
      end
    end
  end

  assign core_rd_dec = core_dec_reg;
  assign core_rd_rec = core_rec_reg;
  assign out_rd_dec  = out_dec_reg;
  assign out_rd_rec  = out_rec_reg;

endmodule
