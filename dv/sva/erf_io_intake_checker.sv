// Checker for erf_intake, bound to every instance

`include "erf_defs.vh"

module erf_io_intake_checker #(
    parameter int CIRC = 256,
    parameter int CONTEXTS = 32,
    parameter int CTX_W = 5
) (
    input logic clk,
    input logic rst,
    input logic s_rdat_tvalid,
    input logic s_rdat_tready,
    input logic s_rdat_tlast,
    input logic [CONTEXTS*`ERF_GEN_W-1:0] ctx_gen,
    input logic err_stale_tag,
    input logic rd_done_valid,
    input logic rsp_drop_valid,
    input logic response_end,
    input logic [CTX_W-1:0] rd_done_ctx,
    input logic [`ERF_GEN_W-1:0] rd_done_gen,
    input logic [4:0] rd_done_index,
    input logic fa_valid,
    input logic [7:0] fa_word,
    input logic fa_half,
    input logic [CTX_W-1:0] fa_ctx,
    input logic [`ERF_GEN_W-1:0] fa_gen,
    input logic tag_release_valid,
    input logic tag_release_busy,
    input logic [CTX_W-1:0] pkt_ctx_reg,
    input logic [`ERF_GEN_W-1:0] pkt_gen_reg,
    input logic [4:0] pkt_index_reg
);

  localparam int GEN_W = `ERF_GEN_W;
  localparam int BEATS = 144 * CIRC / 128;
  localparam int DONE_DELAY = 4;

  logic seen_reset;
  always_ff @(posedge clk) begin
    if (rst) seen_reset <= 1'b1;
    else if (seen_reset !== 1'b1) seen_reset <= 1'b0;
  end
  wire  active = (seen_reset === 1'b1) && !rst;

  logic rst_past;
  always_ff @(posedge clk) rst_past <= rst;

  // never backpressured
  assert property (@(posedge clk) rst |-> !s_rdat_tready)
  else $error("erf_intake: s_rdat_tready high in reset");

  assert property (@(posedge clk) disable iff (seen_reset !== 1'b1) !rst |-> s_rdat_tready)
  else $error("erf_intake: s_rdat_tready low outside reset");

  assert property (@(posedge clk) disable iff (!active) !$isunknown(
      {rd_done_valid, rsp_drop_valid, fa_valid, err_stale_tag, tag_release_valid}
  ))
  else $error("erf_intake: control output unknown");

  // read-done events
  // A release of a busy tag whose generation is still current is the end of a live response, and exactly that gives
  // one read-done event a fixed number of cycles later. Generations only move forward, so the check at the last beat
  // also covers a generation that moved earlier in the response.
  wire live_end = tag_release_valid && tag_release_busy && (ctx_gen[pkt_ctx_reg*GEN_W+:GEN_W] == pkt_gen_reg);

  logic [DONE_DELAY-1:0] live_pipe;
  logic [CTX_W-1:0] ctx_pipe[DONE_DELAY];
  logic [GEN_W-1:0] gen_pipe[DONE_DELAY];
  logic [4:0] index_pipe[DONE_DELAY];
  always_ff @(posedge clk) begin
    if (rst) begin
      live_pipe <= '0;
    end else begin
      live_pipe <= {live_pipe[DONE_DELAY-2:0], live_end};
    end
    ctx_pipe[0]   <= pkt_ctx_reg;
    gen_pipe[0]   <= pkt_gen_reg;
    index_pipe[0] <= pkt_index_reg;
    for (int d = 1; d < DONE_DELAY; d++) begin
      ctx_pipe[d]   <= ctx_pipe[d-1];
      gen_pipe[d]   <= gen_pipe[d-1];
      index_pipe[d] <= index_pipe[d-1];
    end
  end

  assert property (@(posedge clk) disable iff (!active) rd_done_valid == live_pipe[DONE_DELAY-1])
  else $error("erf_intake: read-done %b where a live response end gives %b", rd_done_valid, live_pipe[DONE_DELAY-1]);

  assert property (@(posedge clk) disable iff (!active)
      rd_done_valid |-> rd_done_ctx == ctx_pipe[DONE_DELAY-1] && rd_done_gen == gen_pipe[DONE_DELAY-1]
          && rd_done_index == index_pipe[DONE_DELAY-1])
  else $error("erf_intake: read-done fields differ from the released tag");

  // drops
  // Every response that ends without a live release is dropped in the next cycle, so each response ends as exactly
  // one read-done event or one drop.
  logic drop_due;
  always_ff @(posedge clk) begin
    if (rst) begin
      drop_due <= 1'b0;
    end else begin
      drop_due <= response_end && !live_end;
    end
  end

  assert property (@(posedge clk) disable iff (!active) rsp_drop_valid == drop_due)
  else $error("erf_intake: drop %b where the response end gives %b", rsp_drop_valid, drop_due);

  // stale tags
  // A response that ends without freeing a busy tag had a free or quarantined tag, and exactly such a response raises
  // one stale-tag pulse, one cycle after its first beat was checked. So pulses and these ends alternate.
  wire stale_end = response_end && !(tag_release_valid && tag_release_busy);
  logic stale_end_past;
  logic stale_open;
  always_ff @(posedge clk) begin
    if (rst) begin
      stale_end_past <= 1'b0;
      stale_open <= 1'b0;
    end else begin
      stale_end_past <= stale_end;
      stale_open <= stale_open ^ err_stale_tag ^ stale_end_past;
    end
  end

  assert property (@(posedge clk) disable iff (!active) err_stale_tag |-> !stale_open)
  else $error("erf_intake: stale-tag pulse while an earlier stale response is still open");

  assert property (@(posedge clk) disable iff (!active) stale_end_past |-> stale_open || err_stale_tag)
  else $error("erf_intake: response with a free or quarantined tag ended without a stale-tag pulse");

  // soft-assembler beats carry a generation that was current one cycle earlier
  logic [CONTEXTS*GEN_W-1:0] ctx_gen_past;
  always_ff @(posedge clk) ctx_gen_past <= ctx_gen;

  assert property (@(posedge clk) disable iff (!active || rst_past)
      fa_valid |-> ctx_gen_past[fa_ctx*GEN_W+:GEN_W] == fa_gen)
  else $error("erf_intake: beat of a stale generation passed to the soft assembler");

  assert property (@(posedge clk) disable iff (!active) fa_valid |-> {fa_word, fa_half} < BEATS)
  else $error("erf_intake: beat %0d past the page", {fa_word, fa_half});

  // soft-assembler beats of one response come in order
  logic [8:0] next_beat_reg;
  always_ff @(posedge clk) begin
    if (rst) next_beat_reg <= '0;
    else if (fa_valid) next_beat_reg <= {fa_word, fa_half} + 1'b1;
  end

  assert property (@(posedge clk) disable iff (!active)
      fa_valid && {fa_word, fa_half} != '0 |-> {fa_word, fa_half} == next_beat_reg)
  else $error("erf_intake: beat %0d out of order", {fa_word, fa_half});

endmodule

bind erf_intake erf_io_intake_checker #(
    .CIRC    (CIRC),
    .CONTEXTS(CONTEXTS),
    .CTX_W   (CTX_W)
) u_erf_io_intake_checker (
    .clk              (clk),
    .rst              (rst),
    .s_rdat_tvalid    (s_rdat_tvalid),
    .s_rdat_tready    (s_rdat_tready),
    .s_rdat_tlast     (s_rdat_tlast),
    .ctx_gen          (ctx_gen),
    .err_stale_tag    (err_stale_tag),
    .rd_done_valid    (rd_done_valid),
    .rsp_drop_valid   (rsp_drop_valid),
    .response_end     (response_end),
    .rd_done_ctx      (rd_done_ctx),
    .rd_done_gen      (rd_done_gen),
    .rd_done_index    (rd_done_index),
    .fa_valid         (fa_valid),
    .fa_word          (fa_word),
    .fa_half          (fa_half),
    .fa_ctx           (fa_ctx),
    .fa_gen           (fa_gen),
    .tag_release_valid(tag_release_valid),
    .tag_release_busy (tag_release_busy),
    .pkt_ctx_reg      (pkt_ctx_reg),
    .pkt_gen_reg      (pkt_gen_reg),
    .pkt_index_reg    (pkt_index_reg)
);
