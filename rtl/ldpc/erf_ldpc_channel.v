`include "erf_defs.vh"

// Soft-buffer reads and LLR mapping.
// Every column read is tagged with its use: initialization, first-iteration hard decisions or the final pass. The
// bins come back two cycles after the request and are held one cycle in bins_reg for the syndrome and final-pass
// logic. Initialization reads go on to the LLR mapper, and two cycles later their channel LLRs are written to the
// APP memory.
module erf_ldpc_channel #(
    parameter CIRC = 256,
    parameter SOFT_BITS = 3
) (
    clk,
    rst,
    cmd_buf,
    cmd_nbuf,
    cmd_llr_sel,
    cmd_defect,
    cmd_fine,
    req_valid,
    req_kind,
    req_col,
    req_shift,
    req_last,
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
    bins_valid,
    bins_kind,
    bins_col,
    bins_shift,
    bins_last,
    soft_bins,
    nbits,
    init_wr_valid,
    init_wr_col,
    init_wr_data,
    busy
);

  localparam Z = CIRC;
  localparam SB = SOFT_BITS;
  localparam SHIFT_W = (Z > 1) ? $clog2(Z) : 1;
  localparam KIND_W = 2;
  localparam KIND_INIT = 2'd0;

  input wire clk;
  input wire rst;
  input wire [`ERF_BUF_W-1:0] cmd_buf;
  input wire [`ERF_BUF_W-1:0] cmd_nbuf;
  input wire [`ERF_LLR_SEL_W-1:0] cmd_llr_sel;
  input wire [1:0] cmd_defect;
  input wire cmd_fine;
  input wire req_valid;
  input wire [KIND_W-1:0] req_kind;
  input wire [`ERF_COL_W-1:0] req_col;
  input wire [SHIFT_W-1:0] req_shift;
  input wire req_last;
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
  output wire bins_valid;
  output wire [KIND_W-1:0] bins_kind;
  output wire [`ERF_COL_W-1:0] bins_col;
  output wire [SHIFT_W-1:0] bins_shift;
  output wire bins_last;
  output wire [Z*SB-1:0] soft_bins;
  output wire [Z-1:0] nbits;
  output wire init_wr_valid;
  output wire [`ERF_COL_W-1:0] init_wr_col;
  output wire [Z*`ERF_APP_W-1:0] init_wr_data;
  output wire busy;

  localparam TAG_W = KIND_W + `ERF_COL_W + SHIFT_W + 1;

  // request, wait, return, held
  reg [3:0] valid_reg;
  reg [TAG_W-1:0] tag_reg[0:3];

  // bins held one cycle
  reg [Z*SB-1:0] bins_reg;
  reg [Z-1:0] nbits_reg;

  // mapper in flight
  reg map_valid_reg;
  reg [2:1] map_wait_reg;
  reg [`ERF_COL_W-1:0] map_col_reg[1:2];

  // init write
  reg init_valid_reg;
  reg [`ERF_COL_W-1:0] init_col_reg;
  reg [Z*`ERF_APP_W-1:0] init_data_reg;

  integer i;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 4'b0000;
    end else begin
      valid_reg <= {valid_reg[2:0], req_valid};
    end
  end

  always @(posedge clk) begin
    tag_reg[0] <= {req_kind, req_col, req_shift, req_last};
    tag_reg[1] <= tag_reg[0];
    tag_reg[2] <= tag_reg[1];
    tag_reg[3] <= tag_reg[2];
  end

  assign sb_rd_valid = valid_reg[0];
  assign sb_rd_buf   = cmd_buf;
  assign sb_rd_nbuf  = cmd_nbuf;
  assign sb_rd_col   = tag_reg[0][SHIFT_W+1+:`ERF_COL_W];

  // return
  always @(posedge clk) begin
    if (valid_reg[2]) begin
      bins_reg  <= sb_rd_bins;
      nbits_reg <= sb_rd_nbits;
    end
  end

  assign bins_valid = valid_reg[3];
  assign {bins_kind, bins_col, bins_shift, bins_last} = tag_reg[3];
  assign soft_bins = bins_reg;
  assign nbits = nbits_reg;

  // mapper request and answer
  always @(posedge clk) begin
    if (rst) begin
      map_valid_reg  <= 1'b0;
      map_wait_reg   <= 2'b00;
      init_valid_reg <= 1'b0;
    end else begin
      map_valid_reg  <= valid_reg[2] && (tag_reg[2][TAG_W-1-:KIND_W] == KIND_INIT);
      map_wait_reg   <= {map_wait_reg[1], map_valid_reg};
      init_valid_reg <= map_wait_reg[2];
    end
  end

  always @(posedge clk) begin
    map_col_reg[1] <= tag_reg[3][SHIFT_W+1+:`ERF_COL_W];
    map_col_reg[2] <= map_col_reg[1];
  end

  assign map_valid = map_valid_reg;
  assign map_sel = cmd_llr_sel;
  assign map_buf = cmd_buf;
  assign map_defect = cmd_defect;
  assign map_col = tag_reg[3][SHIFT_W+1+:`ERF_COL_W];
  assign map_bins = bins_reg;
  assign map_nbits = nbits_reg;

  // channel LLR into the APP width, doubled in the fine arithmetic
  always @(posedge clk) begin
    if (map_wait_reg[2]) begin
      init_col_reg <= map_col_reg[2];
      for (i = 0; i < Z; i = i + 1) begin
        if (cmd_fine) begin
          init_data_reg[i*`ERF_APP_W+:`ERF_APP_W] <= {
            {(`ERF_APP_W - `ERF_LLR_W - 1) {map_llr[i*`ERF_LLR_W+`ERF_LLR_W-1]}},
            map_llr[i*`ERF_LLR_W+:`ERF_LLR_W],
            1'b0
          };
        end else begin
          init_data_reg[i*`ERF_APP_W+:`ERF_APP_W] <= {
            {(`ERF_APP_W - `ERF_LLR_W) {map_llr[i*`ERF_LLR_W+`ERF_LLR_W-1]}}, map_llr[i*`ERF_LLR_W+:`ERF_LLR_W]
          };
        end
      end
    end
  end

  assign init_wr_valid = init_valid_reg;
  assign init_wr_col = init_col_reg;
  assign init_wr_data = init_data_reg;

  assign busy = (|valid_reg) || map_valid_reg || (|map_wait_reg) || init_valid_reg;

endmodule
