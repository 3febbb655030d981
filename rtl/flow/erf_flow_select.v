// Event queues and event selection of the flow sequencer.
// Each cycle one event enters the step engine. Kills come first, then completions, then the other queues in
// round-robin order. A queue head of a context that has an event in the engine waits, and a head with an old
// generation is dropped at once, except a stale decode result that holds an output slot, which still goes through
// the engine so that the slot is handed back through the DRAM writer.
module erf_flow_select (
    clk,
    rst,
    ctx_gen,
    ctx_started,
    ctx_ended,
    committed,
    kill_pending,
    kill_abort,
    cpl_pending,
    cpl_room,
    job_valid,
    job_ready,
    job_ctx,
    job_data,
    grant_valid,
    grant_ready,
    grant_ctx,
    grant_gen,
    grant_two,
    grant_buf0,
    grant_buf1,
    rd_done_valid,
    rd_done_ctx,
    rd_done_gen,
    rd_done_status,
    rd_done_slot,
    budget_cut_valid,
    budget_cut_ctx,
    budget_cut_gen,
    dd_valid,
    dd_ready,
    dd_ctx,
    dd_gen,
    dd_converged,
    dd_crc_ok,
    dd_early,
    dd_iters,
    dd_weight,
    dd_cnt01,
    dd_cnt10,
    dd_slot,
    dd_folded,
    bias_rsp_valid,
    bias_rsp_ctx,
    bias_rsp_gen,
    bias_rsp_offsets,
    fit_rsp_valid,
    fit_rsp_ctx,
    fit_rsp_gen,
    fit_rsp_offset,
    fit_rsp_edge,
    llr_rsp_valid,
    llr_rsp_ctx,
    llr_rsp_gen,
    wr_done_valid,
    wr_done_ctx,
    wr_done_gen,
    wr_done_ok,
    raid_ev_valid,
    raid_ev_ctx,
    raid_ev_gen,
    raid_ev_data,
    step_push,
    step_ctx,
    step_gen,
    step_prog,
    step_index,
    unlock_valid,
    unlock_ctx,
    ctx_lock,
    ev_valid,
    ev_type,
    ev_ctx,
    ev_gen,
    ev_ghost,
    ev_job,
    ev_rd_status,
    ev_rd_slot,
    ev_dd_converged,
    ev_dd_crc_ok,
    ev_dd_early,
    ev_dd_iters,
    ev_dd_weight,
    ev_dd_cnt01,
    ev_dd_cnt10,
    ev_dd_slot,
    ev_dd_folded,
    ev_bias_offsets,
    ev_wr_ok,
    ev_grant_two,
    ev_grant_buf0,
    ev_grant_buf1,
    ev_step_prog,
    ev_step_index,
    ev_kill_abort,
    ev_fit_offset,
    ev_fit_edge,
    ev_raid,
    rd_stale_valid
);

  `include "erf_defs.vh"
  `include "erf_flow_defs.vh"

  parameter CONTEXTS = 32;

  localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam G = `ERF_GEN_W;
  localparam CG = CTX_W + G;
  localparam RD_DEPTH = `ERF_TAGS;
  localparam DD_DEPTH = 2;
  localparam WR_DONE_DEPTH = 4;

  localparam SOURCES = 11;
  localparam [3:0] SRC_JOB = 4'd0;
  localparam [3:0] SRC_GRANT = 4'd1;
  localparam [3:0] SRC_RD = 4'd2;
  localparam [3:0] SRC_CUT = 4'd3;
  localparam [3:0] SRC_DD = 4'd4;
  localparam [3:0] SRC_BIAS = 4'd5;
  localparam [3:0] SRC_WR = 4'd6;
  localparam [3:0] SRC_STEP = 4'd7;
  localparam [3:0] SRC_FIT = 4'd8;
  localparam [3:0] SRC_LLR = 4'd9;
  localparam [3:0] SRC_RAID = 4'd10;

  localparam RD_W = CG + `ERF_RDONE_W + 1;
  localparam DD_W = CG + 3 + `ERF_ITER_W + `ERF_WEIGHT_W + 2 * `ERF_COUNT_W + 2;
  localparam RAID_W = CG + `ERF_FRAID_W;
  localparam BIAS_W = CG + `ERF_OFFSETS_W;
  localparam WR_W = CG + 1;
  localparam STEP_W = CG + `ERF_PROG_W + `ERF_STEP_W;
  localparam FIT_W = CG + `ERF_OFFSET_W + 1;

  input wire clk;
  input wire rst;
  input wire [CONTEXTS*G-1:0] ctx_gen;
  input wire [CONTEXTS-1:0] ctx_started;
  input wire [CONTEXTS-1:0] ctx_ended;
  input wire [CONTEXTS-1:0] committed;
  input wire [CONTEXTS-1:0] kill_pending;
  input wire [CONTEXTS-1:0] kill_abort;
  input wire [CONTEXTS-1:0] cpl_pending;
  input wire cpl_room;
  input wire job_valid;
  output wire job_ready;
  input wire [CTX_W-1:0] job_ctx;
  input wire [`ERF_FJOB_W-1:0] job_data;
  input wire grant_valid;
  output wire grant_ready;
  input wire [CTX_W-1:0] grant_ctx;
  input wire [G-1:0] grant_gen;
  input wire grant_two;
  input wire [`ERF_BUF_W-1:0] grant_buf0;
  input wire [`ERF_BUF_W-1:0] grant_buf1;
  input wire rd_done_valid;
  input wire [CTX_W-1:0] rd_done_ctx;
  input wire [G-1:0] rd_done_gen;
  input wire [`ERF_RDONE_W-1:0] rd_done_status;
  input wire rd_done_slot;
  input wire budget_cut_valid;
  input wire [CTX_W-1:0] budget_cut_ctx;
  input wire [G-1:0] budget_cut_gen;
  input wire dd_valid;
  output wire dd_ready;
  input wire [CTX_W-1:0] dd_ctx;
  input wire [G-1:0] dd_gen;
  input wire dd_converged;
  input wire dd_crc_ok;
  input wire dd_early;
  input wire [`ERF_ITER_W-1:0] dd_iters;
  input wire [`ERF_WEIGHT_W-1:0] dd_weight;
  input wire [`ERF_COUNT_W-1:0] dd_cnt01;
  input wire [`ERF_COUNT_W-1:0] dd_cnt10;
  input wire dd_slot;
  input wire dd_folded;
  input wire bias_rsp_valid;
  input wire [CTX_W-1:0] bias_rsp_ctx;
  input wire [G-1:0] bias_rsp_gen;
  input wire [`ERF_OFFSETS_W-1:0] bias_rsp_offsets;
  input wire fit_rsp_valid;
  input wire [CTX_W-1:0] fit_rsp_ctx;
  input wire [G-1:0] fit_rsp_gen;
  input wire [`ERF_OFFSET_W-1:0] fit_rsp_offset;
  input wire fit_rsp_edge;
  input wire llr_rsp_valid;
  input wire [CTX_W-1:0] llr_rsp_ctx;
  input wire [G-1:0] llr_rsp_gen;
  input wire wr_done_valid;
  input wire [CTX_W-1:0] wr_done_ctx;
  input wire [G-1:0] wr_done_gen;
  input wire wr_done_ok;
  input wire raid_ev_valid;
  input wire [CTX_W-1:0] raid_ev_ctx;
  input wire [G-1:0] raid_ev_gen;
  input wire [`ERF_FRAID_W-1:0] raid_ev_data;
  input wire step_push;
  input wire [CTX_W-1:0] step_ctx;
  input wire [G-1:0] step_gen;
  input wire [`ERF_PROG_W-1:0] step_prog;
  input wire [`ERF_STEP_W-1:0] step_index;
  input wire unlock_valid;
  input wire [CTX_W-1:0] unlock_ctx;
  output wire [CONTEXTS-1:0] ctx_lock;
  output reg ev_valid;
  output reg [`ERF_EV_W-1:0] ev_type;
  output reg [CTX_W-1:0] ev_ctx;
  output reg [G-1:0] ev_gen;
  output reg ev_ghost;
  output reg [`ERF_FJOB_W-1:0] ev_job;
  output reg [`ERF_RDONE_W-1:0] ev_rd_status;
  output reg ev_rd_slot;
  output reg ev_dd_converged;
  output reg ev_dd_crc_ok;
  output reg ev_dd_early;
  output reg [`ERF_ITER_W-1:0] ev_dd_iters;
  output reg [`ERF_WEIGHT_W-1:0] ev_dd_weight;
  output reg [`ERF_COUNT_W-1:0] ev_dd_cnt01;
  output reg [`ERF_COUNT_W-1:0] ev_dd_cnt10;
  output reg ev_dd_slot;
  output reg ev_dd_folded;
  output reg [`ERF_OFFSETS_W-1:0] ev_bias_offsets;
  output reg ev_wr_ok;
  output reg ev_grant_two;
  output reg [`ERF_BUF_W-1:0] ev_grant_buf0;
  output reg [`ERF_BUF_W-1:0] ev_grant_buf1;
  output reg [`ERF_PROG_W-1:0] ev_step_prog;
  output reg [`ERF_STEP_W-1:0] ev_step_index;
  output reg ev_kill_abort;
  output reg [`ERF_OFFSET_W-1:0] ev_fit_offset;
  output reg ev_fit_edge;
  output reg [`ERF_FRAID_W-1:0] ev_raid;
  output reg rd_stale_valid;

  reg [CONTEXTS-1:0] lock_reg;

  // event queues
  // Each queue keeps its head in a register, so the head context and generation come from flops and the lock and
  // generation checks start early in the cycle. An event that finds the queue empty, or only its popped head, goes
  // straight to the head register and can be selected in the cycle after it arrives.
  localparam QUEUES = 9;
  localparam Q_RD = 0;
  localparam Q_CUT = 1;
  localparam Q_DD = 2;
  localparam Q_BIAS = 3;
  localparam Q_WR = 4;
  localparam Q_STEP = 5;
  localparam Q_FIT = 6;
  localparam Q_LLR = 7;
  localparam Q_RAID = 8;
  localparam QUEUE_BITS = RD_W + CG + DD_W + BIAS_W + WR_W + STEP_W + FIT_W + CG + RAID_W;

  function integer queue_width;
    input integer index;
    begin
      case (index)
        Q_RD: queue_width = RD_W;
        Q_DD: queue_width = DD_W;
        Q_BIAS: queue_width = BIAS_W;
        Q_WR: queue_width = WR_W;
        Q_STEP: queue_width = STEP_W;
        Q_FIT: queue_width = FIT_W;
        Q_RAID: queue_width = RAID_W;
        default: queue_width = CG;
      endcase
    end
  endfunction

  // Entries per queue, head included. The decode queue holds DD_DEPTH, so dd_ready falls at the same count as
  // before, and every other queue has one entry more than its nominal depth.
  function integer queue_depth;
    input integer index;
    begin
      case (index)
        Q_RD: queue_depth = RD_DEPTH + 1;
        Q_DD: queue_depth = DD_DEPTH;
        Q_WR: queue_depth = WR_DONE_DEPTH + 1;
        default: queue_depth = CONTEXTS + 1;
      endcase
    end
  endfunction

  // Bits of each queue word kept in its head register: the context and generation, and for the decode queue also
  // the converged and CRC flags that decide whether a stale result holds a slot. The rest is read from the ring.
  function integer queue_head_width;
    input integer index;
    begin
      case (index)
        Q_DD: queue_head_width = CG + 2;
        default: queue_head_width = CG;
      endcase
    end
  endfunction

  // offset of a queue's word, or with head_fields set, of its head fields in the next-head vector
  function integer queue_offset;
    input integer index;
    input integer head_fields;
    integer i;
    begin
      queue_offset = 0;
      for (i = 0; i < index; i = i + 1) begin
        queue_offset = queue_offset + ((head_fields != 0) ? queue_head_width(i) : queue_width(i));
      end
    end
  endfunction

  localparam NEXT_BITS = queue_offset(QUEUES, 1);

  wire [QUEUES-1:0] queue_in_valid = {
    raid_ev_valid,
    llr_rsp_valid,
    fit_rsp_valid,
    step_push,
    wr_done_valid,
    bias_rsp_valid,
    dd_valid,
    budget_cut_valid,
    rd_done_valid
  };
  wire [QUEUE_BITS-1:0] queue_in_data = {
    raid_ev_ctx,
    raid_ev_gen,
    raid_ev_data,
    llr_rsp_ctx,
    llr_rsp_gen,
    fit_rsp_ctx,
    fit_rsp_gen,
    fit_rsp_offset,
    fit_rsp_edge,
    step_ctx,
    step_gen,
    step_prog,
    step_index,
    wr_done_ctx,
    wr_done_gen,
    wr_done_ok,
    bias_rsp_ctx,
    bias_rsp_gen,
    bias_rsp_offsets,
    dd_ctx,
    dd_gen,
    dd_converged,
    dd_crc_ok,
    dd_early,
    dd_iters,
    dd_weight,
    dd_cnt01,
    dd_cnt10,
    dd_slot,
    dd_folded,
    budget_cut_ctx,
    budget_cut_gen,
    rd_done_ctx,
    rd_done_gen,
    rd_done_status,
    rd_done_slot
  };
  wire [QUEUES-1:0] queue_room;
  wire [QUEUES-1:0] queue_valid;
  wire [QUEUES-1:0] queue_pop;
  wire [QUEUE_BITS-1:0] queue_head;
  // the decode queue's result flags in its next head are not checked ahead
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NEXT_BITS-1:0] queue_next;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    genvar q;
    for (q = 0; q < QUEUES; q = q + 1) begin : g_queue
      localparam WIDTH = queue_width(q);
      localparam OFFSET = queue_offset(q, 0);
      localparam DEPTH = queue_depth(q);

      // the count is watched by the bound checker only
      /* verilator lint_off UNUSEDSIGNAL */
      wire [$clog2(DEPTH+1)-1:0] queue_count;
      /* verilator lint_on UNUSEDSIGNAL */

      erf_flow_queue #(
          .WIDTH     (WIDTH),
          .DEPTH     (DEPTH),
          .HEAD_WIDTH(queue_head_width(q))
      ) u_queue (
          .clk    (clk),
          .rst    (rst),
          .s_valid(queue_in_valid[q]),
          .s_ready(queue_room[q]),
          .s_data (queue_in_data[OFFSET+:WIDTH]),
          .m_valid(queue_valid[q]),
          .m_ready(queue_pop[q]),
          .m_data (queue_head[OFFSET+:WIDTH]),
          .m_next (queue_next[queue_offset(q, 1)+:queue_head_width(q)]),
          .count  (queue_count)
      );
    end
  endgenerate

  // queue room is watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire rd_room;
  wire cut_room;
  wire bias_room;
  wire wd_room;
  wire st_room;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rd_room   = queue_room[Q_RD];
  assign cut_room  = queue_room[Q_CUT];
  assign bias_room = queue_room[Q_BIAS];
  assign wd_room   = queue_room[Q_WR];
  assign st_room   = queue_room[Q_STEP];
  assign dd_ready  = queue_room[Q_DD];

  wire rd_valid = queue_valid[Q_RD];
  wire cut_valid = queue_valid[Q_CUT];
  wire dq_valid = queue_valid[Q_DD];
  wire bias_valid = queue_valid[Q_BIAS];
  wire wd_valid = queue_valid[Q_WR];
  wire st_valid = queue_valid[Q_STEP];
  wire fit_valid = queue_valid[Q_FIT];
  wire llr_valid = queue_valid[Q_LLR];
  wire raid_valid = queue_valid[Q_RAID];
  wire [RD_W-1:0] rd_head = queue_head[queue_offset(Q_RD, 0)+:RD_W];
  wire [CG-1:0] cut_head = queue_head[queue_offset(Q_CUT, 0)+:CG];
  wire [DD_W-1:0] dq_head = queue_head[queue_offset(Q_DD, 0)+:DD_W];
  wire [BIAS_W-1:0] bias_head = queue_head[queue_offset(Q_BIAS, 0)+:BIAS_W];
  wire [WR_W-1:0] wd_head = queue_head[queue_offset(Q_WR, 0)+:WR_W];
  wire [STEP_W-1:0] st_head = queue_head[queue_offset(Q_STEP, 0)+:STEP_W];
  wire [FIT_W-1:0] fit_head = queue_head[queue_offset(Q_FIT, 0)+:FIT_W];
  wire [CG-1:0] llr_head = queue_head[queue_offset(Q_LLR, 0)+:CG];
  wire [RAID_W-1:0] raid_head = queue_head[queue_offset(Q_RAID, 0)+:RAID_W];
  wire rd_pop;
  wire cut_pop;
  wire dq_pop;
  wire bias_pop;
  wire wd_pop;
  wire st_pop;
  wire fit_pop;
  wire llr_pop;
  wire raid_pop;

  assign queue_pop = {raid_pop, llr_pop, fit_pop, st_pop, wd_pop, bias_pop, dq_pop, cut_pop, rd_pop};

  // generations by context
  wire [G-1:0] gen_of[0:CONTEXTS-1];
  wire [CONTEXTS-1:0] gen_low;

  generate
    genvar k;
    for (k = 0; k < CONTEXTS; k = k + 1) begin : g_gen
      assign gen_of[k]  = ctx_gen[k*G+:G];
      assign gen_low[k] = ctx_gen[k*G];
    end
  endgenerate

  // queue heads
  wire [CTX_W-1:0] head_ctx[0:SOURCES-1];
  wire [G-1:0] head_gen[0:SOURCES-1];
  wire [SOURCES-1:0] head_valid;
  wire [G-1:0] head_current_gen[0:SOURCES-1];
  wire [SOURCES-1:0] head_locked;
  wire [SOURCES-1:0] head_match;

  assign head_ctx[SRC_JOB] = job_ctx;
  assign head_gen[SRC_JOB] = head_current_gen[SRC_JOB];
  assign head_ctx[SRC_GRANT] = grant_ctx;
  assign head_gen[SRC_GRANT] = grant_gen;
  assign head_ctx[SRC_RD] = rd_head[RD_W-1-:CTX_W];
  assign head_gen[SRC_RD] = rd_head[RD_W-CTX_W-1-:G];
  assign head_ctx[SRC_CUT] = cut_head[CG-1-:CTX_W];
  assign head_gen[SRC_CUT] = cut_head[G-1:0];
  assign head_ctx[SRC_DD] = dq_head[DD_W-1-:CTX_W];
  assign head_gen[SRC_DD] = dq_head[DD_W-CTX_W-1-:G];
  assign head_ctx[SRC_BIAS] = bias_head[BIAS_W-1-:CTX_W];
  assign head_gen[SRC_BIAS] = bias_head[BIAS_W-CTX_W-1-:G];
  assign head_ctx[SRC_WR] = wd_head[WR_W-1-:CTX_W];
  assign head_gen[SRC_WR] = wd_head[WR_W-CTX_W-1-:G];
  assign head_ctx[SRC_STEP] = st_head[STEP_W-1-:CTX_W];
  assign head_gen[SRC_STEP] = st_head[STEP_W-CTX_W-1-:G];
  assign head_ctx[SRC_FIT] = fit_head[FIT_W-1-:CTX_W];
  assign head_gen[SRC_FIT] = fit_head[FIT_W-CTX_W-1-:G];
  assign head_ctx[SRC_LLR] = llr_head[CG-1-:CTX_W];
  assign head_gen[SRC_LLR] = llr_head[G-1:0];
  assign head_ctx[SRC_RAID] = raid_head[RAID_W-1-:CTX_W];
  assign head_gen[SRC_RAID] = raid_head[RAID_W-CTX_W-1-:G];
  assign head_valid = {
    raid_valid,
    llr_valid,
    fit_valid,
    st_valid,
    wd_valid,
    bias_valid,
    dq_valid,
    cut_valid,
    rd_valid,
    grant_valid,
    job_valid
  };

  // generation and lock of each head's context
  generate
    genvar h;
    for (h = 0; h < SOURCES; h = h + 1) begin : g_head
      erf_ctx_sel #(
          .COUNT(CONTEXTS),
          .WIDTH(G)
      ) u_gen (
          .index (head_ctx[h]),
          .fields(ctx_gen),
          .field (head_current_gen[h])
      );

      erf_ctx_sel #(
          .COUNT(CONTEXTS),
          .WIDTH(1)
      ) u_lock (
          .index (head_ctx[h]),
          .fields(lock_reg),
          .field (head_locked[h])
      );

      assign head_match[h] = (head_gen[h] == head_current_gen[h]);
    end
  endgenerate

  // generation checks a cycle ahead
  // Each queue compares the head it will hold in the next cycle against the generations of this cycle, so the
  // selection starts from registered results. A context that leaves the engine in this cycle can step its generation
  // at the same edge, and only by one, so we also compare against the stepped value. A change of the generation's
  // low bit tells in the next cycle which of the two holds.
  reg  [CONTEXTS-1:0] gen_low_reg;
  wire [  QUEUES-1:0] queue_stale;

  // The copy is not reset. It is read only beside a fresh_reg, which stays clear until an unlock after reset.
  always @(posedge clk) begin
    gen_low_reg <= gen_low;
  end

  wire gen_stepped = |(gen_low ^ gen_low_reg);

  generate
    genvar a;
    for (a = 0; a < QUEUES; a = a + 1) begin : g_ahead
      localparam HEAD_W = queue_head_width(a);
      localparam SOURCE = a + SRC_RD;
      localparam NEXT_TOP = queue_offset(a, 1) + HEAD_W - 1;

      wire [CTX_W-1:0] next_ctx = queue_next[NEXT_TOP-:CTX_W];
      wire [G-1:0] next_gen = queue_next[NEXT_TOP-CTX_W-:G];
      wire [G-1:0] next_gen_before = next_gen - 1'b1;
      wire [G-1:0] head_gen_before = head_gen[SOURCE] - 1'b1;
      wire [G-1:0] next_current_gen;

      erf_ctx_sel #(
          .COUNT(CONTEXTS),
          .WIDTH(G)
      ) u_next_gen (
          .index (next_ctx),
          .fields(ctx_gen),
          .field (next_current_gen)
      );

      // the head register loads exactly when the queue pops or its head is empty
      wire load = !queue_valid[a] || queue_pop[a];
      wire fresh_ahead = load ? (next_ctx == unlock_ctx) : (head_ctx[SOURCE] == unlock_ctx);
      wire match_ahead = load ? (next_gen == next_current_gen) : head_match[SOURCE];
      wire stepped_ahead = load ? (next_gen_before == next_current_gen) : (head_gen_before == head_current_gen[SOURCE]);

      reg match_reg;
      reg stepped_reg;
      reg fresh_reg;

      always @(posedge clk) begin
        if (rst) begin
          match_reg   <= 1'b1;
          stepped_reg <= 1'b0;
          fresh_reg   <= 1'b0;
        end else begin
          match_reg   <= match_ahead;
          stepped_reg <= stepped_ahead;
          fresh_reg   <= unlock_valid && fresh_ahead;
        end
      end

      assign queue_stale[a] = (fresh_reg && gen_stepped) ? !stepped_reg : !match_reg;
    end
  endgenerate

  // decode result fields
  wire [DD_W-CG-1:0] dd_fields = dq_head[DD_W-CG-1:0];
  wire head_converged = dd_fields[DD_W-CG-1];
  wire head_crc_ok = dd_fields[DD_W-CG-2];
  wire head_holds_slot = head_converged && head_crc_ok;

  // eligibility and drops
  reg [SOURCES-1:0] stale;
  reg [SOURCES-1:0] eligible;
  reg [SOURCES-1:0] drop;
  integer s;

  always @* begin
    stale[SRC_JOB] = !head_match[SRC_JOB];
    stale[SRC_GRANT] = !head_match[SRC_GRANT];
    stale[SRC_RAID:SRC_RD] = queue_stale;
    for (s = 0; s < SOURCES; s = s + 1) begin
      eligible[s] = head_valid[s] && !stale[s] && !head_locked[s];
      drop[s] = head_valid[s] && stale[s];
    end
    if (head_valid[SRC_DD] && stale[SRC_DD] && head_holds_slot) begin
      eligible[SRC_DD] = 1'b1;
      drop[SRC_DD] = 1'b0;
    end
  end

  // arbiters
  wire [CONTEXTS-1:0] kill_req = kill_pending & ctx_started & ~ctx_ended & ~committed & ~lock_reg;
  wire [CONTEXTS-1:0] cpl_req = cpl_pending & ~lock_reg & {CONTEXTS{cpl_room}};
  wire [CONTEXTS-1:0] kill_grant;
  wire [CONTEXTS-1:0] cpl_grant;
  wire [CTX_W-1:0] kill_ctx;
  wire kill_any;
  wire [CTX_W-1:0] cpl_ctx;
  wire cpl_any;
  wire [SOURCES-1:0] src_grant;
  wire [3:0] src_index;
  wire src_any;

  wire take_kill = kill_any;
  wire take_cpl = !kill_any && cpl_any;
  wire take_src = !kill_any && !cpl_any && src_any;

  erf_rr_arb #(
      .N(CONTEXTS)
  ) u_kill_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (kill_req),
      .accept     (take_kill),
      .grant      (kill_grant),
      .grant_index(kill_ctx),
      .grant_valid(kill_any)
  );

  erf_rr_arb #(
      .N(CONTEXTS)
  ) u_cpl_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (cpl_req),
      .accept     (take_cpl),
      .grant      (cpl_grant),
      .grant_index(cpl_ctx),
      .grant_valid(cpl_any)
  );

  erf_rr_arb #(
      .N(SOURCES)
  ) u_src_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (eligible),
      .accept     (take_src),
      .grant      (src_grant),
      .grant_index(src_index),
      .grant_valid(src_any)
  );

  wire [SOURCES-1:0] taken = take_src ? src_grant : {SOURCES{1'b0}};
  wire [SOURCES-1:0] pop = taken | drop;

  assign job_ready = pop[SRC_JOB];
  assign grant_ready = pop[SRC_GRANT];
  assign rd_pop = pop[SRC_RD];
  assign cut_pop = pop[SRC_CUT];
  assign dq_pop = pop[SRC_DD];
  assign bias_pop = pop[SRC_BIAS];
  assign wd_pop = pop[SRC_WR];
  assign st_pop = pop[SRC_STEP];
  assign fit_pop = pop[SRC_FIT];
  assign llr_pop = pop[SRC_LLR];
  assign raid_pop = pop[SRC_RAID];

  // chosen event
  reg [`ERF_EV_W-1:0] pick_type;
  reg [CTX_W-1:0] pick_ctx;
  reg [G-1:0] pick_gen;
  reg pick_ghost;
  reg [CTX_W-1:0] src_ctx;
  reg [G-1:0] src_gen;
  reg src_stale;

  // head of the granted source, an AND-OR over the one-hot grant
  always @* begin
    src_ctx   = {CTX_W{1'b0}};
    src_gen   = {G{1'b0}};
    src_stale = 1'b0;
    for (s = 0; s < SOURCES; s = s + 1) begin
      if (src_grant[s]) begin
        src_ctx   = src_ctx | head_ctx[s];
        src_gen   = src_gen | head_gen[s];
        src_stale = src_stale | stale[s];
      end
    end
  end

  // context and generation of the kill and completion grants, also AND-OR over their one-hot grants
  reg [G-1:0] kill_gen;
  reg [G-1:0] cpl_gen;
  reg [CONTEXTS-1:0] src_onehot;
  integer c;

  always @* begin
    kill_gen = {G{1'b0}};
    cpl_gen  = {G{1'b0}};
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      kill_gen = kill_gen | ({G{kill_grant[c]}} & gen_of[c]);
      cpl_gen  = cpl_gen | ({G{cpl_grant[c]}} & gen_of[c]);
    end
  end

  // one-hot context of the granted source, decoded per head ahead of the grant
  always @* begin
    src_onehot = {CONTEXTS{1'b0}};
    for (s = 0; s < SOURCES; s = s + 1) begin
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        if (src_grant[s] && (head_ctx[s] == c[CTX_W-1:0])) begin
          src_onehot[c] = 1'b1;
        end
      end
    end
  end

  wire [CONTEXTS-1:0] pick_onehot = take_kill ? kill_grant : (take_cpl ? cpl_grant : src_onehot);

  always @* begin
    pick_ghost = 1'b0;
    if (take_kill) begin
      pick_type = `ERF_EV_KILL;
      pick_ctx  = kill_ctx;
      pick_gen  = kill_gen;
    end else if (take_cpl) begin
      pick_type = `ERF_EV_CPL;
      pick_ctx  = cpl_ctx;
      pick_gen  = cpl_gen;
    end else begin
      pick_ctx   = src_ctx;
      pick_gen   = src_gen;
      pick_ghost = src_stale;
      case (src_index)
        SRC_JOB: pick_type = `ERF_EV_JOB;
        SRC_GRANT: pick_type = `ERF_EV_GRANT;
        SRC_RD: pick_type = `ERF_EV_RD_DONE;
        SRC_CUT: pick_type = `ERF_EV_BUDGET_CUT;
        SRC_DD: pick_type = `ERF_EV_DECODE;
        SRC_BIAS: pick_type = `ERF_EV_BIAS;
        SRC_WR: pick_type = `ERF_EV_WR_DONE;
        SRC_FIT: pick_type = `ERF_EV_FIT;
        SRC_LLR: pick_type = `ERF_EV_LLR;
        SRC_RAID: pick_type = `ERF_EV_RAID;
        default: pick_type = `ERF_EV_STEP;
      endcase
    end
  end

  wire pick_valid = take_kill || take_cpl || take_src;

  // engine entry register
  // A read-done head leaves its queue as an engine event or, when stale, as a drop. Both are registered here, so the
  // statistics count each response by what the engine did with it.
  always @(posedge clk) begin
    if (rst) begin
      ev_valid <= 1'b0;
      rd_stale_valid <= 1'b0;
    end else begin
      ev_valid <= pick_valid;
      rd_stale_valid <= drop[SRC_RD];
    end
    ev_type <= pick_type;
    ev_ctx <= pick_ctx;
    ev_gen <= pick_gen;
    ev_ghost <= pick_ghost;
    ev_kill_abort <= |(kill_abort & kill_grant);
    if (taken[SRC_JOB]) begin
      ev_job <= job_data;
    end
    if (taken[SRC_GRANT]) begin
      ev_grant_two  <= grant_two;
      ev_grant_buf0 <= grant_buf0;
      ev_grant_buf1 <= grant_buf1;
    end
    if (taken[SRC_RD]) begin
      ev_rd_status <= rd_head[`ERF_RDONE_W:1];
      ev_rd_slot   <= rd_head[0];
    end
    if (taken[SRC_DD]) begin
      {ev_dd_converged, ev_dd_crc_ok, ev_dd_early, ev_dd_iters, ev_dd_weight, ev_dd_cnt01, ev_dd_cnt10,
       ev_dd_slot, ev_dd_folded} <= dd_fields;
    end
    if (taken[SRC_BIAS]) begin
      ev_bias_offsets <= bias_head[`ERF_OFFSETS_W-1:0];
    end
    if (taken[SRC_WR]) begin
      ev_wr_ok <= wd_head[0];
    end
    if (taken[SRC_FIT]) begin
      ev_fit_offset <= fit_head[`ERF_OFFSET_W:1];
      ev_fit_edge   <= fit_head[0];
    end
    if (taken[SRC_RAID]) begin
      ev_raid <= raid_head[`ERF_FRAID_W-1:0];
    end
    if (taken[SRC_STEP]) begin
      ev_step_prog  <= st_head[`ERF_PROG_W+`ERF_STEP_W-1:`ERF_STEP_W];
      ev_step_index <= st_head[`ERF_STEP_W-1:0];
    end
  end

  // context locks, held from selection until the engine writes the context back
  always @(posedge clk) begin
    if (rst) begin
      lock_reg <= {CONTEXTS{1'b0}};
    end else begin
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        if (pick_valid && !pick_ghost && pick_onehot[c]) begin
          lock_reg[c] <= 1'b1;
        end else if (unlock_valid && (unlock_ctx == c[CTX_W-1:0])) begin
          lock_reg[c] <= 1'b0;
        end
      end
    end
  end

  assign ctx_lock = lock_reg;

endmodule
