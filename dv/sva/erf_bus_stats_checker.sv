// Checker for erf_stats: window answers, clear, saturation and one increment per event
module erf_bus_stats_checker #(
    parameter int CONTEXTS = 32,
    parameter int COUNTERS = 39
) (
    input logic clk,
    input logic rst,

    input logic        cfg_valid,
    input logic        cfg_write,
    input logic [13:0] cfg_addr,
    input logic [31:0] cfg_wdata,
    input logic        cfg_ready,
    input logic [31:0] cfg_rdata,
    input logic        cfg_error,

    input logic        cpl_tvalid,
    input logic        cpl_tready,
    input logic [63:0] cpl_tdata,
    input logic        rd_tvalid,
    input logic        rd_tready,
    input logic [63:0] rd_tdata,
    input logic        rsp_drop_valid,
    input logic        rsp_stale_valid,
    input logic        rsp_taken_valid,
    input logic [ 2:0] rsp_taken_status,

    input logic [CONTEXTS*8-1:0] ctx_gen,
    input logic                  dc_valid,
    input logic                  dc_ready,
    input logic [           4:0] dc_ctx,
    input logic [           7:0] dc_gen,
    input logic                  dd_valid,
    input logic                  dd_ready,
    input logic                  dd_early,
    input logic [          31:0] dec_stall_count,
    input logic [          31:0] dec_iter_count,
    input logic [  CONTEXTS-1:0] buf_wait,
    input logic [           5:0] err_set,

    input logic [COUNTERS*32-1:0] counts,
    input logic [COUNTERS*32-1:0] increments,
    input logic                   clear
);

  // counter indices, as in the statistics map
  localparam int PAGE_READS = 0;
  localparam int LEVEL_SENSES = 1;
  localparam int RESP_GOOD = 2;
  localparam int RESP_SHORT = 3;
  localparam int RESP_LONG = 4;
  localparam int RESP_FAIL = 5;
  localparam int RESP_DROPPED = 6;
  localparam int DECODES = 7;
  localparam int DECODE_RESULTS = 8;
  localparam int ITERATIONS = 9;
  localparam int STALLS = 10;
  localparam int EARLY = 11;
  localparam int BUF_WAIT = 12;
  localparam int BUF_WAIT_SUM = 13;
  localparam int ERRORS = 14;
  localparam int JOBS = 15;
  localparam int LATENCY = 23;

  logic [31:0] count[COUNTERS];
  logic [31:0] step [COUNTERS];

  for (genvar k = 0; k < COUNTERS; k++) begin : g_unpack
    assign count[k] = counts[k*32+:32];
    assign step[k]  = increments[k*32+:32];
  end

  function automatic int floor_log2(input logic [31:0] value);
    int position;
    position = 0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (value[bit_index]) position = bit_index;
    end
    return (position > 15) ? 15 : position;
  endfunction

  // configuration window
  logic request_write;
  logic request_refused;
  logic [31:0] request_value;

  int word;
  assign word = int'(cfg_addr[5:0]);

  always @(posedge clk) begin
    if (cfg_valid) begin
      request_write   <= cfg_write;
      request_refused <= (cfg_addr[13:6] != 8'h01) || (cfg_write ? word != 0 : word > COUNTERS);
      request_value   <= (word >= 1 && word <= COUNTERS) ? count[word-1] : 32'd0;
    end
  end

  assert property (@(posedge clk) rst |-> !cfg_ready)
  else $error("erf_stats: cfg_ready in reset");

  assert property (@(posedge clk) disable iff (rst) cfg_valid |=> cfg_ready)
  else $error("erf_stats: request not answered in the next cycle");

  logic request_seen;
  logic clear_due;
  logic counting;

  always @(posedge clk) begin
    request_seen <= cfg_valid && !rst;
    clear_due <= cfg_valid && cfg_write && cfg_addr == 14'h0040 && cfg_wdata[0];
    counting <= !rst && !clear;
  end

  assert property (@(posedge clk) disable iff (rst) cfg_ready |-> request_seen)
  else $error("erf_stats: answer without a request");

  assert property (@(posedge clk) disable iff (rst) cfg_ready |-> cfg_error == request_refused)
  else $error("erf_stats: access refused or accepted against the map");

  assert property (@(posedge clk) disable iff (rst) cfg_ready && !request_write && !cfg_error |-> cfg_rdata ==
      request_value)
  else $error("erf_stats: read data is not the counter at the request");

  assert property (@(posedge clk) disable iff (rst) cfg_ready && (request_write || cfg_error) |-> cfg_rdata == 32'd0)
  else $error("erf_stats: read data on a write or an error");

  // clear
  assert property (@(posedge clk) disable iff (rst) clear == clear_due)
  else $error("erf_stats: clear without a STAT_CLEAR write of bit 0, or a write that did not clear");

  assert property (@(posedge clk) disable iff (rst) clear |=> counts == '0)
  else $error("erf_stats: a counter survived the clear");

  // saturating add of exactly the increment
  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter++) begin : g_counter
      logic [32:0] sum;
      logic [31:0] expected;
      assign sum = {1'b0, count[counter]} + {1'b0, step[counter]};

      always @(posedge clk) begin
        expected <= sum[32] ? 32'hFFFF_FFFF : sum[31:0];
      end

      assert property (@(posedge clk) disable iff (rst) counting |-> count[counter] == expected)
      else $error("erf_stats: counter %0d did not add its increment", counter);

      assert property (@(posedge clk) disable iff (rst) !clear && count[counter] == 32'hFFFF_FFFF |=>
          count[counter] == 32'hFFFF_FFFF)
      else $error("erf_stats: counter %0d left saturation", counter);
    end
  endgenerate

  // events decoded from the inputs, one and two cycles back
  logic page_d1, level_d1;
  logic good_d1, short_d1, long_d1, fail_d1;
  logic start_d1, result_d1, early_d1;
  logic [31:0] iter_d1, iter_d2, iter_d3, stall_d1, stall_d2, stall_d3;
  logic [5:0] wait_d1, wait_d2;
  logic [2:0] errors_d1;
  logic [1:0] beat;
  logic [2:0] outcome;
  logic job_d1;
  logic [2:0] job_outcome_d1;
  logic [31:0] job_latency_d1;
  logic [7:0] job_d2;
  logic [15:0] bin_d2;

  always @(posedge clk) begin
    if (rst) begin
      page_d1 <= 1'b0;
      level_d1 <= 1'b0;
      good_d1 <= 1'b0;
      short_d1 <= 1'b0;
      long_d1 <= 1'b0;
      fail_d1 <= 1'b0;
      start_d1 <= 1'b0;
      result_d1 <= 1'b0;
      early_d1 <= 1'b0;
      iter_d1 <= '0;
      iter_d2 <= '0;
      iter_d3 <= '0;
      stall_d1 <= '0;
      stall_d2 <= '0;
      stall_d3 <= '0;
      wait_d1 <= '0;
      wait_d2 <= '0;
      errors_d1 <= '0;
      beat <= '0;
      outcome <= '0;
      job_d1 <= 1'b0;
      job_d2 <= '0;
      bin_d2 <= '0;
    end else begin
      page_d1   <= rd_tvalid && rd_tready && !rd_tdata[63] && !rd_tdata[6];
      level_d1  <= rd_tvalid && rd_tready && !rd_tdata[63] && rd_tdata[6];
      good_d1   <= rsp_taken_valid && (rsp_taken_status == 3'd0 || rsp_taken_status == 3'd4
          || rsp_taken_status == 3'd5);
      short_d1  <= rsp_taken_valid && rsp_taken_status == 3'd1;
      long_d1   <= rsp_taken_valid && rsp_taken_status == 3'd2;
      fail_d1   <= rsp_taken_valid && rsp_taken_status == 3'd3;
      start_d1  <= dc_valid && dc_ready && dc_gen == ctx_gen[dc_ctx*8+:8];
      result_d1 <= dd_valid && dd_ready;
      early_d1  <= dd_valid && dd_ready && dd_early;
      iter_d1   <= dec_iter_count;
      iter_d2   <= iter_d1;
      iter_d3   <= iter_d2;
      stall_d1  <= dec_stall_count;
      stall_d2  <= stall_d1;
      stall_d3  <= stall_d2;
      wait_d1   <= 6'($countones(buf_wait));
      wait_d2   <= wait_d1;
      errors_d1 <= 3'($countones(err_set));
      if (cpl_tvalid && cpl_tready) begin
        beat <= beat + 2'd1;
        if (beat == 2'd0) outcome <= cpl_tdata[18:16];
      end
      job_d1 <= cpl_tvalid && cpl_tready && beat == 2'd1;
      job_outcome_d1 <= outcome;
      job_latency_d1 <= cpl_tdata[31:0];
      job_d2 <= job_d1 ? 8'(1) << job_outcome_d1 : 8'd0;
      bin_d2 <= job_d1 ? 16'(1) << floor_log2(job_latency_d1) : 16'd0;
    end
  end

  // one increment per event
  assert property (@(posedge clk) disable iff (rst) step[PAGE_READS] == 32'(page_d1)
      && step[LEVEL_SENSES] == 32'(level_d1))
  else $error("erf_stats: read descriptors counted wrong");

  assert property (@(posedge clk) disable iff (rst) step[RESP_GOOD] == 32'(good_d1)
      && step[RESP_SHORT] == 32'(short_d1) && step[RESP_LONG] == 32'(long_d1)
      && step[RESP_FAIL] == 32'(fail_d1))
  else $error("erf_stats: response classes counted wrong");

  assert property (@(posedge clk) disable iff (rst) step[DECODES] == 32'(start_d1)
      && step[DECODE_RESULTS] == 32'(result_d1) && step[EARLY] == 32'(early_d1))
  else $error("erf_stats: decodes counted wrong");

  assert property (@(posedge clk) disable iff (rst) step[ITERATIONS] == iter_d2 - iter_d3
      && step[STALLS] == stall_d2 - stall_d3)
  else $error("erf_stats: decoder counters followed wrong");

  assert property (@(posedge clk) disable iff (rst) step[BUF_WAIT_SUM] == 32'(wait_d2)
      && step[BUF_WAIT] == 32'(wait_d2 != 6'd0))
  else $error("erf_stats: buffer waits counted wrong");

  assert property (@(posedge clk) disable iff (rst) step[ERRORS] == 32'(errors_d1))
  else $error("erf_stats: error-cause pulses counted wrong");

  for (genvar k = 0; k < 8; k++) begin : g_jobs
    assert property (@(posedge clk) disable iff (rst) step[JOBS+k] == 32'(job_d2[k]))
    else $error("erf_stats: jobs of outcome %0d counted wrong", k);
  end

  for (genvar k = 0; k < 16; k++) begin : g_bins
    assert property (@(posedge clk) disable iff (rst) step[LATENCY+k] == 32'(bin_d2[k]))
    else $error("erf_stats: latency bin %0d counted wrong", k);
  end

  // dropped responses, from the intake and the flow sequencer
  logic [1:0] dropped_d1;

  always @(posedge clk) begin
    if (rst) begin
      dropped_d1 <= 2'd0;
    end else begin
      dropped_d1 <= 2'(rsp_drop_valid) + 2'(rsp_stale_valid);
    end
  end

  assert property (@(posedge clk) disable iff (rst) step[RESP_DROPPED] == 32'(dropped_d1))
  else $error("erf_stats: dropped responses counted wrong");

  // a read-done event is taken with a known class or dropped, never both
  assert property (@(posedge clk) disable iff (rst) !(rsp_taken_valid && rsp_stale_valid))
  else $error("erf_stats: read-done event both taken and dropped");

  assert property (@(posedge clk) disable iff (rst) rsp_taken_valid |-> rsp_taken_status inside {3'd0, 3'd1, 3'd2,
      3'd3, 3'd4, 3'd5})
  else $error("erf_stats: taken read-done event of unknown status %0d", rsp_taken_status);

endmodule

bind erf_stats erf_bus_stats_checker #(
    .CONTEXTS(CONTEXTS),
    .COUNTERS(COUNTERS)
) u_erf_bus_stats_checker (
    .clk             (clk),
    .rst             (rst),
    .cfg_valid       (cfg_valid),
    .cfg_write       (cfg_write),
    .cfg_addr        (cfg_addr),
    .cfg_wdata       (cfg_wdata),
    .cfg_ready       (cfg_ready),
    .cfg_rdata       (cfg_rdata),
    .cfg_error       (cfg_error),
    .cpl_tvalid      (cpl_tvalid),
    .cpl_tready      (cpl_tready),
    .cpl_tdata       (cpl_tdata),
    .rd_tvalid       (rd_tvalid),
    .rd_tready       (rd_tready),
    .rd_tdata        (rd_tdata),
    .rsp_drop_valid  (rsp_drop_valid),
    .rsp_stale_valid (rsp_stale_valid),
    .rsp_taken_valid (rsp_taken_valid),
    .rsp_taken_status(rsp_taken_status),
    .ctx_gen         (ctx_gen),
    .dc_valid        (dc_valid),
    .dc_ready        (dc_ready),
    .dc_ctx          (5'(dc_ctx)),
    .dc_gen          (dc_gen),
    .dd_valid        (dd_valid),
    .dd_ready        (dd_ready),
    .dd_early        (dd_early),
    .dec_stall_count (dec_stall_count),
    .dec_iter_count  (dec_iter_count),
    .buf_wait        (buf_wait),
    .err_set         (err_set),
    .counts          (counts_reg),
    .increments      (increments),
    .clear           (clear_reg)
);
