`include "erf_hd_defs.vh"

// Step issue, stop rules and results of the bit-flip core.
// From the start cycle we issue one group per cycle, iteration after iteration, and carry each step's tags down the
// datapath stages beside its data. A commit that leaves the syndrome zero, a no-progress step or the last step under
// the cap is seen one cycle after its commit, which squashes every later commit and flushes the stages. The results
// leave with core_done, at once after a zero syndrome and otherwise once the final syndrome is counted.
module erf_hd_core_ctrl #(
    parameter CIRC = 256
) (
    clk,
    rst,
    schedule,
    core_idle,
    core_start,
    core_cap,
    core_group,
    core_rd_en,
    core_rd_word,
    core_wr_en,
    core_wr_word,
    load,
    threshold,
    flip_any,
    zero,
    commit,
    count_start,
    count_valid,
    count,
    core_done,
    core_iterations,
    core_stop,
    core_zero,
    core_weight
);

  localparam Z = CIRC;
  localparam GROUPS = 9 * Z / 64;
  localparam GROUP_W = $clog2(GROUPS);
  localparam ITER_W = `ERF_HD_ITER_W;
  localparam THR_W = `ERF_HD_THR_W;
  localparam SYND_W = `ERF_HD_LAYERS * Z;
  localparam COUNT_W = $clog2(SYND_W + 1);
  localparam WEIGHT_W = `ERF_HD_WEIGHT_W;
  localparam STALE = `ERF_HD_STALE;
  localparam integer LAST_GROUP_INDEX = GROUPS - 1;
  localparam [GROUP_W-1:0] LAST_GROUP = LAST_GROUP_INDEX[GROUP_W-1:0];

  // A frame's first iteration counts the D steps before it as quiet, and a stop needs G + D quiet steps.
  localparam QUIET_W = $clog2(GROUPS + STALE + 1);
  localparam [QUIET_W-1:0] QUIET_START = STALE;
  localparam integer QUIET_LIMIT = GROUPS + STALE;
  localparam [QUIET_W-1:0] QUIET_FULL = QUIET_LIMIT[QUIET_W-1:0];

  // step tags
  localparam TAG_GROUP = 0;
  localparam TAG_ITER = GROUP_W;
  localparam TAG_LAST = GROUP_W + ITER_W;
  localparam TAG_STUCK = TAG_LAST + 1;
  localparam TAG_FINAL = TAG_LAST + 2;
  localparam TAG_W = TAG_LAST + 3;

  // Datapath stages after the issue are select, rotate, flip, back, merge and commit, with pad stages before the
  // commit when D is above six. The syndrome is read in the select stage and written at the end of the commit stage.
  localparam STAGE_SELECT = 0;
  localparam STAGE_ROTATE = 1;
  localparam STAGE_MERGE = 4;
  localparam STAGES = STALE;
  localparam STAGE_COMMIT = STAGES - 1;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] S_IDLE = 2'd0;
  localparam [STATE_W-1:0] S_RUN = 2'd1;
  localparam [STATE_W-1:0] S_COUNT = 2'd2;
  localparam [STATE_W-1:0] S_DONE = 2'd3;

  input wire clk;
  input wire rst;
  input wire [`ERF_HD_SCHED_W-1:0] schedule;
  output wire core_idle;
  input wire core_start;
  input wire [ITER_W-1:0] core_cap;
  output wire [GROUP_W-1:0] core_group;
  output wire core_rd_en;
  output wire [GROUP_W-1:0] core_rd_word;
  output wire core_wr_en;
  output wire [GROUP_W-1:0] core_wr_word;
  output wire load;
  output wire [THR_W-1:0] threshold;
  input wire flip_any;
  input wire zero;
  output wire commit;
  output wire count_start;
  input wire count_valid;
  input wire [COUNT_W-1:0] count;
  output wire core_done;
  output wire [ITER_W-1:0] core_iterations;
  output wire [1:0] core_stop;
  output wire core_zero;
  output wire [WEIGHT_W-1:0] core_weight;

  reg [STATE_W-1:0] state_reg;
  reg [ITER_W-1:0] cap_reg;
  reg [GROUP_W-1:0] group_reg;
  reg [ITER_W-1:0] iteration_reg;
  reg issue_done_reg;
  reg stuck_ok_reg;
  reg [STAGES-1:0] valid_reg;
  reg [TAG_W-1:0] tag_reg[0:STAGES-1];
  reg [THR_W-1:0] threshold_reg;
  reg [QUIET_W-1:0] quiet_reg;
  reg stuck_hit_reg;
  reg cap_hit_reg;
  reg [ITER_W-1:0] last_iteration_reg;
  reg [1:0] stop_reg;
  reg [ITER_W-1:0] iterations_reg;
  reg [WEIGHT_W-1:0] weight_reg;
  reg weight_zero_reg;

  wire [THR_W-1:0] thresholds[0:`ERF_HD_SCHED_ENTRIES-1];
  wire [`ERF_HD_SCHED_ENTRIES-1:0] lower;
  reg [QUIET_W-1:0] quiet_next;

  wire running = (state_reg == S_RUN);
  wire start = core_start && (state_reg == S_IDLE);
  wire stop_event = zero || stuck_hit_reg || cap_hit_reg;
  wire flush = !running || stop_event;
  wire issue = start || (running && !stop_event && !issue_done_reg);
  wire group_last = (group_reg == LAST_GROUP);
  wire [ITER_W:0] iteration_ahead = {1'b0, iteration_reg} + 1'b1;
  wire frame_final = group_last && (iteration_ahead == {1'b0, cap_reg});
  wire [THR_W-1:0] issue_threshold = thresholds[iteration_reg];
  wire [TAG_W-1:0] issue_tag = {frame_final, stuck_ok_reg, group_last, iteration_reg, group_reg};
  wire [TAG_W-1:0] merge_tag = tag_reg[STAGE_MERGE];
  wire [TAG_W-1:0] commit_tag = tag_reg[STAGE_COMMIT];
  wire [ITER_W-1:0] rotate_iteration = tag_reg[STAGE_ROTATE][TAG_ITER+:ITER_W];

  integer s;

  genvar j;

  // frame state
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= S_IDLE;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (core_start) begin
            state_reg <= S_RUN;
          end
        end
        S_RUN: begin
          if (zero) begin
            state_reg <= S_DONE;
          end else if (stop_event) begin
            state_reg <= S_COUNT;
          end
        end
        S_COUNT: begin
          if (count_valid) begin
            state_reg <= S_DONE;
          end
        end
        default: begin
          state_reg <= S_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (start) begin
      cap_reg <= core_cap;
    end
  end

  // issue counters
  always @(posedge clk) begin
    if (rst || (running && stop_event)) begin
      group_reg <= {GROUP_W{1'b0}};
      iteration_reg <= {ITER_W{1'b0}};
      issue_done_reg <= 1'b0;
    end else if (issue) begin
      group_reg <= group_last ? {GROUP_W{1'b0}} : group_reg + 1'b1;
      if (group_last) begin
        iteration_reg <= iteration_ahead[ITER_W-1:0];
      end
      if (frame_final) begin
        issue_done_reg <= 1'b1;
      end
    end
  end

  // No later schedule entry below the current threshold. The iteration's last step is issued G - 1 cycles after
  // the iteration begins, so a registered result is in time for it.
  generate
    for (j = 0; j < `ERF_HD_SCHED_ENTRIES; j = j + 1) begin : g_entry
      assign thresholds[j] = schedule[j*THR_W+:THR_W];
    end

    // Entry 0 never follows an iteration, and the last entry is never below a cap of ITER_W bits.
    assign lower[0] = 1'b0;
    assign lower[`ERF_HD_SCHED_ENTRIES-1] = 1'b0;

    for (j = 1; j < `ERF_HD_SCHED_ENTRIES - 1; j = j + 1) begin : g_later
      localparam [ITER_W-1:0] INDEX = j;
      assign lower[j] = (INDEX > iteration_reg) && (INDEX < cap_reg) && (thresholds[j] < issue_threshold);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      stuck_ok_reg <= 1'b0;
    end else begin
      stuck_ok_reg <= (iteration_ahead < {1'b0, cap_reg}) && !(|lower);
    end
  end

  // step tags down the stages
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0] & {(STAGES - 1) {!flush}}, issue};
    end
  end

  // From the merge stage on, the stuck bit says that the step ends the frame for lack of progress.
  always @(posedge clk) begin
    tag_reg[0] <= issue_tag;
    for (s = 1; s < STAGES; s = s + 1) begin
      tag_reg[s] <= tag_reg[s-1];
    end
    tag_reg[STAGE_MERGE+1][TAG_STUCK] <= merge_tag[TAG_LAST] && merge_tag[TAG_STUCK] && (quiet_next == QUIET_FULL);
  end

  always @(posedge clk) begin
    threshold_reg <= thresholds[rotate_iteration];
  end

  // no-progress window
  always @* begin
    if (flip_any) begin
      quiet_next = {QUIET_W{1'b0}};
    end else if (quiet_reg == QUIET_FULL) begin
      quiet_next = QUIET_FULL;
    end else begin
      quiet_next = quiet_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      quiet_reg <= QUIET_START;
    end else if (start) begin
      quiet_reg <= QUIET_START;
    end else if (valid_reg[STAGE_MERGE]) begin
      quiet_reg <= quiet_next;
    end
  end

  // commit and stop events
  assign commit = valid_reg[STAGE_COMMIT] && running && !stop_event;

  always @(posedge clk) begin
    if (rst) begin
      stuck_hit_reg <= 1'b0;
      cap_hit_reg   <= 1'b0;
    end else begin
      stuck_hit_reg <= commit && commit_tag[TAG_STUCK];
      cap_hit_reg   <= commit && commit_tag[TAG_FINAL];
    end
  end

  always @(posedge clk) begin
    if (commit) begin
      last_iteration_reg <= commit_tag[TAG_ITER+:ITER_W];
    end
  end

  // results
  always @(posedge clk) begin
    if (rst) begin
      stop_reg <= `ERF_HD_STOP_NONE;
      iterations_reg <= {ITER_W{1'b0}};
    end else if (running && stop_event) begin
      if (zero) begin
        stop_reg <= `ERF_HD_STOP_ZERO;
      end else if (stuck_hit_reg) begin
        stop_reg <= `ERF_HD_STOP_STUCK;
      end else begin
        stop_reg <= `ERF_HD_STOP_CAP;
      end
      iterations_reg <= last_iteration_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      weight_reg <= {WEIGHT_W{1'b0}};
      weight_zero_reg <= 1'b0;
    end else if (running && zero) begin
      weight_reg <= {WEIGHT_W{1'b0}};
      weight_zero_reg <= 1'b1;
    end else if (state_reg == S_COUNT && count_valid) begin
      weight_reg <= {{(WEIGHT_W - COUNT_W) {1'b0}}, count};
      weight_zero_reg <= (count == {COUNT_W{1'b0}});
    end
  end

  assign core_idle = (state_reg == S_IDLE);
  assign core_group = group_reg;
  assign core_rd_en = valid_reg[STAGE_SELECT];
  assign core_rd_word = tag_reg[STAGE_SELECT][TAG_GROUP+:GROUP_W];
  assign core_wr_en = commit;
  assign core_wr_word = commit_tag[TAG_GROUP+:GROUP_W];
  assign load = start;
  assign threshold = threshold_reg;
  assign count_start = running && stop_event && !zero;
  assign core_done = (state_reg == S_DONE);
  assign core_iterations = iterations_reg;
  assign core_stop = stop_reg;
  assign core_zero = weight_zero_reg;
  assign core_weight = weight_reg;

endmodule
