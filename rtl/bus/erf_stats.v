// Statistics counters of the register and bus port.
// We watch handshakes and events that already pass between the units, register each as an increment, and add it to a
// 32-bit saturating counter in the next cycle, so no counter sits behind more than one adder. Firmware reads the
// counters in the statistics window and clears all of them at once through STAT_CLEAR.
module erf_stats (
    clk,
    rst,
    cfg_valid,
    cfg_write,
    cfg_addr,
    cfg_wdata,
    cfg_ready,
    cfg_rdata,
    cfg_error,
    cpl_tvalid,
    cpl_tready,
    cpl_tdata,
    cpl_tlast,
    rd_tvalid,
    rd_tready,
    rd_tdata,
    rsp_drop_valid,
    rsp_stale_valid,
    rsp_taken_valid,
    rsp_taken_status,
    ctx_gen,
    dc_valid,
    dc_ready,
    dc_ctx,
    dc_gen,
    dd_valid,
    dd_ready,
    dd_early,
    dec_stall_count,
    dec_iter_count,
    buf_wait,
    err_stale_tag,
    err_set_flow,
    err_set_axi
);

  `include "erf_defs.vh"

  parameter CONTEXTS = 32;

  localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam G = `ERF_GEN_W;
  localparam COUNT_W = 32;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam HALF_W = COUNT_W / 2;
  localparam OUTCOMES = 8;
  localparam BINS = 16;
  localparam BIN_W = 4;
  localparam ERR_W = 6;
  localparam ERR_SUM_W = 3;
  localparam GROUP = 8;
  localparam GROUPS = (CONTEXTS + GROUP - 1) / GROUP;
  localparam WAIT_SUM_W = $clog2(CONTEXTS + 1);
  localparam GROUP_SUM_W = WAIT_SUM_W;

  // counters, counter k answers at word k + 1 of the window
  localparam integer C_PAGE_READS = 0;
  localparam integer C_LEVEL_SENSES = 1;
  localparam integer C_RESP_GOOD = 2;
  localparam integer C_RESP_SHORT = 3;
  localparam integer C_RESP_LONG = 4;
  localparam integer C_RESP_FAIL = 5;
  localparam integer C_RESP_DROPPED = 6;
  localparam integer C_DECODES = 7;
  localparam integer C_DECODE_RESULTS = 8;
  localparam integer C_ITERATIONS = 9;
  localparam integer C_STALLS = 10;
  localparam integer C_EARLY = 11;
  localparam integer C_BUF_WAIT = 12;
  localparam integer C_BUF_WAIT_SUM = 13;
  localparam integer C_ERRORS = 14;
  localparam integer C_JOBS = 15;
  localparam integer C_LATENCY = C_JOBS + OUTCOMES;
  localparam integer COUNTERS = C_LATENCY + BINS;

  // window 0x100 to 0x1FF, word 0 is STAT_CLEAR
  localparam [15:0] WIN_BASE = 16'h0100;
  localparam [7:0] WINDOW = WIN_BASE[15:8];
  localparam [5:0] WORD_CLEAR = 6'd0;
  localparam [5:0] WORD_LAST = COUNTERS[5:0];

  input wire clk;
  input wire rst;

  input wire cfg_valid;
  input wire cfg_write;
  input wire [13:0] cfg_addr;
  // only bit 0 of a STAT_CLEAR write carries meaning
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [31:0] cfg_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire cfg_ready;
  output wire [31:0] cfg_rdata;
  output wire cfg_error;

  input wire cpl_tvalid;
  input wire cpl_tready;
  // outcome from beat 0, latency from beat 1
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [63:0] cpl_tdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cpl_tlast;

  input wire rd_tvalid;
  input wire rd_tready;
  // beat kind and read kind only
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [63:0] rd_tdata;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire rsp_drop_valid;
  input wire rsp_stale_valid;
  input wire rsp_taken_valid;
  input wire [`ERF_RDONE_W-1:0] rsp_taken_status;

  input wire [CONTEXTS*G-1:0] ctx_gen;
  input wire dc_valid;
  input wire dc_ready;
  input wire [CTX_W-1:0] dc_ctx;
  input wire [G-1:0] dc_gen;
  input wire dd_valid;
  input wire dd_ready;
  input wire dd_early;
  input wire [COUNT_W-1:0] dec_stall_count;
  input wire [COUNT_W-1:0] dec_iter_count;

  input wire [CONTEXTS-1:0] buf_wait;
  input wire err_stale_tag;
  input wire [ERR_W-1:0] err_set_flow;
  input wire [ERR_W-1:0] err_set_axi;

  integer i;

  // configuration window
  wire cfg_hit = (cfg_addr[13:6] == WINDOW);
  wire [5:0] cfg_word = cfg_addr[5:0];
  wire word_clear = (cfg_word == WORD_CLEAR);
  wire word_counter = !word_clear && (cfg_word <= WORD_LAST);
  wire cfg_refused = !cfg_hit || (cfg_write ? !word_clear : !(word_clear || word_counter));

  reg [COUNTERS*COUNT_W-1:0] counts_reg;
  reg [COUNT_W-1:0] read_value;
  reg [5:0] word;

  always @* begin
    read_value = {COUNT_W{1'b0}};
    for (i = 0; i < COUNTERS; i = i + 1) begin
      word = i[5:0] + 6'd1;
      if (cfg_word == word) begin
        read_value = read_value | counts_reg[i*COUNT_W+:COUNT_W];
      end
    end
  end

  reg cfg_ready_reg;
  reg cfg_error_reg;
  reg [31:0] cfg_rdata_reg;
  reg clear_reg;

  always @(posedge clk) begin
    if (rst) begin
      cfg_ready_reg <= 1'b0;
      cfg_error_reg <= 1'b0;
      cfg_rdata_reg <= 32'd0;
      clear_reg <= 1'b0;
    end else begin
      cfg_ready_reg <= cfg_valid;
      clear_reg <= cfg_valid && cfg_write && !cfg_refused && cfg_wdata[0];
      if (cfg_valid) begin
        cfg_error_reg <= cfg_refused;
        cfg_rdata_reg <= (cfg_write || cfg_refused || word_clear) ? 32'd0 : read_value;
      end
    end
  end

  // read descriptors, counted on the address beat
  wire rd_address_beat = rd_tvalid && rd_tready && (rd_tdata[`ERF_RD_BEAT_KIND] == `ERF_RD_BEAT_ADDR);
  reg  page_read_reg;
  reg  level_sense_reg;

  always @(posedge clk) begin
    if (rst) begin
      page_read_reg   <= 1'b0;
      level_sense_reg <= 1'b0;
    end else begin
      page_read_reg   <= rd_address_beat && (rd_tdata[`ERF_RD_KIND] == `ERF_KIND_PAGE);
      level_sense_reg <= rd_address_beat && (rd_tdata[`ERF_RD_KIND] == `ERF_KIND_LEVEL);
    end
  end

  // response classes, counted when the flow sequencer takes the read-done event
  reg resp_good_reg;
  reg resp_short_reg;
  reg resp_long_reg;
  reg resp_fail_reg;

  always @(posedge clk) begin
    if (rst) begin
      resp_good_reg  <= 1'b0;
      resp_short_reg <= 1'b0;
      resp_long_reg  <= 1'b0;
      resp_fail_reg  <= 1'b0;
    end else begin
      resp_good_reg <= rsp_taken_valid && ((rsp_taken_status == `ERF_RDONE_OK)
          || (rsp_taken_status == `ERF_RDONE_ERASED) || (rsp_taken_status == `ERF_RDONE_ALL_ZERO));
      resp_short_reg <= rsp_taken_valid && (rsp_taken_status == `ERF_RDONE_SHORT);
      resp_long_reg <= rsp_taken_valid && (rsp_taken_status == `ERF_RDONE_LONG);
      resp_fail_reg <= rsp_taken_valid && (rsp_taken_status == `ERF_RDONE_FAIL);
    end
  end

  // dropped responses, from the intake and the flow sequencer
  // Both can drop a response, each its own, in the same cycle.
  reg [1:0] resp_dropped_reg;

  always @(posedge clk) begin
    if (rst) begin
      resp_dropped_reg <= 2'd0;
    end else begin
      resp_dropped_reg <= {1'b0, rsp_drop_valid} + {1'b0, rsp_stale_valid};
    end
  end

  // decodes
  // A command of an old generation is taken by the decoder and dropped, so only a live one starts a decode.
  wire [G-1:0] dc_gen_now;

  erf_ctx_sel #(
      .COUNT(CONTEXTS),
      .WIDTH(G)
  ) u_command_gen (
      .index (dc_ctx),
      .fields(ctx_gen),
      .field (dc_gen_now)
  );

  reg decode_start_reg;
  reg decode_result_reg;
  reg early_reg;

  always @(posedge clk) begin
    if (rst) begin
      decode_start_reg <= 1'b0;
      decode_result_reg <= 1'b0;
      early_reg <= 1'b0;
    end else begin
      decode_start_reg <= dc_valid && dc_ready && (dc_gen == dc_gen_now);
      decode_result_reg <= dd_valid && dd_ready;
      early_reg <= dd_valid && dd_ready && dd_early;
    end
  end

  // decoder counters, taken as their advance since the last cycle
  // The counters are registered before the subtract, because they arrive from the far side of the decoder.
  reg [COUNT_W-1:0] iter_now_reg;
  reg [COUNT_W-1:0] stall_now_reg;
  reg [COUNT_W-1:0] iter_last_reg;
  reg [COUNT_W-1:0] stall_last_reg;
  reg [COUNT_W-1:0] iter_step_reg;
  reg [COUNT_W-1:0] stall_step_reg;

  always @(posedge clk) begin
    if (rst) begin
      iter_now_reg   <= {COUNT_W{1'b0}};
      stall_now_reg  <= {COUNT_W{1'b0}};
      iter_last_reg  <= {COUNT_W{1'b0}};
      stall_last_reg <= {COUNT_W{1'b0}};
      iter_step_reg  <= {COUNT_W{1'b0}};
      stall_step_reg <= {COUNT_W{1'b0}};
    end else begin
      iter_now_reg   <= dec_iter_count;
      stall_now_reg  <= dec_stall_count;
      iter_last_reg  <= iter_now_reg;
      stall_last_reg <= stall_now_reg;
      iter_step_reg  <= iter_now_reg - iter_last_reg;
      stall_step_reg <= stall_now_reg - stall_last_reg;
    end
  end

  // buffer waits, counted per group of eight contexts and then summed
  reg [GROUPS*GROUP_SUM_W-1:0] group_sum;
  reg [WAIT_SUM_W-1:0] wait_total;
  reg [GROUPS*GROUP_SUM_W-1:0] group_sum_reg;
  reg wait_any_reg;
  reg [WAIT_SUM_W-1:0] wait_sum_reg;
  reg wait_cycle_reg;

  always @* begin
    group_sum = {GROUPS * GROUP_SUM_W{1'b0}};
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      group_sum[(i/GROUP)*GROUP_SUM_W+:GROUP_SUM_W] = group_sum[(i/GROUP)*GROUP_SUM_W+:GROUP_SUM_W]
          + {{(GROUP_SUM_W - 1) {1'b0}}, buf_wait[i]};
    end
  end

  always @* begin
    wait_total = {WAIT_SUM_W{1'b0}};
    for (i = 0; i < GROUPS; i = i + 1) begin
      wait_total = wait_total + group_sum_reg[i*GROUP_SUM_W+:GROUP_SUM_W];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      group_sum_reg  <= {GROUPS * GROUP_SUM_W{1'b0}};
      wait_any_reg   <= 1'b0;
      wait_sum_reg   <= {WAIT_SUM_W{1'b0}};
      wait_cycle_reg <= 1'b0;
    end else begin
      group_sum_reg  <= group_sum;
      wait_any_reg   <= |buf_wait;
      wait_sum_reg   <= wait_total;
      wait_cycle_reg <= wait_any_reg;
    end
  end

  // error-cause pulses
  wire [ERR_W-1:0] err_set = {{(ERR_W - 1) {1'b0}}, err_stale_tag} | err_set_flow | err_set_axi;
  reg [ERR_SUM_W-1:0] err_total;
  reg [ERR_SUM_W-1:0] err_sum_reg;

  always @* begin
    err_total = {ERR_SUM_W{1'b0}};
    for (i = 0; i < ERR_W; i = i + 1) begin
      err_total = err_total + {{(ERR_SUM_W - 1) {1'b0}}, err_set[i]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      err_sum_reg <= {ERR_SUM_W{1'b0}};
    end else begin
      err_sum_reg <= err_total;
    end
  end

  // completion records
  // The outcome is kept from beat 0, and the job is counted when beat 1 brings its latency.
  wire cpl_accept = cpl_tvalid && cpl_tready;
  reg [1:0] cpl_beat_reg;
  reg [`ERF_OUT_W-1:0] cpl_outcome_reg;
  reg job_valid_reg;
  reg [`ERF_OUT_W-1:0] job_outcome_reg;
  reg [COUNT_W-1:0] job_latency_reg;

  always @(posedge clk) begin
    if (rst) begin
      cpl_beat_reg <= 2'd0;
      cpl_outcome_reg <= {`ERF_OUT_W{1'b0}};
      job_valid_reg <= 1'b0;
      job_outcome_reg <= {`ERF_OUT_W{1'b0}};
      job_latency_reg <= {COUNT_W{1'b0}};
    end else begin
      job_valid_reg <= cpl_accept && (cpl_beat_reg == 2'd1);
      if (cpl_accept) begin
        cpl_beat_reg <= cpl_tlast ? 2'd0 : cpl_beat_reg + 2'd1;
        if (cpl_beat_reg == 2'd0) begin
          cpl_outcome_reg <= cpl_tdata[`ERF_CPL_OUTCOME];
        end
        if (cpl_beat_reg == 2'd1) begin
          job_outcome_reg <= cpl_outcome_reg;
          job_latency_reg <= cpl_tdata[`ERF_CPL_LATENCY];
        end
      end
    end
  end

  // latency bin, the position of the leading one saturated at 15 (latency 0 and 1 both fall in bin 0)
  reg [BIN_W-1:0] latency_bin;

  always @* begin
    latency_bin = {BIN_W{1'b0}};
    for (i = 1; i < BINS - 1; i = i + 1) begin
      if (job_latency_reg[i]) begin
        latency_bin = i[BIN_W-1:0];
      end
    end
    if (|job_latency_reg[COUNT_W-1:BINS-1]) begin
      latency_bin = BINS[BIN_W-1:0] - 1'b1;
    end
  end

  reg [OUTCOMES-1:0] job_hit_reg;
  reg [BINS-1:0] bin_hit_reg;

  always @(posedge clk) begin
    if (rst) begin
      job_hit_reg <= {OUTCOMES{1'b0}};
      bin_hit_reg <= {BINS{1'b0}};
    end else begin
      for (i = 0; i < OUTCOMES; i = i + 1) begin
        job_hit_reg[i] <= job_valid_reg && (job_outcome_reg == i[`ERF_OUT_W-1:0]);
      end
      for (i = 0; i < BINS; i = i + 1) begin
        bin_hit_reg[i] <= job_valid_reg && (latency_bin == i[BIN_W-1:0]);
      end
    end
  end

  // increments
  // Only the bound checker reads the low halves of the two decoder steps, which are added a cycle early, and the
  // high halves of the other increments, which are always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [COUNTERS*COUNT_W-1:0] increments;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    increments = {COUNTERS * COUNT_W{1'b0}};
    increments[C_PAGE_READS*COUNT_W] = page_read_reg;
    increments[C_LEVEL_SENSES*COUNT_W] = level_sense_reg;
    increments[C_RESP_GOOD*COUNT_W] = resp_good_reg;
    increments[C_RESP_SHORT*COUNT_W] = resp_short_reg;
    increments[C_RESP_LONG*COUNT_W] = resp_long_reg;
    increments[C_RESP_FAIL*COUNT_W] = resp_fail_reg;
    increments[C_RESP_DROPPED*COUNT_W+:2] = resp_dropped_reg;
    increments[C_DECODES*COUNT_W] = decode_start_reg;
    increments[C_DECODE_RESULTS*COUNT_W] = decode_result_reg;
    increments[C_ITERATIONS*COUNT_W+:COUNT_W] = iter_step_reg;
    increments[C_STALLS*COUNT_W+:COUNT_W] = stall_step_reg;
    increments[C_EARLY*COUNT_W] = early_reg;
    increments[C_BUF_WAIT*COUNT_W] = wait_cycle_reg;
    increments[C_BUF_WAIT_SUM*COUNT_W+:WAIT_SUM_W] = wait_sum_reg;
    increments[C_ERRORS*COUNT_W+:ERR_SUM_W] = err_sum_reg;
    for (i = 0; i < OUTCOMES; i = i + 1) begin
      increments[(C_JOBS+i)*COUNT_W] = job_hit_reg[i];
    end
    for (i = 0; i < BINS; i = i + 1) begin
      increments[(C_LATENCY+i)*COUNT_W] = bin_hit_reg[i];
    end
  end

  // low halves of the two decoder counters, one cycle ahead
  // A whole step of 32 bits would put a 32-bit carry chain and the saturation into one cycle. We add the low half of
  // the next count to the low half of the next step one cycle early, so the count itself adds only the high halves.
  // After a saturation the early sum is no longer kept, so a flag holds the counter at its limit until the clear.
  wire [HALF_W-1:0] iter_step_low_next = iter_now_reg[HALF_W-1:0] - iter_last_reg[HALF_W-1:0];
  wire [HALF_W-1:0] stall_step_low_next = stall_now_reg[HALF_W-1:0] - stall_last_reg[HALF_W-1:0];
  reg [HALF_W:0] iter_low_reg;
  reg [HALF_W:0] stall_low_reg;
  reg iter_full_reg;
  reg stall_full_reg;
  wire [HALF_W:0] iter_high = {1'b0, counts_reg[C_ITERATIONS*COUNT_W+HALF_W+:HALF_W]}
      + {1'b0, increments[C_ITERATIONS*COUNT_W+HALF_W+:HALF_W]} + {{HALF_W{1'b0}}, iter_low_reg[HALF_W]};
  wire [HALF_W:0] stall_high = {1'b0, counts_reg[C_STALLS*COUNT_W+HALF_W+:HALF_W]}
      + {1'b0, increments[C_STALLS*COUNT_W+HALF_W+:HALF_W]} + {{HALF_W{1'b0}}, stall_low_reg[HALF_W]};
  wire iter_saturate = iter_full_reg || iter_high[HALF_W];
  wire stall_saturate = stall_full_reg || stall_high[HALF_W];

  always @(posedge clk) begin
    if (rst) begin
      iter_low_reg   <= {(HALF_W + 1) {1'b0}};
      stall_low_reg  <= {(HALF_W + 1) {1'b0}};
      iter_full_reg  <= 1'b0;
      stall_full_reg <= 1'b0;
    end else if (clear_reg) begin
      iter_low_reg   <= {1'b0, iter_step_low_next};
      stall_low_reg  <= {1'b0, stall_step_low_next};
      iter_full_reg  <= 1'b0;
      stall_full_reg <= 1'b0;
    end else begin
      iter_low_reg   <= {1'b0, iter_low_reg[HALF_W-1:0]} + {1'b0, iter_step_low_next};
      stall_low_reg  <= {1'b0, stall_low_reg[HALF_W-1:0]} + {1'b0, stall_step_low_next};
      iter_full_reg  <= iter_saturate;
      stall_full_reg <= stall_saturate;
    end
  end

  // saturating counters, a clear drops the increments of its own cycle
  wire [COUNTERS*COUNT_W-1:0] counts_next;

  genvar n;
  generate
    for (n = 0; n < COUNTERS; n = n + 1) begin : g_counter
      if (n == C_ITERATIONS) begin : g_iterations
        assign counts_next[n*COUNT_W+:COUNT_W] = iter_saturate ? COUNT_MAX
            : {iter_high[HALF_W-1:0], iter_low_reg[HALF_W-1:0]};
      end else if (n == C_STALLS) begin : g_stalls
        assign counts_next[n*COUNT_W+:COUNT_W] = stall_saturate ? COUNT_MAX
            : {stall_high[HALF_W-1:0], stall_low_reg[HALF_W-1:0]};
      end else begin : g_add
        // The other increments stay below 2^16, so the high half only counts the carry of the low half, and both
        // its values are ready before that carry.
        wire [COUNT_W-1:0] count = counts_reg[n*COUNT_W+:COUNT_W];
        wire [HALF_W:0] low = {1'b0, count[HALF_W-1:0]} + {1'b0, increments[n*COUNT_W+:HALF_W]};
        wire [HALF_W-1:0] high_up = count[COUNT_W-1:HALF_W] + 1'b1;
        wire high_full = &count[COUNT_W-1:HALF_W];
        assign counts_next[n*COUNT_W+:COUNT_W] = (low[HALF_W] && high_full) ? COUNT_MAX
            : {(low[HALF_W] ? high_up : count[COUNT_W-1:HALF_W]), low[HALF_W-1:0]};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst || clear_reg) begin
      counts_reg <= {COUNTERS * COUNT_W{1'b0}};
    end else begin
      counts_reg <= counts_next;
    end
  end

  assign cfg_ready = cfg_ready_reg && !rst;
  assign cfg_rdata = cfg_rdata_reg;
  assign cfg_error = cfg_error_reg;

endmodule
