// Formal wrapper of erf_hd_frames: the ring of roles, and every frame handed over is drained once, in order
`include "erf_hd_defs.vh"

module erf_hd_frames_formal #(
    parameter int CIRC = 64
) (
    input logic clk,
    input logic rst,
    input logic fill_wr_en,
    input logic [$clog2(9*CIRC/64)-1:0] fill_wr_word,
    input logic [1:0] fill_wr_bank,
    input logic [`ERF_HD_BEAT_BITS-1:0] fill_wr_data,
    input logic hand_valid,
    input logic [`ERF_HD_HAND_W-1:0] hand_record,
    input logic [16*CIRC-1:0] hand_syndrome,
    input logic core_idle,
    input logic core_rd_en,
    input logic [$clog2(9*CIRC/64)-1:0] core_rd_word,
    input logic core_wr_en,
    input logic [$clog2(9*CIRC/64)-1:0] core_wr_word,
    input logic [`ERF_HD_GROUP_BITS-1:0] core_wr_dec,
    input logic core_done,
    input logic [`ERF_HD_ITER_W-1:0] core_iterations,
    input logic [1:0] core_stop,
    input logic core_zero,
    input logic [`ERF_HD_WEIGHT_W-1:0] core_weight,
    input logic drain_ready,
    input logic [`ERF_HD_BANKS-1:0] out_rd_en,
    input logic [`ERF_HD_BANKS*$clog2(9*CIRC/64)-1:0] out_rd_word,
    input logic drain_release,
    input logic out_leave
);

  localparam int GROUP_W = $clog2(9 * CIRC / 64);
  localparam int TAG_W = `ERF_HD_TAG_W;

  logic fill_free;
  logic hand_ready;
  logic core_start;
  logic [16*CIRC-1:0] core_syndrome;
  logic [`ERF_HD_ITER_W-1:0] core_cap;
  logic [`ERF_HD_GROUP_BITS-1:0] core_rd_dec;
  logic [`ERF_HD_GROUP_BITS-1:0] core_rd_rec;
  logic drain_valid;
  logic [`ERF_HD_DRAIN_W-1:0] drain_record;
  logic [`ERF_HD_GROUP_BITS-1:0] out_rd_dec;
  logic [`ERF_HD_GROUP_BITS-1:0] out_rd_rec;
  logic [`ERF_HD_FRAMES_W-1:0] frames_inside;

  erf_hd_frames #(
      .CIRC(CIRC)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .fill_free      (fill_free),
      .fill_wr_en     (fill_wr_en),
      .fill_wr_word   (fill_wr_word),
      .fill_wr_bank   (fill_wr_bank),
      .fill_wr_data   (fill_wr_data),
      .hand_valid     (hand_valid),
      .hand_ready     (hand_ready),
      .hand_record    (hand_record),
      .hand_syndrome  (hand_syndrome),
      .core_idle      (core_idle),
      .core_start     (core_start),
      .core_syndrome  (core_syndrome),
      .core_cap       (core_cap),
      .core_rd_en     (core_rd_en),
      .core_rd_word   (core_rd_word),
      .core_rd_dec    (core_rd_dec),
      .core_rd_rec    (core_rd_rec),
      .core_wr_en     (core_wr_en),
      .core_wr_word   (core_wr_word),
      .core_wr_dec    (core_wr_dec),
      .core_done      (core_done),
      .core_iterations(core_iterations),
      .core_stop      (core_stop),
      .core_zero      (core_zero),
      .core_weight    (core_weight),
      .drain_valid    (drain_valid),
      .drain_ready    (drain_ready),
      .drain_record   (drain_record),
      .out_rd_en      (out_rd_en),
      .out_rd_word    (out_rd_word),
      .out_rd_dec     (out_rd_dec),
      .out_rd_rec     (out_rd_rec),
      .drain_release  (drain_release),
      .out_leave      (out_leave),
      .frames_inside  (frames_inside)
  );

  // start in reset
  logic init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (rst);

  wire live = !init && !rst;
  wire start = fill_wr_en && (fill_wr_word == '0) && (fill_wr_bank == 2'd0);
  wire hand_take = hand_valid && hand_ready;
  wire wait_go = u_dut.wait_go;
  wire drain_take = drain_valid && drain_ready;

  // Frames counted at each step of the ring. Frame n is the n-th packet started after reset, so it fills buffer
  // n mod 4 and is the n-th handed over.
  logic [2:0] starts_reg;
  logic [2:0] hands_reg;
  logic [2:0] moves_reg;
  logic [2:0] drains_reg;
  logic [2:0] releases_reg;
  logic core_busy_reg;
  logic [TAG_W-1:0] tag_reg[4];
  logic [`ERF_HD_HAND_W-1:0] offer_reg;
  logic offer_held_reg;

  always @(posedge clk) begin
    if (rst) begin
      starts_reg <= '0;
      hands_reg <= '0;
      moves_reg <= '0;
      drains_reg <= '0;
      releases_reg <= '0;
      core_busy_reg <= 1'b0;
      offer_held_reg <= 1'b0;
    end else begin
      starts_reg <= starts_reg + {2'd0, start};
      hands_reg <= hands_reg + {2'd0, hand_take};
      moves_reg <= moves_reg + {2'd0, wait_go};
      drains_reg <= drains_reg + {2'd0, drain_take};
      releases_reg <= releases_reg + {2'd0, drain_release};
      core_busy_reg <= core_start || (core_busy_reg && !core_done);
      offer_held_reg <= hand_valid && !hand_ready;
    end
  end

  always @(posedge clk) begin
    if (hand_take) begin
      tag_reg[hands_reg[1:0]] <= hand_record[`ERF_HD_HAND_TAG];
    end
    offer_reg <= hand_record;
  end

  wire open_frame = (starts_reg != hands_reg);
  wire drain_held = (drains_reg != releases_reg);

  // Input side. A packet starts only on fill_free, and a start over an open frame hands that frame over in the same
  // cycle. The handover is offered for the open frame only and is held, unchanged, until taken.
  always @* if (start) assume (fill_free && (!open_frame || hand_valid));
  always @* if (hand_valid) assume (open_frame);
  always @* if (offer_held_reg) assume (hand_valid && (hand_record == offer_reg));

  // Core side. The core works on the frame it was started with, from the cycle after the start until its done.
  always @* if (core_done || core_rd_en || core_wr_en) assume (core_busy_reg);

  // Output side. It reads and releases only the frame it took.
  always @* if (drain_release || (|out_rd_en)) assume (drain_held);

  // roles
  wire fill_busy = u_dut.fill_busy_reg;
  wire wait_busy = u_dut.wait_busy_reg;
  wire decode_busy = u_dut.decode_busy_reg;
  wire drain_busy = u_dut.drain_busy_reg;
  wire [1:0] fill_buffer = u_dut.fill_buffer_reg;
  wire [1:0] wait_buffer = u_dut.wait_buffer_reg;
  wire [1:0] decode_buffer = u_dut.decode_buffer_reg;
  wire [1:0] drain_buffer = u_dut.drain_buffer_reg;

  // one frame per role, nothing lost or duplicated
  always @* if (!init) assert ((starts_reg - hands_reg) == {2'd0, fill_busy});
  always @* if (!init) assert ((hands_reg - moves_reg) == {2'd0, wait_busy});
  always @* if (!init) assert ((moves_reg - drains_reg) == {2'd0, decode_busy});
  always @* if (!init) assert ((drains_reg - releases_reg) == {2'd0, drain_busy});

  // ring order, each role on the buffer of its frame
  always @* if (!init) assert (u_dut.next_buffer_reg == starts_reg[1:0]);
  always @* if (!init && fill_busy) assert (fill_buffer == hands_reg[1:0]);
  always @* if (!init && wait_busy) assert (wait_buffer == moves_reg[1:0]);
  always @* if (!init && decode_busy) assert (decode_buffer == drains_reg[1:0]);
  always @* if (!init && drain_busy) assert (drain_buffer == releases_reg[1:0]);

  // one role per buffer
  always @* if (!init) assert (!(fill_busy && wait_busy && (fill_buffer == wait_buffer)));
  always @* if (!init) assert (!(fill_busy && decode_busy && (fill_buffer == decode_buffer)));
  always @* if (!init) assert (!(fill_busy && drain_busy && (fill_buffer == drain_buffer)));
  always @* if (!init) assert (!(wait_busy && decode_busy && (wait_buffer == decode_buffer)));
  always @* if (!init) assert (!(wait_busy && drain_busy && (wait_buffer == drain_buffer)));
  always @* if (!init) assert (!(decode_busy && drain_busy && (decode_buffer == drain_buffer)));

  // The array ports reach the buffer of the frame that holds each role.
  always @* if (live && start) assert (u_dut.fill_write_buffer == starts_reg[1:0]);
  always @* if (live && u_dut.fill_write && !start) assert (u_dut.fill_write_buffer == hands_reg[1:0]);
  always @* if (live && (core_rd_en || core_wr_en)) assert (decode_buffer == drains_reg[1:0]);
  always @* if (live && (|out_rd_en)) assert (drain_buffer == releases_reg[1:0]);

  // The core runs only the frame in the decode role.
  always @* if (live && core_start) assert (wait_go && !core_busy_reg);

  // Frames are drained in handover order, each from the buffer it was filled in.
  always @* if (live && drain_take) assert (drain_record[`ERF_HD_DRAIN_TAG] == tag_reg[drains_reg[1:0]]);
  always @* if (live && drain_take) assert (decode_buffer == drains_reg[1:0]);

endmodule
