// LLR mapper: LLR tables, defect bitmaps and the decision tally.
// A map request turns one block column of bins into channel LLRs two cycles later, and a cell whose bitline is set in
// the job's defect slot maps to 0. A tally request counts, per class, the cells of a final-pass column and those decided
// 1, into the counters of the buffer that was decoded. Firmware reaches the static tables and the defect bitmaps through
// the configuration bus, and the calibration unit loads one calibrated table per buffer.

`include "erf_defs.vh"

module erf_llr_map (
    clk,
    rst,
    cfg_valid,
    cfg_write,
    cfg_addr,
    cfg_wdata,
    cfg_ready,
    cfg_rdata,
    cfg_error,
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
    tally_cells,
    tally_ones,
    cal_wr_valid,
    cal_wr_buf,
    cal_wr_class,
    cal_wr_llr
);

  parameter CIRC = 256;
  parameter SOFT_BITS = 3;

  localparam Z = CIRC;
  localparam SB = SOFT_BITS;
  localparam LLR_W = `ERF_LLR_W;
  localparam BUFFERS = `ERF_BUFFERS;
  localparam BUF_W = `ERF_BUF_W;
  localparam SEL_W = `ERF_LLR_SEL_W;
  localparam CLASSES = `ERF_CLASSES;
  localparam CLASS_W = `ERF_CLASS_W;
  localparam TABLES = `ERF_LLR_TABLES;
  localparam COUNT_W = `ERF_COUNT_W;
  localparam TABLE_W = CLASSES * LLR_W;
  localparam COLS = `ERF_BLOCK_COLS;
  localparam DEFECT_WORDS = (COLS * Z) / 32;
  localparam WORDS_PER_COL = Z / 32;
  localparam LANE_SHIFT = $clog2(WORDS_PER_COL);
  localparam LANE_W = (LANE_SHIFT > 0) ? LANE_SHIFT : 1;
  localparam GROUP = 32;
  localparam GROUPS = Z / GROUP;
  localparam GROUP_W = $clog2(GROUP + 1);
  localparam COL_COUNT_W = $clog2(Z + 1);
  localparam [5:0] LLR_WORDS = TABLES * CLASSES / 4;

  // configuration windows, word addresses
  localparam [15:0] LLR_BASE = `ERF_WIN_LLR;
  localparam [7:0] LLR_PAGE = LLR_BASE[15:8];
  localparam [1:0] DEFECT_PAGE = 2'b10;

  localparam [1:0] CFG_IDLE = 2'd0;
  localparam [1:0] CFG_READ = 2'd1;
  localparam [1:0] CFG_DATA = 2'd2;
  localparam [1:0] CFG_WRITE = 2'd3;

  input wire clk;
  input wire rst;

  input wire cfg_valid;
  input wire cfg_write;
  input wire [13:0] cfg_addr;
  input wire [31:0] cfg_wdata;
  output wire cfg_ready;
  output wire [31:0] cfg_rdata;
  output wire cfg_error;

  input wire map_valid;
  input wire [SEL_W-1:0] map_sel;
  input wire [BUF_W-1:0] map_buf;
  input wire [1:0] map_defect;
  input wire [7:0] map_col;
  input wire [Z*SB-1:0] map_bins;
  input wire [Z-1:0] map_nbits;
  output wire [Z*LLR_W-1:0] map_llr;

  input wire tally_valid;
  input wire tally_start;
  input wire [BUF_W-1:0] tally_buf;
  input wire [1:0] tally_defect;
  input wire [7:0] tally_col;
  input wire [Z*SB-1:0] tally_bins;
  input wire [Z-1:0] tally_nbits;
  input wire [Z-1:0] tally_dec;
  output wire [BUFFERS*CLASSES*COUNT_W-1:0] tally_cells;
  output wire [BUFFERS*CLASSES*COUNT_W-1:0] tally_ones;

  input wire cal_wr_valid;
  input wire [BUF_W-1:0] cal_wr_buf;
  input wire [CLASS_W-1:0] cal_wr_class;
  input wire [LLR_W-1:0] cal_wr_llr;

  genvar j;
  genvar k;
  genvar g;
  genvar s;
  integer i;
  integer m;

  // Table contents survive reset, as RAMs do. TABLE_VALID keeps jobs off them until firmware has loaded them.
  reg [LLR_W-1:0] static_entry_reg[0:TABLES*CLASSES-1];
  reg [LLR_W-1:0] cal_entry_reg[0:BUFFERS*CLASSES-1];
  wire [TABLE_W-1:0] static_table[0:TABLES-1];
  wire [TABLE_W-1:0] cal_table[0:BUFFERS-1];

  generate
    for (k = 0; k < CLASSES; k = k + 1) begin : g_entry
      for (g = 0; g < TABLES; g = g + 1) begin : g_static
        assign static_table[g][k*LLR_W+:LLR_W] = static_entry_reg[g*CLASSES+k];
      end
      for (g = 0; g < BUFFERS; g = g + 1) begin : g_cal
        assign cal_table[g][k*LLR_W+:LLR_W] = cal_entry_reg[g*CLASSES+k];
      end
    end
  endgenerate

  // configuration decode
  wire [5:0] llr_index = cfg_addr[5:0];
  wire llr_hit = (cfg_addr[13:6] == LLR_PAGE) && (llr_index < LLR_WORDS);
  wire [10:0] defect_index = cfg_addr[10:0];
  wire defect_hit = (cfg_addr[13:12] == DEFECT_PAGE) && ({1'b0, defect_index} < DEFECT_WORDS[11:0]);
  wire [7:0] defect_col = defect_index[LANE_SHIFT+7:LANE_SHIFT];
  wire [LANE_W-1:0] defect_lane;

  generate
    if (LANE_SHIFT > 0) begin : g_lane_field
      assign defect_lane = defect_index[LANE_SHIFT-1:0];
    end else begin : g_no_lane
      assign defect_lane = 1'b0;
    end
  endgenerate

  reg [1:0] cfg_state_reg;
  reg cfg_ready_reg;
  reg cfg_error_reg;
  reg [31:0] cfg_rdata_reg;
  reg req_write_reg;
  reg req_slot_reg;
  reg [7:0] req_col_reg;
  reg [LANE_W-1:0] req_lane_reg;
  reg [31:0] req_wdata_reg;
  reg [Z-1:0] merge_reg;

  // defect bitmap ports
  wire [1:0] map_use;
  wire [1:0] tally_use;
  wire [1:0] cfg_use;
  wire [1:0] defect_en;
  wire [2*8-1:0] defect_addr;
  wire [Z-1:0] defect_rdata[0:1];
  wire cfg_port_want = (cfg_state_reg == CFG_READ) || (cfg_state_reg == CFG_WRITE);
  wire cfg_port_free = !map_use[req_slot_reg] && !tally_use[req_slot_reg];
  wire cfg_port_go = cfg_port_want && cfg_port_free;

  generate
    for (s = 0; s < 2; s = s + 1) begin : g_defect
      localparam [1:0] FIELD = s + 1;
      localparam SLOT = s;

      assign map_use[s] = map_valid && (map_defect == FIELD);
      assign tally_use[s] = tally_valid && (tally_defect == FIELD);
      assign cfg_use[s] = cfg_port_go && (req_slot_reg == SLOT[0]);
      assign defect_en[s] = map_use[s] || tally_use[s] || cfg_use[s];
      assign defect_addr[s*8+:8] = map_use[s] ? map_col : tally_use[s] ? tally_col : req_col_reg;

      erf_ram_sp #(
          .DEPTH(COLS),
          .WIDTH(Z)
      ) u_ram (
          .clk  (clk),
          .en   (defect_en[s]),
          .we   (cfg_use[s] && (cfg_state_reg == CFG_WRITE)),
          .addr (defect_addr[s*8+:8]),
          .wdata(merge_reg),
          .rdata(defect_rdata[s])
      );
    end
  endgenerate

  // configuration requests
  wire [Z-1:0] req_rdata = defect_rdata[req_slot_reg];
  wire [31:0] req_words[0:WORDS_PER_COL-1];
  wire [Z-1:0] req_merged;

  generate
    for (g = 0; g < WORDS_PER_COL; g = g + 1) begin : g_word
      localparam [LANE_W-1:0] LANE = g;

      assign req_words[g] = req_rdata[g*32+:32];
      assign req_merged[g*32+:32] = (req_lane_reg == LANE) ? req_wdata_reg : req_rdata[g*32+:32];
    end
  endgenerate

  // table read, sign-extended per byte
  reg [31:0] llr_read_word;

  always @* begin
    llr_read_word = 32'd0;
    for (i = 0; i < TABLES * CLASSES / 4; i = i + 1) begin
      if (llr_index == i[5:0]) begin
        for (m = 0; m < 4; m = m + 1) begin
          llr_read_word[m*8+:8] = {{(8 - LLR_W) {static_entry_reg[i*4+m][LLR_W-1]}}, static_entry_reg[i*4+m]};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cfg_state_reg <= CFG_IDLE;
      cfg_ready_reg <= 1'b0;
      cfg_error_reg <= 1'b0;
    end else begin
      cfg_ready_reg <= 1'b0;
      cfg_error_reg <= 1'b0;
      case (cfg_state_reg)
        CFG_IDLE: begin
          if (cfg_valid) begin
            if (defect_hit) begin
              cfg_state_reg <= CFG_READ;
            end else begin
              cfg_ready_reg <= 1'b1;
              cfg_error_reg <= !llr_hit;
            end
          end
        end
        CFG_READ: begin
          if (cfg_port_go) begin
            cfg_state_reg <= CFG_DATA;
          end
        end
        CFG_DATA: begin
          if (req_write_reg) begin
            cfg_state_reg <= CFG_WRITE;
          end else begin
            cfg_state_reg <= CFG_IDLE;
            cfg_ready_reg <= 1'b1;
          end
        end
        default: begin
          if (cfg_port_go) begin
            cfg_state_reg <= CFG_IDLE;
            cfg_ready_reg <= 1'b1;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (cfg_state_reg == CFG_IDLE && cfg_valid) begin
      req_write_reg <= cfg_write;
      req_slot_reg  <= cfg_addr[11];
      req_col_reg   <= defect_col;
      req_lane_reg  <= defect_lane;
      req_wdata_reg <= cfg_wdata;
      cfg_rdata_reg <= (llr_hit && !cfg_write) ? llr_read_word : 32'd0;
    end
    if (cfg_state_reg == CFG_DATA) begin
      cfg_rdata_reg <= req_write_reg ? 32'd0 : req_words[req_lane_reg];
      merge_reg <= req_merged;
    end
  end

  assign cfg_ready = cfg_ready_reg;
  assign cfg_error = cfg_error_reg;
  assign cfg_rdata = cfg_rdata_reg;

  // table writes
  always @(posedge clk) begin
    if (cfg_state_reg == CFG_IDLE && cfg_valid && cfg_write && llr_hit) begin
      static_entry_reg[{llr_index[4:0], 2'd0}] <= cfg_wdata[LLR_W-1:0];
      static_entry_reg[{llr_index[4:0], 2'd1}] <= cfg_wdata[8+:LLR_W];
      static_entry_reg[{llr_index[4:0], 2'd2}] <= cfg_wdata[16+:LLR_W];
      static_entry_reg[{llr_index[4:0], 2'd3}] <= cfg_wdata[24+:LLR_W];
    end
    if (cal_wr_valid) begin
      cal_entry_reg[{cal_wr_buf, cal_wr_class}] <= cal_wr_llr;
    end
  end

  // classes: bin, or 8 * neighbor + bin
  function automatic [Z*CLASS_W-1:0] cell_classes;
    input [Z*SB-1:0] cell_bins;
    input [Z-1:0] neighbor_bits;
    input use_neighbor;
    integer n;
    begin
      cell_classes = {(Z * CLASS_W) {1'b0}};
      for (n = 0; n < Z; n = n + 1) begin
        cell_classes[n*CLASS_W+:SB] = cell_bins[n*SB+:SB];
        cell_classes[n*CLASS_W+CLASS_W-1] = use_neighbor && neighbor_bits[n];
      end
    end
  endfunction

  // map stage 1: classes and table
  reg m1_valid_reg;
  reg [Z*CLASS_W-1:0] m1_class_reg;
  reg [LLR_W-1:0] m1_table_reg[0:CLASSES-1];
  reg m1_defect_on_reg;
  reg m1_slot_reg;
  reg [Z*LLR_W-1:0] map_llr_reg;

  reg [TABLE_W-1:0] map_table;

  always @* begin
    map_table = {TABLE_W{1'b0}};
    for (i = 0; i < TABLES; i = i + 1) begin
      if (map_sel == i[SEL_W-1:0]) begin
        map_table = static_table[i];
      end
    end
    if (map_sel == `ERF_LLR_CAL) begin
      map_table = cal_table[map_buf];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      m1_valid_reg <= 1'b0;
    end else begin
      m1_valid_reg <= map_valid;
    end
  end

  always @(posedge clk) begin
    if (map_valid) begin
      m1_class_reg <= cell_classes(map_bins, map_nbits, 1'b1);
      for (i = 0; i < CLASSES; i = i + 1) begin
        m1_table_reg[i] <= map_table[i*LLR_W+:LLR_W];
      end
      m1_defect_on_reg <= (map_defect == 2'd1) || (map_defect == 2'd2);
      m1_slot_reg <= map_defect[1];
    end
  end

  // map stage 2: lookup and erasure
  wire [Z-1:0] m1_defect = defect_rdata[m1_slot_reg];
  wire [Z*LLR_W-1:0] m1_llr;

  generate
    for (j = 0; j < Z; j = j + 1) begin : g_map
      wire [CLASS_W-1:0] cell_class = m1_class_reg[j*CLASS_W+:CLASS_W];
      wire erased = m1_defect_on_reg && m1_defect[j];

      assign m1_llr[j*LLR_W+:LLR_W] = erased ? {LLR_W{1'b0}} : m1_table_reg[cell_class];
    end
  endgenerate

  always @(posedge clk) begin
    if (m1_valid_reg) begin
      map_llr_reg <= m1_llr;
    end
  end

  assign map_llr = map_llr_reg;

  // tally stage 1: classes and decisions
  reg t1_valid_reg;
  reg t1_start_reg;
  reg [BUF_W-1:0] t1_buf_reg;
  reg [Z*CLASS_W-1:0] t1_class_reg;
  reg [Z-1:0] t1_dec_reg;
  reg t1_defect_on_reg;
  reg t1_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      t1_valid_reg <= 1'b0;
      t1_start_reg <= 1'b0;
    end else begin
      t1_valid_reg <= tally_valid;
      t1_start_reg <= tally_start;
    end
  end

  always @(posedge clk) begin
    if (tally_valid || tally_start) begin
      t1_buf_reg <= tally_buf;
    end
    if (tally_valid) begin
      t1_class_reg <= cell_classes(tally_bins, tally_nbits, 1'b1);
      t1_dec_reg <= tally_dec;
      t1_defect_on_reg <= (tally_defect == 2'd1) || (tally_defect == 2'd2);
      t1_slot_reg <= tally_defect[1];
    end
  end

  // tally stage 2: groups of 32 lanes
  wire [Z-1:0] t1_defect = defect_rdata[t1_slot_reg];
  wire [Z-1:0] t1_counted = ~({Z{t1_defect_on_reg}} & t1_defect);
  wire [CLASSES*GROUPS*GROUP_W-1:0] t2_cells;
  wire [CLASSES*GROUPS*GROUP_W-1:0] t2_ones;

  generate
    for (k = 0; k < CLASSES; k = k + 1) begin : g_class
      localparam [CLASS_W-1:0] CLASS_VALUE = k;
      wire [Z-1:0] cell_hit;
      wire [Z-1:0] one_hit;

      for (j = 0; j < Z; j = j + 1) begin : g_lane
        assign cell_hit[j] = t1_counted[j] && (t1_class_reg[j*CLASS_W+:CLASS_W] == CLASS_VALUE);
        assign one_hit[j]  = cell_hit[j] && t1_dec_reg[j];
      end

      for (g = 0; g < GROUPS; g = g + 1) begin : g_group
        erf_soft_popcount #(
            .WIDTH  (GROUP),
            .COUNT_W(GROUP_W)
        ) u_cells (
            .bits (cell_hit[g*GROUP+:GROUP]),
            .count(t2_cells[(k*GROUPS+g)*GROUP_W+:GROUP_W])
        );

        erf_soft_popcount #(
            .WIDTH  (GROUP),
            .COUNT_W(GROUP_W)
        ) u_ones (
            .bits (one_hit[g*GROUP+:GROUP]),
            .count(t2_ones[(k*GROUPS+g)*GROUP_W+:GROUP_W])
        );
      end
    end
  endgenerate

  reg t2_valid_reg;
  reg t2_start_reg;
  reg [BUF_W-1:0] t2_buf_reg;
  reg [CLASSES*GROUPS*GROUP_W-1:0] t2_cells_reg;
  reg [CLASSES*GROUPS*GROUP_W-1:0] t2_ones_reg;

  always @(posedge clk) begin
    if (rst) begin
      t2_valid_reg <= 1'b0;
      t2_start_reg <= 1'b0;
    end else begin
      t2_valid_reg <= t1_valid_reg;
      t2_start_reg <= t1_start_reg;
    end
  end

  always @(posedge clk) begin
    if (t1_valid_reg || t1_start_reg) begin
      t2_buf_reg <= t1_buf_reg;
    end
    if (t1_valid_reg) begin
      t2_cells_reg <= t2_cells;
      t2_ones_reg  <= t2_ones;
    end
  end

  // tally stage 3: column totals
  reg [CLASSES*COL_COUNT_W-1:0] t3_cells;
  reg [CLASSES*COL_COUNT_W-1:0] t3_ones;

  always @* begin
    t3_cells = {(CLASSES * COL_COUNT_W) {1'b0}};
    t3_ones  = {(CLASSES * COL_COUNT_W) {1'b0}};
    for (i = 0; i < CLASSES; i = i + 1) begin
      for (m = 0; m < GROUPS; m = m + 1) begin
        t3_cells[i*COL_COUNT_W+:COL_COUNT_W] = t3_cells[i*COL_COUNT_W+:COL_COUNT_W] +
            {{(COL_COUNT_W - GROUP_W) {1'b0}}, t2_cells_reg[(i*GROUPS+m)*GROUP_W+:GROUP_W]};
        t3_ones[i*COL_COUNT_W+:COL_COUNT_W] = t3_ones[i*COL_COUNT_W+:COL_COUNT_W] +
            {{(COL_COUNT_W - GROUP_W) {1'b0}}, t2_ones_reg[(i*GROUPS+m)*GROUP_W+:GROUP_W]};
      end
    end
  end

  reg t3_valid_reg;
  reg t3_start_reg;
  reg [BUF_W-1:0] t3_buf_reg;
  reg [CLASSES*COL_COUNT_W-1:0] t3_cells_reg;
  reg [CLASSES*COL_COUNT_W-1:0] t3_ones_reg;

  always @(posedge clk) begin
    if (rst) begin
      t3_valid_reg <= 1'b0;
      t3_start_reg <= 1'b0;
    end else begin
      t3_valid_reg <= t2_valid_reg;
      t3_start_reg <= t2_start_reg;
    end
  end

  always @(posedge clk) begin
    if (t2_valid_reg || t2_start_reg) begin
      t3_buf_reg <= t2_buf_reg;
    end
    if (t2_valid_reg) begin
      t3_cells_reg <= t3_cells;
      t3_ones_reg  <= t3_ones;
    end
  end

  // tally stage 4: per-buffer counters, saturating
  reg [COUNT_W-1:0] tally_cells_reg[0:BUFFERS*CLASSES-1];
  reg [COUNT_W-1:0] tally_ones_reg [0:BUFFERS*CLASSES-1];

  function automatic [COUNT_W-1:0] saturating_add;
    input [COUNT_W-1:0] base;
    input [COL_COUNT_W-1:0] part;
    reg [COUNT_W:0] sum;
    begin
      sum = {1'b0, base} + {{(COUNT_W + 1 - COL_COUNT_W) {1'b0}}, part};
      saturating_add = sum[COUNT_W] ? {COUNT_W{1'b1}} : sum[COUNT_W-1:0];
    end
  endfunction

  wire [COUNT_W-1:0] cells_next[0:CLASSES-1];
  wire [COUNT_W-1:0] ones_next [0:CLASSES-1];
  localparam [CLASS_W:0] CLASS_COUNT = CLASSES;
  reg [CLASS_W:0] class_index;

  generate
    for (k = 0; k < CLASSES; k = k + 1) begin : g_counter
      localparam [CLASS_W-1:0] CLASS_VALUE = k;
      wire [COL_COUNT_W-1:0] cells_part = t3_valid_reg ? t3_cells_reg[k*COL_COUNT_W+:COL_COUNT_W] : {COL_COUNT_W{1'b0}};
      wire [COL_COUNT_W-1:0] ones_part = t3_valid_reg ? t3_ones_reg[k*COL_COUNT_W+:COL_COUNT_W] : {COL_COUNT_W{1'b0}};
      wire [COUNT_W-1:0] cells_base = t3_start_reg ? {COUNT_W{1'b0}} : tally_cells_reg[{t3_buf_reg, CLASS_VALUE}];
      wire [COUNT_W-1:0] ones_base = t3_start_reg ? {COUNT_W{1'b0}} : tally_ones_reg[{t3_buf_reg, CLASS_VALUE}];

      assign cells_next[k] = saturating_add(cells_base, cells_part);
      assign ones_next[k]  = saturating_add(ones_base, ones_part);

      for (g = 0; g < BUFFERS; g = g + 1) begin : g_out
        assign tally_cells[(g*CLASSES+k)*COUNT_W+:COUNT_W] = tally_cells_reg[g*CLASSES+k];
        assign tally_ones[(g*CLASSES+k)*COUNT_W+:COUNT_W]  = tally_ones_reg[g*CLASSES+k];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (t3_valid_reg || t3_start_reg) begin
      for (class_index = 0; class_index < CLASS_COUNT; class_index = class_index + 1) begin
        tally_cells_reg[{t3_buf_reg, class_index[CLASS_W-1:0]}] <= cells_next[class_index[CLASS_W-1:0]];
        tally_ones_reg[{t3_buf_reg, class_index[CLASS_W-1:0]}]  <= ones_next[class_index[CLASS_W-1:0]];
      end
    end
  end

endmodule
