`include "erf_hd_defs.vh"

// Codeword input of the hard decoder.
// Beats are framed as they are accepted and wait in stage A while the column table is read for them. In stage B each
// beat is written to the fill buffer, its block columns are rotated into the syndrome accumulator and its ones are
// added up, and the frame is offered to the wait role once its last beat has left stage B. A first beat leaves stage A
// only when the packet before it is sure to be handed over by the cycle the new packet first folds, so one accumulator
// serves back-to-back packets with no idle cycle.
module erf_hd_in (
    clk,
    rst,
    enable,
    iter_cap,
    erased_limit,
    zero_limit,
    s_cw_tvalid,
    s_cw_tready,
    s_cw_tdata,
    s_cw_tlast,
    s_cw_tuser,
    in_beat,
    in_entries,
    fill_free,
    fill_wr_en,
    fill_wr_word,
    fill_wr_bank,
    fill_wr_data,
    hand_valid,
    hand_ready,
    hand_record,
    hand_syndrome,
    packet_open,
    ev_dropped,
    ev_length
);

  parameter CIRC = 256;

  localparam Z = CIRC;
  localparam SHIFT_W = $clog2(Z);
  localparam LAYER_W = `ERF_HD_LAYER_W;
  localparam LAYERS = `ERF_HD_LAYERS;
  localparam WEIGHT = `ERF_HD_WEIGHT;
  localparam ENTRY_W = LAYER_W + SHIFT_W;
  localparam BEAT_BITS = `ERF_HD_BEAT_BITS;
  localparam IN_BEATS = 9 * Z / 16;
  localparam BEAT_W = $clog2(IN_BEATS);
  localparam GROUPS = 9 * Z / 64;
  localparam GROUP_W = $clog2(GROUPS);
  localparam BEAT_ENTRIES = 1024 / Z;
  localparam SYND_W = LAYERS * Z;
  localparam TAG_W = `ERF_HD_TAG_W;
  localparam BEATS_W = `ERF_HD_BEATS_W;
  localparam LIMIT_W = `ERF_HD_LIMIT_W;
  localparam ITER_W = `ERF_HD_ITER_W;
  localparam HAND_W = `ERF_HD_HAND_W;
  localparam USER_W = TAG_W + 1;
  localparam ONES_W = 16;

  // ones of one beat, counted in stage A and added in stage B
  localparam SUM_W = 9;

  localparam integer CELLS_INT = 144 * Z;
  localparam integer LAST_DATA_INT = IN_BEATS - 1;
  localparam [ONES_W-1:0] CELLS = CELLS_INT[ONES_W-1:0];
  localparam [BEATS_W-1:0] LAST_DATA = LAST_DATA_INT[BEATS_W-1:0];
  localparam [BEATS_W-1:0] BEATS_MAX = {BEATS_W{1'b1}};

  input wire clk;
  input wire rst;

  // settings
  input wire enable;
  input wire [ITER_W-1:0] iter_cap;
  input wire [LIMIT_W-1:0] erased_limit;
  input wire [LIMIT_W-1:0] zero_limit;

  // codeword stream
  input wire s_cw_tvalid;
  output wire s_cw_tready;
  input wire [BEAT_BITS-1:0] s_cw_tdata;
  input wire s_cw_tlast;
  input wire [USER_W-1:0] s_cw_tuser;

  // column table
  output wire [BEAT_W-1:0] in_beat;
  input wire [BEAT_ENTRIES*ENTRY_W-1:0] in_entries;

  // fill buffer and handover
  input wire fill_free;
  output wire fill_wr_en;
  output wire [GROUP_W-1:0] fill_wr_word;
  output wire [1:0] fill_wr_bank;
  output wire [BEAT_BITS-1:0] fill_wr_data;
  output wire hand_valid;
  input wire hand_ready;
  output wire [HAND_W-1:0] hand_record;
  output wire [SYND_W-1:0] hand_syndrome;

  // status and events
  output wire packet_open;
  output wire ev_dropped;
  output wire ev_length;

  // framing
  reg open_reg;
  reg [BEATS_W-1:0] count_reg;
  reg [2:0] ahead_reg;

  // stage A
  reg valid_a_reg;
  reg first_a_reg;
  reg closes_a_reg;
  reg member_a_reg;
  reg data_a_reg;
  reg last_a_reg;
  reg good_a_reg;
  reg [BEAT_W-1:0] index_a_reg;
  reg [BEATS_W-1:0] beats_a_reg;
  reg [BEAT_BITS-1:0] bits_a_reg;
  reg [TAG_W-1:0] tag_a_reg;
  reg [ITER_W-1:0] cap_a_reg;
  reg erased_over_a_reg;
  reg [ONES_W-1:0] erased_thr_a_reg;
  reg [LIMIT_W-1:0] zero_limit_a_reg;

  // receive slot
  reg rx_valid_reg;
  reg rx_ended_reg;
  reg rx_length_reg;
  reg [BEATS_W-1:0] rx_beats_reg;
  reg [TAG_W-1:0] rx_tag_reg;
  reg [ITER_W-1:0] rx_cap_reg;
  reg rx_erased_over_reg;
  reg [ONES_W-1:0] rx_erased_thr_reg;
  reg [LIMIT_W-1:0] rx_zero_limit_reg;

  // closing slot
  reg cl_valid_reg;
  reg cl_length_reg;
  reg [BEATS_W-1:0] cl_beats_reg;
  reg [TAG_W-1:0] cl_tag_reg;
  reg [ITER_W-1:0] cl_cap_reg;
  reg cl_erased_over_reg;
  reg [ONES_W-1:0] cl_erased_thr_reg;
  reg [LIMIT_W-1:0] cl_zero_limit_reg;

  // stage B
  reg valid_b_reg;
  reg first_b_reg;
  reg [BEAT_W-1:0] index_b_reg;
  reg [BEAT_BITS-1:0] bits_b_reg;
  reg [SUM_W-1:0] beat_ones_b_reg;

  // accumulators
  reg [SYND_W-1:0] syndrome_reg;
  reg [ONES_W-1:0] ones_reg;

  // events
  reg ev_dropped_reg;
  reg ev_length_reg;

  // beat framing at acceptance
  wire flag = s_cw_tuser[0];
  wire member = flag || open_reg;
  wire closes = flag && open_reg;
  wire [BEATS_W-1:0] position = flag ? {BEATS_W{1'b0}} : count_reg;
  wire in_range = (position <= LAST_DATA);
  wire ends = member && s_cw_tlast;
  wire good = ends && (position == LAST_DATA);
  wire [BEATS_W-1:0] beats_now = flag ? {{(BEATS_W - 1) {1'b0}}, 1'b1} :
      ((count_reg == BEATS_MAX) ? BEATS_MAX : (count_reg + {{(BEATS_W - 1) {1'b0}}, 1'b1}));

  // erased when ones > CELLS - ERASED_LIMIT, and always when the limit exceeds CELLS
  wire [ONES_W:0] erased_margin = {1'b0, CELLS} - {1'b0, erased_limit};

  // handover
  wire hand_fire = hand_valid && hand_ready;

  // stage A exit
  // A first beat may leave only if the packets before it will be handed over by its first fold. With a packet still
  // in the receive slot, that packet must go to the closing slot now and the wait role must already be free.
  wire pass = fill_free && (rx_valid_reg ? (!cl_valid_reg && hand_ready) : (!cl_valid_reg || hand_ready));
  wire exit = valid_a_reg && (!first_a_reg || pass);
  wire take_first = exit && first_a_reg;
  wire member_exit = exit && member_a_reg && !first_a_reg;
  wire move = rx_valid_reg && (take_first || (rx_ended_reg && (!cl_valid_reg || hand_fire)));

  // ready
  wire start_ok = (ahead_reg == 3'd0) || ((ahead_reg == 3'd1) && hand_ready);
  wire a_stuck = valid_a_reg && !exit;
  wire ready = !a_stuck && (open_reg || (enable && fill_free && start_ok));
  wire accept = s_cw_tvalid && s_cw_tready;

  // framing state
  always @(posedge clk) begin
    if (rst) begin
      open_reg  <= 1'b0;
      count_reg <= {BEATS_W{1'b0}};
    end else if (accept && member) begin
      open_reg  <= !s_cw_tlast;
      count_reg <= beats_now;
    end
  end

  // ended packets not yet handed over
  wire [2:0] ahead_add = {2'b00, accept && ends} + {2'b00, accept && closes};

  always @(posedge clk) begin
    if (rst) begin
      ahead_reg <= 3'd0;
    end else begin
      ahead_reg <= ahead_reg + ahead_add - {2'b00, hand_fire};
    end
  end

  // stage A
  always @(posedge clk) begin
    if (rst) begin
      valid_a_reg <= 1'b0;
    end else if (accept) begin
      valid_a_reg <= 1'b1;
    end else if (exit) begin
      valid_a_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      first_a_reg <= flag;
      closes_a_reg <= closes;
      member_a_reg <= member;
      data_a_reg <= member && in_range;
      last_a_reg <= ends;
      good_a_reg <= good;
      index_a_reg <= position[BEAT_W-1:0];
      beats_a_reg <= beats_now;
      bits_a_reg <= s_cw_tdata;
      tag_a_reg <= s_cw_tuser[USER_W-1:1];
      cap_a_reg <= iter_cap;
      erased_over_a_reg <= erased_margin[ONES_W];
      erased_thr_a_reg <= erased_margin[ONES_W-1:0];
      zero_limit_a_reg <= zero_limit;
    end
  end

  // receive slot
  always @(posedge clk) begin
    if (rst) begin
      rx_valid_reg <= 1'b0;
      rx_ended_reg <= 1'b0;
    end else if (take_first) begin
      rx_valid_reg <= 1'b1;
      rx_ended_reg <= last_a_reg;
    end else if (move) begin
      rx_valid_reg <= 1'b0;
      rx_ended_reg <= 1'b0;
    end else if (member_exit && last_a_reg) begin
      rx_ended_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (take_first) begin
      rx_tag_reg <= tag_a_reg;
      rx_cap_reg <= cap_a_reg;
      rx_erased_over_reg <= erased_over_a_reg;
      rx_erased_thr_reg <= erased_thr_a_reg;
      rx_zero_limit_reg <= zero_limit_a_reg;
    end
    if (take_first || member_exit) begin
      rx_beats_reg  <= beats_a_reg;
      rx_length_reg <= !good_a_reg;
    end
  end

  // closing slot, a packet ended by a flagged beat is a length error
  always @(posedge clk) begin
    if (rst) begin
      cl_valid_reg <= 1'b0;
    end else if (move) begin
      cl_valid_reg <= 1'b1;
    end else if (hand_fire) begin
      cl_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (move) begin
      cl_length_reg <= !rx_ended_reg || rx_length_reg;
      cl_beats_reg <= rx_beats_reg;
      cl_tag_reg <= rx_tag_reg;
      cl_cap_reg <= rx_cap_reg;
      cl_erased_over_reg <= rx_erased_over_reg;
      cl_erased_thr_reg <= rx_erased_thr_reg;
      cl_zero_limit_reg <= rx_zero_limit_reg;
    end
  end

  // ones of the beat
  wire [SUM_W-1:0] beat_ones;

  erf_soft_popcount #(
      .WIDTH  (BEAT_BITS),
      .COUNT_W(SUM_W)
  ) u_popcount (
      .bits (bits_a_reg),
      .count(beat_ones)
  );

  // stage B
  always @(posedge clk) begin
    if (rst) begin
      valid_b_reg <= 1'b0;
    end else begin
      valid_b_reg <= exit && data_a_reg;
    end
  end

  // Stage B data follows stage A every cycle and counts only with valid_b_reg, which keeps the wide enable off the
  // exit path.
  always @(posedge clk) begin
    first_b_reg <= first_a_reg;
    index_b_reg <= index_a_reg;
    bits_b_reg <= bits_a_reg;
    beat_ones_b_reg <= beat_ones;
  end

  // rotate each entry's column so that bit j lands on row (j - shift) mod Z
  wire [BEAT_ENTRIES*Z-1:0] rotated;
  wire [BEAT_ENTRIES*LAYER_W-1:0] entry_layer;

  genvar m;
  genvar j;
  generate
    for (m = 0; m < BEAT_ENTRIES; m = m + 1) begin : g_rotate
      wire [SHIFT_W-1:0] shift = in_entries[m*ENTRY_W+:SHIFT_W];
      wire [Z-1:0] level[0:SHIFT_W];

      assign level[0] = bits_b_reg[(m/WEIGHT)*Z+:Z];
      for (j = 0; j < SHIFT_W; j = j + 1) begin : g_level
        assign level[j+1] = shift[j] ? {level[j][(1<<j)-1:0], level[j][Z-1:(1<<j)]} : level[j];
      end

      assign rotated[m*Z+:Z] = level[SHIFT_W];
      assign entry_layer[m*LAYER_W+:LAYER_W] = in_entries[m*ENTRY_W+SHIFT_W+:LAYER_W];
    end
  endgenerate

  // merge the rotated columns per layer
  wire [SYND_W-1:0] contribution;

  genvar l;
  genvar r;
  generate
    for (l = 0; l < LAYERS; l = l + 1) begin : g_layer
      wire [BEAT_ENTRIES-1:0] hit;

      for (m = 0; m < BEAT_ENTRIES; m = m + 1) begin : g_hit
        assign hit[m] = (entry_layer[m*LAYER_W+:LAYER_W] == l);
      end

      for (r = 0; r < Z; r = r + 1) begin : g_row
        wire [BEAT_ENTRIES-1:0] terms;

        for (m = 0; m < BEAT_ENTRIES; m = m + 1) begin : g_term
          assign terms[m] = rotated[m*Z+r] && hit[m];
        end

        assign contribution[l*Z+r] = ^terms;
      end
    end
  endgenerate

  // A packet's first beat folds into a cleared accumulator. The packet before it has been handed over by then, at the
  // latest in this same cycle.
  always @(posedge clk) begin
    if (valid_b_reg) begin
      syndrome_reg <= (first_b_reg ? {SYND_W{1'b0}} : syndrome_reg) ^ contribution;
      ones_reg <= (first_b_reg ? {ONES_W{1'b0}} : ones_reg) + {{(ONES_W - SUM_W) {1'b0}}, beat_ones_b_reg};
    end
  end

  // events
  always @(posedge clk) begin
    if (rst) begin
      ev_dropped_reg <= 1'b0;
      ev_length_reg  <= 1'b0;
    end else begin
      ev_dropped_reg <= exit && !data_a_reg;
      ev_length_reg  <= (take_first && closes_a_reg) || (exit && last_a_reg && !good_a_reg);
    end
  end

  // classes, in the order of the specification
  wire erased = !cl_length_reg && (cl_erased_over_reg || (ones_reg > cl_erased_thr_reg));
  wire all_zero = !cl_length_reg && !erased && (ones_reg < cl_zero_limit_reg);

  assign hand_record[`ERF_HD_HAND_TAG] = cl_tag_reg;
  assign hand_record[`ERF_HD_HAND_BEATS] = cl_beats_reg;
  assign hand_record[`ERF_HD_HAND_LENGTH] = cl_length_reg;
  assign hand_record[`ERF_HD_HAND_ERASED] = erased;
  assign hand_record[`ERF_HD_HAND_ALL_ZERO] = all_zero;
  assign hand_record[`ERF_HD_HAND_CAP] = cl_cap_reg;
  assign hand_syndrome = syndrome_reg;
  assign hand_valid = cl_valid_reg && !rst;

  // outputs
  assign s_cw_tready = ready && !rst;
  assign in_beat = index_a_reg;
  assign fill_wr_en = valid_b_reg && !rst;
  assign fill_wr_word = index_b_reg[BEAT_W-1:2];
  assign fill_wr_bank = index_b_reg[1:0];
  assign fill_wr_data = bits_b_reg;
  assign packet_open = open_reg || valid_a_reg || valid_b_reg || rx_valid_reg || cl_valid_reg;
  assign ev_dropped = ev_dropped_reg;
  assign ev_length = ev_length_reg;

endmodule
