// Soft-buffer allocator of the flow sequencer.
// Requests wait in arrival order, one entry per context. The request at the head gets all the buffers it asks for at
// once, and only buffers that are free, quiet and not read by a decode. A context that keeps its buffers for the next
// step asks for them again, and that grant comes once all of them are quiet and free of the decoder, outside the
// order, since it takes nothing from anyone. A release hands back every buffer of a context and withdraws its waiting
// request, whose entry is then skipped when it reaches the head.
module erf_flow_alloc (
    clk,
    rst,
    req_valid,
    req_ctx,
    req_gen,
    req_two,
    req_keep,
    release_valid,
    release_ctx,
    buf_quiet,
    dec_buf_active,
    grant_valid,
    grant_ready,
    grant_ctx,
    grant_gen,
    grant_two,
    grant_buf0,
    grant_buf1,
    waiting
);

  `include "erf_defs.vh"

  parameter CONTEXTS = 32;

  localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam G = `ERF_GEN_W;
  localparam NB = `ERF_BUFFERS;
  localparam BW = `ERF_BUF_W;
  localparam GRANT_W = CTX_W + G + 1 + 2 * BW;
  localparam ORDER_DEPTH = CONTEXTS + 1;

  input wire clk;
  input wire rst;
  input wire req_valid;
  input wire [CTX_W-1:0] req_ctx;
  input wire [G-1:0] req_gen;
  input wire req_two;
  input wire req_keep;
  input wire release_valid;
  input wire [CTX_W-1:0] release_ctx;
  input wire [NB-1:0] buf_quiet;
  input wire [NB-1:0] dec_buf_active;
  output wire grant_valid;
  input wire grant_ready;
  output wire [CTX_W-1:0] grant_ctx;
  output wire [G-1:0] grant_gen;
  output wire grant_two;
  output wire [BW-1:0] grant_buf0;
  output wire [BW-1:0] grant_buf1;
  output wire [CONTEXTS-1:0] waiting;

  reg [CONTEXTS-1:0] pending_reg;
  reg [CONTEXTS-1:0] two_reg;
  reg [CONTEXTS-1:0] queued_reg;
  reg [CONTEXTS-1:0] keep_reg;

  // contexts waiting for a grant, for the statistics
  assign waiting = pending_reg | keep_reg;
  reg [G-1:0] gen_reg[0:CONTEXTS-1];
  reg [NB-1:0] owned_reg;
  reg [CTX_W-1:0] owner_reg[0:NB-1];

  wire order_valid;
  wire [CTX_W-1:0] head_ctx;
  wire slot_ready;
  // queue room and counts are watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire order_ready;
  wire [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  wire [$clog2(NB+1)-1:0] slot_count;
  wire [CONTEXTS-1:0] keep_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [NB-1:0] avail;
  reg [BW-1:0] first_buf;
  reg [BW-1:0] second_buf;
  reg first_found;
  reg second_found;
  integer b;

  // buffers that can be handed out
  always @* begin
    avail = ~owned_reg & buf_quiet & ~dec_buf_active;
    first_found = 1'b0;
    second_found = 1'b0;
    first_buf = {BW{1'b0}};
    second_buf = {BW{1'b0}};
    for (b = 0; b < NB; b = b + 1) begin
      if (avail[b] && first_found && !second_found) begin
        second_buf   = b[BW-1:0];
        second_found = 1'b1;
      end
      if (avail[b] && !first_found) begin
        first_buf   = b[BW-1:0];
        first_found = 1'b1;
      end
    end
  end

  // head of the request order
  // The head context is also kept one-hot beside the queue's head register, so the head's request bits are an AND-OR
  // of flops with no decode in front of the pop.
  reg [CONTEXTS-1:0] head_onehot_reg;
  wire head_pending = |(head_onehot_reg & pending_reg);
  wire head_two = |(head_onehot_reg & two_reg);
  wire req_queued;

  erf_ctx_sel #(
      .COUNT(CONTEXTS),
      .WIDTH(1)
  ) u_req_queued (
      .index (req_ctx),
      .fields(queued_reg),
      .field (req_queued)
  );

  wire head_released = release_valid && (release_ctx == head_ctx);
  wire enough = head_two ? second_found : first_found;
  wire grant_fire = order_valid && head_pending && !head_released && enough && slot_ready;
  wire skip_fire = order_valid && !head_pending;
  wire order_pop = grant_fire || skip_fire;
  wire new_req = req_valid && !req_keep;

  // The push is worked out for both values of the pop, so the pop only drives the last mux.
  wire req_is_head = head_ctx == req_ctx;
  wire push_on_pop = new_req && (!req_queued || req_is_head);
  wire push_on_hold = new_req && !req_queued;
  wire order_push = order_pop ? push_on_pop : push_on_hold;

  // kept buffers
  // The check is registered to keep the comparators off the grant path, which is safe because a kept buffer that is
  // quiet in one cycle stays quiet in the next. A waiting context starts no read or decode, its kept request comes no
  // earlier than the generation step that makes its older reads stale, and buf_quiet covers a beat as soon as it
  // leaves the intake.
  reg [NB-1:0] busy;
  reg [CONTEXTS-1:0] keep_blocked;
  reg [CONTEXTS-1:0] keep_ready_reg;
  integer c;

  always @* begin
    busy = owned_reg & ~(buf_quiet & ~dec_buf_active);
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      keep_blocked[c] = 1'b0;
      for (b = 0; b < NB; b = b + 1) begin
        if (busy[b] && (owner_reg[b] == c[CTX_W-1:0])) begin
          keep_blocked[c] = 1'b1;
        end
      end
    end
  end

  wire [CTX_W-1:0] keep_ctx;
  wire keep_any;
  wire keep_fire = keep_any && !grant_fire && slot_ready;

  erf_rr_arb #(
      .N(CONTEXTS)
  ) u_keep_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (keep_ready_reg & keep_reg),
      .accept     (keep_fire),
      .grant      (keep_grant),
      .grant_index(keep_ctx),
      .grant_valid(keep_any)
  );

  wire [CTX_W-1:0] slot_ctx = grant_fire ? head_ctx : keep_ctx;
  reg [G-1:0] head_gen;
  reg [G-1:0] keep_gen;
  integer entry;

  always @* begin
    head_gen = {G{1'b0}};
    keep_gen = {G{1'b0}};
    for (entry = 0; entry < CONTEXTS; entry = entry + 1) begin
      head_gen = head_gen | ({G{head_onehot_reg[entry]}} & gen_reg[entry]);
      keep_gen = keep_gen | ({G{keep_ctx == entry[CTX_W-1:0]}} & gen_reg[entry]);
    end
  end

  wire [G-1:0] slot_gen = grant_fire ? head_gen : keep_gen;
  wire slot_two = grant_fire && head_two;

  // request order
  // The head of the order sits in a register, so the head context comes from a flop. A request that finds the order
  // empty, or only its popped head, goes straight to the head register, which keeps the latency of a plain FIFO.
  wire [CTX_W-1:0] order_next;

  erf_flow_queue #(
      .WIDTH(CTX_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk    (clk),
      .rst    (rst),
      .s_valid(order_push),
      .s_ready(order_ready),
      .s_data (req_ctx),
      .m_valid(order_valid),
      .m_ready(order_pop),
      .m_data (head_ctx),
      .m_next (order_next),
      .count  (order_count)
  );

  // grants to the engine
  // The grant queue has a head register in the same way and holds one grant per buffer. Only the context and
  // generation, which the event selection checks, sit in the head register.
  wire grant_push = grant_fire || keep_fire;
  wire [GRANT_W-1:0] grant_in_data = {slot_ctx, slot_gen, slot_two, first_buf, second_buf};
  wire [GRANT_W-1:0] grant_head;
  wire [CTX_W+G-1:0] unused_grant_next;

  erf_flow_queue #(
      .WIDTH     (GRANT_W),
      .DEPTH     (NB),
      .HEAD_WIDTH(CTX_W + G)
  ) u_grants (
      .clk    (clk),
      .rst    (rst),
      .s_valid(grant_push),
      .s_ready(slot_ready),
      .s_data (grant_in_data),
      .m_valid(grant_valid),
      .m_ready(grant_ready),
      .m_data (grant_head),
      .m_next (unused_grant_next),
      .count  (slot_count)
  );

  assign {grant_ctx, grant_gen, grant_two, grant_buf0, grant_buf1} = grant_head;

  // one-hot head, loaded whenever the queue loads its head register
  wire order_head_free = !order_valid || order_pop;
  integer slot;

  always @(posedge clk) begin
    if (order_head_free) begin
      for (slot = 0; slot < CONTEXTS; slot = slot + 1) begin
        head_onehot_reg[slot] <= order_next == slot[CTX_W-1:0];
      end
    end
  end

  // per-context requests
  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= {CONTEXTS{1'b0}};
      queued_reg  <= {CONTEXTS{1'b0}};
      keep_reg    <= {CONTEXTS{1'b0}};
      keep_ready_reg <= {CONTEXTS{1'b0}};
    end else begin
      keep_ready_reg <= keep_reg & ~keep_blocked;
      if (keep_fire) begin
        keep_reg[keep_ctx] <= 1'b0;
      end
      if (order_pop) begin
        queued_reg[head_ctx] <= 1'b0;
      end
      if (grant_fire) begin
        pending_reg[head_ctx] <= 1'b0;
      end
      if (release_valid) begin
        pending_reg[release_ctx] <= 1'b0;
        keep_reg[release_ctx] <= 1'b0;
      end
      if (order_push) begin
        queued_reg[req_ctx] <= 1'b1;
      end
      if (new_req) begin
        pending_reg[req_ctx] <= 1'b1;
      end
      if (req_valid && req_keep) begin
        keep_reg[req_ctx] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (req_valid) begin
      gen_reg[req_ctx] <= req_gen;
      two_reg[req_ctx] <= req_two;
    end
  end

  // ownership
  always @(posedge clk) begin
    if (rst) begin
      owned_reg <= {NB{1'b0}};
    end else begin
      for (b = 0; b < NB; b = b + 1) begin
        if (release_valid && owned_reg[b] && (owner_reg[b] == release_ctx)) begin
          owned_reg[b] <= 1'b0;
        end
      end
      if (grant_fire) begin
        owned_reg[first_buf] <= 1'b1;
        if (head_two) begin
          owned_reg[second_buf] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (grant_fire) begin
      owner_reg[first_buf] <= head_ctx;
      if (head_two) begin
        owner_reg[second_buf] <= head_ctx;
      end
    end
  end

endmodule
