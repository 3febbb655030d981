// Threshold calibration unit, holding the correction-count bias for now.
// After a failed decode the flow sequencer asks for new offsets. The log-ratio bin of the two correction counts
// selects one signed amount per threshold from the bias table of the page type, and each offset moves by it with
// saturation. Requests are pipelined one per cycle and answered in order a fixed five cycles later.
module erf_thr_cal (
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
  output reg cfg_ready;
  output reg [31:0] cfg_rdata;
  output reg cfg_error;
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

  reg [31:0] bias_table[0:BIAS_WORDS-1];

  // configuration window
  wire cfg_hit = (cfg_addr[13:6] == BIAS_WINDOW);

  always @(posedge clk) begin
    if (rst) begin
      cfg_ready <= 1'b0;
    end else begin
      cfg_ready <= cfg_valid;
    end
    if (cfg_valid) begin
      cfg_error <= !cfg_hit;
      cfg_rdata <= (cfg_hit && !cfg_write) ? bias_table[cfg_addr[5:0]] : 32'd0;
    end
  end

  always @(posedge clk) begin
    if (cfg_valid && cfg_write && cfg_hit) begin
      bias_table[cfg_addr[5:0]] <= cfg_wdata;
    end
  end

  // stage 1, request and count plus one
  reg s1_valid;
  reg [TAG_W-1:0] s1_tag;
  reg [`ERF_PTYPE_W-1:0] s1_ptype;
  reg [`ERF_OFFSETS_W-1:0] s1_offsets;
  reg [COUNT_W:0] s1_count01;
  reg [COUNT_W:0] s1_count10;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= bias_req_valid;
    end
    s1_tag <= {bias_req_ctx, bias_req_gen};
    s1_ptype <= bias_req_ptype;
    s1_offsets <= bias_req_offsets;
    s1_count01 <= {1'b0, bias_req_cnt01} + 1'b1;
    s1_count10 <= {1'b0, bias_req_cnt10} + 1'b1;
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

  reg s2_valid;
  reg [TAG_W-1:0] s2_tag;
  reg [`ERF_PTYPE_W-1:0] s2_ptype;
  reg [`ERF_OFFSETS_W-1:0] s2_offsets;
  reg [LOG_W-1:0] s2_log01;
  reg [LOG_W-1:0] s2_log10;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
    s2_tag <= s1_tag;
    s2_ptype <= s1_ptype;
    s2_offsets <= s1_offsets;
    s2_log01 <= leading_one(s1_count01);
    s2_log10 <= leading_one(s1_count10);
  end

  // stage 3, log-ratio bin
  wire signed [LOG_W:0] log_ratio = $signed({1'b0, s2_log01}) - $signed({1'b0, s2_log10});
  wire [3:0] ratio_bin = (log_ratio < -8) ? 4'd0 : ((log_ratio > 7) ? 4'd15 : log_ratio[3:0] ^ 4'b1000);

  reg s3_valid;
  reg [TAG_W-1:0] s3_tag;
  reg [`ERF_PTYPE_W-1:0] s3_ptype;
  reg [`ERF_OFFSETS_W-1:0] s3_offsets;
  reg [3:0] s3_bin;

  always @(posedge clk) begin
    if (rst) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
    s3_tag <= s2_tag;
    s3_ptype <= s2_ptype;
    s3_offsets <= s2_offsets;
    s3_bin <= ratio_bin;
  end

  // stage 4, table read
  reg s4_valid;
  reg [TAG_W-1:0] s4_tag;
  reg [`ERF_OFFSETS_W-1:0] s4_offsets;
  reg [`ERF_OFFSETS_W-1:0] s4_amounts;
  reg [`ERF_OFFSETS_W-1:0] amounts;
  reg [31:0] word;
  integer k;

  always @* begin
    for (k = 0; k < `ERF_OFFSETS; k = k + 1) begin
      word = bias_table[{s3_ptype, k[1:0], s3_bin[3:2]}];
      word = word >> {s3_bin[1:0], 3'b000};
      amounts[k*8+:8] = word[7:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
    s4_tag <= s3_tag;
    s4_offsets <= s3_offsets;
    s4_amounts <= amounts;
  end

  // stage 5, saturating add
  reg s5_valid;
  reg [TAG_W-1:0] s5_tag;
  reg [`ERF_OFFSETS_W-1:0] s5_offsets;
  reg [`ERF_OFFSETS_W-1:0] sums;
  reg signed [8:0] sum;

  always @* begin
    for (k = 0; k < `ERF_OFFSETS; k = k + 1) begin
      sum = $signed({s4_offsets[k*8+7], s4_offsets[k*8+:8]}) +
          $signed({s4_amounts[k*8+7], s4_amounts[k*8+:8]});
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
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
    s5_tag <= s4_tag;
    s5_offsets <= sums;
  end

  assign bias_rsp_valid = s5_valid;
  assign bias_rsp_ctx = s5_tag[TAG_W-1-:CTX_W];
  assign bias_rsp_gen = s5_tag[G-1:0];
  assign bias_rsp_offsets = s5_offsets;

endmodule
