`include "erf_hd_defs.vh"

// Frame buffers of the hard decoder and their ring of roles.
// A buffer takes the roles fill, wait, decode and drain in turn and moves on only when the next role is free, so frames
// leave in input order. The handover moves the fill buffer to the wait role, and the next packet may start in that same
// cycle. The waiting frame's syndrome is counted here, and the frame then either starts the core or passes through
// decode untouched.
module erf_hd_frames (
    clk,
    rst,
    fill_free,
    fill_wr_en,
    fill_wr_word,
    fill_wr_bank,
    fill_wr_data,
    hand_valid,
    hand_ready,
    hand_record,
    hand_syndrome,
    core_idle,
    core_start,
    core_syndrome,
    core_cap,
    core_rd_en,
    core_rd_word,
    core_rd_dec,
    core_rd_rec,
    core_wr_en,
    core_wr_word,
    core_wr_dec,
    core_done,
    core_iterations,
    core_stop,
    core_zero,
    core_weight,
    drain_valid,
    drain_ready,
    drain_record,
    out_rd_en,
    out_rd_word,
    out_rd_dec,
    out_rd_rec,
    drain_release,
    out_leave,
    frames_inside
);

  parameter CIRC = 256;

  localparam Z = CIRC;
  localparam GROUPS = 9 * Z / 64;
  localparam GROUP_W = $clog2(GROUPS);
  localparam SYND_W = 16 * Z;
  localparam BANKS = `ERF_HD_BANKS;
  localparam BEAT_BITS = `ERF_HD_BEAT_BITS;
  localparam WORD_BITS = `ERF_HD_GROUP_BITS;
  localparam HAND_W = `ERF_HD_HAND_W;
  localparam DRAIN_W = `ERF_HD_DRAIN_W;
  localparam ITER_W = `ERF_HD_ITER_W;
  localparam WEIGHT_W = `ERF_HD_WEIGHT_W;
  localparam FRAMES_W = `ERF_HD_FRAMES_W;

  input wire clk;
  input wire rst;

  // input
  output wire fill_free;
  input wire fill_wr_en;
  input wire [GROUP_W-1:0] fill_wr_word;
  input wire [1:0] fill_wr_bank;
  input wire [BEAT_BITS-1:0] fill_wr_data;
  input wire hand_valid;
  output wire hand_ready;
  input wire [HAND_W-1:0] hand_record;
  input wire [SYND_W-1:0] hand_syndrome;

  // core
  input wire core_idle;
  output wire core_start;
  output wire [SYND_W-1:0] core_syndrome;
  output wire [ITER_W-1:0] core_cap;
  input wire core_rd_en;
  input wire [GROUP_W-1:0] core_rd_word;
  output wire [WORD_BITS-1:0] core_rd_dec;
  output wire [WORD_BITS-1:0] core_rd_rec;
  input wire core_wr_en;
  input wire [GROUP_W-1:0] core_wr_word;
  input wire [WORD_BITS-1:0] core_wr_dec;
  input wire core_done;
  input wire [ITER_W-1:0] core_iterations;
  input wire [1:0] core_stop;
  input wire core_zero;
  input wire [WEIGHT_W-1:0] core_weight;

  // output
  output wire drain_valid;
  input wire drain_ready;
  output wire [DRAIN_W-1:0] drain_record;
  input wire [BANKS-1:0] out_rd_en;
  input wire [BANKS*GROUP_W-1:0] out_rd_word;
  output wire [WORD_BITS-1:0] out_rd_dec;
  output wire [WORD_BITS-1:0] out_rd_rec;
  input wire drain_release;
  input wire out_leave;

  // status
  output wire [FRAMES_W-1:0] frames_inside;

  // roles, each a busy flag and the buffer it holds
  reg [1:0] next_buffer_reg;
  reg fill_busy_reg;
  reg [1:0] fill_buffer_reg;
  reg wait_busy_reg;
  reg [1:0] wait_buffer_reg;
  reg decode_busy_reg;
  reg [1:0] decode_buffer_reg;
  reg drain_busy_reg;
  reg [1:0] drain_buffer_reg;
  reg [FRAMES_W-1:0] inside_reg;

  // waiting frame
  reg [HAND_W-1:0] wait_record_reg;
  reg [SYND_W-1:0] wait_syndrome_reg;
  reg wait_counted_reg;

  // decode frame
  reg decode_done_reg;
  reg [DRAIN_W-1:0] decode_record_reg;

  // Every packet writes beat 0 first and only once, so a write of word 0, bank 0 starts a frame.
  wire start = fill_wr_en && (fill_wr_word == {GROUP_W{1'b0}}) && (fill_wr_bank == 2'd0);
  wire fill_write = fill_wr_en && (start || fill_busy_reg);
  wire [1:0] fill_write_buffer = start ? next_buffer_reg : fill_buffer_reg;

  // handover
  assign hand_ready = !wait_busy_reg && fill_busy_reg;
  wire hand_take = hand_valid && hand_ready;

  // A packet may start while the open frame still holds the fill role, as long as that frame is handed over in the
  // same cycle. With four roles on four buffers, the next buffer in ring order is then free.
  assign fill_free = !fill_busy_reg || hand_ready;

  // arrival weight
  localparam COUNT_W = $clog2(SYND_W + 1);

  wire weight_valid;
  wire [COUNT_W-1:0] weight_count;
  wire [WEIGHT_W-1:0] weight = {{(WEIGHT_W - COUNT_W) {1'b0}}, weight_count};

  erf_hd_core_count #(
      .BITS (SYND_W),
      .RADIX(16)
  ) u_weight (
      .clk      (clk),
      .rst      (rst),
      .in_valid (hand_take),
      .in_bits  (hand_syndrome),
      .out_valid(weight_valid),
      .out_count(weight_count)
  );

  // wait to decode
  wire wait_counted = weight_valid || wait_counted_reg;
  wire arrival_zero = (weight == {WEIGHT_W{1'b0}});
  wire wait_skip = wait_record_reg[`ERF_HD_HAND_LENGTH] || wait_record_reg[`ERF_HD_HAND_ERASED] ||
      wait_record_reg[`ERF_HD_HAND_ALL_ZERO] || arrival_zero;
  wire wait_go = wait_busy_reg && wait_counted && !decode_busy_reg && (wait_skip || core_idle);

  assign core_start = wait_go && !wait_skip;
  assign core_syndrome = wait_syndrome_reg;
  assign core_cap = wait_record_reg[`ERF_HD_HAND_CAP];

  // decode to drain
  assign drain_valid = decode_busy_reg && decode_done_reg && (!drain_busy_reg || drain_release);
  wire drain_take = drain_valid && drain_ready;

  // role moves
  always @(posedge clk) begin
    if (rst) begin
      next_buffer_reg <= 2'd0;
      fill_busy_reg <= 1'b0;
      fill_buffer_reg <= 2'd0;
      wait_busy_reg <= 1'b0;
      wait_buffer_reg <= 2'd0;
      decode_busy_reg <= 1'b0;
      decode_buffer_reg <= 2'd0;
      drain_busy_reg <= 1'b0;
      drain_buffer_reg <= 2'd0;
      inside_reg <= {FRAMES_W{1'b0}};
    end else begin
      if (start) begin
        next_buffer_reg <= next_buffer_reg + 2'd1;
        fill_buffer_reg <= next_buffer_reg;
      end
      fill_busy_reg <= start || (fill_busy_reg && !hand_take);

      if (hand_take) begin
        wait_buffer_reg <= fill_buffer_reg;
      end
      wait_busy_reg <= hand_take || (wait_busy_reg && !wait_go);

      if (wait_go) begin
        decode_buffer_reg <= wait_buffer_reg;
      end
      decode_busy_reg <= wait_go || (decode_busy_reg && !drain_take);

      if (drain_take) begin
        drain_buffer_reg <= decode_buffer_reg;
      end
      drain_busy_reg <= drain_take || (drain_busy_reg && !drain_release);

      inside_reg <= inside_reg + {{(FRAMES_W - 1) {1'b0}}, start} - {{(FRAMES_W - 1) {1'b0}}, out_leave};
    end
  end

  // waiting frame's record and syndrome
  always @(posedge clk) begin
    if (rst) begin
      wait_counted_reg <= 1'b0;
    end else if (hand_take || wait_go) begin
      wait_counted_reg <= 1'b0;
    end else if (weight_valid) begin
      wait_counted_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (hand_take) begin
      wait_record_reg   <= hand_record;
      wait_syndrome_reg <= hand_syndrome;
    end
  end

  // decode frame's record, completed by the core
  always @(posedge clk) begin
    if (rst) begin
      decode_done_reg <= 1'b0;
    end else if (wait_go) begin
      decode_done_reg <= wait_skip;
    end else if (core_done) begin
      decode_done_reg <= 1'b1;
    end
  end

  // A frame that skips the core leaves with this record as it is.
  wire [DRAIN_W-1:0] entry_record;

  assign entry_record[`ERF_HD_DRAIN_TAG] = wait_record_reg[`ERF_HD_HAND_TAG];
  assign entry_record[`ERF_HD_DRAIN_BEATS] = wait_record_reg[`ERF_HD_HAND_BEATS];
  assign entry_record[`ERF_HD_DRAIN_LENGTH] = wait_record_reg[`ERF_HD_HAND_LENGTH];
  assign entry_record[`ERF_HD_DRAIN_ERASED] = wait_record_reg[`ERF_HD_HAND_ERASED];
  assign entry_record[`ERF_HD_DRAIN_ALL_ZERO] = wait_record_reg[`ERF_HD_HAND_ALL_ZERO];
  assign entry_record[`ERF_HD_DRAIN_DECODED] = !wait_skip;
  assign entry_record[`ERF_HD_DRAIN_ZERO] = arrival_zero;
  assign entry_record[`ERF_HD_DRAIN_STOP] = `ERF_HD_STOP_NONE;
  assign entry_record[`ERF_HD_DRAIN_ITER] = {ITER_W{1'b0}};
  assign entry_record[`ERF_HD_DRAIN_W_IN] = weight;
  assign entry_record[`ERF_HD_DRAIN_W_OUT] = weight;

  always @(posedge clk) begin
    if (wait_go) begin
      decode_record_reg <= entry_record;
    end else if (core_done) begin
      decode_record_reg[`ERF_HD_DRAIN_ZERO]  <= core_zero;
      decode_record_reg[`ERF_HD_DRAIN_STOP]  <= core_stop;
      decode_record_reg[`ERF_HD_DRAIN_ITER]  <= core_iterations;
      decode_record_reg[`ERF_HD_DRAIN_W_OUT] <= core_weight;
    end
  end

  assign drain_record  = decode_record_reg;
  assign frames_inside = inside_reg;

  // arrays
  erf_hd_frames_store #(
      .GROUPS (GROUPS),
      .GROUP_W(GROUP_W)
  ) u_store (
      .clk           (clk),
      .rst           (rst),
      .fill_wr_en    (fill_write),
      .fill_wr_buffer(fill_write_buffer),
      .fill_wr_word  (fill_wr_word),
      .fill_wr_bank  (fill_wr_bank),
      .fill_wr_data  (fill_wr_data),
      .core_buffer   (decode_buffer_reg),
      .core_rd_en    (core_rd_en),
      .core_rd_word  (core_rd_word),
      .core_rd_dec   (core_rd_dec),
      .core_rd_rec   (core_rd_rec),
      .core_wr_en    (core_wr_en),
      .core_wr_word  (core_wr_word),
      .core_wr_dec   (core_wr_dec),
      .out_buffer    (drain_buffer_reg),
      .out_rd_en     (out_rd_en),
      .out_rd_word   (out_rd_word),
      .out_rd_dec    (out_rd_dec),
      .out_rd_rec    (out_rd_rec)
  );

endmodule
