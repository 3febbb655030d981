// Two-slot output buffer with the page CRC-32C check.
// The decoder is granted a free slot and writes the 128 information columns in order. Columns are collected into full
// RAM words, because the macros have no write mask, and pass through the CRC pipeline on their way in. After the last
// column a good CRC leaves the slot full for the DRAM writer, and a bad one frees it. The decoder holds its slot until
// the flow takes its decode result, and gets no other slot before that.

`include "erf_defs.vh"

module erf_obuf #(
    parameter CIRC = 256
) (
    input wire clk,
    input wire rst,

    // decoder side
    input  wire            ob_req,
    output wire            ob_gnt,
    output wire            ob_gnt_slot,
    input  wire            ob_wr_valid,
    input  wire            ob_wr_slot,
    input  wire [     6:0] ob_wr_col,
    input  wire [CIRC-1:0] ob_wr_data,
    input  wire            ob_cancel,
    output wire            ob_crc_valid,
    output wire            ob_crc_ok,

    // decode result handshake, watched for the handover of a full slot
    input wire dd_valid,
    input wire dd_ready,

    // writer side
    input  wire         ob_rd_valid,
    input  wire         ob_rd_slot,
    // below Z = 256 the upper beat bits are zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  7:0] ob_rd_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [127:0] ob_rd_data,
    input  wire         ob_free_valid,
    input  wire         ob_free_slot
);

  localparam Z = CIRC;
  localparam BEAT_W = 128;
  localparam WORD_W = (Z > BEAT_W) ? Z : BEAT_W;
  localparam COLS_PER_WORD = WORD_W / Z;
  localparam BEATS_PER_WORD = WORD_W / BEAT_W;
  localparam DEPTH = `ERF_INFO_COLS / COLS_PER_WORD;
  localparam ADDR_W = $clog2(DEPTH);
  localparam integer LAST_COL_INDEX = `ERF_INFO_COLS - 1;
  localparam [6:0] LAST_COL = LAST_COL_INDEX[6:0];

  // slot states
  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_FILL = 2'd1;
  localparam [1:0] SLOT_CHECK = 2'd2;
  localparam [1:0] SLOT_FULL = 2'd3;

  reg [1:0] slot_state_reg[0:1];
  reg dec_slot_reg;
  reg dec_held_reg;

  reg col_valid_reg;
  reg col_slot_reg;
  reg [6:0] col_index_reg;
  reg [Z-1:0] col_data_reg;

  reg rd_pending_reg;
  reg rd_slot_reg;
  reg [BEAT_W-1:0] rd_data_reg;

  reg crc_event_reg;
  reg crc_ok_reg;

  wire crc_done;
  wire crc_match;

  // slot allocation
  // The slot granted last stays the decoder's through fill and check, and once full, until the flow takes the decode
  // result. A request in that time is refused, so the decoder never holds two slots.
  wire dec_slot_full = (slot_state_reg[dec_slot_reg] == SLOT_FULL);
  wire handover = dd_valid && dd_ready && dec_slot_full;
  wire dec_holds_slot = dec_held_reg && (slot_state_reg[dec_slot_reg] != SLOT_FREE);
  wire slot0_free = (slot_state_reg[0] == SLOT_FREE);
  wire slot1_free = (slot_state_reg[1] == SLOT_FREE);
  wire grant = ob_req && !rst && !dec_holds_slot && (slot0_free || slot1_free);
  wire grant_slot = !slot0_free;
  // A cancel can also come after a good CRC, while the decode result is still pending, so it frees a full slot too.
  // The decoder never cancels once it has handed the slot over with its result.
  wire cancel = ob_cancel && (slot_state_reg[dec_slot_reg] != SLOT_FREE);
  wire column_in = ob_wr_valid && !cancel;

  always @(posedge clk) begin
    if (rst) begin
      slot_state_reg[0] <= SLOT_FREE;
      slot_state_reg[1] <= SLOT_FREE;
      dec_slot_reg <= 1'b0;
      dec_held_reg <= 1'b0;
    end else begin
      if (grant) begin
        slot_state_reg[grant_slot] <= SLOT_FILL;
        dec_slot_reg <= grant_slot;
        dec_held_reg <= 1'b1;
      end else if (handover) begin
        dec_held_reg <= 1'b0;
      end
      if (column_in && (ob_wr_col == LAST_COL)) begin
        slot_state_reg[ob_wr_slot] <= SLOT_CHECK;
      end
      if (crc_event_reg) begin
        slot_state_reg[dec_slot_reg] <= crc_ok_reg ? SLOT_FULL : SLOT_FREE;
      end
      if (ob_free_valid) begin
        slot_state_reg[ob_free_slot] <= SLOT_FREE;
      end
      if (cancel) begin
        slot_state_reg[dec_slot_reg] <= SLOT_FREE;
      end
    end
  end

  // column register, shared by the RAM write and the CRC
  always @(posedge clk) begin
    if (rst) begin
      col_valid_reg <= 1'b0;
      col_slot_reg  <= 1'b0;
      col_index_reg <= 7'd0;
    end else begin
      col_valid_reg <= column_in;
      if (column_in) begin
        col_slot_reg  <= ob_wr_slot;
        col_index_reg <= ob_wr_col;
      end
    end
  end

  always @(posedge clk) begin
    if (column_in) begin
      col_data_reg <= ob_wr_data;
    end
  end

  // word assembly
  wire [WORD_W-1:0] word_data;
  wire word_ready;
  wire [ADDR_W-1:0] word_addr;
  generate
    if (COLS_PER_WORD == 2) begin : g_pair
      reg [Z-1:0] low_half_reg;

      always @(posedge clk) begin
        if (col_valid_reg) begin
          low_half_reg <= col_data_reg;
        end
      end

      assign word_data  = {col_data_reg, low_half_reg};
      assign word_ready = col_valid_reg && col_index_reg[0];
      assign word_addr  = col_index_reg[6:1];
    end else begin : g_single
      assign word_data  = col_data_reg;
      assign word_ready = col_valid_reg;
      assign word_addr  = col_index_reg[ADDR_W-1:0];
    end
  endgenerate

  // beat address
  wire [ADDR_W-1:0] beat_addr;
  generate
    if (BEATS_PER_WORD == 2) begin : g_split
      assign beat_addr = ob_rd_beat[ADDR_W:1];
    end else begin : g_whole
      assign beat_addr = ob_rd_beat[ADDR_W-1:0];
    end
  endgenerate

  // slot RAMs
  wire [WORD_W-1:0] slot_rdata[0:1];
  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_slot
      wire write_here = word_ready && (col_slot_reg == s);
      wire read_here = ob_rd_valid && (ob_rd_slot == s);

      erf_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk  (clk),
          .en   (write_here || read_here),
          .we   (write_here),
          .addr (write_here ? word_addr : beat_addr),
          .wdata(word_data),
          .rdata(slot_rdata[s])
      );
    end
  endgenerate

  // read data, two cycles after the request
  always @(posedge clk) begin
    if (rst) begin
      rd_pending_reg <= 1'b0;
      rd_slot_reg <= 1'b0;
    end else begin
      rd_pending_reg <= ob_rd_valid;
      if (ob_rd_valid) begin
        rd_slot_reg <= ob_rd_slot;
      end
    end
  end

  wire [WORD_W-1:0] read_word = slot_rdata[rd_slot_reg];
  wire [BEAT_W-1:0] read_beat;
  generate
    if (BEATS_PER_WORD == 2) begin : g_half
      reg rd_half_reg;

      always @(posedge clk) begin
        if (ob_rd_valid) begin
          rd_half_reg <= ob_rd_beat[0];
        end
      end

      assign read_beat = rd_half_reg ? read_word[WORD_W-1:BEAT_W] : read_word[BEAT_W-1:0];
    end else begin : g_full
      assign read_beat = read_word;
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_pending_reg) begin
      rd_data_reg <= read_beat;
    end
  end

  // page CRC
  erf_crc32c #(
      .DATA_W(Z)
  ) u_crc (
      .clk      (clk),
      .rst      (rst),
      .flush    (cancel),
      .in_valid (col_valid_reg),
      .in_first (col_index_reg == 7'd0),
      .in_last  (col_index_reg == LAST_COL),
      .in_data  (col_data_reg),
      .crc_valid(crc_done),
      .crc_match(crc_match)
  );

  always @(posedge clk) begin
    if (rst || cancel) begin
      crc_event_reg <= 1'b0;
      crc_ok_reg <= 1'b0;
    end else begin
      crc_event_reg <= crc_done;
      crc_ok_reg <= crc_done && crc_match;
    end
  end

  assign ob_gnt = grant;
  assign ob_gnt_slot = grant_slot;
  assign ob_crc_valid = crc_event_reg && !rst;
  assign ob_crc_ok = crc_ok_reg;
  assign ob_rd_data = rd_data_reg;

endmodule
