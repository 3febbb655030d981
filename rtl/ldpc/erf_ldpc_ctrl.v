`include "erf_defs.vh"

// Decoder control: a command initializes the APP memory, then pass-1 circulants issue one per cycle whenever the
// scoreboard allows, and each finished layer starts its 36 pass-2 slots. Pass 1 runs on into the next iteration
// while the current one is judged, and when the decode stops, the speculative slots lose their writes before the
// pipeline drains and the final pass runs. A new generation of the context abandons the decode before its result.
module erf_ldpc_ctrl #(
    parameter CIRC = 256,
    parameter CONTEXTS = 32
) (
    clk,
    rst,
    ctx_gen,
    synd_limit,
    dec_mode,
    dc_valid,
    dc_ready,
    dc_ctx,
    dc_gen,
    dc_buf,
    dc_nbuf,
    dc_llr_sel,
    dc_reads,
    dc_iter_limit,
    dc_first,
    dc_defect,
    dc_output,
    dc_member,
    dc_parity,
    dc_acc,
    dc_index,
    dc_src_acc,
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
    dec_buf_active,
    dec_busy,
    ob_req,
    ob_gnt,
    ob_gnt_slot,
    ob_cancel,
    ob_crc_valid,
    ob_crc_ok,
    cmd_buf,
    cmd_nbuf,
    cmd_llr_sel,
    cmd_defect,
    cmd_threshold,
    cmd_mode,
    out_enable,
    out_slot,
    cmd_src_acc,
    cmd_acc,
    cmd_index,
    iter_stop,
    fetch_start,
    fetch_flush,
    fetch_enable,
    head_valid,
    head_col,
    head_shift,
    head_pos2,
    head_pos,
    head_layer,
    head_index,
    head_iter,
    next_head_col,
    pop,
    board_flush,
    board_set_valid,
    board_set_col,
    board_query_col,
    board_query_pending,
    iss_valid,
    iss_col,
    iss_shift,
    iss_pos,
    iss_layer,
    iss_index,
    iss_iter,
    iss_zero,
    app_rd_en,
    app_next_addr,
    req_valid,
    req_kind,
    req_col,
    req_shift,
    req_last,
    launch_valid,
    launch_layer,
    launch_iter,
    p2_valid,
    p2_layer,
    p2_slot,
    p2_iter,
    p2_pos,
    layer_valid,
    layer_ok,
    layer_num,
    slot_valid,
    slot_ok,
    slot_layer,
    slot_index,
    slot_iter,
    synd_start,
    weight,
    weight_done,
    final_start,
    final_issue,
    final_kill,
    cnt01,
    cnt10,
    pipe_busy,
    final_busy,
    stat_stalls,
    stat_iters
);

  localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam SHIFT_W = (CIRC > 1) ? $clog2(CIRC) : 1;
  localparam G = `ERF_GEN_W;
  localparam ITER_W = `ERF_ITER_W;
  localparam POS_W = `ERF_POS_W;
  localparam LAYER_W = 4;
  localparam INDEX_W = `ERF_CIRC_IDX_W;
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_INIT = 2'd0;
  localparam [KIND_W-1:0] KIND_SYND = 2'd1;
  localparam [KIND_W-1:0] KIND_FINAL = 2'd2;
  localparam [KIND_W-1:0] KIND_FOLD = 2'd3;
  localparam STAT_W = 32;
  localparam MEMBER_W = 5;

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] S_IDLE = 4'd0;
  localparam [STATE_W-1:0] S_INIT = 4'd1;
  localparam [STATE_W-1:0] S_ITER = 4'd2;
  localparam [STATE_W-1:0] S_DRAIN = 4'd3;
  localparam [STATE_W-1:0] S_SLOT = 4'd4;
  localparam [STATE_W-1:0] S_FINAL = 4'd5;
  localparam [STATE_W-1:0] S_FLUSH = 4'd6;
  localparam [STATE_W-1:0] S_CRC = 4'd7;
  localparam [STATE_W-1:0] S_RESULT = 4'd8;
  localparam [STATE_W-1:0] S_ABORT = 4'd9;
  localparam [STATE_W-1:0] S_FOLD = 4'd10;
  localparam [STATE_W-1:0] S_FREE = 4'd11;

  localparam [`ERF_COL_W-1:0] LAST_COL = `ERF_BLOCK_COLS - 1;
  localparam [POS_W-1:0] LAST_POS = `ERF_LAYER_CIRCS - 1;
  localparam [LAYER_W-1:0] LAST_LAYER = 4'd15;

  input wire clk;
  input wire rst;
  input wire [CONTEXTS*G-1:0] ctx_gen;
  input wire [`ERF_WEIGHT_W-1:0] synd_limit;
  input wire [`ERF_DEC_MODE_W-1:0] dec_mode;
  input wire dc_valid;
  output wire dc_ready;
  input wire [CTX_W-1:0] dc_ctx;
  input wire [G-1:0] dc_gen;
  input wire [`ERF_BUF_W-1:0] dc_buf;
  input wire [`ERF_BUF_W-1:0] dc_nbuf;
  input wire [`ERF_LLR_SEL_W-1:0] dc_llr_sel;
  input wire [2:0] dc_reads;
  input wire [ITER_W-1:0] dc_iter_limit;
  input wire dc_first;
  input wire [1:0] dc_defect;
  input wire dc_output;
  input wire dc_member;
  input wire dc_parity;
  input wire dc_acc;
  input wire [MEMBER_W-1:0] dc_index;
  input wire dc_src_acc;
  output wire dd_valid;
  input wire dd_ready;
  output wire [CTX_W-1:0] dd_ctx;
  output wire [G-1:0] dd_gen;
  output wire dd_converged;
  output wire dd_crc_ok;
  output wire dd_early;
  output wire [ITER_W-1:0] dd_iters;
  output wire [`ERF_WEIGHT_W-1:0] dd_weight;
  output wire [`ERF_COUNT_W-1:0] dd_cnt01;
  output wire [`ERF_COUNT_W-1:0] dd_cnt10;
  output wire dd_slot;
  output wire dd_folded;
  output wire [`ERF_BUFFERS-1:0] dec_buf_active;
  output wire dec_busy;
  output wire ob_req;
  input wire ob_gnt;
  input wire ob_gnt_slot;
  output wire ob_cancel;
  input wire ob_crc_valid;
  input wire ob_crc_ok;
  output wire [`ERF_BUF_W-1:0] cmd_buf;
  output wire [`ERF_BUF_W-1:0] cmd_nbuf;
  output wire [`ERF_LLR_SEL_W-1:0] cmd_llr_sel;
  output wire [1:0] cmd_defect;
  output wire [2:0] cmd_threshold;
  output wire [`ERF_DEC_MODE_W-1:0] cmd_mode;
  output wire out_enable;
  output wire out_slot;
  output wire cmd_src_acc;
  output wire cmd_acc;
  output wire [MEMBER_W-1:0] cmd_index;
  output wire [ITER_W-1:0] iter_stop;
  output wire fetch_start;
  output wire fetch_flush;
  output wire fetch_enable;
  input wire head_valid;
  input wire [`ERF_COL_W-1:0] head_col;
  input wire [SHIFT_W-1:0] head_shift;
  input wire [POS_W-1:0] head_pos2;
  input wire [POS_W-1:0] head_pos;
  input wire [LAYER_W-1:0] head_layer;
  input wire [INDEX_W-1:0] head_index;
  input wire [ITER_W-1:0] head_iter;
  input wire [`ERF_COL_W-1:0] next_head_col;
  output wire pop;
  output wire board_flush;
  output wire board_set_valid;
  output wire [`ERF_COL_W-1:0] board_set_col;
  output wire [`ERF_COL_W-1:0] board_query_col;
  input wire board_query_pending;
  output wire iss_valid;
  output wire [`ERF_COL_W-1:0] iss_col;
  output wire [SHIFT_W-1:0] iss_shift;
  output wire [POS_W-1:0] iss_pos;
  output wire [LAYER_W-1:0] iss_layer;
  output wire [INDEX_W-1:0] iss_index;
  output wire [ITER_W-1:0] iss_iter;
  output wire iss_zero;
  output wire app_rd_en;
  output wire [`ERF_COL_W-1:0] app_next_addr;
  output wire req_valid;
  output wire [KIND_W-1:0] req_kind;
  output wire [`ERF_COL_W-1:0] req_col;
  output wire [SHIFT_W-1:0] req_shift;
  output wire req_last;
  input wire launch_valid;
  input wire [LAYER_W-1:0] launch_layer;
  input wire [ITER_W-1:0] launch_iter;
  output wire p2_valid;
  output wire [LAYER_W-1:0] p2_layer;
  output wire [POS_W-1:0] p2_slot;
  output wire [ITER_W-1:0] p2_iter;
  output wire [POS_W-1:0] p2_pos;
  input wire layer_valid;
  input wire layer_ok;
  input wire [LAYER_W-1:0] layer_num;
  input wire slot_valid;
  input wire slot_ok;
  input wire [LAYER_W-1:0] slot_layer;
  input wire [POS_W-1:0] slot_index;
  input wire [ITER_W-1:0] slot_iter;
  output wire synd_start;
  input wire [`ERF_WEIGHT_W-1:0] weight;
  input wire weight_done;
  output wire final_start;
  output wire final_issue;
  output wire final_kill;
  input wire [`ERF_COUNT_W-1:0] cnt01;
  input wire [`ERF_COUNT_W-1:0] cnt10;
  input wire pipe_busy;
  input wire final_busy;
  output wire [STAT_W-1:0] stat_stalls;
  output wire [STAT_W-1:0] stat_iters;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;

  // command
  reg [CTX_W-1:0] ctx_reg;
  reg [G-1:0] gen_reg;
  reg [`ERF_BUF_W-1:0] buf_reg;
  reg [`ERF_BUF_W-1:0] nbuf_reg;
  reg [`ERF_LLR_SEL_W-1:0] llr_sel_reg;
  reg [2:0] threshold_reg;
  reg [ITER_W-1:0] limit_reg;
  reg first_reg;
  reg [1:0] defect_reg;
  reg output_reg;
  reg [`ERF_DEC_MODE_W-1:0] mode_reg;
  reg member_reg;
  reg parity_reg;
  reg acc_reg;
  reg [MEMBER_W-1:0] index_reg;
  reg src_acc_reg;

  // schedule
  reg abort_reg;
  reg [`ERF_COL_W-1:0] col_reg;
  reg [`ERF_COL_W-1:0] col_next;
  reg [ITER_W-1:0] iter_stop_reg;
  reg p2_active_reg;
  reg [LAYER_W-1:0] p2_layer_reg;
  reg [POS_W-1:0] p2_slot_reg;
  reg [ITER_W-1:0] p2_iter_reg;
  reg [POS_W-1:0] order_even_reg[0:`ERF_LAYER_CIRCS-1];
  reg [POS_W-1:0] order_odd_reg[0:`ERF_LAYER_CIRCS-1];
  reg [POS_W-1:0] p2_pos_next;
  integer k;

  // iteration judgement
  reg parity_run_reg;
  reg parity_done_reg;
  reg sign_run_reg;
  reg decided_reg;

  // result
  reg converged_reg;
  reg early_reg;
  reg [ITER_W-1:0] iters_reg;
  reg slot_held_reg;
  reg slot_reg;
  reg crc_seen_reg;
  reg crc_ok_reg;
  reg cancel_reg;
  reg folded_reg;
  reg stall_reg;
  reg [STAT_W-1:0] stalls_reg;
  reg [STAT_W-1:0] iters_total_reg;

  wire accept;
  wire command_live;
  wire running;
  wire issue_ready;
  wire issue;
  wire stall;
  wire init_issue;
  wire quiet;
  wire member_good;
  wire iter_end;
  wire iter_holds;
  wire iter_counts;
  wire early_stop;
  wire decide;
  wire granted;
  wire [G-1:0] gen_now;
  wire [G-1:0] dc_gen_now;
  wire [2:0] reads_rounded;

  // command intake
  erf_ctx_sel #(
      .COUNT(CONTEXTS),
      .WIDTH(G)
  ) u_command_gen (
      .index (dc_ctx),
      .fields(ctx_gen),
      .field (dc_gen_now)
  );

  assign accept = dc_ready && dc_valid;
  assign command_live = (dc_gen_now == dc_gen);
  assign dc_ready = (state_reg == S_IDLE) && !rst;
  assign reads_rounded = {1'b0, dc_reads[2:1]} + {2'b00, dc_reads[0]};

  always @(posedge clk) begin
    if (accept) begin
      ctx_reg <= dc_ctx;
      gen_reg <= dc_gen;
      buf_reg <= dc_buf;
      nbuf_reg <= dc_nbuf;
      llr_sel_reg <= dc_llr_sel;
      threshold_reg <= reads_rounded;
      limit_reg <= dc_iter_limit;
      first_reg <= dc_first;
      defect_reg <= dc_defect;
      output_reg <= dc_output;
      mode_reg <= dec_mode;
      member_reg <= dc_member;
      parity_reg <= dc_parity;
      acc_reg <= dc_acc;
      index_reg <= dc_index;
      src_acc_reg <= dc_src_acc;
    end
  end

  // abandon on a new generation
  erf_ctx_sel #(
      .COUNT(CONTEXTS),
      .WIDTH(G)
  ) u_decode_gen (
      .index (ctx_reg),
      .fields(ctx_gen),
      .field (gen_now)
  );

  assign running = (state_reg != S_IDLE) && (state_reg != S_RESULT) && (state_reg != S_ABORT);

  always @(posedge clk) begin
    if (rst) begin
      abort_reg <= 1'b0;
    end else begin
      abort_reg <= running && (gen_now != gen_reg) && !abort_reg;
    end
  end

  // pass-1 issue
  assign issue_ready = (state_reg == S_ITER) && !abort_reg && head_valid && (head_iter <= iter_stop_reg);
  assign issue = issue_ready && !board_query_pending;
  assign stall = issue_ready && board_query_pending;
  assign init_issue = (state_reg == S_INIT) && !abort_reg;
  assign final_issue = ((state_reg == S_FINAL) || (state_reg == S_FOLD)) && !abort_reg;
  assign pop = issue;

  assign board_query_col = head_col;
  assign board_set_valid = issue || init_issue;
  assign board_set_col = init_issue ? col_reg : head_col;

  assign iss_valid = issue;
  assign iss_col = head_col;
  assign iss_shift = head_shift;
  assign iss_pos = head_pos;
  assign iss_layer = head_layer;
  assign iss_index = head_index;
  assign iss_iter = head_iter;
  assign iss_zero = (head_iter == {{(ITER_W - 1) {1'b0}}, 1'b1});

  // The APP memory registers its read address, so it gets the address of the next cycle: the column counter in the
  // final pass and the head of the prefetch queue otherwise. Abort only withholds the read enable.
  assign app_rd_en = issue || final_issue;
  assign app_next_addr = ((state_next == S_FINAL) || (state_next == S_FOLD)) ? col_next : next_head_col;

  // soft-buffer requests: initialization, first-iteration hard decisions, final pass and member fold
  assign req_valid = init_issue || final_issue || (issue && iss_zero);
  assign req_kind = init_issue ? KIND_INIT : !final_issue ? KIND_SYND : (state_reg == S_FOLD) ? KIND_FOLD : KIND_FINAL;
  assign req_col = (init_issue || final_issue) ? col_reg : head_col;
  assign req_shift = head_shift;
  assign req_last = (head_pos == LAST_POS);

  // column counter of initialization and final pass
  always @* begin
    col_next = col_reg;
    if (accept || (state_reg == S_DRAIN) || (state_reg == S_SLOT) || (state_reg == S_FLUSH) || (state_reg == S_CRC)) begin
      col_next = {`ERF_COL_W{1'b0}};
    end else if (init_issue || final_issue) begin
      col_next = col_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    col_reg <= col_next;
  end

  // pass-2 order of the two layers in flight, taken at issue
  always @(posedge clk) begin
    if (issue && !head_layer[0]) begin
      order_even_reg[head_pos] <= head_pos2;
    end
    if (issue && head_layer[0]) begin
      order_odd_reg[head_pos] <= head_pos2;
    end
  end

  // pass-2 slot sequencer
  always @(posedge clk) begin
    if (rst) begin
      p2_active_reg <= 1'b0;
    end else if (launch_valid && (launch_iter <= iter_stop_reg)) begin
      p2_active_reg <= 1'b1;
    end else if (p2_active_reg && ((p2_slot_reg == LAST_POS) || (p2_iter_reg > iter_stop_reg))) begin
      p2_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (launch_valid) begin
      p2_layer_reg <= launch_layer;
      p2_iter_reg  <= launch_iter;
      p2_slot_reg  <= {POS_W{1'b0}};
    end else if (p2_active_reg) begin
      p2_slot_reg <= p2_slot_reg + 1'b1;
    end
  end

  assign p2_valid = p2_active_reg && (p2_iter_reg <= iter_stop_reg);
  assign p2_layer = p2_layer_reg;
  assign p2_slot  = p2_slot_reg;
  assign p2_iter  = p2_iter_reg;
  always @* begin
    p2_pos_next = {POS_W{1'b0}};
    for (k = 0; k < `ERF_LAYER_CIRCS; k = k + 1) begin
      if (p2_slot_reg == k[POS_W-1:0]) begin
        p2_pos_next = p2_layer_reg[0] ? order_odd_reg[k] : order_even_reg[k];
      end
    end
  end

  assign p2_pos = p2_pos_next;

  // row parity of the posteriors read in pass 1
  always @(posedge clk) begin
    if (rst) begin
      parity_run_reg  <= 1'b1;
      parity_done_reg <= 1'b0;
    end else if (layer_valid) begin
      parity_run_reg <= ((layer_num == {LAYER_W{1'b0}}) ? 1'b1 : parity_run_reg) && layer_ok;
      if (layer_num == LAST_LAYER) begin
        parity_done_reg <= parity_run_reg && layer_ok;
      end
    end
  end

  // sign changes in pass 2, judged after the last slot of layer 15
  always @(posedge clk) begin
    if (rst) begin
      sign_run_reg <= 1'b1;
    end else if (slot_valid) begin
      sign_run_reg <= (((slot_layer == {LAYER_W{1'b0}}) && (slot_index == {POS_W{1'b0}})) ? 1'b1 : sign_run_reg)
                    && slot_ok;
    end
  end

  assign iter_end = slot_valid && (slot_layer == LAST_LAYER) && (slot_index == LAST_POS);
  assign iter_holds = sign_run_reg && slot_ok && parity_done_reg;
  assign iter_counts = iter_end && (state_reg == S_ITER) && !decided_reg && (slot_iter <= iter_stop_reg);
  // Members and rebuilt pages never escalate, even as the job's first decode.
  assign early_stop = first_reg && !member_reg && !src_acc_reg && (slot_iter == {{(ITER_W - 1) {1'b0}}, 1'b1})
                    && weight_done && (weight > synd_limit);
  assign decide = iter_counts && (iter_holds || early_stop || (slot_iter == limit_reg));

  always @(posedge clk) begin
    if (accept) begin
      iter_stop_reg <= dc_iter_limit;
      decided_reg <= 1'b0;
      converged_reg <= 1'b0;
      early_reg <= 1'b0;
      iters_reg <= {ITER_W{1'b0}};
    end else if (state_next == S_ABORT) begin
      iter_stop_reg <= {ITER_W{1'b0}};
    end else if (iter_counts) begin
      iters_reg <= slot_iter;
      if (decide) begin
        iter_stop_reg <= slot_iter;
        decided_reg <= 1'b1;
        converged_reg <= iter_holds && !early_stop;
        early_reg <= early_stop;
      end
    end
  end

  assign iter_stop = iter_stop_reg;

  // output slot and CRC
  assign granted   = ob_req && ob_gnt;

  always @(posedge clk) begin
    if (rst || accept) begin
      slot_held_reg <= 1'b0;
      slot_reg <= 1'b0;
      crc_seen_reg <= 1'b0;
      crc_ok_reg <= 1'b0;
    end else begin
      if (granted) begin
        slot_held_reg <= 1'b1;
        slot_reg <= ob_gnt_slot;
      end else if (cancel_reg) begin
        slot_held_reg <= 1'b0;
      end
      if (ob_crc_valid && slot_held_reg && !crc_seen_reg) begin
        crc_seen_reg <= 1'b1;
        crc_ok_reg   <= ob_crc_ok;
      end
    end
  end

  // member folded in, the last column issued
  always @(posedge clk) begin
    if (rst || accept) begin
      folded_reg <= 1'b0;
    end else if ((state_reg == S_FOLD) && (col_reg == LAST_COL) && !abort_reg) begin
      folded_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cancel_reg <= 1'b0;
    end else begin
      cancel_reg <= slot_held_reg && !cancel_reg && ((state_reg == S_ABORT) || (state_reg == S_FREE)) && quiet;
    end
  end

  // decode state
  // A member's slot only carries its CRC check, so it is handed back once the member is folded in.
  assign quiet = !pipe_busy && !p2_active_reg && !final_busy;
  assign member_good = converged_reg && (parity_reg || crc_ok_reg);

  always @* begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (accept && command_live) begin
          state_next = S_INIT;
        end
      end
      S_INIT: begin
        if (col_reg == LAST_COL) begin
          state_next = S_ITER;
        end
      end
      S_ITER: begin
        if (decide) begin
          state_next = S_DRAIN;
        end
      end
      S_DRAIN: begin
        if (quiet) begin
          if (early_reg) begin
            state_next = S_RESULT;
          end else if (converged_reg && output_reg) begin
            state_next = S_SLOT;
          end else begin
            state_next = S_FINAL;
          end
        end
      end
      S_SLOT: begin
        if (granted) begin
          state_next = S_FINAL;
        end
      end
      S_FINAL: begin
        if (col_reg == LAST_COL) begin
          state_next = S_FLUSH;
        end
      end
      S_FLUSH: begin
        if (quiet) begin
          if (slot_held_reg) begin
            state_next = S_CRC;
          end else if (member_reg && converged_reg && parity_reg) begin
            state_next = S_FOLD;
          end else begin
            state_next = S_RESULT;
          end
        end
      end
      S_CRC: begin
        if (crc_seen_reg) begin
          if (!member_reg) begin
            state_next = S_RESULT;
          end else if (member_good) begin
            state_next = S_FOLD;
          end else begin
            state_next = S_FREE;
          end
        end
      end
      S_FOLD: begin
        if (col_reg == LAST_COL) begin
          state_next = S_FREE;
        end
      end
      S_FREE: begin
        if (quiet && !slot_held_reg && !cancel_reg) begin
          state_next = S_RESULT;
        end
      end
      S_RESULT: begin
        if (dd_ready) begin
          state_next = S_IDLE;
        end
      end
      S_ABORT: begin
        if (quiet && !slot_held_reg && !cancel_reg) begin
          state_next = S_IDLE;
        end
      end
      default: begin
        state_next = S_IDLE;
      end
    endcase
    if (abort_reg && running) begin
      state_next = S_ABORT;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= S_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // pipeline flushes
  assign fetch_start  = accept;
  assign fetch_enable = (state_reg == S_INIT) || (state_reg == S_ITER);
  assign fetch_flush  = ((state_reg == S_DRAIN) || (state_reg == S_ABORT)) && quiet;
  assign board_flush  = fetch_flush;
  assign synd_start   = accept;
  assign final_start  = (state_reg == S_DRAIN) || (state_reg == S_SLOT);
  assign final_kill   = (state_reg == S_ABORT) || abort_reg;

  // statistics
  // The stall is registered before it is counted, to keep the scoreboard lookup off the counter's carry chain.
  always @(posedge clk) begin
    if (rst) begin
      stall_reg <= 1'b0;
      stalls_reg <= {STAT_W{1'b0}};
      iters_total_reg <= {STAT_W{1'b0}};
    end else begin
      stall_reg <= stall;
      if (stall_reg) begin
        stalls_reg <= stalls_reg + 1'b1;
      end
      if (iter_counts) begin
        iters_total_reg <= iters_total_reg + 1'b1;
      end
    end
  end

  assign stat_stalls = stalls_reg;
  assign stat_iters = iters_total_reg;

  // command fields to the datapath
  assign cmd_buf = buf_reg;
  assign cmd_nbuf = nbuf_reg;
  assign cmd_llr_sel = llr_sel_reg;
  assign cmd_defect = defect_reg;
  assign cmd_threshold = threshold_reg;
  assign cmd_mode = mode_reg;
  assign out_enable = slot_held_reg;
  assign out_slot = slot_reg;
  assign cmd_src_acc = src_acc_reg;
  assign cmd_acc = acc_reg;
  assign cmd_index = index_reg;

  // ports
  assign ob_req = (state_reg == S_SLOT) && !abort_reg;
  assign ob_cancel = cancel_reg;
  assign dd_valid = (state_reg == S_RESULT);
  assign dd_ctx = ctx_reg;
  assign dd_gen = gen_reg;
  assign dd_converged = converged_reg;
  assign dd_crc_ok = crc_seen_reg && crc_ok_reg;
  assign dd_early = early_reg;
  assign dd_iters = iters_reg;
  assign dd_weight = weight;
  assign dd_cnt01 = cnt01;
  assign dd_cnt10 = cnt10;
  assign dd_slot = slot_reg;
  assign dd_folded = folded_reg;
  assign dec_busy = (state_reg != S_IDLE);
  assign dec_buf_active = ((state_reg == S_IDLE) || src_acc_reg) ? {`ERF_BUFFERS{1'b0}}
                        : ((4'b0001 << buf_reg)
                           | ((llr_sel_reg == `ERF_LLR_NEIGHBOR) ? (4'b0001 << nbuf_reg) : 4'b0000));

endmodule
