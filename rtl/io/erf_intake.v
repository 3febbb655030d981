// Read-data intake.
// We take one 128-bit beat per cycle and never stall. The first beat of a response looks its tag up in the issuer's tag
// table, and every beat is checked against its context's generation before it goes to the soft assembler. At the end
// of a response we release the tag and its channel credit, and a popcount pipeline supplies the ones count and the
// erased and all-zero classes for the read-done event that follows a few cycles later.

`include "erf_defs.vh"

module erf_intake (
    clk,
    rst,
    s_rdat_tvalid,
    s_rdat_tready,
    s_rdat_tdata,
    s_rdat_tlast,
    s_rdat_tuser,
    erased_limit,
    zero_limit,
    ctx_gen,
    err_stale_tag,
    rd_done_valid,
    rsp_drop_valid,
    rd_done_ctx,
    rd_done_gen,
    rd_done_status,
    rd_done_fold,
    rd_done_index,
    rd_done_ones,
    fa_valid,
    fa_buf,
    fa_word,
    fa_half,
    fa_data,
    fa_fold,
    fa_ctx,
    fa_gen,
    tag_lookup_tag,
    tag_lookup_busy,
    tag_lookup_quarantined,
    tag_lookup_ctx,
    tag_lookup_gen,
    tag_lookup_buf,
    tag_lookup_kind,
    tag_lookup_fold,
    tag_lookup_index,
    tag_lookup_own_page,
    tag_lookup_chan,
    tag_release_valid,
    tag_release_tag,
    tag_release_busy,
    tag_release_ctx,
    tag_release_chan,
    tag_release_abnormal
);

  parameter CIRC = 256;
  parameter CONTEXTS = 32;

  localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam GEN_W = `ERF_GEN_W;
  localparam TAG_W = `ERF_TAG_W;
  localparam CHAN_W = `ERF_CHAN_W;
  localparam INDEX_W = 5;
  localparam DATA_W = 128;
  localparam BEAT_W = 9;
  localparam COUNT_W = `ERF_COUNT_W;
  localparam BEATS = (`ERF_BLOCK_COLS * CIRC) / DATA_W;
  localparam [31:0] BEATS_WIDE = BEATS;
  localparam [31:0] CELLS_WIDE = BEATS * DATA_W;
  localparam [BEAT_W-1:0] BEAT_OVER = BEATS_WIDE[BEAT_W-1:0];
  localparam [BEAT_W-1:0] BEAT_LAST = BEAT_OVER - 1'b1;
  localparam [COUNT_W:0] CELLS = CELLS_WIDE[COUNT_W:0];
  localparam GROUPS = 8;

  input wire clk;
  input wire rst;

  input wire s_rdat_tvalid;
  output wire s_rdat_tready;
  input wire [DATA_W-1:0] s_rdat_tdata;
  input wire s_rdat_tlast;
  input wire [`ERF_TUSER_W-1:0] s_rdat_tuser;

  input wire [COUNT_W-1:0] erased_limit;
  input wire [COUNT_W-1:0] zero_limit;
  input wire [CONTEXTS*GEN_W-1:0] ctx_gen;
  output reg err_stale_tag;

  output reg rd_done_valid;
  output reg rsp_drop_valid;
  output reg [CTX_W-1:0] rd_done_ctx;
  output reg [GEN_W-1:0] rd_done_gen;
  output reg [`ERF_RDONE_W-1:0] rd_done_status;
  output reg [`ERF_FOLD_W-1:0] rd_done_fold;
  output reg [INDEX_W-1:0] rd_done_index;
  output reg [COUNT_W-1:0] rd_done_ones;

  output reg fa_valid;
  output reg [`ERF_BUF_W-1:0] fa_buf;
  output reg [7:0] fa_word;
  output reg fa_half;
  output reg [DATA_W-1:0] fa_data;
  output reg [`ERF_FOLD_W-1:0] fa_fold;
  output reg [CTX_W-1:0] fa_ctx;
  output reg [GEN_W-1:0] fa_gen;

  output wire [TAG_W-1:0] tag_lookup_tag;
  input wire tag_lookup_busy;
  input wire tag_lookup_quarantined;
  input wire [CTX_W-1:0] tag_lookup_ctx;
  input wire [GEN_W-1:0] tag_lookup_gen;
  input wire [`ERF_BUF_W-1:0] tag_lookup_buf;
  input wire tag_lookup_kind;
  input wire [`ERF_FOLD_W-1:0] tag_lookup_fold;
  input wire [INDEX_W-1:0] tag_lookup_index;
  input wire tag_lookup_own_page;
  input wire [CHAN_W-1:0] tag_lookup_chan;

  output wire tag_release_valid;
  output wire [TAG_W-1:0] tag_release_tag;
  output wire tag_release_busy;
  output wire [CTX_W-1:0] tag_release_ctx;
  output wire [CHAN_W-1:0] tag_release_chan;
  output wire tag_release_abnormal;

  integer i;

  // input beat
  wire accept = s_rdat_tvalid && !rst;
  reg open_reg;
  reg [BEAT_W-1:0] beat_count_reg;
  reg in_valid_reg;
  reg in_first_reg;
  reg in_last_reg;
  reg [BEAT_W-1:0] in_beat_reg;
  reg [DATA_W-1:0] in_data_reg;
  reg [TAG_W-1:0] in_tag_reg;
  reg [1:0] in_status_reg;

  // packet entry, loaded with the first beat
  reg pkt_busy_reg;
  reg pkt_quar_reg;
  reg pkt_status_ok_reg;
  reg pkt_dead_reg;
  reg [TAG_W-1:0] pkt_tag_reg;
  reg [CTX_W-1:0] pkt_ctx_reg;
  reg [GEN_W-1:0] pkt_gen_reg;
  reg [`ERF_BUF_W-1:0] pkt_buf_reg;
  reg pkt_kind_reg;
  reg [`ERF_FOLD_W-1:0] pkt_fold_reg;
  reg [INDEX_W-1:0] pkt_index_reg;
  reg pkt_own_page_reg;
  reg [CHAN_W-1:0] pkt_chan_reg;

  // beat under check
  reg s1_valid_reg;
  reg s1_first_reg;
  reg s1_last_reg;
  reg [BEAT_W-1:0] s1_beat_reg;
  reg [DATA_W-1:0] s1_data_reg;

  // end-of-response records, one per popcount stage
  reg s2_valid_reg;
  reg s2_first_reg;
  reg s2_count_reg;
  reg s2_done_reg;
  reg [`ERF_RDONE_W-1:0] s2_class_reg;
  reg s2_classify_reg;
  reg [CTX_W-1:0] s2_ctx_reg;
  reg [GEN_W-1:0] s2_gen_reg;
  reg [`ERF_FOLD_W-1:0] s2_fold_reg;
  reg [INDEX_W-1:0] s2_index_reg;
  reg [GROUPS*5-1:0] s2_part_reg;

  reg s3_valid_reg;
  reg s3_first_reg;
  reg s3_count_reg;
  reg s3_done_reg;
  reg [`ERF_RDONE_W-1:0] s3_class_reg;
  reg s3_classify_reg;
  reg [CTX_W-1:0] s3_ctx_reg;
  reg [GEN_W-1:0] s3_gen_reg;
  reg [`ERF_FOLD_W-1:0] s3_fold_reg;
  reg [INDEX_W-1:0] s3_index_reg;
  reg [7:0] s3_sum_reg;

  reg s4_done_reg;
  reg [`ERF_RDONE_W-1:0] s4_class_reg;
  reg s4_classify_reg;
  reg [CTX_W-1:0] s4_ctx_reg;
  reg [GEN_W-1:0] s4_gen_reg;
  reg [`ERF_FOLD_W-1:0] s4_fold_reg;
  reg [INDEX_W-1:0] s4_index_reg;
  reg [COUNT_W-1:0] ones_reg;

  assign s_rdat_tready = !rst;

  // framing and beat index
  always @(posedge clk) begin
    if (rst) begin
      open_reg <= 1'b0;
      beat_count_reg <= {BEAT_W{1'b0}};
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= accept;
      if (accept) begin
        open_reg <= !s_rdat_tlast;
        if (!open_reg) begin
          beat_count_reg <= {{(BEAT_W - 1) {1'b0}}, 1'b1};
        end else if (beat_count_reg != BEAT_OVER) begin
          beat_count_reg <= beat_count_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      in_first_reg <= !open_reg;
      in_last_reg <= s_rdat_tlast;
      in_beat_reg <= open_reg ? beat_count_reg : {BEAT_W{1'b0}};
      in_data_reg <= s_rdat_tdata;
      in_tag_reg <= s_rdat_tuser[`ERF_TUSER_TAG];
      in_status_reg <= s_rdat_tuser[`ERF_TUSER_STATUS];
    end
  end

  // tag lookup
  // A release from the response ending this cycle is not in the table yet, so we apply it here. A tag that the
  // issuer takes in the same cycle reads as it was before, which is free.
  assign tag_lookup_tag = in_tag_reg;
  wire release_hit = tag_release_valid && (tag_release_tag == in_tag_reg);
  wire lookup_busy = tag_lookup_busy && !(release_hit && tag_release_busy);
  wire lookup_quar = tag_lookup_quarantined && !(release_hit && !tag_release_busy);
  wire load_entry = in_valid_reg && in_first_reg;

  always @(posedge clk) begin
    if (rst) begin
      pkt_busy_reg <= 1'b0;
      pkt_quar_reg <= 1'b0;
    end else if (load_entry) begin
      pkt_busy_reg <= lookup_busy;
      pkt_quar_reg <= lookup_quar;
    end
  end

  always @(posedge clk) begin
    if (load_entry) begin
      pkt_status_ok_reg <= (in_status_reg == `ERF_RSTAT_OK);
      pkt_tag_reg <= in_tag_reg;
      pkt_ctx_reg <= tag_lookup_ctx;
      pkt_gen_reg <= tag_lookup_gen;
      pkt_buf_reg <= tag_lookup_buf;
      pkt_kind_reg <= tag_lookup_kind;
      pkt_fold_reg <= tag_lookup_fold;
      pkt_index_reg <= tag_lookup_index;
      pkt_own_page_reg <= tag_lookup_own_page;
      pkt_chan_reg <= tag_lookup_chan;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (in_valid_reg) begin
      s1_first_reg <= in_first_reg;
      s1_last_reg  <= in_last_reg;
      s1_beat_reg  <= in_beat_reg;
      s1_data_reg  <= in_data_reg;
    end
  end

  // generation and beat checks
  // A beat is stale once its context's generation has moved, and every later beat of the response stays stale.
  wire [GEN_W-1:0] gen_now;

  erf_ctx_sel #(
      .COUNT(CONTEXTS),
      .WIDTH(GEN_W)
  ) u_gen_sel (
      .index (pkt_ctx_reg),
      .fields(ctx_gen),
      .field (gen_now)
  );

  wire stale_beat = (gen_now != pkt_gen_reg) || (!s1_first_reg && pkt_dead_reg);
  wire over = (s1_beat_reg == BEAT_OVER);
  wire forward = s1_valid_reg && pkt_busy_reg && pkt_status_ok_reg && !stale_beat && !over
      && (pkt_fold_reg != `ERF_FOLD_SWEEP);
  wire count_beat = pkt_status_ok_reg && !over;
  wire response_end = s1_valid_reg && s1_last_reg;
  wire done = response_end && pkt_busy_reg && !stale_beat;
  wire stale_tag = s1_valid_reg && s1_first_reg && !pkt_busy_reg;
  reg [`ERF_RDONE_W-1:0] end_class;

  always @* begin
    if (!pkt_status_ok_reg) begin
      end_class = s1_first_reg ? `ERF_RDONE_FAIL : `ERF_RDONE_LONG;
    end else if (s1_beat_reg < BEAT_LAST) begin
      end_class = `ERF_RDONE_SHORT;
    end else if (s1_beat_reg == BEAT_LAST) begin
      end_class = `ERF_RDONE_OK;
    end else begin
      end_class = `ERF_RDONE_LONG;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pkt_dead_reg <= 1'b0;
    end else if (s1_valid_reg) begin
      pkt_dead_reg <= pkt_busy_reg && stale_beat;
    end
  end

  // release of the tag and channel credit
  assign tag_release_valid = response_end && (pkt_busy_reg || pkt_quar_reg);
  assign tag_release_tag   = pkt_tag_reg;
  assign tag_release_busy  = pkt_busy_reg;
  assign tag_release_ctx   = pkt_ctx_reg;
  assign tag_release_chan  = pkt_chan_reg;

  // A live page read that ends short, long or failed stops its context's group in the issuer with the same release,
  // so the freed credit is not spent on a read the flow will cancel. A stripe member's partner read is kept.
  assign tag_release_abnormal = done && (end_class != `ERF_RDONE_OK) && (pkt_fold_reg != `ERF_FOLD_MEMBER);

  // soft assembler beats
  always @(posedge clk) begin
    if (rst) begin
      fa_valid <= 1'b0;
    end else begin
      fa_valid <= forward;
    end
  end

  always @(posedge clk) begin
    if (forward) begin
      fa_buf   <= pkt_buf_reg;
      fa_word  <= s1_beat_reg[8:1];
      fa_half  <= s1_beat_reg[0];
      fa_data  <= s1_data_reg;
      fa_fold  <= pkt_fold_reg;
      fa_ctx   <= pkt_ctx_reg;
      fa_gen   <= pkt_gen_reg;
    end
  end

  // popcount, first level in groups of 16 bits
  function [4:0] count16;
    input [15:0] bits;
    reg [15:0] level1;
    reg [11:0] level2;
    reg [7:0] level3;
    integer j;
    begin
      for (j = 0; j < 8; j = j + 1) begin
        level1[j*2+:2] = {1'b0, bits[2*j]} + {1'b0, bits[2*j+1]};
      end
      for (j = 0; j < 4; j = j + 1) begin
        level2[j*3+:3] = {1'b0, level1[j*4+:2]} + {1'b0, level1[j*4+2+:2]};
      end
      for (j = 0; j < 2; j = j + 1) begin
        level3[j*4+:4] = {1'b0, level2[j*6+:3]} + {1'b0, level2[j*6+3+:3]};
      end
      count16 = {1'b0, level3[3:0]} + {1'b0, level3[7:4]};
    end
  endfunction

  reg [GROUPS*5-1:0] part_counts;
  always @* begin
    for (i = 0; i < GROUPS; i = i + 1) begin
      part_counts[i*5+:5] = count16(s1_data_reg[i*16+:16]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
      s2_done_reg  <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
      s2_done_reg  <= done;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_first_reg <= s1_first_reg;
      s2_count_reg <= count_beat;
      s2_part_reg  <= part_counts;
    end
    if (done) begin
      s2_class_reg <= end_class;
      s2_classify_reg <= pkt_own_page_reg && (pkt_kind_reg == `ERF_KIND_PAGE);
      s2_ctx_reg <= pkt_ctx_reg;
      s2_gen_reg <= pkt_gen_reg;
      s2_fold_reg <= pkt_fold_reg;
      s2_index_reg <= pkt_index_reg;
    end
  end

  // popcount, second level
  reg [ 7:0] beat_ones;
  reg [23:0] sum4;
  reg [13:0] sum2;
  always @* begin
    for (i = 0; i < 4; i = i + 1) begin
      sum4[i*6+:6] = {1'b0, s2_part_reg[i*10+:5]} + {1'b0, s2_part_reg[i*10+5+:5]};
    end
    for (i = 0; i < 2; i = i + 1) begin
      sum2[i*7+:7] = {1'b0, sum4[i*12+:6]} + {1'b0, sum4[i*12+6+:6]};
    end
    beat_ones = {1'b0, sum2[6:0]} + {1'b0, sum2[13:7]};
  end

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
      s3_done_reg  <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
      s3_done_reg  <= s2_done_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_first_reg <= s2_first_reg;
      s3_count_reg <= s2_count_reg;
      s3_sum_reg   <= beat_ones;
    end
    if (s2_done_reg) begin
      s3_class_reg <= s2_class_reg;
      s3_classify_reg <= s2_classify_reg;
      s3_ctx_reg <= s2_ctx_reg;
      s3_gen_reg <= s2_gen_reg;
      s3_fold_reg <= s2_fold_reg;
      s3_index_reg <= s2_index_reg;
    end
  end

  // ones of the response so far
  wire [COUNT_W-1:0] beat_add = s3_count_reg ? {{(COUNT_W - 8) {1'b0}}, s3_sum_reg} : {COUNT_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      s4_done_reg <= 1'b0;
    end else begin
      s4_done_reg <= s3_done_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      ones_reg <= (s3_first_reg ? {COUNT_W{1'b0}} : ones_reg) + beat_add;
    end
    if (s3_done_reg) begin
      s4_class_reg <= s3_class_reg;
      s4_classify_reg <= s3_classify_reg;
      s4_ctx_reg <= s3_ctx_reg;
      s4_gen_reg <= s3_gen_reg;
      s4_fold_reg <= s3_fold_reg;
      s4_index_reg <= s3_index_reg;
    end
  end

  // classification
  // Fewer zero cells than the erased limit is the same as ones + limit > cells, which needs no subtractor.
  wire erased = ({1'b0, ones_reg} + {1'b0, erased_limit}) > CELLS;
  wire all_zero = ones_reg < zero_limit;
  reg [`ERF_RDONE_W-1:0] final_status;

  always @* begin
    final_status = s4_class_reg;
    if ((s4_class_reg == `ERF_RDONE_OK) && s4_classify_reg) begin
      if (erased) begin
        final_status = `ERF_RDONE_ERASED;
      end else if (all_zero) begin
        final_status = `ERF_RDONE_ALL_ZERO;
      end
    end
  end

  // read-done event, drops and stale tags
  // The class of a live response is counted and raised as an error cause by the flow sequencer when it takes the
  // read-done event, because the step can still end before then.
  always @(posedge clk) begin
    if (rst) begin
      rd_done_valid  <= 1'b0;
      rsp_drop_valid <= 1'b0;
      err_stale_tag  <= 1'b0;
    end else begin
      rd_done_valid  <= s4_done_reg;
      rsp_drop_valid <= response_end && !done;
      err_stale_tag  <= stale_tag;
    end
  end

  always @(posedge clk) begin
    if (s4_done_reg) begin
      rd_done_ctx <= s4_ctx_reg;
      rd_done_gen <= s4_gen_reg;
      rd_done_status <= final_status;
      rd_done_fold <= s4_fold_reg;
      rd_done_index <= s4_index_reg;
      rd_done_ones <= ones_reg;
    end
  end

endmodule
