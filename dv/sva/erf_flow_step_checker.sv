// Checker for the reading steps of erf_flow_seq: read counts, extension around the held center, fill or decode
`include "erf_flow_defs.vh"

module erf_flow_step_checker #(
    parameter int CONTEXTS = 32,
    parameter int CTX_W = 5,
    parameter int NB = 4
) (
    input logic clk,
    input logic rst,
    input logic p3_live,
    input logic [3:0] p3_type,
    input logic [CTX_W-1:0] p3_ctx,
    input logic gen_inc,
    input logic [CTX_W-1:0] gen_inc_ctx,
    input logic rg_valid,
    input logic [CTX_W-1:0] rg_ctx,
    input logic [1:0] rg_series,
    input logic [4:0] rg_first,
    input logic [4:0] rg_count,
    input logic [7:0] rg_delta,
    input logic [31:0] rg_offsets,
    input logic [1:0] rg_buf,
    input logic [1:0] rg_fold,
    input logic [5:0] step_full,
    input logic [63:0] step_word,
    input logic buf_setup_valid,
    input logic [1:0] buf_setup_buf,
    input logic buf_setup_clear,
    input logic [CTX_W-1:0] setup_ctx,
    input logic dc_push,
    input logic [CTX_W-1:0] dc_push_ctx,
    input logic [1:0] dc_push_buf,
    input logic [1:0] dc_push_nbuf,
    input logic [4:0] push_arrivals,
    input logic [4:0] push_expected,
    input logic [CONTEXTS-1:0] dc_queued,
    input logic [NB-1:0] dec_buf_active
);

  localparam logic [1:0] SERIES_SOFT = 2'd1;
  localparam logic [1:0] SERIES_SWEEP = 2'd2;
  localparam logic [1:0] FOLD_SWEEP = 2'd2;
  localparam logic [1:0] FOLD_MEMBER = 2'd3;

  int posted[CONTEXTS];
  logic [2:0] step_reads;
  logic p4_live;
  logic [3:0] p4_type;
  logic [CTX_W-1:0] p4_ctx;
  logic step_start;
  logic push_after_reads;

  // the engine's stage 4, seen one cycle after stage 3
  always_ff @(posedge clk) begin
    p4_live <= !rst && p3_live;
    p4_type <= p3_type;
    p4_ctx  <= p3_ctx;
  end

  assign step_reads = step_word[25:23];
  assign step_start = p4_live && (p4_type == `ERF_EV_JOB || p4_type == `ERF_EV_STEP);
  assign push_after_reads = p4_type == `ERF_EV_RD_DONE;
  logic [31:0] center[NB];
  logic [7:0] delta[NB];
  int folded[NB];
  logic cleared[NB];
  logic fills;
  logic member;

  assign fills  = rg_valid && (rg_fold != FOLD_SWEEP);
  assign member = rg_fold == FOLD_MEMBER;

  // reads posted in the running step, counted again after a rerun
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < CONTEXTS; c++) posted[c] <= 0;
    end else begin
      if (rg_valid && rg_fold != FOLD_MEMBER) posted[rg_ctx] <= posted[rg_ctx] + int'(rg_count);
      if (gen_inc) posted[gen_inc_ctx] <= 0;
      if (step_start) posted[p4_ctx] <= 0;
    end
  end

  // Stripe member reads are bounded per member by the rebuild checker, so only the other steps are counted here.
  assert property (@(posedge clk) disable iff (rst)
                   rg_valid && rg_fold != FOLD_MEMBER |-> posted[rg_ctx] + int'(rg_count) <= int'(step_full))
  else
    $error("erf_flow_seq: context %0d posts %0d reads in a step of %0d", rg_ctx, posted[rg_ctx] + rg_count, step_full);

  assert property (@(posedge clk) disable iff (rst)
                   rg_valid && rg_series == SERIES_SOFT |-> int'(rg_first) + int'(rg_count) <= int'(step_reads))
  else $error("erf_flow_seq: soft reads %0d to %0d of a %0d-read step", rg_first, rg_first + rg_count, step_reads);

  assert property (@(posedge clk) disable iff (rst)
                   rg_valid && rg_series == SERIES_SWEEP |-> rg_count == 5'd16 && rg_offsets[31:8] == 24'd0)
  else $error("erf_flow_seq: sweep group of %0d senses with offsets %h", rg_count, rg_offsets);

  // Each buffer's reads are shadowed here: the center and delta of its series and how many reads it holds.
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int b = 0; b < NB; b++) begin
        folded[b]  <= 0;
        cleared[b] <= 1'b1;
      end
    end else begin
      if (buf_setup_valid && buf_setup_clear) begin
        folded[buf_setup_buf]  <= 0;
        cleared[buf_setup_buf] <= 1'b1;
      end
      if (fills) begin
        cleared[rg_buf] <= 1'b0;
        folded[rg_buf]  <= member ? int'(rg_count) : int'(rg_first) + int'(rg_count);
        delta[rg_buf]   <= rg_delta;
        if (rg_first == 5'd0 || member) begin
          center[rg_buf] <= rg_offsets;
        end
      end
    end
  end

  // A member group's first field names its landing slot, not a read of a series. A lone slot 1 member is posted
  // onto the buffer its own setup clears in the same cycle, so member groups are left out of the extension check.
  assert property (@(posedge clk) disable iff (rst)
                   fills && !member && rg_first != 5'd0 |-> !(buf_setup_valid && buf_setup_clear && buf_setup_buf == rg_buf) &&
                   !cleared[rg_buf] && folded[rg_buf] == int'(rg_first) && center[rg_buf] == rg_offsets &&
                   (rg_first == 5'd1 || delta[rg_buf] == rg_delta))
  else
    $error(
        "erf_flow_seq: buffer %0d extended from read %0d away from its center (%h, %0d reads, cleared %0d, now %h)",
        $sampled(rg_buf),
        $sampled(rg_first),
        $sampled(center[rg_buf]),
        $sampled(folded[rg_buf]),
        $sampled(cleared[rg_buf]),
        $sampled(rg_offsets)
    );

  // buffers of each context's queued decode
  logic [1:0] queued_buf[CONTEXTS];
  logic [1:0] queued_nbuf[CONTEXTS];
  always_ff @(posedge clk) begin
    if (dc_push) begin
      queued_buf[dc_push_ctx]  <= dc_push_buf;
      queued_nbuf[dc_push_ctx] <= dc_push_nbuf;
    end
  end

  function automatic logic queued_on(logic [CTX_W-1:0] ctx, logic [1:0] buffer);
    return dc_queued[ctx] && (queued_buf[ctx] == buffer || queued_nbuf[ctx] == buffer);
  endfunction

  // A buffer is filled or decoded, never both. A rebuild reads one landing buffer while the other one's member
  // waits for the decoder, so the check is per buffer.
  assert property (@(posedge clk) disable iff (rst) fills |-> !queued_on(rg_ctx, rg_buf) && !dec_buf_active[rg_buf])
  else $error("erf_flow_seq: reads posted to buffer %0d while it waits for or is in a decode", rg_buf);

  assert property (@(posedge clk) disable iff (rst)
                   buf_setup_valid |-> !queued_on(setup_ctx, buf_setup_buf) && !dec_buf_active[buf_setup_buf])
  else $error("erf_flow_seq: buffer %0d set up while it waits for or is in a decode", buf_setup_buf);

  // a landing buffer read while another buffer is in the decoder
  cover property (@(posedge clk) disable iff (rst) fills && member && (dec_buf_active & ~(NB'(1) << rg_buf)) != '0);

  assert property (@(posedge clk) disable iff (rst) dc_push && push_after_reads |-> push_arrivals == push_expected)
  else $error("erf_flow_seq: decode of context %0d queued with %0d of %0d reads in", dc_push_ctx, push_arrivals,
              push_expected);

  assert property (@(posedge clk) disable iff (rst) dc_push |-> !dc_queued[dc_push_ctx])
  else $error("erf_flow_seq: second decode of context %0d queued", dc_push_ctx);

  cover property (@(posedge clk) disable iff (rst) fills && rg_series == SERIES_SOFT && rg_first != 5'd0);

  cover property (@(posedge clk) disable iff (rst) rg_valid && rg_series == SERIES_SWEEP);

endmodule

bind erf_flow_seq erf_flow_step_checker #(
    .CONTEXTS(CONTEXTS),
    .CTX_W   (CTX_W),
    .NB      (NB)
) u_erf_flow_step_checker (
    .clk             (clk),
    .rst             (rst),
    .p3_live         (u_engine.p3_valid && !u_engine.p3_ghost),
    .p3_type         (u_engine.p3_type),
    .p3_ctx          (u_engine.p3_ctx),
    .gen_inc         (act_valid && act_gen_inc),
    .gen_inc_ctx     (act_ctx),
    .rg_valid        (rg_valid),
    .rg_ctx          (rg_ctx),
    .rg_series       (rg_series),
    .rg_first        (rg_first),
    .rg_count        (rg_count),
    .rg_delta        (rg_delta),
    .rg_offsets      (rg_offsets),
    .rg_buf          (rg_buf),
    .rg_fold         (rg_fold),
    .step_full       (u_engine.p4_rec[`ERF_FREC_FULL]),
    .step_word       (u_engine.p4_rec[`ERF_FREC_STEP_WORD]),
    .buf_setup_valid (buf_setup_valid),
    .buf_setup_buf   (buf_setup_buf),
    .buf_setup_clear (buf_setup_clear),
    .setup_ctx       (u_engine.p4_ctx),
    .dc_push         (u_engine.dc_push),
    .dc_push_ctx     (u_engine.dc_push_ctx),
    .dc_push_buf     (u_engine.u_act.p4_decode_buf),
    .dc_push_nbuf    (u_engine.u_act.p4_decode_nbuf),
    .push_arrivals   (u_engine.p4_rec[`ERF_FREC_ARRIVALS]),
    .push_expected   (u_engine.p4_rec[`ERF_FREC_EXPECTED]),
    .dc_queued       (u_contexts.dc_queued_reg),
    .dec_buf_active  (dec_buf_active)
);
