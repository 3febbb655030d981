// Checker for erf_hd_frames: the ring of roles, the handovers and the core and drain handshakes
`include "erf_hd_defs.vh"

module erf_hd_frames_checker #(
    parameter int CIRC = 256
) (
    input logic clk,
    input logic rst,
    input logic fill_free,
    input logic fill_wr_en,
    input logic start,
    input logic hand_valid,
    input logic hand_ready,
    input logic [`ERF_HD_HAND_W-1:0] hand_record,
    input logic core_idle,
    input logic core_start,
    input logic core_rd_en,
    input logic core_wr_en,
    input logic core_done,
    input logic drain_valid,
    input logic drain_ready,
    input logic [`ERF_HD_DRAIN_W-1:0] drain_record,
    input logic [`ERF_HD_BANKS-1:0] out_rd_en,
    input logic drain_release,
    input logic out_leave,
    input logic [`ERF_HD_FRAMES_W-1:0] frames_inside,
    input logic [1:0] next_buffer,
    input logic [1:0] fill_write_buffer,
    input logic fill_busy,
    input logic [1:0] fill_buffer,
    input logic wait_busy,
    input logic [1:0] wait_buffer,
    input logic wait_go,
    input logic decode_busy,
    input logic [1:0] decode_buffer,
    input logic decode_done,
    input logic [`ERF_HD_DRAIN_W-1:0] decode_record,
    input logic drain_busy,
    input logic [1:0] drain_buffer
);

  localparam int ROLES = 4;
  localparam int BUFFERS = 4;
  localparam int MAX_INSIDE = 5;

  wire hand_take = hand_valid && hand_ready;
  wire drain_take = drain_valid && drain_ready;

  // roles from newest to oldest
  logic [ROLES-1:0] busy;
  logic [1:0] buffer[ROLES];

  assign busy = {drain_busy, decode_busy, wait_busy, fill_busy};
  assign buffer[0] = fill_buffer;
  assign buffer[1] = wait_buffer;
  assign buffer[2] = decode_buffer;
  assign buffer[3] = drain_buffer;

  // The busy roles hold consecutive buffers in ring order, the newest just before the next free one.
  logic ring_ok;
  always_comb begin
    logic [1:0] expected;
    ring_ok  = 1'b1;
    expected = next_buffer - 2'd1;
    for (int r = 0; r < ROLES; r++) begin
      if (busy[r]) begin
        if (buffer[r] != expected) begin
          ring_ok = 1'b0;
        end
        expected = expected - 2'd1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst) ring_ok)
  else $error("erf_hd_frames: roles %b hold buffers out of ring order", busy);

  // one role per buffer
  logic [2:0] holders[BUFFERS];
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      holders[b] = '0;
      for (int r = 0; r < ROLES; r++) begin
        if (busy[r] && buffer[r] == 2'(b)) begin
          holders[b] = holders[b] + 3'd1;
        end
      end
    end
  end

  for (genvar b = 0; b < BUFFERS; b++) begin : g_holders
    assert property (@(posedge clk) disable iff (rst) holders[b] <= 1)
    else $error("erf_hd_frames: buffer %0d held by %0d roles", b, holders[b]);
  end

  // Frames counted at each step of the ring. Frame n is the n-th packet started after reset, so it fills buffer
  // n mod 4 and is the n-th handed over, moved to decode, drained and released.
  logic [2:0] starts;
  logic [2:0] hands;
  logic [2:0] moves;
  logic [2:0] drains;
  logic [2:0] releases;
  logic core_running;

  always_ff @(posedge clk) begin
    if (rst) begin
      starts <= '0;
      hands <= '0;
      moves <= '0;
      drains <= '0;
      releases <= '0;
      core_running <= 1'b0;
    end else begin
      starts <= starts + 3'(start);
      hands <= hands + 3'(hand_take);
      moves <= moves + 3'(wait_go);
      drains <= drains + 3'(drain_take);
      releases <= releases + 3'(drain_release);
      core_running <= core_start || (core_running && !core_done);
    end
  end

  // one frame per role, nothing lost or duplicated
  assert property (@(posedge clk) disable iff (rst) starts - hands == 3'(fill_busy))
  else $error("erf_hd_frames: %0d frames started, %0d handed over, fill role busy %b", starts, hands, fill_busy);

  assert property (@(posedge clk) disable iff (rst) hands - moves == 3'(wait_busy))
  else $error("erf_hd_frames: %0d frames handed over, %0d moved on, wait role busy %b", hands, moves, wait_busy);

  assert property (@(posedge clk) disable iff (rst) moves - drains == 3'(decode_busy))
  else $error("erf_hd_frames: %0d frames decoded, %0d drained, decode role busy %b", moves, drains, decode_busy);

  assert property (@(posedge clk) disable iff (rst) drains - releases == 3'(drain_busy))
  else $error("erf_hd_frames: %0d frames drained, %0d released, drain role busy %b", drains, releases, drain_busy);

  // each role on the buffer of its own frame
  assert property (@(posedge clk) disable iff (rst) next_buffer == starts[1:0] &&
                   (!fill_busy || fill_buffer == hands[1:0]) && (!wait_busy || wait_buffer == moves[1:0]) &&
                   (!decode_busy || decode_buffer == drains[1:0]) && (!drain_busy || drain_buffer == releases[1:0]))
  else $error("erf_hd_frames: a role holds a buffer other than its frame's");

  // array ports
  assert property (@(posedge clk) disable iff (rst) start |-> fill_write_buffer == starts[1:0])
  else $error("erf_hd_frames: packet %0d started in buffer %0d", starts, fill_write_buffer);

  assert property (@(posedge clk) disable iff (rst) fill_wr_en && fill_busy && !start |->
                   fill_write_buffer == hands[1:0])
  else $error("erf_hd_frames: beat of the open frame written to buffer %0d", fill_write_buffer);

  assert property (@(posedge clk) disable iff (rst) core_rd_en || core_wr_en |-> decode_buffer == drains[1:0])
  else $error("erf_hd_frames: core access to buffer %0d", decode_buffer);

  assert property (@(posedge clk) disable iff (rst) (|out_rd_en) |-> drain_buffer == releases[1:0])
  else $error("erf_hd_frames: output read from buffer %0d", drain_buffer);

  assert property (@(posedge clk) disable iff (rst) drain_take |-> decode_buffer == drains[1:0])
  else $error("erf_hd_frames: frame %0d drained from buffer %0d", drains, decode_buffer);

  assert property (@(posedge clk) disable iff (rst) core_start |-> wait_go && !core_running)
  else $error("erf_hd_frames: core started on a frame not entering decode, or while running");

  // A role takes a frame only when it is free or hands its own on in the same cycle, so no role ever holds two.
  assert property (@(posedge clk) disable iff (rst) start |-> !fill_busy || hand_take)
  else $error("erf_hd_frames: a packet started before the open frame was handed over");

  assert property (@(posedge clk) disable iff (rst) hand_take |-> !wait_busy)
  else $error("erf_hd_frames: handover taken into a busy wait role");

  assert property (@(posedge clk) disable iff (rst) wait_go |-> wait_busy && !decode_busy)
  else $error("erf_hd_frames: frame moved into a busy decode role");

  assert property (@(posedge clk) disable iff (rst) drain_take |-> !drain_busy || drain_release)
  else $error("erf_hd_frames: frame moved into a busy drain role");

  // input side
  assert property (@(posedge clk) disable iff (rst) start |-> fill_free)
  else $error("erf_hd_frames: a packet started while no buffer was free");

  // Each rule that looks one cycle ahead also samples reset in its first cycle, because the disable sees reset as
  // it is after the edge and misses a reset that ends at that edge.
  assert property (@(posedge clk) disable iff (rst) !rst && fill_free && !start |=> fill_free)
  else $error("erf_hd_frames: fill_free fell with no packet started");

  assert property (@(posedge clk) disable iff (rst) fill_wr_en && !start |-> fill_busy)
  else $error("erf_hd_frames: beat written with no packet open");

  assert property (@(posedge clk) disable iff (rst) hand_valid |-> fill_busy)
  else $error("erf_hd_frames: handover offered with no frame in the fill buffer");

  assert property (@(posedge clk) disable iff (rst) hand_valid && !hand_ready |=> hand_valid && $stable(hand_record))
  else $error("erf_hd_frames: handover withdrawn or changed before it was taken");

  // The input starts a packet on the promise that the open frame's handover is still coming.
  assert property (@(posedge clk) disable iff (rst) !rst && hand_ready && !hand_take |=> hand_ready)
  else $error("erf_hd_frames: hand_ready fell before a handover");

  // core handshake
  assert property (@(posedge clk) disable iff (rst) core_start |-> core_idle && !decode_busy && wait_busy)
  else $error("erf_hd_frames: core started while busy or with no waiting frame");

  assert property (@(posedge clk) disable iff (rst) core_start |=> !core_start)
  else $error("erf_hd_frames: core start longer than one cycle");

  assert property (@(posedge clk) disable iff (rst) core_done |-> decode_busy && !decode_done &&
                   decode_record[`ERF_HD_DRAIN_DECODED])
  else $error("erf_hd_frames: core done with no frame in the core");

  assert property (@(posedge clk) disable iff (rst) core_rd_en || core_wr_en |-> decode_busy && !decode_done &&
                   decode_record[`ERF_HD_DRAIN_DECODED])
  else $error("erf_hd_frames: core access with no frame in the core");

  // drain handshake
  assert property (@(posedge clk) disable iff (rst) drain_valid && !drain_ready |=> drain_valid && $stable(
      drain_record
  ))
  else $error("erf_hd_frames: drain offer withdrawn or changed before it was taken");

  assert property (@(posedge clk) disable iff (rst) drain_release || (|out_rd_en) |-> drain_busy)
  else $error("erf_hd_frames: output read or release with no drain frame");

  // A frame that skipped the core carries its arrival figures.
  assert property (@(posedge clk) disable iff (rst) drain_valid && !drain_record[`ERF_HD_DRAIN_DECODED] |->
                   drain_record[`ERF_HD_DRAIN_STOP] == `ERF_HD_STOP_NONE &&
                   drain_record[`ERF_HD_DRAIN_ITER] == '0 &&
                   drain_record[`ERF_HD_DRAIN_W_OUT] == drain_record[`ERF_HD_DRAIN_W_IN])
  else $error("erf_hd_frames: a frame that skipped the core has decode results");

  assert property (@(posedge clk) disable iff (rst) drain_valid |-> drain_record[`ERF_HD_DRAIN_DECODED] == !(
                   drain_record[`ERF_HD_DRAIN_LENGTH] || drain_record[`ERF_HD_DRAIN_ERASED] ||
                   drain_record[`ERF_HD_DRAIN_ALL_ZERO] || drain_record[`ERF_HD_DRAIN_W_IN] == '0))
  else $error("erf_hd_frames: wrong choice of entering the core for tag %0h", drain_record[`ERF_HD_DRAIN_TAG]);

  // Frames leave the buffers in the order they were handed over.
  logic [`ERF_HD_TAG_W-1:0] tags[$];

  always @(posedge clk) begin
    if (rst) begin
      tags.delete();
    end else begin
      if (drain_take) begin
        assert (tags.size() > 0 && tags[0] == drain_record[`ERF_HD_DRAIN_TAG])
        else $error("erf_hd_frames: tag %0h drained out of handover order", drain_record[`ERF_HD_DRAIN_TAG]);
        if (tags.size() > 0) begin
          void'(tags.pop_front());
        end
      end
      if (hand_take) begin
        tags.push_back(hand_record[`ERF_HD_HAND_TAG]);
      end
    end
  end

  // frames inside
  assert property (@(posedge clk) disable iff (rst) frames_inside <= MAX_INSIDE && frames_inside >= $countones(busy))
  else $error("erf_hd_frames: %0d frames inside with %0d roles busy", frames_inside, $countones(busy));

  assert property (@(posedge clk) disable iff (rst) out_leave |-> frames_inside > $countones(busy))
  else $error("erf_hd_frames: a frame left that was not inside");

  // cover points: the ring full, frames that skip the core for each reason, a frame waiting on a busy core and the
  // earliest next start after a done
  cover property (@(posedge clk) disable iff (rst) &busy);
  cover property (@(posedge clk) disable iff (rst) drain_take && drain_record[`ERF_HD_DRAIN_LENGTH]);
  cover property (@(posedge clk) disable iff (rst) drain_take && drain_record[`ERF_HD_DRAIN_ERASED]);
  cover property (@(posedge clk) disable iff (rst) drain_take && drain_record[`ERF_HD_DRAIN_ALL_ZERO]);
  cover property (@(posedge clk) disable iff (rst) drain_take && !drain_record[`ERF_HD_DRAIN_DECODED] &&
                  drain_record[`ERF_HD_DRAIN_W_IN] == '0);
  cover property (@(posedge clk) disable iff (rst) wait_busy && decode_busy && !decode_done);
  cover property (@(posedge clk) disable iff (rst) core_done ##2 core_start);

  // Reset with a frame in each role. These sample reset as it arrives, so they have no disable condition, and live
  // keeps the first reset after time zero out.
  logic live;
  always_ff @(posedge clk) live <= !rst;

  for (genvar r = 0; r < ROLES; r++) begin : g_reset_role
    cover property (@(posedge clk) rst && live && busy[r]);
  end

endmodule

bind erf_hd_frames erf_hd_frames_checker #(
    .CIRC(CIRC)
) u_erf_hd_frames_checker (
    .clk              (clk),
    .rst              (rst),
    .fill_free        (fill_free),
    .fill_wr_en       (fill_wr_en),
    .start            (start),
    .hand_valid       (hand_valid),
    .hand_ready       (hand_ready),
    .hand_record      (hand_record),
    .core_idle        (core_idle),
    .core_start       (core_start),
    .core_rd_en       (core_rd_en),
    .core_wr_en       (core_wr_en),
    .core_done        (core_done),
    .drain_valid      (drain_valid),
    .drain_ready      (drain_ready),
    .drain_record     (drain_record),
    .out_rd_en        (out_rd_en),
    .drain_release    (drain_release),
    .out_leave        (out_leave),
    .frames_inside    (frames_inside),
    .next_buffer      (next_buffer_reg),
    .fill_write_buffer(fill_write_buffer),
    .fill_busy        (fill_busy_reg),
    .fill_buffer      (fill_buffer_reg),
    .wait_busy        (wait_busy_reg),
    .wait_buffer      (wait_buffer_reg),
    .wait_go          (wait_go),
    .decode_busy      (decode_busy_reg),
    .decode_buffer    (decode_buffer_reg),
    .decode_done      (decode_done_reg),
    .decode_record    (decode_record_reg),
    .drain_busy       (drain_busy_reg),
    .drain_buffer     (drain_buffer_reg)
);
