`include "erf_hd_defs.vh"

// Hard decoder top: wiring only
module erf_hd_top (
    clk,
    rst,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    s_cw_tvalid,
    s_cw_tready,
    s_cw_tdata,
    s_cw_tlast,
    s_cw_tuser,
    m_cw_tvalid,
    m_cw_tready,
    m_cw_tdata,
    m_cw_tlast,
    m_cw_tuser,
    irq
);

  parameter CIRC = 256;

  localparam Z = CIRC;
  localparam SHIFT_W = $clog2(Z);
  localparam ENTRY_W = `ERF_HD_LAYER_W + SHIFT_W;
  localparam GROUPS = 9 * Z / 64;
  localparam GROUP_W = $clog2(GROUPS);
  localparam IN_BEATS = 9 * Z / 16;
  localparam BEAT_W = $clog2(IN_BEATS);
  localparam GROUP_ENTRIES = 4096 / Z;
  localparam BEAT_ENTRIES = 1024 / Z;
  localparam SYND_W = `ERF_HD_LAYERS * Z;
  localparam BANKS = `ERF_HD_BANKS;
  localparam BEAT_BITS = `ERF_HD_BEAT_BITS;
  localparam WORD_BITS = `ERF_HD_GROUP_BITS;
  localparam ADDR_W = `ERF_HD_ADDR_W;
  localparam INDEX_W = `ERF_HD_ENTRY_IDX_W;
  localparam ITER_W = `ERF_HD_ITER_W;
  localparam LIMIT_W = `ERF_HD_LIMIT_W;
  localparam SCHED_W = `ERF_HD_SCHED_W;
  localparam TAG_W = `ERF_HD_TAG_W;
  localparam REC_W = `ERF_HD_REC_W;
  localparam HAND_W = `ERF_HD_HAND_W;
  localparam DRAIN_W = `ERF_HD_DRAIN_W;
  localparam WEIGHT_W = `ERF_HD_WEIGHT_W;
  localparam FRAMES_W = `ERF_HD_FRAMES_W;
  localparam APB_ENTRY_W = 12;

  input wire clk;
  input wire rst;

  // APB4 slave
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [ADDR_W-1:0] s_apb_paddr;
  input wire [31:0] s_apb_pwdata;
  input wire [3:0] s_apb_pstrb;
  input wire [2:0] s_apb_pprot;
  output wire [31:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;

  // codeword input
  input wire s_cw_tvalid;
  output wire s_cw_tready;
  input wire [BEAT_BITS-1:0] s_cw_tdata;
  input wire s_cw_tlast;
  input wire [TAG_W:0] s_cw_tuser;

  // codeword output
  output wire m_cw_tvalid;
  input wire m_cw_tready;
  output wire [BEAT_BITS-1:0] m_cw_tdata;
  output wire m_cw_tlast;
  output wire [REC_W:0] m_cw_tuser;

  output wire irq;

  // settings and tables
  wire enable;
  wire [ITER_W-1:0] iter_cap;
  wire [LIMIT_W-1:0] erased_limit;
  wire [LIMIT_W-1:0] zero_limit;
  wire [SCHED_W-1:0] schedule;
  wire col_wr_en;
  wire [INDEX_W-1:0] col_wr_index;
  wire [APB_ENTRY_W-1:0] col_wr_entry;
  wire [INDEX_W-1:0] col_rd_index;
  wire [APB_ENTRY_W-1:0] col_rd_entry;
  wire [GROUP_W-1:0] core_group;
  wire [GROUP_ENTRIES*ENTRY_W-1:0] core_entries;
  wire [BEAT_W-1:0] in_beat;
  wire [BEAT_ENTRIES*ENTRY_W-1:0] in_entries;

  // input to frame buffers
  wire fill_free;
  wire fill_wr_en;
  wire [GROUP_W-1:0] fill_wr_word;
  wire [1:0] fill_wr_bank;
  wire [BEAT_BITS-1:0] fill_wr_data;
  wire hand_valid;
  wire hand_ready;
  wire [HAND_W-1:0] hand_record;
  wire [SYND_W-1:0] hand_syndrome;

  // frame buffers and core
  wire core_idle;
  wire core_start;
  wire [SYND_W-1:0] core_syndrome;
  wire [ITER_W-1:0] core_cap;
  wire core_rd_en;
  wire [GROUP_W-1:0] core_rd_word;
  wire [WORD_BITS-1:0] core_rd_dec;
  wire [WORD_BITS-1:0] core_rd_rec;
  wire core_wr_en;
  wire [GROUP_W-1:0] core_wr_word;
  wire [WORD_BITS-1:0] core_wr_dec;
  wire core_done;
  wire [ITER_W-1:0] core_iterations;
  wire [1:0] core_stop;
  wire core_zero;
  wire [WEIGHT_W-1:0] core_weight;

  // frame buffers and output
  wire drain_valid;
  wire drain_ready;
  wire [DRAIN_W-1:0] drain_record;
  wire [BANKS-1:0] out_rd_en;
  wire [BANKS*GROUP_W-1:0] out_rd_word;
  wire [WORD_BITS-1:0] out_rd_dec;
  wire [WORD_BITS-1:0] out_rd_rec;
  wire drain_release;

  // status and events
  wire packet_open;
  wire [FRAMES_W-1:0] frames_inside;
  wire ev_leave;
  wire [2:0] ev_outcome;
  wire [ITER_W-1:0] ev_iterations;
  wire ev_dropped;
  wire ev_length;

  erf_hd_regs #(
      .CIRC(CIRC)
  ) u_regs (
      .clk          (clk),
      .rst          (rst),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .enable       (enable),
      .iter_cap     (iter_cap),
      .erased_limit (erased_limit),
      .zero_limit   (zero_limit),
      .schedule     (schedule),
      .col_wr_en    (col_wr_en),
      .col_wr_index (col_wr_index),
      .col_wr_entry (col_wr_entry),
      .col_rd_index (col_rd_index),
      .col_rd_entry (col_rd_entry),
      .packet_open  (packet_open),
      .frames_inside(frames_inside),
      .ev_leave     (ev_leave),
      .ev_outcome   (ev_outcome),
      .ev_iterations(ev_iterations),
      .ev_dropped   (ev_dropped),
      .ev_length    (ev_length),
      .in_valid     (s_cw_tvalid),
      .in_ready     (s_cw_tready),
      .out_valid    (m_cw_tvalid),
      .out_ready    (m_cw_tready),
      .irq          (irq)
  );

  erf_hd_coltab #(
      .CIRC(CIRC)
  ) u_coltab (
      .clk         (clk),
      .wr_en       (col_wr_en),
      .wr_index    (col_wr_index),
      .wr_entry    (col_wr_entry),
      .rd_index    (col_rd_index),
      .rd_entry    (col_rd_entry),
      .core_group  (core_group),
      .core_entries(core_entries),
      .in_beat     (in_beat),
      .in_entries  (in_entries)
  );

  erf_hd_in #(
      .CIRC(CIRC)
  ) u_in (
      .clk          (clk),
      .rst          (rst),
      .enable       (enable),
      .iter_cap     (iter_cap),
      .erased_limit (erased_limit),
      .zero_limit   (zero_limit),
      .s_cw_tvalid  (s_cw_tvalid),
      .s_cw_tready  (s_cw_tready),
      .s_cw_tdata   (s_cw_tdata),
      .s_cw_tlast   (s_cw_tlast),
      .s_cw_tuser   (s_cw_tuser),
      .in_beat      (in_beat),
      .in_entries   (in_entries),
      .fill_free    (fill_free),
      .fill_wr_en   (fill_wr_en),
      .fill_wr_word (fill_wr_word),
      .fill_wr_bank (fill_wr_bank),
      .fill_wr_data (fill_wr_data),
      .hand_valid   (hand_valid),
      .hand_ready   (hand_ready),
      .hand_record  (hand_record),
      .hand_syndrome(hand_syndrome),
      .packet_open  (packet_open),
      .ev_dropped   (ev_dropped),
      .ev_length    (ev_length)
  );

  erf_hd_frames #(
      .CIRC(CIRC)
  ) u_frames (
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
      .out_leave      (ev_leave),
      .frames_inside  (frames_inside)
  );

  erf_hd_core #(
      .CIRC(CIRC)
  ) u_core (
      .clk            (clk),
      .rst            (rst),
      .schedule       (schedule),
      .core_idle      (core_idle),
      .core_start     (core_start),
      .core_syndrome  (core_syndrome),
      .core_cap       (core_cap),
      .core_group     (core_group),
      .core_entries   (core_entries),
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
      .core_weight    (core_weight)
  );

  erf_hd_out #(
      .CIRC(CIRC)
  ) u_out (
      .clk          (clk),
      .rst          (rst),
      .drain_valid  (drain_valid),
      .drain_ready  (drain_ready),
      .drain_record (drain_record),
      .out_rd_en    (out_rd_en),
      .out_rd_word  (out_rd_word),
      .out_rd_dec   (out_rd_dec),
      .out_rd_rec   (out_rd_rec),
      .drain_release(drain_release),
      .m_cw_tdata   (m_cw_tdata),
      .m_cw_tvalid  (m_cw_tvalid),
      .m_cw_tready  (m_cw_tready),
      .m_cw_tlast   (m_cw_tlast),
      .m_cw_tuser   (m_cw_tuser),
      .ev_leave     (ev_leave),
      .ev_outcome   (ev_outcome),
      .ev_iterations(ev_iterations)
  );

endmodule
