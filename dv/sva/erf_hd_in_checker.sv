// Checker for erf_hd_in: input stream, fill buffer writes, handover and the single syndrome accumulator
`include "erf_hd_defs.vh"

module erf_hd_in_checker #(
    parameter int CIRC = 256
) (
    input logic clk,
    input logic rst,
    input logic enable,
    input logic s_cw_tvalid,
    input logic s_cw_tready,
    input logic s_cw_tuser_first,
    input logic fill_free,
    input logic fill_wr_en,
    input logic fill_start,
    input logic hand_valid,
    input logic hand_ready,
    input logic [`ERF_HD_HAND_W-1:0] hand_record,
    input logic [16*CIRC-1:0] hand_syndrome,
    input logic packet_open,
    input logic ev_dropped,
    input logic ev_length,
    input logic open,
    input logic [2:0] ahead,
    input logic valid_a,
    input logic first_a,
    input logic closes_a,
    input logic exit_a,
    input logic valid_b,
    input logic first_b,
    input logic cl_valid
);

  localparam int IN_BEATS = 9 * CIRC / 16;

  // Checking starts with the first reset, since the block may start from any state.
  logic seen_reset;
  always_ff @(posedge clk) begin
    if (rst) seen_reset <= 1'b1;
    else if (seen_reset !== 1'b1) seen_reset <= 1'b0;
  end
  wire active = (seen_reset === 1'b1) && !rst;

  wire hand_fire = hand_valid && hand_ready;
  wire [`ERF_HD_HAND_W+16*CIRC-1:0] handover = {hand_record, hand_syndrome};
  wire [2:0] classes = {
    hand_record[`ERF_HD_HAND_LENGTH], hand_record[`ERF_HD_HAND_ERASED], hand_record[`ERF_HD_HAND_ALL_ZERO]
  };

  // reset
  assert property (@(posedge clk) rst |-> !s_cw_tready && !hand_valid && !fill_wr_en)
  else $error("erf_hd_in: ready, handover or write in reset");

  assert property (@(posedge clk) disable iff (!active) !$isunknown(
      {s_cw_tready, hand_valid, fill_wr_en, packet_open, ev_dropped, ev_length}
  ))
  else $error("erf_hd_in: control output unknown");

  // ready rules
  assert property (@(posedge clk) disable iff (!active) !enable && !open |-> !s_cw_tready)
  else $error("erf_hd_in: ready while disabled with no packet open");

  assert property (@(posedge clk) disable iff (!active) s_cw_tready && !open |-> fill_free)
  else $error("erf_hd_in: ready for a new packet while no buffer is free");

  // A beat that has been accepted only waits in stage A when it is a flagged beat that ends an open packet, because
  // ready cannot know in advance that such a beat will come.
  assert property (@(posedge clk) disable iff (!active) valid_a && !exit_a |-> first_a && closes_a)
  else $error("erf_hd_in: an accepted beat other than a closing first beat was held");

  assert property (@(posedge clk) disable iff (!active) valid_a && !exit_a |-> !s_cw_tready)
  else $error("erf_hd_in: ready while stage A is held");

  // fill buffer
  assert property (@(posedge clk) disable iff (!active) fill_start |-> fill_free)
  else $error("erf_hd_in: packet started in a buffer that is not free");

  assert property (@(posedge clk) disable iff (!active) fill_wr_en |-> packet_open)
  else $error("erf_hd_in: write with no packet in the input");

  // handover
  assert property (@(posedge clk) disable iff (!active) hand_valid && !hand_ready |=> hand_valid && $stable(handover))
  else $error("erf_hd_in: handover dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!active) hand_ready && !hand_fire |=> hand_ready)
  else $error("erf_hd_in: hand_ready fell before a handover, which the input relies on");

  assert property (@(posedge clk) disable iff (!active) hand_fire |-> !valid_b || first_b)
  else $error("erf_hd_in: handover before the frame's last beat was folded");

  // One accumulator: a packet's first fold finds the frame before it handed over, at the latest in the same cycle.
  assert property (@(posedge clk) disable iff (!active) valid_b && first_b |-> !cl_valid || hand_fire)
  else $error("erf_hd_in: first beat folded over a frame not yet handed over");

  // ended packets waiting for a handover
  assert property (@(posedge clk) disable iff (!active) ahead <= 3'd3)
  else $error("erf_hd_in: more than three ended packets ahead");

  assert property (@(posedge clk) disable iff (!active) hand_fire |-> ahead != 3'd0)
  else $error("erf_hd_in: handover with no ended packet");

  // the record's classes, in order
  assert property (@(posedge clk) disable iff (!active) hand_valid |-> $onehot0(classes))
  else $error("erf_hd_in: more than one class in a handover record");

  assert property (@(posedge clk) disable iff (!active) hand_valid && !hand_record[`ERF_HD_HAND_LENGTH] |->
                   hand_record[`ERF_HD_HAND_BEATS] == IN_BEATS)
  else $error("erf_hd_in: packet of the wrong length handed over without a length error");

  assert property (@(posedge clk) disable iff (!active) hand_valid |-> hand_record[`ERF_HD_HAND_CAP] != '0)
  else $error("erf_hd_in: handover record with a cap of zero");

  // a dropped beat outside a packet carries no flag
  assert property (@(posedge clk) disable iff (!active) s_cw_tvalid && s_cw_tready && !s_cw_tuser_first && !open
                   |=> ##1 ev_dropped)
  else $error("erf_hd_in: beat outside a packet not counted as dropped");

  // cover points: a new packet held back for lack of a free buffer, and a closing first beat held in stage A
  cover property (@(posedge clk) disable iff (!active) enable && !open && s_cw_tvalid && !s_cw_tready && !fill_free);
  cover property (@(posedge clk) disable iff (!active) valid_a && !exit_a);

endmodule

bind erf_hd_in erf_hd_in_checker #(
    .CIRC(CIRC)
) u_erf_hd_in_checker (
    .clk             (clk),
    .rst             (rst),
    .enable          (enable),
    .s_cw_tvalid     (s_cw_tvalid),
    .s_cw_tready     (s_cw_tready),
    .s_cw_tuser_first(s_cw_tuser[0]),
    .fill_free       (fill_free),
    .fill_wr_en      (fill_wr_en),
    .fill_start      (fill_wr_en && fill_wr_word == '0 && fill_wr_bank == 2'd0),
    .hand_valid      (hand_valid),
    .hand_ready      (hand_ready),
    .hand_record     (hand_record),
    .hand_syndrome   (hand_syndrome),
    .packet_open     (packet_open),
    .ev_dropped      (ev_dropped),
    .ev_length       (ev_length),
    .open            (open_reg),
    .ahead           (ahead_reg),
    .valid_a         (valid_a_reg),
    .first_a         (first_a_reg),
    .closes_a        (closes_a_reg),
    .exit_a          (exit),
    .valid_b         (valid_b_reg),
    .first_b         (first_b_reg),
    .cl_valid        (cl_valid_reg)
);
