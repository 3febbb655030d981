// Suhl-ERF read-recovery engine
//
// The units meet only here. The flow sequencer runs the contexts and posts commands to the read issuer, the decoder, the
// DRAM writer and the completion queue. Read data passes the intake into the soft buffers, and the decoder reads them
// through the LLR mapper and writes corrected pages into the output buffer.

`include "erf_defs.vh"

module erf_top #(
    parameter CIRC       = 256,
    parameter CONTEXTS   = 32,
    parameter SOFT_BITS  = 3,
    parameter STRIPE_MAX = 31
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   rst_por,

    // registers
    input  wire                   s_apb_psel,
    input  wire                   s_apb_penable,
    input  wire                   s_apb_pwrite,
    input  wire [15:0]            s_apb_paddr,
    input  wire [31:0]            s_apb_pwdata,
    input  wire [3:0]             s_apb_pstrb,
    input  wire [2:0]             s_apb_pprot,
    output wire [31:0]            s_apb_prdata,
    output wire                   s_apb_pready,
    output wire                   s_apb_pslverr,

    // job queue
    input  wire                   s_job_tvalid,
    output wire                   s_job_tready,
    input  wire [63:0]            s_job_tdata,
    input  wire                   s_job_tlast,

    // completion queue
    output wire                   m_cpl_tvalid,
    input  wire                   m_cpl_tready,
    output wire [63:0]            m_cpl_tdata,
    output wire                   m_cpl_tlast,

    // read descriptors
    output wire                   m_rd_tvalid,
    input  wire                   m_rd_tready,
    output wire [63:0]            m_rd_tdata,
    output wire                   m_rd_tlast,

    // read data and status
    input  wire                   s_rdat_tvalid,
    output wire                   s_rdat_tready,
    input  wire [127:0]           s_rdat_tdata,
    input  wire                   s_rdat_tlast,
    input  wire [`ERF_TUSER_W-1:0] s_rdat_tuser,

    // buffer DRAM
    output wire                   m_axi_awvalid,
    input  wire                   m_axi_awready,
    output wire [`ERF_ADDR_W-1:0] m_axi_awaddr,
    output wire [3:0]             m_axi_awid,
    output wire [7:0]             m_axi_awlen,
    output wire [2:0]             m_axi_awsize,
    output wire [1:0]             m_axi_awburst,
    output wire [3:0]             m_axi_awcache,
    output wire [2:0]             m_axi_awprot,
    output wire                   m_axi_wvalid,
    input  wire                   m_axi_wready,
    output wire [127:0]           m_axi_wdata,
    output wire [15:0]            m_axi_wstrb,
    output wire                   m_axi_wlast,
    input  wire                   m_axi_bvalid,
    output wire                   m_axi_bready,
    input  wire [3:0]             m_axi_bid,
    input  wire [1:0]             m_axi_bresp,

    output wire                   irq
);

  localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam GEN_W = `ERF_GEN_W;
  localparam Z     = CIRC;
  localparam SB    = SOFT_BITS;

  // configuration bus
  wire        cfg_write;
  wire [13:0] cfg_addr;
  wire [31:0] cfg_wdata;
  wire        cfg_valid_flow;
  wire        cfg_valid_llr;
  wire        cfg_valid_cal;
  wire        cfg_valid_dec;
  wire        cfg_ready_flow;
  wire        cfg_ready_llr;
  wire        cfg_ready_cal;
  wire        cfg_ready_dec;
  wire [31:0] cfg_rdata_flow;
  wire [31:0] cfg_rdata_llr;
  wire [31:0] cfg_rdata_cal;
  wire [31:0] cfg_rdata_dec;
  wire        cfg_error_flow;
  wire        cfg_error_llr;
  wire        cfg_error_cal;
  wire        cfg_error_dec;
  wire        cfg_valid_stats;
  wire        cfg_ready_stats;
  wire [31:0] cfg_rdata_stats;
  wire        cfg_error_stats;
  wire        cfg_valid_raid;
  wire        cfg_ready_raid;
  wire [31:0] cfg_rdata_raid;
  wire        cfg_error_raid;

  // settings
  wire        ctrl_enable;
  wire [7:0]  table_valid;
  wire [16*6-1:0] cap;
  wire [15:0] erased_limit;
  wire [15:0] zero_limit;
  wire [15:0] synd_limit;
  wire [`ERF_DEC_MODE_W-1:0] dec_mode;
  wire [15:0] flat_limit;
  wire [23:0] quarantine_time;
  wire        quar_clear;
  wire        abort_valid;
  wire [15:0] abort_tag;

  // error causes
  wire        err_stale_tag;
  wire [5:0]  err_set_flow;
  wire [5:0]  err_set_axi;

  // status
  wire [7:0]  busy_contexts;
  wire        flow_idle;
  wire        dec_busy;
  wire        writer_idle;
  wire        guard_active;
  wire        quarantine_active;
  wire [31:0] cycle_count;
  wire [CONTEXTS-1:0] buf_wait;

  // generations
  wire [CONTEXTS*GEN_W-1:0] ctx_gen;

  // flow sequencer and read issuer
  wire                      job_start_valid;
  wire [CTX_W-1:0]          job_start_ctx;
  wire [`ERF_BUDGET_W-1:0]  job_start_budget;
  wire [CONTEXTS*`ERF_BUDGET_W-1:0] reads_used;
  wire [CONTEXTS-1:0]       ctx_reads_idle;
  wire                      rg_valid;
  wire [CTX_W-1:0]          rg_ctx;
  wire [GEN_W-1:0]          rg_gen;
  wire                      rg_kind;
  wire [2:0]                rg_level;
  wire [1:0]                rg_series;
  wire [4:0]                rg_first;
  wire [4:0]                rg_count;
  wire [7:0]                rg_delta;
  wire [`ERF_OFFSETS_W-1:0] rg_offsets;
  wire [`ERF_BUF_W-1:0]     rg_buf;
  wire [`ERF_FOLD_W-1:0]    rg_fold;
  wire                      rg_own_page;
  wire [`ERF_CHAN_W-1:0]    rg_chan;
  wire [`ERF_DIE_W-1:0]     rg_die;
  wire [`ERF_PLANE_W-1:0]   rg_plane;
  wire [`ERF_PTYPE_W-1:0]   rg_ptype;
  wire [`ERF_BLOCK_W-1:0]   rg_block;
  wire [`ERF_WL_W-1:0]      rg_wl;
  wire [`ERF_CHAN_W-1:0]    rg_chan1;
  wire [`ERF_DIE_W-1:0]     rg_die1;
  wire [`ERF_OFFSETS_W-1:0] rg_offsets1;
  wire [`ERF_BUF_W-1:0]     rg_buf1;
  wire                      budget_cut_valid;
  wire [CTX_W-1:0]          budget_cut_ctx;
  wire [GEN_W-1:0]          budget_cut_gen;

  // intake events
  wire                      rd_done_valid;
  wire                      rsp_drop_valid;
  wire [CTX_W-1:0]          rd_done_ctx;
  wire [GEN_W-1:0]          rd_done_gen;
  wire [`ERF_RDONE_W-1:0]   rd_done_status;
  wire [`ERF_FOLD_W-1:0]    rd_done_fold;
  wire [4:0]                rd_done_index;
  wire [15:0]               rd_done_ones;

  // read-done events taken or dropped by the flow
  wire                      rsp_taken_valid;
  wire [`ERF_RDONE_W-1:0]   rsp_taken_status;
  wire                      rsp_stale_valid;

  // tag table between issuer and intake
  wire [`ERF_TAG_W-1:0]     tag_lookup_tag;
  wire                      tag_lookup_busy;
  wire                      tag_lookup_quarantined;
  wire [CTX_W-1:0]          tag_lookup_ctx;
  wire [GEN_W-1:0]          tag_lookup_gen;
  wire [`ERF_BUF_W-1:0]     tag_lookup_buf;
  wire                      tag_lookup_kind;
  wire [`ERF_FOLD_W-1:0]    tag_lookup_fold;
  wire [4:0]                tag_lookup_index;
  wire                      tag_lookup_own_page;
  wire [`ERF_CHAN_W-1:0]    tag_lookup_chan;
  wire                      tag_release_valid;
  wire [`ERF_TAG_W-1:0]     tag_release_tag;
  wire                      tag_release_busy;
  wire [CTX_W-1:0]          tag_release_ctx;
  wire [`ERF_CHAN_W-1:0]    tag_release_chan;
  wire                      tag_release_abnormal;

  // intake to soft assembler
  wire                      fa_valid;
  wire [`ERF_BUF_W-1:0]     fa_buf;
  wire [7:0]                fa_word;
  wire                      fa_half;
  wire [127:0]              fa_data;
  wire [`ERF_FOLD_W-1:0]    fa_fold;
  wire [CTX_W-1:0]          fa_ctx;
  wire [GEN_W-1:0]          fa_gen;

  // buffers
  wire                      buf_setup_valid;
  wire [`ERF_BUF_W-1:0]     buf_setup_buf;
  wire                      buf_setup_clear;
  wire                      buf_setup_neighbor;
  wire                      buf_setup_ones;
  wire [`ERF_BUFFERS-1:0]   buf_quiet;

  // decode commands and results
  wire                      dc_valid;
  wire                      dc_ready;
  wire [CTX_W-1:0]          dc_ctx;
  wire [GEN_W-1:0]          dc_gen;
  wire [`ERF_BUF_W-1:0]     dc_buf;
  wire [`ERF_BUF_W-1:0]     dc_nbuf;
  wire [`ERF_LLR_SEL_W-1:0] dc_llr_sel;
  wire [2:0]                dc_reads;
  wire [`ERF_ITER_W-1:0]    dc_iter_limit;
  wire                      dc_first;
  wire [1:0]                dc_defect;
  wire                      dc_output;
  wire                      dc_member;
  wire                      dc_parity;
  wire                      dc_acc;
  wire [4:0]                dc_index;
  wire                      dc_src_acc;
  wire                      dd_valid;
  wire                      dd_ready;
  wire [CTX_W-1:0]          dd_ctx;
  wire [GEN_W-1:0]          dd_gen;
  wire                      dd_converged;
  wire                      dd_crc_ok;
  wire                      dd_early;
  wire [`ERF_ITER_W-1:0]    dd_iters;
  wire [15:0]               dd_weight;
  wire [15:0]               dd_cnt01;
  wire [15:0]               dd_cnt10;
  wire                      dd_slot;
  wire                      dd_folded;

  // RAID unit
  wire                      rc_valid;
  wire [1:0]                rc_kind;
  wire [CTX_W-1:0]          rc_ctx;
  wire [GEN_W-1:0]          rc_gen;
  wire                      rc_acc;
  wire [4:0]                rc_index;
  wire [`ERF_CHAN_W-1:0]    rc_chan;
  wire [`ERF_DIE_W-1:0]     rc_die;
  wire [`ERF_PLANE_W-1:0]   rc_plane;
  wire [`ERF_PTYPE_W-1:0]   rc_ptype;
  wire [`ERF_BUDGET_W-1:0]  rc_left;
  wire                      re_valid;
  wire [CTX_W-1:0]          re_ctx;
  wire [GEN_W-1:0]          re_gen;
  wire                      re_member;
  wire [1:0]                re_answer;
  wire                      re_acc;
  wire                      re_none;
  wire [4:0]                re_index;
  wire [`ERF_CHAN_W-1:0]    re_chan;
  wire [`ERF_DIE_W-1:0]     re_die;
  wire                      re_parity;
  wire [`ERF_PLANE_W-1:0]   re_plane;
  wire [`ERF_PTYPE_W-1:0]   re_ptype;
  wire                      fold_valid;
  wire                      fold_acc;
  wire [CTX_W-1:0]          fold_ctx;
  wire [GEN_W-1:0]          fold_gen;
  wire [4:0]                fold_index;
  wire [`ERF_COL_W-1:0]     fold_col;
  wire [CIRC-1:0]           fold_data;
  wire                      acc_rd_valid;
  wire                      acc_rd_acc;
  wire [`ERF_COL_W-1:0]     acc_rd_col;
  wire [CIRC-1:0]           acc_rd_bits;
  wire [`ERF_BUFFERS-1:0]   dec_buf_active;
  wire [31:0]               dec_stall_count;
  wire [31:0]               dec_iter_count;

  // decoder to soft buffers, mapper and output buffer
  wire                      sb_rd_valid;
  wire [`ERF_BUF_W-1:0]     sb_rd_buf;
  wire [`ERF_BUF_W-1:0]     sb_rd_nbuf;
  wire [7:0]                sb_rd_col;
  wire [Z*SB-1:0]           sb_rd_bins;
  wire [Z-1:0]              sb_rd_nbits;
  wire                      map_valid;
  wire [`ERF_LLR_SEL_W-1:0] map_sel;
  wire [`ERF_BUF_W-1:0]     map_buf;
  wire [1:0]                map_defect;
  wire [7:0]                map_col;
  wire [Z*SB-1:0]           map_bins;
  wire [Z-1:0]              map_nbits;
  wire [Z*`ERF_LLR_W-1:0]   map_llr;
  wire                      tally_valid;
  wire                      tally_start;
  wire [`ERF_BUF_W-1:0]     tally_buf;
  wire [1:0]                tally_defect;
  wire [7:0]                tally_col;
  wire [Z*SB-1:0]           tally_bins;
  wire [Z-1:0]              tally_nbits;
  wire [Z-1:0]              tally_dec;
  wire [`ERF_BUFFERS*`ERF_CLASSES*16-1:0] tally_cells;
  wire [`ERF_BUFFERS*`ERF_CLASSES*16-1:0] tally_ones;
  wire                      ob_req;
  wire                      ob_gnt;
  wire                      ob_gnt_slot;
  wire                      ob_wr_valid;
  wire                      ob_wr_slot;
  wire [6:0]                ob_wr_col;
  wire [Z-1:0]              ob_wr_data;
  wire                      ob_cancel;
  wire                      ob_crc_valid;
  wire                      ob_crc_ok;

  // DRAM writer
  wire                      wr_valid;
  wire                      wr_ready;
  wire [CTX_W-1:0]          wr_ctx;
  wire [GEN_W-1:0]          wr_gen;
  wire                      wr_slot;
  wire [`ERF_ADDR_W-1:0]    wr_addr;
  wire                      commit_req;
  wire [CTX_W-1:0]          commit_ctx;
  wire [GEN_W-1:0]          commit_gen;
  wire                      commit_ack;
  wire                      commit_ok;
  wire                      wr_done_valid;
  wire [CTX_W-1:0]          wr_done_ctx;
  wire [GEN_W-1:0]          wr_done_gen;
  wire                      wr_done_ok;
  wire                      ob_rd_valid;
  wire                      ob_rd_slot;
  wire [7:0]                ob_rd_beat;
  wire [127:0]              ob_rd_data;
  wire                      ob_free_valid;
  wire                      ob_free_slot;

  // completions
  wire                      cq_valid;
  wire                      cq_ready;
  wire [255:0]              cq_record;

  // bias
  wire                      bias_req_valid;
  wire [CTX_W-1:0]          bias_req_ctx;
  wire [GEN_W-1:0]          bias_req_gen;
  wire [`ERF_PTYPE_W-1:0]   bias_req_ptype;
  wire [`ERF_OFFSETS_W-1:0] bias_req_offsets;
  wire [15:0]               bias_req_cnt01;
  wire [15:0]               bias_req_cnt10;
  wire                      bias_rsp_valid;
  wire [CTX_W-1:0]          bias_rsp_ctx;
  wire [GEN_W-1:0]          bias_rsp_gen;
  wire [`ERF_OFFSETS_W-1:0] bias_rsp_offsets;

  // valley fit and LLR calibration
  wire                      fit_req_valid;
  wire [CTX_W-1:0]          fit_req_ctx;
  wire [GEN_W-1:0]          fit_req_gen;
  wire [`ERF_OFFSET_W-1:0]  fit_req_offset;
  wire [7:0]                fit_req_step;
  wire                      fit_rsp_valid;
  wire [CTX_W-1:0]          fit_rsp_ctx;
  wire [GEN_W-1:0]          fit_rsp_gen;
  wire [`ERF_OFFSET_W-1:0]  fit_rsp_offset;
  wire                      fit_rsp_edge;
  wire                      llr_req_valid;
  wire [CTX_W-1:0]          llr_req_ctx;
  wire [GEN_W-1:0]          llr_req_gen;
  wire [`ERF_BUF_W-1:0]     llr_req_buf;
  wire                      llr_rsp_valid;
  wire [CTX_W-1:0]          llr_rsp_ctx;
  wire [GEN_W-1:0]          llr_rsp_gen;
  wire                      cal_wr_valid;
  wire [`ERF_BUF_W-1:0]     cal_wr_buf;
  wire [`ERF_CLASS_W-1:0]   cal_wr_class;
  wire [`ERF_LLR_W-1:0]     cal_wr_llr;

  // register block
  erf_regs #(
      .CIRC      (CIRC),
      .CONTEXTS  (CONTEXTS),
      .SOFT_BITS (SOFT_BITS),
      .STRIPE_MAX(STRIPE_MAX)
  ) u_regs (
      .clk              (clk),
      .rst              (rst),
      .rst_por          (rst_por),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .cfg_write        (cfg_write),
      .cfg_addr         (cfg_addr),
      .cfg_wdata        (cfg_wdata),
      .cfg_valid_flow   (cfg_valid_flow),
      .cfg_valid_llr    (cfg_valid_llr),
      .cfg_valid_cal    (cfg_valid_cal),
      .cfg_valid_dec    (cfg_valid_dec),
      .cfg_ready_flow   (cfg_ready_flow),
      .cfg_ready_llr    (cfg_ready_llr),
      .cfg_ready_cal    (cfg_ready_cal),
      .cfg_ready_dec    (cfg_ready_dec),
      .cfg_rdata_flow   (cfg_rdata_flow),
      .cfg_rdata_llr    (cfg_rdata_llr),
      .cfg_rdata_cal    (cfg_rdata_cal),
      .cfg_rdata_dec    (cfg_rdata_dec),
      .cfg_error_flow   (cfg_error_flow),
      .cfg_error_llr    (cfg_error_llr),
      .cfg_error_cal    (cfg_error_cal),
      .cfg_error_dec    (cfg_error_dec),
      .cfg_valid_stats  (cfg_valid_stats),
      .cfg_ready_stats  (cfg_ready_stats),
      .cfg_rdata_stats  (cfg_rdata_stats),
      .cfg_error_stats  (cfg_error_stats),
      .cfg_valid_raid   (cfg_valid_raid),
      .cfg_ready_raid   (cfg_ready_raid),
      .cfg_rdata_raid   (cfg_rdata_raid),
      .cfg_error_raid   (cfg_error_raid),
      .ctrl_enable      (ctrl_enable),
      .table_valid      (table_valid),
      .cap              (cap),
      .erased_limit     (erased_limit),
      .zero_limit       (zero_limit),
      .synd_limit       (synd_limit),
      .dec_mode         (dec_mode),
      .flat_limit       (flat_limit),
      .quarantine_time  (quarantine_time),
      .quar_clear       (quar_clear),
      .abort_valid      (abort_valid),
      .abort_tag        (abort_tag),
      .err_stale_tag    (err_stale_tag),
      .err_set_flow     (err_set_flow),
      .err_set_axi      (err_set_axi),
      .busy_contexts    (busy_contexts),
      .flow_idle        (flow_idle),
      .dec_busy         (dec_busy),
      .writer_idle      (writer_idle),
      .guard_active     (guard_active),
      .quarantine_active(quarantine_active),
      .cycle_count      (cycle_count),
      .irq              (irq)
  );

  // flow sequencer
  erf_flow_seq #(
      .CIRC      (CIRC),
      .CONTEXTS  (CONTEXTS),
      .SOFT_BITS (SOFT_BITS),
      .STRIPE_MAX(STRIPE_MAX)
  ) u_flow (
      .clk             (clk),
      .rst             (rst),
      .rst_por         (rst_por),
      .s_job_tvalid    (s_job_tvalid),
      .s_job_tready    (s_job_tready),
      .s_job_tdata     (s_job_tdata),
      .s_job_tlast     (s_job_tlast),
      .cfg_valid       (cfg_valid_flow),
      .cfg_write       (cfg_write),
      .cfg_addr        (cfg_addr),
      .cfg_wdata       (cfg_wdata),
      .cfg_ready       (cfg_ready_flow),
      .cfg_rdata       (cfg_rdata_flow),
      .cfg_error       (cfg_error_flow),
      .ctrl_enable     (ctrl_enable),
      .table_valid     (table_valid),
      .abort_valid     (abort_valid),
      .abort_tag       (abort_tag),
      .err_set         (err_set_flow),
      .rsp_taken_valid (rsp_taken_valid),
      .rsp_taken_status(rsp_taken_status),
      .rsp_stale_valid (rsp_stale_valid),
      .busy_contexts   (busy_contexts),
      .flow_idle       (flow_idle),
      .cycle_count     (cycle_count),
      .ctx_gen         (ctx_gen),
      .job_start_valid (job_start_valid),
      .job_start_ctx   (job_start_ctx),
      .job_start_budget(job_start_budget),
      .reads_used      (reads_used),
      .ctx_reads_idle  (ctx_reads_idle),
      .rg_valid        (rg_valid),
      .rg_ctx          (rg_ctx),
      .rg_gen          (rg_gen),
      .rg_kind         (rg_kind),
      .rg_level        (rg_level),
      .rg_series       (rg_series),
      .rg_first        (rg_first),
      .rg_count        (rg_count),
      .rg_delta        (rg_delta),
      .rg_offsets      (rg_offsets),
      .rg_buf          (rg_buf),
      .rg_fold         (rg_fold),
      .rg_own_page     (rg_own_page),
      .rg_chan         (rg_chan),
      .rg_die          (rg_die),
      .rg_plane        (rg_plane),
      .rg_ptype        (rg_ptype),
      .rg_block        (rg_block),
      .rg_wl           (rg_wl),
      .rg_chan1        (rg_chan1),
      .rg_die1         (rg_die1),
      .rg_offsets1     (rg_offsets1),
      .rg_buf1         (rg_buf1),
      .budget_cut_valid(budget_cut_valid),
      .budget_cut_ctx  (budget_cut_ctx),
      .budget_cut_gen  (budget_cut_gen),
      .rd_done_valid   (rd_done_valid),
      .rd_done_ctx     (rd_done_ctx),
      .rd_done_gen     (rd_done_gen),
      .rd_done_status  (rd_done_status),
      .rd_done_fold    (rd_done_fold),
      .rd_done_index   (rd_done_index),
      .rd_done_ones    (rd_done_ones),
      .buf_setup_valid (buf_setup_valid),
      .buf_setup_buf   (buf_setup_buf),
      .buf_setup_clear (buf_setup_clear),
      .buf_setup_neighbor(buf_setup_neighbor),
      .buf_setup_ones  (buf_setup_ones),
      .buf_quiet       (buf_quiet),
      .dec_buf_active  (dec_buf_active),
      .dc_valid        (dc_valid),
      .dc_ready        (dc_ready),
      .dc_ctx          (dc_ctx),
      .dc_gen          (dc_gen),
      .dc_buf          (dc_buf),
      .dc_nbuf         (dc_nbuf),
      .dc_llr_sel      (dc_llr_sel),
      .dc_reads        (dc_reads),
      .dc_iter_limit   (dc_iter_limit),
      .dc_first        (dc_first),
      .dc_defect       (dc_defect),
      .dc_output       (dc_output),
      .dc_member       (dc_member),
      .dc_parity       (dc_parity),
      .dc_acc          (dc_acc),
      .dc_index        (dc_index),
      .dc_src_acc      (dc_src_acc),
      .dd_valid        (dd_valid),
      .dd_ready        (dd_ready),
      .dd_ctx          (dd_ctx),
      .dd_gen          (dd_gen),
      .dd_converged    (dd_converged),
      .dd_crc_ok       (dd_crc_ok),
      .dd_early        (dd_early),
      .dd_iters        (dd_iters),
      .dd_weight       (dd_weight),
      .dd_cnt01        (dd_cnt01),
      .dd_cnt10        (dd_cnt10),
      .dd_slot         (dd_slot),
      .dd_folded       (dd_folded),
      .wr_valid        (wr_valid),
      .wr_ready        (wr_ready),
      .wr_ctx          (wr_ctx),
      .wr_gen          (wr_gen),
      .wr_slot         (wr_slot),
      .wr_addr         (wr_addr),
      .commit_req      (commit_req),
      .commit_ctx      (commit_ctx),
      .commit_gen      (commit_gen),
      .commit_ack      (commit_ack),
      .commit_ok       (commit_ok),
      .wr_done_valid   (wr_done_valid),
      .wr_done_ctx     (wr_done_ctx),
      .wr_done_gen     (wr_done_gen),
      .wr_done_ok      (wr_done_ok),
      .cq_valid        (cq_valid),
      .cq_ready        (cq_ready),
      .cq_record       (cq_record),
      .bias_req_valid  (bias_req_valid),
      .bias_req_ctx    (bias_req_ctx),
      .bias_req_gen    (bias_req_gen),
      .bias_req_ptype  (bias_req_ptype),
      .bias_req_offsets(bias_req_offsets),
      .bias_req_cnt01  (bias_req_cnt01),
      .bias_req_cnt10  (bias_req_cnt10),
      .bias_rsp_valid  (bias_rsp_valid),
      .bias_rsp_ctx    (bias_rsp_ctx),
      .bias_rsp_gen    (bias_rsp_gen),
      .bias_rsp_offsets(bias_rsp_offsets),
      .fit_req_valid   (fit_req_valid),
      .fit_req_ctx     (fit_req_ctx),
      .fit_req_gen     (fit_req_gen),
      .fit_req_offset  (fit_req_offset),
      .fit_req_step    (fit_req_step),
      .fit_rsp_valid   (fit_rsp_valid),
      .fit_rsp_ctx     (fit_rsp_ctx),
      .fit_rsp_gen     (fit_rsp_gen),
      .fit_rsp_offset  (fit_rsp_offset),
      .fit_rsp_edge    (fit_rsp_edge),
      .llr_req_valid   (llr_req_valid),
      .llr_req_ctx     (llr_req_ctx),
      .llr_req_gen     (llr_req_gen),
      .llr_req_buf     (llr_req_buf),
      .llr_rsp_valid   (llr_rsp_valid),
      .llr_rsp_ctx     (llr_rsp_ctx),
      .llr_rsp_gen     (llr_rsp_gen),
      .rc_valid        (rc_valid),
      .rc_kind         (rc_kind),
      .rc_ctx          (rc_ctx),
      .rc_gen          (rc_gen),
      .rc_acc          (rc_acc),
      .rc_index        (rc_index),
      .rc_chan         (rc_chan),
      .rc_die          (rc_die),
      .rc_plane        (rc_plane),
      .rc_ptype        (rc_ptype),
      .rc_left         (rc_left),
      .re_valid        (re_valid),
      .re_ctx          (re_ctx),
      .re_gen          (re_gen),
      .re_data         ({re_member, re_answer, re_acc, re_none, re_index, re_chan, re_die, re_parity, re_plane,
                         re_ptype}),
      .buf_wait        (buf_wait)
  );

  // threshold calibration
  erf_thr_cal #(
      .CONTEXTS(CONTEXTS)
  ) u_cal (
      .clk             (clk),
      .rst             (rst),
      .cfg_valid       (cfg_valid_cal),
      .cfg_write       (cfg_write),
      .cfg_addr        (cfg_addr),
      .cfg_wdata       (cfg_wdata),
      .cfg_ready       (cfg_ready_cal),
      .cfg_rdata       (cfg_rdata_cal),
      .cfg_error       (cfg_error_cal),
      .flat_limit      (flat_limit),
      .bias_req_valid  (bias_req_valid),
      .bias_req_ctx    (bias_req_ctx),
      .bias_req_gen    (bias_req_gen),
      .bias_req_ptype  (bias_req_ptype),
      .bias_req_offsets(bias_req_offsets),
      .bias_req_cnt01  (bias_req_cnt01),
      .bias_req_cnt10  (bias_req_cnt10),
      .bias_rsp_valid  (bias_rsp_valid),
      .bias_rsp_ctx    (bias_rsp_ctx),
      .bias_rsp_gen    (bias_rsp_gen),
      .bias_rsp_offsets(bias_rsp_offsets),
      .rd_done_valid   (rd_done_valid),
      .rd_done_ctx     (rd_done_ctx),
      .rd_done_status  (rd_done_status),
      .rd_done_fold    (rd_done_fold),
      .rd_done_index   (rd_done_index),
      .rd_done_ones    (rd_done_ones),
      .fit_req_valid   (fit_req_valid),
      .fit_req_ctx     (fit_req_ctx),
      .fit_req_gen     (fit_req_gen),
      .fit_req_offset  (fit_req_offset),
      .fit_req_step    (fit_req_step),
      .fit_rsp_valid   (fit_rsp_valid),
      .fit_rsp_ctx     (fit_rsp_ctx),
      .fit_rsp_gen     (fit_rsp_gen),
      .fit_rsp_offset  (fit_rsp_offset),
      .fit_rsp_edge    (fit_rsp_edge),
      .llr_req_valid   (llr_req_valid),
      .llr_req_ctx     (llr_req_ctx),
      .llr_req_gen     (llr_req_gen),
      .llr_req_buf     (llr_req_buf),
      .llr_rsp_valid   (llr_rsp_valid),
      .llr_rsp_ctx     (llr_rsp_ctx),
      .llr_rsp_gen     (llr_rsp_gen),
      .tally_cells     (tally_cells),
      .tally_ones      (tally_ones),
      .cal_wr_valid    (cal_wr_valid),
      .cal_wr_buf      (cal_wr_buf),
      .cal_wr_class    (cal_wr_class),
      .cal_wr_llr      (cal_wr_llr)
  );

  // read issuer
  erf_read_issue #(
      .CONTEXTS(CONTEXTS)
  ) u_issue (
      .clk              (clk),
      .rst              (rst),
      .rst_por          (rst_por),
      .m_rd_tvalid      (m_rd_tvalid),
      .m_rd_tready      (m_rd_tready),
      .m_rd_tdata       (m_rd_tdata),
      .m_rd_tlast       (m_rd_tlast),
      .cap              (cap),
      .quarantine_time  (quarantine_time),
      .quar_clear       (quar_clear),
      .quarantine_active(quarantine_active),
      .ctx_gen          (ctx_gen),
      .job_start_valid  (job_start_valid),
      .job_start_ctx    (job_start_ctx),
      .job_start_budget (job_start_budget),
      .reads_used       (reads_used),
      .ctx_reads_idle   (ctx_reads_idle),
      .rg_valid         (rg_valid),
      .rg_ctx           (rg_ctx),
      .rg_gen           (rg_gen),
      .rg_kind          (rg_kind),
      .rg_level         (rg_level),
      .rg_series        (rg_series),
      .rg_first         (rg_first),
      .rg_count         (rg_count),
      .rg_delta         (rg_delta),
      .rg_offsets       (rg_offsets),
      .rg_buf           (rg_buf),
      .rg_fold          (rg_fold),
      .rg_own_page      (rg_own_page),
      .rg_chan          (rg_chan),
      .rg_die           (rg_die),
      .rg_plane         (rg_plane),
      .rg_ptype         (rg_ptype),
      .rg_block         (rg_block),
      .rg_wl            (rg_wl),
      .rg_chan1         (rg_chan1),
      .rg_die1          (rg_die1),
      .rg_offsets1      (rg_offsets1),
      .rg_buf1          (rg_buf1),
      .budget_cut_valid (budget_cut_valid),
      .budget_cut_ctx   (budget_cut_ctx),
      .budget_cut_gen   (budget_cut_gen),
      .tag_lookup_tag        (tag_lookup_tag),
      .tag_lookup_busy       (tag_lookup_busy),
      .tag_lookup_quarantined(tag_lookup_quarantined),
      .tag_lookup_ctx        (tag_lookup_ctx),
      .tag_lookup_gen        (tag_lookup_gen),
      .tag_lookup_buf        (tag_lookup_buf),
      .tag_lookup_kind       (tag_lookup_kind),
      .tag_lookup_fold       (tag_lookup_fold),
      .tag_lookup_index      (tag_lookup_index),
      .tag_lookup_own_page   (tag_lookup_own_page),
      .tag_lookup_chan       (tag_lookup_chan),
      .tag_release_valid     (tag_release_valid),
      .tag_release_tag       (tag_release_tag),
      .tag_release_busy      (tag_release_busy),
      .tag_release_ctx       (tag_release_ctx),
      .tag_release_chan      (tag_release_chan),
      .tag_release_abnormal  (tag_release_abnormal)
  );

  // intake
  erf_intake #(
      .CIRC    (CIRC),
      .CONTEXTS(CONTEXTS)
  ) u_intake (
      .clk           (clk),
      .rst           (rst),
      .s_rdat_tvalid (s_rdat_tvalid),
      .s_rdat_tready (s_rdat_tready),
      .s_rdat_tdata  (s_rdat_tdata),
      .s_rdat_tlast  (s_rdat_tlast),
      .s_rdat_tuser  (s_rdat_tuser),
      .erased_limit  (erased_limit),
      .zero_limit    (zero_limit),
      .ctx_gen       (ctx_gen),
      .err_stale_tag (err_stale_tag),
      .rd_done_valid (rd_done_valid),
      .rsp_drop_valid(rsp_drop_valid),
      .rd_done_ctx   (rd_done_ctx),
      .rd_done_gen   (rd_done_gen),
      .rd_done_status(rd_done_status),
      .rd_done_fold  (rd_done_fold),
      .rd_done_index (rd_done_index),
      .rd_done_ones  (rd_done_ones),
      .fa_valid      (fa_valid),
      .fa_buf        (fa_buf),
      .fa_word       (fa_word),
      .fa_half       (fa_half),
      .fa_data       (fa_data),
      .fa_fold       (fa_fold),
      .fa_ctx        (fa_ctx),
      .fa_gen        (fa_gen),
      .tag_lookup_tag        (tag_lookup_tag),
      .tag_lookup_busy       (tag_lookup_busy),
      .tag_lookup_quarantined(tag_lookup_quarantined),
      .tag_lookup_ctx        (tag_lookup_ctx),
      .tag_lookup_gen        (tag_lookup_gen),
      .tag_lookup_buf        (tag_lookup_buf),
      .tag_lookup_kind       (tag_lookup_kind),
      .tag_lookup_fold       (tag_lookup_fold),
      .tag_lookup_index      (tag_lookup_index),
      .tag_lookup_own_page   (tag_lookup_own_page),
      .tag_lookup_chan       (tag_lookup_chan),
      .tag_release_valid     (tag_release_valid),
      .tag_release_tag       (tag_release_tag),
      .tag_release_busy      (tag_release_busy),
      .tag_release_ctx       (tag_release_ctx),
      .tag_release_chan      (tag_release_chan),
      .tag_release_abnormal  (tag_release_abnormal)
  );

  // soft assembler
  erf_soft_asm #(
      .CIRC     (CIRC),
      .CONTEXTS (CONTEXTS),
      .SOFT_BITS(SOFT_BITS)
  ) u_soft (
      .clk            (clk),
      .rst            (rst),
      .ctx_gen        (ctx_gen),
      .fa_valid       (fa_valid),
      .fa_buf         (fa_buf),
      .fa_word        (fa_word),
      .fa_half        (fa_half),
      .fa_data        (fa_data),
      .fa_fold        (fa_fold),
      .fa_ctx         (fa_ctx),
      .fa_gen         (fa_gen),
      .buf_setup_valid(buf_setup_valid),
      .buf_setup_buf  (buf_setup_buf),
      .buf_setup_clear(buf_setup_clear),
      .buf_setup_neighbor(buf_setup_neighbor),
      .buf_setup_ones (buf_setup_ones),
      .buf_quiet      (buf_quiet),
      .dec_buf_active (dec_buf_active),
      .sb_rd_valid    (sb_rd_valid),
      .sb_rd_buf      (sb_rd_buf),
      .sb_rd_nbuf     (sb_rd_nbuf),
      .sb_rd_col      (sb_rd_col),
      .sb_rd_bins     (sb_rd_bins),
      .sb_rd_nbits    (sb_rd_nbits)
  );

  // LLR mapper
  erf_llr_map #(
      .CIRC     (CIRC),
      .SOFT_BITS(SOFT_BITS)
  ) u_llr (
      .clk         (clk),
      .rst         (rst),
      .cfg_valid   (cfg_valid_llr),
      .cfg_write   (cfg_write),
      .cfg_addr    (cfg_addr),
      .cfg_wdata   (cfg_wdata),
      .cfg_ready   (cfg_ready_llr),
      .cfg_rdata   (cfg_rdata_llr),
      .cfg_error   (cfg_error_llr),
      .map_valid   (map_valid),
      .map_sel     (map_sel),
      .map_buf     (map_buf),
      .map_defect  (map_defect),
      .map_col     (map_col),
      .map_bins    (map_bins),
      .map_nbits   (map_nbits),
      .map_llr     (map_llr),
      .tally_valid (tally_valid),
      .tally_start (tally_start),
      .tally_buf   (tally_buf),
      .tally_defect(tally_defect),
      .tally_col   (tally_col),
      .tally_bins  (tally_bins),
      .tally_nbits (tally_nbits),
      .tally_dec   (tally_dec),
      .tally_cells (tally_cells),
      .tally_ones  (tally_ones),
      .cal_wr_valid(cal_wr_valid),
      .cal_wr_buf  (cal_wr_buf),
      .cal_wr_class(cal_wr_class),
      .cal_wr_llr  (cal_wr_llr)
  );

  // LDPC decoder
  erf_ldpc_dec #(
      .CIRC     (CIRC),
      .CONTEXTS (CONTEXTS),
      .SOFT_BITS(SOFT_BITS),
      .RAID     (1)
  ) u_dec (
      .clk           (clk),
      .rst           (rst),
      .cfg_valid     (cfg_valid_dec),
      .cfg_write     (cfg_write),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_ready     (cfg_ready_dec),
      .cfg_rdata     (cfg_rdata_dec),
      .cfg_error     (cfg_error_dec),
      .ctrl_enable   (ctrl_enable),
      .dec_mode      (dec_mode),
      .synd_limit    (synd_limit),
      .ctx_gen       (ctx_gen),
      .dc_valid      (dc_valid),
      .dc_ready      (dc_ready),
      .dc_ctx        (dc_ctx),
      .dc_gen        (dc_gen),
      .dc_buf        (dc_buf),
      .dc_nbuf       (dc_nbuf),
      .dc_llr_sel    (dc_llr_sel),
      .dc_reads      (dc_reads),
      .dc_iter_limit (dc_iter_limit),
      .dc_first      (dc_first),
      .dc_defect     (dc_defect),
      .dc_output     (dc_output),
      .dc_member     (dc_member),
      .dc_parity     (dc_parity),
      .dc_acc        (dc_acc),
      .dc_index      (dc_index),
      .dc_src_acc    (dc_src_acc),
      .dd_valid      (dd_valid),
      .dd_ready      (dd_ready),
      .dd_ctx        (dd_ctx),
      .dd_gen        (dd_gen),
      .dd_converged  (dd_converged),
      .dd_crc_ok     (dd_crc_ok),
      .dd_early      (dd_early),
      .dd_iters      (dd_iters),
      .dd_weight     (dd_weight),
      .dd_cnt01      (dd_cnt01),
      .dd_cnt10      (dd_cnt10),
      .dd_slot       (dd_slot),
      .dd_folded     (dd_folded),
      .dec_buf_active(dec_buf_active),
      .dec_busy      (dec_busy),
      .stat_stalls   (dec_stall_count),
      .stat_iters    (dec_iter_count),
      .sb_rd_valid   (sb_rd_valid),
      .sb_rd_buf     (sb_rd_buf),
      .sb_rd_nbuf    (sb_rd_nbuf),
      .sb_rd_col     (sb_rd_col),
      .sb_rd_bins    (sb_rd_bins),
      .sb_rd_nbits   (sb_rd_nbits),
      .map_valid     (map_valid),
      .map_sel       (map_sel),
      .map_buf       (map_buf),
      .map_defect    (map_defect),
      .map_col       (map_col),
      .map_bins      (map_bins),
      .map_nbits     (map_nbits),
      .map_llr       (map_llr),
      .tally_valid   (tally_valid),
      .tally_start   (tally_start),
      .tally_buf     (tally_buf),
      .tally_defect  (tally_defect),
      .tally_col     (tally_col),
      .tally_bins    (tally_bins),
      .tally_nbits   (tally_nbits),
      .tally_dec     (tally_dec),
      .ob_req        (ob_req),
      .ob_gnt        (ob_gnt),
      .ob_gnt_slot   (ob_gnt_slot),
      .ob_wr_valid   (ob_wr_valid),
      .ob_wr_slot    (ob_wr_slot),
      .ob_wr_col     (ob_wr_col),
      .ob_wr_data    (ob_wr_data),
      .ob_cancel     (ob_cancel),
      .ob_crc_valid  (ob_crc_valid),
      .ob_crc_ok     (ob_crc_ok),
      .fold_valid    (fold_valid),
      .fold_acc      (fold_acc),
      .fold_ctx      (fold_ctx),
      .fold_gen      (fold_gen),
      .fold_index    (fold_index),
      .fold_col      (fold_col),
      .fold_data     (fold_data),
      .acc_rd_valid  (acc_rd_valid),
      .acc_rd_acc    (acc_rd_acc),
      .acc_rd_col    (acc_rd_col),
      .acc_rd_bits   (acc_rd_bits)
  );

  // output buffer
  // RAID unit
  erf_raid #(
      .CIRC      (CIRC),
      .CONTEXTS  (CONTEXTS),
      .STRIPE_MAX(STRIPE_MAX)
  ) u_raid (
      .clk         (clk),
      .rst         (rst),
      .cfg_valid   (cfg_valid_raid),
      .cfg_write   (cfg_write),
      .cfg_addr    (cfg_addr),
      .cfg_wdata   (cfg_wdata),
      .cfg_ready   (cfg_ready_raid),
      .cfg_rdata   (cfg_rdata_raid),
      .cfg_error   (cfg_error_raid),
      .map_loaded  (table_valid[6]),
      .ctx_gen     (ctx_gen),
      .rc_valid    (rc_valid),
      .rc_kind     (rc_kind),
      .rc_ctx      (rc_ctx),
      .rc_gen      (rc_gen),
      .rc_acc      (rc_acc),
      .rc_index    (rc_index),
      .rc_chan     (rc_chan),
      .rc_die      (rc_die),
      .rc_plane    (rc_plane),
      .rc_ptype    (rc_ptype),
      .rc_left     (rc_left),
      .re_valid    (re_valid),
      .re_ctx      (re_ctx),
      .re_gen      (re_gen),
      .re_member   (re_member),
      .re_answer   (re_answer),
      .re_acc      (re_acc),
      .re_none     (re_none),
      .re_index    (re_index),
      .re_chan     (re_chan),
      .re_die      (re_die),
      .re_parity   (re_parity),
      .re_plane    (re_plane),
      .re_ptype    (re_ptype),
      .fold_valid  (fold_valid),
      .fold_acc    (fold_acc),
      .fold_ctx    (fold_ctx),
      .fold_gen    (fold_gen),
      .fold_index  (fold_index),
      .fold_col    (fold_col),
      .fold_data   (fold_data),
      .acc_rd_valid(acc_rd_valid),
      .acc_rd_acc  (acc_rd_acc),
      .acc_rd_col  (acc_rd_col),
      .acc_rd_bits (acc_rd_bits)
  );

  erf_obuf #(
      .CIRC(CIRC)
  ) u_obuf (
      .clk          (clk),
      .rst          (rst),
      .ob_req       (ob_req),
      .ob_gnt       (ob_gnt),
      .ob_gnt_slot  (ob_gnt_slot),
      .ob_wr_valid  (ob_wr_valid),
      .ob_wr_slot   (ob_wr_slot),
      .ob_wr_col    (ob_wr_col),
      .ob_wr_data   (ob_wr_data),
      .ob_cancel    (ob_cancel),
      .ob_crc_valid (ob_crc_valid),
      .ob_crc_ok    (ob_crc_ok),
      .dd_valid     (dd_valid),
      .dd_ready     (dd_ready),
      .ob_rd_valid  (ob_rd_valid),
      .ob_rd_slot   (ob_rd_slot),
      .ob_rd_beat   (ob_rd_beat),
      .ob_rd_data   (ob_rd_data),
      .ob_free_valid(ob_free_valid),
      .ob_free_slot (ob_free_slot)
  );

  // DRAM writer
  erf_axi_wr #(
      .CIRC    (CIRC),
      .CONTEXTS(CONTEXTS)
  ) u_axi (
      .clk          (clk),
      .rst          (rst),
      .rst_por      (rst_por),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_ctx       (wr_ctx),
      .wr_gen       (wr_gen),
      .wr_slot      (wr_slot),
      .wr_addr      (wr_addr),
      .commit_req   (commit_req),
      .commit_ctx   (commit_ctx),
      .commit_gen   (commit_gen),
      .commit_ack   (commit_ack),
      .commit_ok    (commit_ok),
      .wr_done_valid(wr_done_valid),
      .wr_done_ctx  (wr_done_ctx),
      .wr_done_gen  (wr_done_gen),
      .wr_done_ok   (wr_done_ok),
      .ob_rd_valid  (ob_rd_valid),
      .ob_rd_slot   (ob_rd_slot),
      .ob_rd_beat   (ob_rd_beat),
      .ob_rd_data   (ob_rd_data),
      .ob_free_valid(ob_free_valid),
      .ob_free_slot (ob_free_slot),
      .err_set      (err_set_axi),
      .writer_idle  (writer_idle),
      .guard_active (guard_active)
  );

  // completion queue
  erf_cpl #(
      .CONTEXTS(CONTEXTS)
  ) u_cpl (
      .clk           (clk),
      .rst           (rst),
      .cq_valid      (cq_valid),
      .cq_ready      (cq_ready),
      .cq_record     (cq_record),
      .cycle_count   (cycle_count),
      .m_cpl_tvalid  (m_cpl_tvalid),
      .m_cpl_tready  (m_cpl_tready),
      .m_cpl_tdata   (m_cpl_tdata),
      .m_cpl_tlast   (m_cpl_tlast)
  );

  // statistics
  erf_stats #(
      .CONTEXTS(CONTEXTS)
  ) u_stats (
      .clk             (clk),
      .rst             (rst),
      .cfg_valid       (cfg_valid_stats),
      .cfg_write       (cfg_write),
      .cfg_addr        (cfg_addr),
      .cfg_wdata       (cfg_wdata),
      .cfg_ready       (cfg_ready_stats),
      .cfg_rdata       (cfg_rdata_stats),
      .cfg_error       (cfg_error_stats),
      .cpl_tvalid      (m_cpl_tvalid),
      .cpl_tready      (m_cpl_tready),
      .cpl_tdata       (m_cpl_tdata),
      .cpl_tlast       (m_cpl_tlast),
      .rd_tvalid       (m_rd_tvalid),
      .rd_tready       (m_rd_tready),
      .rd_tdata        (m_rd_tdata),
      .rsp_drop_valid  (rsp_drop_valid),
      .rsp_stale_valid (rsp_stale_valid),
      .rsp_taken_valid (rsp_taken_valid),
      .rsp_taken_status(rsp_taken_status),
      .ctx_gen         (ctx_gen),
      .dc_valid        (dc_valid),
      .dc_ready        (dc_ready),
      .dc_ctx          (dc_ctx),
      .dc_gen          (dc_gen),
      .dd_valid        (dd_valid),
      .dd_ready        (dd_ready),
      .dd_early        (dd_early),
      .dec_stall_count (dec_stall_count),
      .dec_iter_count  (dec_iter_count),
      .buf_wait        (buf_wait),
      .err_stale_tag   (err_stale_tag),
      .err_set_flow    (err_set_flow),
      .err_set_axi     (err_set_axi)
  );

endmodule
