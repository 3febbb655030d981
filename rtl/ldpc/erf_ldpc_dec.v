`include "erf_defs.vh"

// LDPC decoder: layered offset min-sum over the run-time code table, one circulant of Z rows per cycle.
// Pass 1 of a layer reads posteriors through a rotator and builds each row's minima, and pass 2 writes the updated
// posteriors back in the table's pass-2 order while pass 1 of the next layer runs. A scoreboard of block columns
// awaiting write-back holds any read that would see a stale posterior, so every valid table decodes the same way.
module erf_ldpc_dec #(
    parameter CIRC = 256,
    parameter CONTEXTS = 32,
    parameter SOFT_BITS = 3,
    parameter RAID = 0
) (
    clk,
    rst,
    cfg_valid,
    cfg_write,
    cfg_addr,
    cfg_wdata,
    cfg_ready,
    cfg_rdata,
    cfg_error,
    ctrl_enable,
    dec_mode,
    synd_limit,
    ctx_gen,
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
    sb_rd_valid,
    sb_rd_buf,
    sb_rd_nbuf,
    sb_rd_col,
    sb_rd_bins,
    sb_rd_nbits,
    map_valid,
    map_sel,
    map_buf,
    map_defect,
    map_col,
    map_bins,
    map_nbits,
    map_llr,
    tally_valid,
    tally_start,
    tally_buf,
    tally_defect,
    tally_col,
    tally_bins,
    tally_nbits,
    tally_dec,
    ob_req,
    ob_gnt,
    ob_gnt_slot,
    ob_wr_valid,
    ob_wr_slot,
    ob_wr_col,
    ob_wr_data,
    ob_cancel,
    ob_crc_valid,
    ob_crc_ok,
    fold_valid,
    fold_acc,
    fold_ctx,
    fold_gen,
    fold_index,
    fold_col,
    fold_data,
    acc_rd_valid,
    acc_rd_acc,
    acc_rd_col,
    acc_rd_bits,
    stat_stalls,
    stat_iters
);

  localparam Z = CIRC;
  localparam SB = SOFT_BITS;
  localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam G = `ERF_GEN_W;
  localparam APP_W = `ERF_APP_W;
  localparam POS_W = `ERF_POS_W;
  localparam ITER_W = `ERF_ITER_W;
  localparam INDEX_W = `ERF_CIRC_IDX_W;
  localparam LAYER_W = 4;
  localparam STATE_W = Z * (2 * (`ERF_MSG_W - 1) + POS_W + 1);
  localparam Q_DEPTH = 2 * `ERF_LAYER_CIRCS;
  localparam Q_ADDR_W = 7;
  localparam SHIFT_W = (Z > 1) ? $clog2(Z) : 1;
  localparam Q_W = Z * APP_W + Z + `ERF_COL_W + SHIFT_W;
  localparam STAT_W = 32;
  localparam MEMBER_W = 5;

  input wire clk;
  input wire rst;
  input wire cfg_valid;
  input wire cfg_write;
  input wire [13:0] cfg_addr;
  input wire [31:0] cfg_wdata;
  output wire cfg_ready;
  output wire [31:0] cfg_rdata;
  output wire cfg_error;
  input wire ctrl_enable;
  input wire [`ERF_DEC_MODE_W-1:0] dec_mode;
  input wire [`ERF_WEIGHT_W-1:0] synd_limit;
  input wire [CONTEXTS*G-1:0] ctx_gen;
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
  output wire sb_rd_valid;
  output wire [`ERF_BUF_W-1:0] sb_rd_buf;
  output wire [`ERF_BUF_W-1:0] sb_rd_nbuf;
  output wire [`ERF_COL_W-1:0] sb_rd_col;
  input wire [Z*SB-1:0] sb_rd_bins;
  input wire [Z-1:0] sb_rd_nbits;
  output wire map_valid;
  output wire [`ERF_LLR_SEL_W-1:0] map_sel;
  output wire [`ERF_BUF_W-1:0] map_buf;
  output wire [1:0] map_defect;
  output wire [`ERF_COL_W-1:0] map_col;
  output wire [Z*SB-1:0] map_bins;
  output wire [Z-1:0] map_nbits;
  input wire [Z*`ERF_LLR_W-1:0] map_llr;
  output wire tally_valid;
  output wire tally_start;
  output wire [`ERF_BUF_W-1:0] tally_buf;
  output wire [1:0] tally_defect;
  output wire [`ERF_COL_W-1:0] tally_col;
  output wire [Z*SB-1:0] tally_bins;
  output wire [Z-1:0] tally_nbits;
  output wire [Z-1:0] tally_dec;
  output wire ob_req;
  input wire ob_gnt;
  input wire ob_gnt_slot;
  output wire ob_wr_valid;
  output wire ob_wr_slot;
  output wire [6:0] ob_wr_col;
  output wire [Z-1:0] ob_wr_data;
  output wire ob_cancel;
  input wire ob_crc_valid;
  input wire ob_crc_ok;
  output wire fold_valid;
  output wire fold_acc;
  output wire [CTX_W-1:0] fold_ctx;
  output wire [G-1:0] fold_gen;
  output wire [MEMBER_W-1:0] fold_index;
  output wire [`ERF_COL_W-1:0] fold_col;
  output wire [Z-1:0] fold_data;
  output wire acc_rd_valid;
  output wire acc_rd_acc;
  output wire [`ERF_COL_W-1:0] acc_rd_col;
  input wire [Z-1:0] acc_rd_bits;
  output wire [STAT_W-1:0] stat_stalls;
  output wire [STAT_W-1:0] stat_iters;

  // command fields
  wire [`ERF_BUF_W-1:0] cmd_buf;
  wire [`ERF_BUF_W-1:0] cmd_nbuf;
  wire [`ERF_LLR_SEL_W-1:0] cmd_llr_sel;
  wire [1:0] cmd_defect;
  wire [2:0] cmd_threshold;
  wire [`ERF_DEC_MODE_W-1:0] cmd_mode;
  wire out_enable;
  wire out_slot;
  wire [ITER_W-1:0] iter_stop;

  // code table and prefetch
  wire fetch_req;
  wire [INDEX_W-1:0] fetch_index;
  wire fetch_grant;
  wire [`ERF_COL_W-1:0] fetch_col;
  wire [SHIFT_W-1:0] fetch_shift;
  wire [POS_W-1:0] fetch_pos2;
  wire fetch_start;
  wire fetch_flush;
  wire fetch_enable;
  wire head_valid;
  wire [`ERF_COL_W-1:0] head_col;
  wire [SHIFT_W-1:0] head_shift;
  wire [POS_W-1:0] head_pos2;
  wire [POS_W-1:0] head_pos;
  wire [LAYER_W-1:0] head_layer;
  wire [INDEX_W-1:0] head_index;
  wire [ITER_W-1:0] head_iter;
  wire [`ERF_COL_W-1:0] next_head_col;
  wire pop;

  // scoreboard
  wire board_flush;
  wire board_set_valid;
  wire [`ERF_COL_W-1:0] board_set_col;
  wire [`ERF_COL_W-1:0] board_query_col;
  wire board_query_pending;

  // pass-1 issue
  wire iss_valid;
  wire [`ERF_COL_W-1:0] iss_col;
  wire [SHIFT_W-1:0] iss_shift;
  wire [POS_W-1:0] iss_pos;
  wire [LAYER_W-1:0] iss_layer;
  wire [INDEX_W-1:0] iss_index;
  wire [ITER_W-1:0] iss_iter;
  wire iss_zero;

  // APP memory
  wire app_rd_en;
  wire [`ERF_COL_W-1:0] app_next_addr;
  // the address in use, for the bound scoreboard checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ERF_COL_W-1:0] app_rd_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [Z*APP_W-1:0] app_rd_data;
  wire app_wr_en;
  wire [`ERF_COL_W-1:0] app_wr_addr;
  wire update_wr_en;
  wire [`ERF_COL_W-1:0] update_wr_addr;
  wire [Z*APP_W-1:0] update_wr_data;

  // soft buffer and mapper
  wire req_valid;
  wire [1:0] req_kind;
  wire [`ERF_COL_W-1:0] req_col;
  wire [SHIFT_W-1:0] req_shift;
  wire req_last;
  wire bins_valid;
  wire [1:0] bins_kind;
  wire [`ERF_COL_W-1:0] bins_col;
  wire [SHIFT_W-1:0] bins_shift;
  wire bins_last;
  wire [Z*SB-1:0] soft_bins;
  wire [Z-1:0] nbits;
  wire init_wr_valid;
  wire [`ERF_COL_W-1:0] init_wr_col;
  wire [Z*APP_W-1:0] init_wr_data;
  wire channel_busy;

  // check memory
  wire chk_rd_en;
  wire [LAYER_W-1:0] chk_rd_addr;
  wire [STATE_W-1:0] chk_rd_data;
  wire chk_wr_en;
  wire [LAYER_W-1:0] chk_wr_addr;
  wire [STATE_W-1:0] chk_wr_data;
  wire [Z-1:0] sign_rd_data;
  wire sign_wr_en;
  wire [INDEX_W-1:0] sign_wr_addr;
  wire [Z-1:0] sign_wr_data;

  // Q store
  wire q_wr_en;
  wire [Q_ADDR_W-1:0] q_wr_addr;
  wire [Q_W-1:0] q_wr_data;
  wire q_rd_en;
  wire [Q_ADDR_W-1:0] q_rd_addr;
  wire [Q_W-1:0] q_rd_data;

  // pass 1 to pass 2
  wire [STATE_W-1:0] layer_state;
  wire launch_valid;
  wire [LAYER_W-1:0] launch_layer;
  wire [ITER_W-1:0] launch_iter;
  wire layer_valid;
  wire layer_ok;
  wire [LAYER_W-1:0] layer_num;
  wire pass1_busy;
  wire p2_valid;
  wire [LAYER_W-1:0] p2_layer;
  wire [POS_W-1:0] p2_slot;
  wire [ITER_W-1:0] p2_iter;
  wire [POS_W-1:0] p2_pos;
  wire slot_valid;
  wire slot_ok;
  wire [LAYER_W-1:0] slot_layer;
  wire [POS_W-1:0] slot_index;
  wire [ITER_W-1:0] slot_iter;
  wire pass2_busy;

  // syndrome weight and final pass
  wire synd_start;
  wire [`ERF_WEIGHT_W-1:0] weight;
  wire weight_done;
  wire synd_busy;
  wire final_start;
  wire final_issue;
  wire final_kill;
  wire [`ERF_COUNT_W-1:0] cnt01;
  wire [`ERF_COUNT_W-1:0] cnt10;
  wire final_busy;
  wire pipe_busy;

  assign pipe_busy = pass1_busy || pass2_busy || channel_busy || synd_busy;

  // RAID fields of the command, unused in a build without the RAID unit
  wire raid_member;
  wire raid_parity;
  wire raid_acc;
  wire [MEMBER_W-1:0] raid_index;
  wire raid_src_acc;
  wire cmd_src_acc;
  wire cmd_acc;
  wire [MEMBER_W-1:0] cmd_index;
  wire final_tally;
  wire col_rd_valid;
  wire [Z*SB-1:0] col_bins;
  wire [Z-1:0] col_nbits;
  reg [Z*SB-1:0] acc_bins;
  integer b;

  generate
    if (RAID != 0) begin : g_raid
      assign raid_member = dc_member;
      assign raid_parity = dc_parity;
      assign raid_acc = dc_acc;
      assign raid_index = dc_index;
      assign raid_src_acc = dc_src_acc;
    end else begin : g_no_raid
      assign raid_member = 1'b0;
      assign raid_parity = 1'b0;
      assign raid_acc = 1'b0;
      assign raid_index = {MEMBER_W{1'b0}};
      assign raid_src_acc = 1'b0;
      wire unused_raid;
      assign unused_raid = &{1'b0, dc_member, dc_parity, dc_acc, dc_index, dc_src_acc, acc_rd_bits};
    end
  endgenerate

  // column reads go to the soft assembler, or to the accumulator for a rebuilt page with one read per cell
  always @* begin
    acc_bins = {(Z * SB) {1'b0}};
    for (b = 0; b < Z; b = b + 1) begin
      acc_bins[b*SB] = acc_rd_bits[b];
    end
  end

  assign sb_rd_valid = col_rd_valid && !cmd_src_acc;
  assign acc_rd_valid = col_rd_valid && cmd_src_acc;
  assign acc_rd_acc = cmd_acc;
  assign acc_rd_col = sb_rd_col;
  assign col_bins = cmd_src_acc ? acc_bins : sb_rd_bins;
  assign col_nbits = cmd_src_acc ? {Z{1'b0}} : sb_rd_nbits;

  // member fold
  assign fold_acc = cmd_acc;
  assign fold_ctx = dd_ctx;
  assign fold_gen = dd_gen;
  assign fold_index = cmd_index;

  // Memory ports stay idle in reset, whatever state the pipeline registers start in.
  wire app_rd_live = app_rd_en && !rst;
  wire init_wr_live = init_wr_valid && !rst;
  wire update_wr_live = update_wr_en && !rst;
  wire chk_rd_live = chk_rd_en && !rst;
  wire chk_wr_live = chk_wr_en && !rst;
  wire sign_rd_live = iss_valid && !rst;
  wire sign_wr_live = sign_wr_en && !rst;
  wire q_rd_live = q_rd_en && !rst;
  wire q_wr_live = q_wr_en && !rst;

  erf_ldpc_code_table #(
      .CIRC(CIRC)
  ) u_code_table (
      .clk        (clk),
      .rst        (rst),
      .cfg_valid  (cfg_valid),
      .cfg_write  (cfg_write),
      .cfg_addr   (cfg_addr),
      .cfg_wdata  (cfg_wdata),
      .cfg_ready  (cfg_ready),
      .cfg_rdata  (cfg_rdata),
      .cfg_error  (cfg_error),
      .ctrl_enable(ctrl_enable),
      .dec_busy   (dec_busy),
      .fetch_req  (fetch_req),
      .fetch_index(fetch_index),
      .fetch_grant(fetch_grant),
      .fetch_col  (fetch_col),
      .fetch_shift(fetch_shift),
      .fetch_pos2 (fetch_pos2)
  );

  erf_ldpc_fetch #(
      .CIRC (CIRC),
      .DEPTH(4)
  ) u_fetch (
      .clk        (clk),
      .rst        (rst),
      .start      (fetch_start),
      .flush      (fetch_flush),
      .enable     (fetch_enable),
      .iter_stop  (iter_stop),
      .fetch_req  (fetch_req),
      .fetch_index(fetch_index),
      .fetch_grant(fetch_grant),
      .fetch_col  (fetch_col),
      .fetch_shift(fetch_shift),
      .fetch_pos2 (fetch_pos2),
      .pop        (pop),
      .head_valid (head_valid),
      .head_col   (head_col),
      .head_shift (head_shift),
      .head_pos2  (head_pos2),
      .head_pos   (head_pos),
      .head_layer (head_layer),
      .head_index (head_index),
      .head_iter  (head_iter),
      .next_col   (next_head_col)
  );

  erf_ldpc_scoreboard u_scoreboard (
      .clk          (clk),
      .rst          (rst),
      .flush        (board_flush),
      .set_valid    (board_set_valid),
      .set_col      (board_set_col),
      .clear_valid  (app_wr_en),
      .clear_col    (app_wr_addr),
      .query_col    (board_query_col),
      .query_pending(board_query_pending)
  );

  erf_ldpc_ctrl #(
      .CIRC    (CIRC),
      .CONTEXTS(CONTEXTS)
  ) u_ctrl (
      .clk                (clk),
      .rst                (rst),
      .ctx_gen            (ctx_gen),
      .synd_limit         (synd_limit),
      .dec_mode           (dec_mode),
      .dc_valid           (dc_valid),
      .dc_ready           (dc_ready),
      .dc_ctx             (dc_ctx),
      .dc_gen             (dc_gen),
      .dc_buf             (dc_buf),
      .dc_nbuf            (dc_nbuf),
      .dc_llr_sel         (dc_llr_sel),
      .dc_reads           (dc_reads),
      .dc_iter_limit      (dc_iter_limit),
      .dc_first           (dc_first),
      .dc_defect          (dc_defect),
      .dc_output          (dc_output),
      .dc_member          (raid_member),
      .dc_parity          (raid_parity),
      .dc_acc             (raid_acc),
      .dc_index           (raid_index),
      .dc_src_acc         (raid_src_acc),
      .dd_valid           (dd_valid),
      .dd_ready           (dd_ready),
      .dd_ctx             (dd_ctx),
      .dd_gen             (dd_gen),
      .dd_converged       (dd_converged),
      .dd_crc_ok          (dd_crc_ok),
      .dd_early           (dd_early),
      .dd_iters           (dd_iters),
      .dd_weight          (dd_weight),
      .dd_cnt01           (dd_cnt01),
      .dd_cnt10           (dd_cnt10),
      .dd_slot            (dd_slot),
      .dd_folded          (dd_folded),
      .dec_buf_active     (dec_buf_active),
      .dec_busy           (dec_busy),
      .ob_req             (ob_req),
      .ob_gnt             (ob_gnt),
      .ob_gnt_slot        (ob_gnt_slot),
      .ob_cancel          (ob_cancel),
      .ob_crc_valid       (ob_crc_valid),
      .ob_crc_ok          (ob_crc_ok),
      .cmd_buf            (cmd_buf),
      .cmd_nbuf           (cmd_nbuf),
      .cmd_llr_sel        (cmd_llr_sel),
      .cmd_defect         (cmd_defect),
      .cmd_threshold      (cmd_threshold),
      .cmd_mode           (cmd_mode),
      .out_enable         (out_enable),
      .out_slot           (out_slot),
      .cmd_src_acc        (cmd_src_acc),
      .cmd_acc            (cmd_acc),
      .cmd_index          (cmd_index),
      .iter_stop          (iter_stop),
      .fetch_start        (fetch_start),
      .fetch_flush        (fetch_flush),
      .fetch_enable       (fetch_enable),
      .head_valid         (head_valid),
      .head_col           (head_col),
      .head_shift         (head_shift),
      .head_pos2          (head_pos2),
      .head_pos           (head_pos),
      .head_layer         (head_layer),
      .head_index         (head_index),
      .head_iter          (head_iter),
      .next_head_col      (next_head_col),
      .pop                (pop),
      .board_flush        (board_flush),
      .board_set_valid    (board_set_valid),
      .board_set_col      (board_set_col),
      .board_query_col    (board_query_col),
      .board_query_pending(board_query_pending),
      .iss_valid          (iss_valid),
      .iss_col            (iss_col),
      .iss_shift          (iss_shift),
      .iss_pos            (iss_pos),
      .iss_layer          (iss_layer),
      .iss_index          (iss_index),
      .iss_iter           (iss_iter),
      .iss_zero           (iss_zero),
      .app_rd_en          (app_rd_en),
      .app_next_addr      (app_next_addr),
      .req_valid          (req_valid),
      .req_kind           (req_kind),
      .req_col            (req_col),
      .req_shift          (req_shift),
      .req_last           (req_last),
      .launch_valid       (launch_valid),
      .launch_layer       (launch_layer),
      .launch_iter        (launch_iter),
      .p2_valid           (p2_valid),
      .p2_layer           (p2_layer),
      .p2_slot            (p2_slot),
      .p2_iter            (p2_iter),
      .p2_pos             (p2_pos),
      .layer_valid        (layer_valid),
      .layer_ok           (layer_ok),
      .layer_num          (layer_num),
      .slot_valid         (slot_valid),
      .slot_ok            (slot_ok),
      .slot_layer         (slot_layer),
      .slot_index         (slot_index),
      .slot_iter          (slot_iter),
      .synd_start         (synd_start),
      .weight             (weight),
      .weight_done        (weight_done),
      .final_start        (final_start),
      .final_issue        (final_issue),
      .final_kill         (final_kill),
      .cnt01              (cnt01),
      .cnt10              (cnt10),
      .pipe_busy          (pipe_busy),
      .final_busy         (final_busy),
      .stat_stalls        (stat_stalls),
      .stat_iters         (stat_iters)
  );

  erf_ldpc_app_mem #(
      .CIRC(CIRC)
  ) u_app_mem (
      .clk           (clk),
      .rd_en         (app_rd_live),
      .rd_next_addr  (app_next_addr),
      .rd_addr       (app_rd_addr),
      .rd_data       (app_rd_data),
      .init_wr_en    (init_wr_live),
      .init_wr_addr  (init_wr_col),
      .init_wr_data  (init_wr_data),
      .update_wr_en  (update_wr_live),
      .update_wr_addr(update_wr_addr),
      .update_wr_data(update_wr_data),
      .wr_en         (app_wr_en),
      .wr_addr       (app_wr_addr)
  );

  erf_ldpc_channel #(
      .CIRC     (CIRC),
      .SOFT_BITS(SOFT_BITS)
  ) u_channel (
      .clk          (clk),
      .rst          (rst),
      .cmd_buf      (cmd_buf),
      .cmd_nbuf     (cmd_nbuf),
      .cmd_llr_sel  (cmd_llr_sel),
      .cmd_defect   (cmd_defect),
      .cmd_fine     (cmd_mode[`ERF_DEC_MODE_FINE]),
      .req_valid    (req_valid),
      .req_kind     (req_kind),
      .req_col      (req_col),
      .req_shift    (req_shift),
      .req_last     (req_last),
      .sb_rd_valid  (col_rd_valid),
      .sb_rd_buf    (sb_rd_buf),
      .sb_rd_nbuf   (sb_rd_nbuf),
      .sb_rd_col    (sb_rd_col),
      .sb_rd_bins   (col_bins),
      .sb_rd_nbits  (col_nbits),
      .map_valid    (map_valid),
      .map_sel      (map_sel),
      .map_buf      (map_buf),
      .map_defect   (map_defect),
      .map_col      (map_col),
      .map_bins     (map_bins),
      .map_nbits    (map_nbits),
      .map_llr      (map_llr),
      .bins_valid   (bins_valid),
      .bins_kind    (bins_kind),
      .bins_col     (bins_col),
      .bins_shift   (bins_shift),
      .bins_last    (bins_last),
      .soft_bins    (soft_bins),
      .nbits        (nbits),
      .init_wr_valid(init_wr_valid),
      .init_wr_col  (init_wr_col),
      .init_wr_data (init_wr_data),
      .busy         (channel_busy)
  );

  erf_ldpc_chk_mem #(
      .CIRC(CIRC)
  ) u_chk_mem (
      .clk          (clk),
      .state_rd_en  (chk_rd_live),
      .state_rd_addr(chk_rd_addr),
      .state_rd_data(chk_rd_data),
      .state_wr_en  (chk_wr_live),
      .state_wr_addr(chk_wr_addr),
      .state_wr_data(chk_wr_data),
      .sign_rd_en   (sign_rd_live),
      .sign_rd_addr (iss_index),
      .sign_rd_data (sign_rd_data),
      .sign_wr_en   (sign_wr_live),
      .sign_wr_addr (sign_wr_addr),
      .sign_wr_data (sign_wr_data)
  );

  // Q and the read signs of two layers in flight
  erf_ram_1r1w #(
      .DEPTH(Q_DEPTH),
      .WIDTH(Q_W)
  ) u_q_ram (
      .clk    (clk),
      .rd_en  (q_rd_live),
      .rd_addr(q_rd_addr),
      .rd_data(q_rd_data),
      .wr_en  (q_wr_live),
      .wr_addr(q_wr_addr),
      .wr_data(q_wr_data)
  );

  erf_ldpc_pass1 #(
      .CIRC(CIRC)
  ) u_pass1 (
      .clk         (clk),
      .rst         (rst),
      .mode        (cmd_mode),
      .in_valid    (iss_valid),
      .in_col      (iss_col),
      .in_shift    (iss_shift),
      .in_pos      (iss_pos),
      .in_layer    (iss_layer),
      .in_index    (iss_index),
      .in_iter     (iss_iter),
      .in_zero     (iss_zero),
      .app_rd_data (app_rd_data),
      .sign_rd_data(sign_rd_data),
      .chk_rd_en   (chk_rd_en),
      .chk_rd_addr (chk_rd_addr),
      .chk_rd_data (chk_rd_data),
      .chk_wr_en   (chk_wr_en),
      .chk_wr_addr (chk_wr_addr),
      .chk_wr_data (chk_wr_data),
      .sign_wr_en  (sign_wr_en),
      .sign_wr_addr(sign_wr_addr),
      .sign_wr_data(sign_wr_data),
      .q_wr_en     (q_wr_en),
      .q_wr_addr   (q_wr_addr),
      .q_wr_data   (q_wr_data),
      .state       (layer_state),
      .launch_valid(launch_valid),
      .launch_layer(launch_layer),
      .launch_iter (launch_iter),
      .layer_valid (layer_valid),
      .layer_ok    (layer_ok),
      .layer_num   (layer_num),
      .busy        (pass1_busy)
  );

  erf_ldpc_pass2 #(
      .CIRC(CIRC)
  ) u_pass2 (
      .clk        (clk),
      .rst        (rst),
      .iter_stop  (iter_stop),
      .fine       (cmd_mode[`ERF_DEC_MODE_FINE]),
      .state      (layer_state),
      .in_valid   (p2_valid),
      .in_layer   (p2_layer),
      .in_slot    (p2_slot),
      .in_iter    (p2_iter),
      .in_pos     (p2_pos),
      .q_rd_en    (q_rd_en),
      .q_rd_addr  (q_rd_addr),
      .q_rd_data  (q_rd_data),
      .app_wr_en  (update_wr_en),
      .app_wr_addr(update_wr_addr),
      .app_wr_data(update_wr_data),
      .slot_valid (slot_valid),
      .slot_ok    (slot_ok),
      .slot_layer (slot_layer),
      .slot_index (slot_index),
      .slot_iter  (slot_iter),
      .busy       (pass2_busy)
  );

  erf_ldpc_synd #(
      .CIRC     (CIRC),
      .SOFT_BITS(SOFT_BITS)
  ) u_synd (
      .clk        (clk),
      .rst        (rst),
      .start      (synd_start),
      .threshold  (cmd_threshold),
      .in_valid   (bins_valid && (bins_kind == 2'd1)),
      .in_bins    (soft_bins),
      .in_shift   (bins_shift),
      .in_last    (bins_last),
      .weight     (weight),
      .weight_done(weight_done),
      .busy       (synd_busy)
  );

  erf_ldpc_final #(
      .CIRC     (CIRC),
      .SOFT_BITS(SOFT_BITS)
  ) u_final (
      .clk          (clk),
      .rst          (rst),
      .start        (final_start),
      .kill         (final_kill),
      .issue        (final_issue),
      .threshold    (cmd_threshold),
      .output_enable(out_enable),
      .output_slot  (out_slot),
      .app_rd_data  (app_rd_data),
      .bins_valid   (bins_valid && (bins_kind == 2'd2)),
      .fold_in      (bins_valid && (bins_kind == 2'd3)),
      .bins_col     (bins_col),
      .soft_bins    (soft_bins),
      .tally_valid  (final_tally),
      .tally_start  (tally_start),
      .tally_col    (tally_col),
      .tally_dec    (tally_dec),
      .ob_wr_valid  (ob_wr_valid),
      .ob_wr_slot   (ob_wr_slot),
      .ob_wr_col    (ob_wr_col),
      .ob_wr_data   (ob_wr_data),
      .fold_valid   (fold_valid),
      .fold_col     (fold_col),
      .fold_data    (fold_data),
      .cnt01        (cnt01),
      .cnt10        (cnt10),
      .busy         (final_busy)
  );

  // A rebuilt page has no soft buffer, so its final pass leaves every tally alone.
  assign tally_valid = final_tally && !cmd_src_acc;
  assign tally_buf = cmd_buf;
  assign tally_defect = cmd_defect;
  assign tally_bins = soft_bins;
  assign tally_nbits = nbits;

endmodule
