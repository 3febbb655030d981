`include "erf_hd_defs.vh"

// APB4 registers of the hard decoder.
// An access is decoded in its first access-phase cycle and answered with PREADY one cycle later, except a COLUMN read,
// which waits two more cycles for the table's registered port. Refused accesses answer PSLVERR, set their error cause
// and change nothing else. The statistics counters register each event first and add it in the next cycle.

// PPROT carries no meaning for this block.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on

module erf_hd_regs (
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
    enable,
    iter_cap,
    erased_limit,
    zero_limit,
    schedule,
    col_wr_en,
    col_wr_index,
    col_wr_entry,
    col_rd_index,
    col_rd_entry,
    packet_open,
    frames_inside,
    ev_leave,
    ev_outcome,
    ev_iterations,
    ev_dropped,
    ev_length,
    in_valid,
    in_ready,
    out_valid,
    out_ready,
    irq
);

  parameter CIRC = 256;

  localparam ADDR_W = `ERF_HD_ADDR_W;
  localparam ITER_W = `ERF_HD_ITER_W;
  localparam THR_W = `ERF_HD_THR_W;
  localparam SCHED_ENTRIES = `ERF_HD_SCHED_ENTRIES;
  localparam SCHED_W = `ERF_HD_SCHED_W;
  localparam LIMIT_W = `ERF_HD_LIMIT_W;
  localparam FRAMES_W = `ERF_HD_FRAMES_W;
  localparam ERR_W = `ERF_HD_ERR_W;
  localparam INDEX_W = `ERF_HD_ENTRY_IDX_W;
  localparam ENTRY_W = 12;
  localparam COUNT_W = 32;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  // BUILD fields
  localparam integer GROUPS_INT = 9 * CIRC / 64;
  localparam [8:0] BUILD_CIRC = CIRC[8:0];
  localparam integer STALE_INT = `ERF_HD_STALE;
  localparam [3:0] BUILD_STALE = STALE_INT[3:0];
  localparam [5:0] BUILD_GROUPS = GROUPS_INT[5:0];
  localparam [31:0] BUILD_VALUE = {10'd0, BUILD_GROUPS, BUILD_STALE, 3'd0, BUILD_CIRC};

  // statistics counters, in address order
  localparam OUTCOMES = `ERF_HD_OUTCOMES;
  localparam C_ITERATIONS = OUTCOMES;
  localparam C_IN_STALL = OUTCOMES + 1;
  localparam C_OUT_HOLD = OUTCOMES + 2;
  localparam C_DROPPED = OUTCOMES + 3;
  localparam COUNTERS = OUTCOMES + 4;

  // word addresses, PADDR[12:2]
  localparam WORD_W = ADDR_W - 2;
  localparam [ADDR_W-1:0] A_ID = `ERF_HD_REG_ID;
  localparam [WORD_W-1:0] W_ID = A_ID[ADDR_W-1:2];
  localparam [ADDR_W-1:0] A_BUILD = `ERF_HD_REG_BUILD;
  localparam [WORD_W-1:0] W_BUILD = A_BUILD[ADDR_W-1:2];
  localparam [ADDR_W-1:0] A_CTRL = `ERF_HD_REG_CTRL;
  localparam [WORD_W-1:0] W_CTRL = A_CTRL[ADDR_W-1:2];
  localparam [ADDR_W-1:0] A_STATUS = `ERF_HD_REG_STATUS;
  localparam [WORD_W-1:0] W_STATUS = A_STATUS[ADDR_W-1:2];
  localparam [ADDR_W-1:0] A_CODE_VALID = `ERF_HD_REG_CODE_VALID;
  localparam [WORD_W-1:0] W_CODE_VALID = A_CODE_VALID[ADDR_W-1:2];
  localparam [ADDR_W-1:0] A_ITER_CAP = `ERF_HD_REG_ITER_CAP;
  localparam [WORD_W-1:0] W_ITER_CAP = A_ITER_CAP[ADDR_W-1:2];
  localparam [ADDR_W-1:0] A_ERASED = `ERF_HD_REG_ERASED;
  localparam [WORD_W-1:0] W_ERASED = A_ERASED[ADDR_W-1:2];
  localparam [ADDR_W-1:0] A_ZERO = `ERF_HD_REG_ZERO;
  localparam [WORD_W-1:0] W_ZERO = A_ZERO[ADDR_W-1:2];
  localparam [ADDR_W-1:0] A_ERR_CAUSE = `ERF_HD_REG_ERR_CAUSE;
  localparam [WORD_W-1:0] W_ERR_CAUSE = A_ERR_CAUSE[ADDR_W-1:2];
  localparam [ADDR_W-1:0] A_ERR_MASK = `ERF_HD_REG_ERR_MASK;
  localparam [WORD_W-1:0] W_ERR_MASK = A_ERR_MASK[ADDR_W-1:2];
  localparam [ADDR_W-1:0] A_STAT_CLEAR = `ERF_HD_REG_STAT_CLEAR;
  localparam [WORD_W-1:0] W_STAT_CLEAR = A_STAT_CLEAR[ADDR_W-1:2];
  localparam [ADDR_W-1:0] A_STATS = `ERF_HD_REG_STATS;
  localparam [WORD_W-1:0] W_STATS = A_STATS[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_STAT_OUT_LAST = W_STATS + 11'd6;
  localparam [WORD_W-1:0] W_STAT_ITER = W_STATS + 11'd8;
  localparam [WORD_W-1:0] W_STAT_LAST = W_STAT_ITER + 11'd3;
  localparam [ADDR_W-1:0] A_SCHEDULE = `ERF_HD_REG_SCHEDULE;
  localparam [WORD_W-1:0] W_SCHEDULE = A_SCHEDULE[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_SCHEDULE_LAST = W_SCHEDULE + 11'd31;
  localparam [ADDR_W-1:0] A_COLUMN = `ERF_HD_REG_COLUMN;
  localparam [WORD_W-1:0] W_COLUMN = A_COLUMN[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_COLUMN_LAST = W_COLUMN + 11'd575;

  // access states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_COL_INDEX = 2'd1;
  localparam [1:0] ST_COL_DATA = 2'd2;
  localparam [1:0] ST_RESP = 2'd3;

  input wire clk;
  input wire rst;

  // APB4 slave, PADDR bits 1:0 ignored
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ADDR_W-1:0] s_apb_paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  // the widest field is 16 bits
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [31:0] s_apb_pwdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [3:0] s_apb_pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] s_apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [31:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;

  // settings
  output wire enable;
  output wire [ITER_W-1:0] iter_cap;
  output wire [LIMIT_W-1:0] erased_limit;
  output wire [LIMIT_W-1:0] zero_limit;
  output wire [SCHED_W-1:0] schedule;

  // column table
  output wire col_wr_en;
  output wire [INDEX_W-1:0] col_wr_index;
  output wire [ENTRY_W-1:0] col_wr_entry;
  output wire [INDEX_W-1:0] col_rd_index;
  input wire [ENTRY_W-1:0] col_rd_entry;

  // status and events
  input wire packet_open;
  input wire [FRAMES_W-1:0] frames_inside;
  input wire ev_leave;
  input wire [2:0] ev_outcome;
  input wire [ITER_W-1:0] ev_iterations;
  input wire ev_dropped;
  input wire ev_length;
  input wire in_valid;
  input wire in_ready;
  input wire out_valid;
  input wire out_ready;
  output wire irq;

  reg [1:0] state_reg;
  reg pready_reg;
  reg pslverr_reg;
  reg [31:0] prdata_reg;

  reg enable_reg;
  reg code_valid_reg;
  reg [ITER_W-1:0] iter_cap_reg;
  reg [LIMIT_W-1:0] erased_limit_reg;
  reg [LIMIT_W-1:0] zero_limit_reg;
  reg [ERR_W-1:0] err_cause_reg;
  reg [ERR_W-1:0] err_mask_reg;
  reg [SCHED_W-1:0] schedule_reg;

  reg col_wr_en_reg;
  reg [INDEX_W-1:0] col_wr_index_reg;
  reg [ENTRY_W-1:0] col_wr_entry_reg;
  reg [INDEX_W-1:0] col_rd_index_reg;

  reg [COUNTERS*COUNT_W-1:0] count_reg;
  reg [COUNTERS*ITER_W-1:0] increment_reg;

  // address decode
  wire access_start = s_apb_psel && s_apb_penable && (state_reg == ST_IDLE) && !rst;
  wire [WORD_W-1:0] word = s_apb_paddr[ADDR_W-1:2];
  wire write = s_apb_pwrite;
  wire strobe_bad = write && (s_apb_pstrb != 4'hF);
  wire empty = !packet_open && (frames_inside == {FRAMES_W{1'b0}});

  wire hit_stat_outcome = (word >= W_STATS) && (word <= W_STAT_OUT_LAST);
  wire hit_stat_other = (word >= W_STAT_ITER) && (word <= W_STAT_LAST);
  wire hit_stat = hit_stat_outcome || hit_stat_other;
  wire hit_schedule = (word >= W_SCHEDULE) && (word <= W_SCHEDULE_LAST);
  wire hit_column = (word >= W_COLUMN) && (word <= W_COLUMN_LAST);

  // The windows start on aligned words, so the low address bits give the index. The other statistics follow a gap
  // of one word after the outcomes.
  wire [3:0] stat_index = hit_stat_outcome ? word[3:0] : (word[3:0] - 4'd1);
  wire [4:0] schedule_index = word[4:0];
  wire [INDEX_W-1:0] column_index = word[INDEX_W-1:0];

  // statistics read
  reg [COUNT_W-1:0] stat_value;
  integer c;
  always @* begin
    stat_value = {COUNT_W{1'b0}};
    for (c = 0; c < COUNTERS; c = c + 1) begin
      if (stat_index == c[3:0]) begin
        stat_value = count_reg[c*COUNT_W+:COUNT_W];
      end
    end
  end

  // schedule read
  reg [THR_W-1:0] threshold_value;
  integer t;
  always @* begin
    threshold_value = {THR_W{1'b0}};
    for (t = 0; t < SCHED_ENTRIES; t = t + 1) begin
      if (schedule_index == t[4:0]) begin
        threshold_value = schedule_reg[t*THR_W+:THR_W];
      end
    end
  end

  // register read and write decode
  reg mapped;
  reg writable;
  reg [31:0] read_value;
  always @* begin
    mapped = 1'b1;
    writable = 1'b1;
    read_value = 32'd0;
    if (hit_stat) begin
      read_value = stat_value;
      writable   = 1'b0;
    end else if (hit_schedule) begin
      read_value[THR_W-1:0] = threshold_value;
    end else if (hit_column) begin
      read_value = 32'd0;
    end else begin
      case (word)
        W_ID: begin
          read_value = `ERF_HD_ID;
          writable   = 1'b0;
        end
        W_BUILD: begin
          read_value = BUILD_VALUE;
          writable   = 1'b0;
        end
        W_CTRL: read_value[0] = enable_reg;
        W_STATUS: begin
          read_value[0] = enable_reg;
          read_value[1] = code_valid_reg;
          read_value[2] = empty;
          read_value[6:4] = frames_inside;
          writable = 1'b0;
        end
        W_CODE_VALID: read_value[0] = code_valid_reg;
        W_ITER_CAP: read_value[ITER_W-1:0] = iter_cap_reg;
        W_ERASED: read_value[LIMIT_W-1:0] = erased_limit_reg;
        W_ZERO: read_value[LIMIT_W-1:0] = zero_limit_reg;
        W_ERR_CAUSE: read_value[ERR_W-1:0] = err_cause_reg;
        W_ERR_MASK: read_value[ERR_W-1:0] = err_mask_reg;
        W_STAT_CLEAR: read_value = 32'd0;
        default: begin
          mapped   = 1'b0;
          writable = 1'b0;
        end
      endcase
    end
  end

  // refusal rules, a malformed access first
  wire table_write = write && (hit_schedule || hit_column || (word == W_CODE_VALID));
  wire bad_access = !mapped || strobe_bad || (write && !writable) ||
      (write && (word == W_ITER_CAP) && (s_apb_pwdata[ITER_W-1:0] == {ITER_W{1'b0}}));
  wire table_refused = !bad_access && table_write && (enable_reg || !empty);
  wire enable_refused = !bad_access && write && (word == W_CTRL) && s_apb_pwdata[0] && !code_valid_reg;
  wire refused = bad_access || table_refused || enable_refused;
  wire reg_write = access_start && write && !refused;
  wire column_read = access_start && !write && hit_column && !refused;

  // access sequence
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      pready_reg <= 1'b0;
      pslverr_reg <= 1'b0;
      prdata_reg <= 32'd0;
      col_rd_index_reg <= {INDEX_W{1'b0}};
    end else begin
      pready_reg  <= 1'b0;
      pslverr_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (column_read) begin
            state_reg <= ST_COL_INDEX;
            col_rd_index_reg <= column_index;
          end else if (access_start) begin
            state_reg   <= ST_RESP;
            pready_reg  <= 1'b1;
            pslverr_reg <= refused;
            prdata_reg  <= (write || refused) ? 32'd0 : read_value;
          end
        end
        ST_COL_INDEX: begin
          state_reg <= ST_COL_DATA;
        end
        ST_COL_DATA: begin
          state_reg  <= ST_RESP;
          pready_reg <= 1'b1;
          prdata_reg <= {{(32 - ENTRY_W) {1'b0}}, col_rd_entry};
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // settings and tables
  integer w;
  always @(posedge clk) begin
    if (rst) begin
      enable_reg <= 1'b0;
      code_valid_reg <= 1'b0;
      iter_cap_reg <= `ERF_HD_ITER_CAP_RESET;
      erased_limit_reg <= `ERF_HD_LIMIT_RESET;
      zero_limit_reg <= `ERF_HD_LIMIT_RESET;
      err_mask_reg <= {ERR_W{1'b0}};
      schedule_reg <= `ERF_HD_SCHED_RESET;
    end else if (reg_write) begin
      if (hit_schedule) begin
        for (w = 0; w < SCHED_ENTRIES; w = w + 1) begin
          if (schedule_index == w[4:0]) begin
            schedule_reg[w*THR_W+:THR_W] <= s_apb_pwdata[THR_W-1:0];
          end
        end
      end else if (hit_column) begin
        code_valid_reg <= 1'b0;
      end else begin
        case (word)
          W_CTRL: enable_reg <= s_apb_pwdata[0];
          W_CODE_VALID: code_valid_reg <= s_apb_pwdata[0];
          W_ITER_CAP: iter_cap_reg <= s_apb_pwdata[ITER_W-1:0];
          W_ERASED: erased_limit_reg <= s_apb_pwdata[LIMIT_W-1:0];
          W_ZERO: zero_limit_reg <= s_apb_pwdata[LIMIT_W-1:0];
          W_ERR_MASK: err_mask_reg <= s_apb_pwdata[ERR_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // column write, one cycle after the access
  always @(posedge clk) begin
    if (rst) begin
      col_wr_en_reg <= 1'b0;
    end else begin
      col_wr_en_reg <= reg_write && hit_column;
    end
  end

  always @(posedge clk) begin
    if (reg_write && hit_column) begin
      col_wr_index_reg <= column_index;
      col_wr_entry_reg <= s_apb_pwdata[ENTRY_W-1:0];
    end
  end

  // error causes, a set wins over a clear
  wire [ERR_W-1:0] err_set;
  assign err_set[`ERF_HD_ERR_TABLE]  = access_start && table_refused;
  assign err_set[`ERF_HD_ERR_ENABLE] = access_start && enable_refused;
  assign err_set[`ERF_HD_ERR_LENGTH] = ev_length;
  assign err_set[`ERF_HD_ERR_ACCESS] = access_start && bad_access;

  wire [ERR_W-1:0] err_clear = (reg_write && (word == W_ERR_CAUSE)) ? s_apb_pwdata[ERR_W-1:0] : {ERR_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      err_cause_reg <= {ERR_W{1'b0}};
    end else begin
      err_cause_reg <= (err_cause_reg & ~err_clear) | err_set;
    end
  end

  // statistics events, registered before the add
  wire stat_clear = reg_write && (word == W_STAT_CLEAR);
  reg [COUNTERS*ITER_W-1:0] increment;
  integer o;
  always @* begin
    increment = {COUNTERS * ITER_W{1'b0}};
    for (o = 0; o < OUTCOMES; o = o + 1) begin
      increment[o*ITER_W] = ev_leave && (ev_outcome == o[2:0]);
    end
    if (ev_leave) begin
      increment[C_ITERATIONS*ITER_W+:ITER_W] = ev_iterations;
    end
    increment[C_IN_STALL*ITER_W] = in_valid && !in_ready;
    increment[C_OUT_HOLD*ITER_W] = out_valid && !out_ready;
    increment[C_DROPPED*ITER_W]  = ev_dropped;
  end

  always @(posedge clk) begin
    if (rst || stat_clear) begin
      increment_reg <= {COUNTERS * ITER_W{1'b0}};
    end else begin
      increment_reg <= increment;
    end
  end

  // saturating counters
  genvar k;
  generate
    for (k = 0; k < COUNTERS; k = k + 1) begin : g_count
      wire [COUNT_W:0] sum = {1'b0, count_reg[k*COUNT_W+:COUNT_W]} +
          {{(COUNT_W + 1 - ITER_W) {1'b0}}, increment_reg[k*ITER_W+:ITER_W]};

      always @(posedge clk) begin
        if (rst || stat_clear) begin
          count_reg[k*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else begin
          count_reg[k*COUNT_W+:COUNT_W] <= sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
        end
      end
    end
  endgenerate

  // outputs, forced low while rst is asserted
  assign s_apb_pready = pready_reg && !rst;
  assign s_apb_pslverr = pslverr_reg && !rst;
  assign s_apb_prdata = prdata_reg;

  assign enable = enable_reg;
  assign iter_cap = iter_cap_reg;
  assign erased_limit = erased_limit_reg;
  assign zero_limit = zero_limit_reg;
  assign schedule = schedule_reg;

  assign col_wr_en = col_wr_en_reg && !rst;
  assign col_wr_index = col_wr_index_reg;
  assign col_wr_entry = col_wr_entry_reg;
  assign col_rd_index = col_rd_index_reg;

  assign irq = !rst && |(err_cause_reg & ~err_mask_reg);

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
