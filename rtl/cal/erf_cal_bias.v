// Correction-count bias of the threshold calibration unit.
// After a failed decode the flow sequencer asks for new offsets. The log-ratio bin of the two correction counts
// selects one signed amount per threshold from the bias table of the page type, and each offset moves by it with
// saturation. Requests are pipelined one per cycle and answered in order a fixed five cycles later.
module erf_cal_bias (
    clk,
    rst,
    cfg_valid,
    cfg_write,
    cfg_addr,
    cfg_wdata,
    cfg_ready,
    cfg_rdata,
    cfg_error,
    bias_req_valid,
    bias_req_ctx,
    bias_req_gen,
    bias_req_ptype,
    bias_req_offsets,
    bias_req_cnt01,
    bias_req_cnt10,
    bias_rsp_valid,
    bias_rsp_ctx,
    bias_rsp_gen,
    bias_rsp_offsets
);

  `include "erf_defs.vh"

  parameter CONTEXTS = 32;

  localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam G = `ERF_GEN_W;
  localparam TAG_W = CTX_W + G;
  localparam BIAS_WORDS = 4 * `ERF_OFFSETS * `ERF_LOGRATIO_BINS / 4;
  localparam [15:0] BIAS_BASE = `ERF_WIN_BIAS;
  localparam [7:0] BIAS_WINDOW = BIAS_BASE[15:8];
  localparam COUNT_W = `ERF_COUNT_W;
  localparam LOG_W = 5;

  input wire clk;
  input wire rst;
  input wire cfg_valid;
  input wire cfg_write;
  input wire [13:0] cfg_addr;
  input wire [31:0] cfg_wdata;
  output wire cfg_ready;
  output wire [31:0] cfg_rdata;
  output wire cfg_error;
  input wire bias_req_valid;
  input wire [CTX_W-1:0] bias_req_ctx;
  input wire [G-1:0] bias_req_gen;
  input wire [`ERF_PTYPE_W-1:0] bias_req_ptype;
  input wire [`ERF_OFFSETS_W-1:0] bias_req_offsets;
  input wire [COUNT_W-1:0] bias_req_cnt01;
  input wire [COUNT_W-1:0] bias_req_cnt10;
  output wire bias_rsp_valid;
  output wire [CTX_W-1:0] bias_rsp_ctx;
  output wire [G-1:0] bias_rsp_gen;
  output wire [`ERF_OFFSETS_W-1:0] bias_rsp_offsets;

  reg [31:0] bias_table_reg[0:BIAS_WORDS-1];

  // configuration window
  wire cfg_hit = (cfg_addr[13:6] == BIAS_WINDOW);
  reg cfg_ready_reg;
  reg [31:0] cfg_rdata_reg;
  reg cfg_error_reg;

  always @(posedge clk) begin
    if (rst) begin
      cfg_ready_reg <= 1'b0;
    end else begin
      cfg_ready_reg <= cfg_valid;
    end
    if (cfg_valid) begin
      cfg_error_reg <= !cfg_hit;
      cfg_rdata_reg <= (cfg_hit && !cfg_write) ? bias_table_reg[cfg_addr[5:0]] : 32'd0;
    end
  end

  always @(posedge clk) begin
    if (cfg_valid && cfg_write && cfg_hit) begin
      bias_table_reg[cfg_addr[5:0]] <= cfg_wdata;
    end
  end

  assign cfg_ready = cfg_ready_reg;
  assign cfg_rdata = cfg_rdata_reg;
  assign cfg_error = cfg_error_reg;

  // stage 1, request and count plus one
  reg s1_valid_reg;
  reg [TAG_W-1:0] s1_tag_reg;
  reg [`ERF_PTYPE_W-1:0] s1_ptype_reg;
  reg [`ERF_OFFSETS_W-1:0] s1_offsets_reg;
  reg [COUNT_W:0] s1_count01_reg;
  reg [COUNT_W:0] s1_count10_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= bias_req_valid;
    end
    s1_tag_reg <= {bias_req_ctx, bias_req_gen};
    s1_ptype_reg <= bias_req_ptype;
    s1_offsets_reg <= bias_req_offsets;
    s1_count01_reg <= {1'b0, bias_req_cnt01} + 1'b1;
    s1_count10_reg <= {1'b0, bias_req_cnt10} + 1'b1;
  end

  // stage 2, leading ones
  function [LOG_W-1:0] leading_one;
    input [COUNT_W:0] value;
    integer i;
    begin
      leading_one = {LOG_W{1'b0}};
      for (i = 0; i <= COUNT_W; i = i + 1) begin
        if (value[i]) begin
          leading_one = i[LOG_W-1:0];
        end
      end
    end
  endfunction

  reg s2_valid_reg;
  reg [TAG_W-1:0] s2_tag_reg;
  reg [`ERF_PTYPE_W-1:0] s2_ptype_reg;
  reg [`ERF_OFFSETS_W-1:0] s2_offsets_reg;
  reg [LOG_W-1:0] s2_log01_reg;
  reg [LOG_W-1:0] s2_log10_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
    s2_tag_reg <= s1_tag_reg;
    s2_ptype_reg <= s1_ptype_reg;
    s2_offsets_reg <= s1_offsets_reg;
    s2_log01_reg <= leading_one(s1_count01_reg);
    s2_log10_reg <= leading_one(s1_count10_reg);
  end

  // stage 3, log-ratio bin
  wire signed [LOG_W:0] log_ratio = $signed({1'b0, s2_log01_reg}) - $signed({1'b0, s2_log10_reg});
  wire [3:0] ratio_bin = (log_ratio < -8) ? 4'd0 : ((log_ratio > 7) ? 4'd15 : log_ratio[3:0] ^ 4'b1000);

  reg s3_valid_reg;
  reg [TAG_W-1:0] s3_tag_reg;
  reg [`ERF_PTYPE_W-1:0] s3_ptype_reg;
  reg [`ERF_OFFSETS_W-1:0] s3_offsets_reg;
  reg [3:0] s3_bin_reg;

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
    s3_tag_reg <= s2_tag_reg;
    s3_ptype_reg <= s2_ptype_reg;
    s3_offsets_reg <= s2_offsets_reg;
    s3_bin_reg <= ratio_bin;
  end

  // stage 4, table read
  reg s4_valid_reg;
  reg [TAG_W-1:0] s4_tag_reg;
  reg [`ERF_OFFSETS_W-1:0] s4_offsets_reg;
  reg [`ERF_OFFSETS_W-1:0] s4_amounts_reg;
  reg [`ERF_OFFSETS_W-1:0] amounts;
  reg [31:0] word;
  integer k;

  always @* begin
    for (k = 0; k < `ERF_OFFSETS; k = k + 1) begin
      word = bias_table_reg[{s3_ptype_reg, k[1:0], s3_bin_reg[3:2]}];
      word = word >> {s3_bin_reg[1:0], 3'b000};
      amounts[k*8+:8] = word[7:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
    s4_tag_reg <= s3_tag_reg;
    s4_offsets_reg <= s3_offsets_reg;
    s4_amounts_reg <= amounts;
  end

  // stage 5, saturating add
  reg s5_valid_reg;
  reg [TAG_W-1:0] s5_tag_reg;
  reg [`ERF_OFFSETS_W-1:0] s5_offsets_reg;
  reg [`ERF_OFFSETS_W-1:0] sums;
  reg signed [8:0] sum;

  always @* begin
    for (k = 0; k < `ERF_OFFSETS; k = k + 1) begin
      sum = $signed({s4_offsets_reg[k*8+7], s4_offsets_reg[k*8+:8]}) +
          $signed({s4_amounts_reg[k*8+7], s4_amounts_reg[k*8+:8]});
      if (sum > 9'sd127) begin
        sums[k*8+:8] = 8'h7F;
      end else if (sum < -9'sd128) begin
        sums[k*8+:8] = 8'h80;
      end else begin
        sums[k*8+:8] = sum[7:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s5_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg;
    end
    s5_tag_reg <= s4_tag_reg;
    s5_offsets_reg <= sums;
  end

  assign bias_rsp_valid = s5_valid_reg;
  assign bias_rsp_ctx = s5_tag_reg[TAG_W-1-:CTX_W];
  assign bias_rsp_gen = s5_tag_reg[G-1:0];
  assign bias_rsp_offsets = s5_offsets_reg;

endmodule
