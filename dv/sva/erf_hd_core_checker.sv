`include "erf_hd_defs.vh"

// Checker for erf_hd_core: frame handshake, commit order and the zero-syndrome squash
module erf_hd_core_checker #(
    parameter int CIRC = 256
) (
    input logic clk,
    input logic rst,
    input logic core_idle,
    input logic core_start,
    input logic [16*CIRC-1:0] core_syndrome,
    input logic [4:0] core_cap,
    input logic core_rd_en,
    input logic [$clog2(9*CIRC/64)-1:0] core_rd_word,
    input logic core_wr_en,
    input logic [$clog2(9*CIRC/64)-1:0] core_wr_word,
    input logic core_done,
    input logic [4:0] core_iterations,
    input logic [1:0] core_stop,
    input logic core_zero,
    input logic [12:0] core_weight,
    input logic [16*CIRC-1:0] syndrome,
    input logic running,
    input logic stop_event,
    input logic commit_valid,
    input logic zero,
    input logic [$clog2(9*CIRC/64)-1:0] group,
    input logic [4:0] iteration,
    input logic [4:0] cap,
    input logic issue_done
);

  localparam int GROUPS = 9 * CIRC / 64;
  localparam int STALE = `ERF_HD_STALE;
  localparam int WORD_W = $clog2(GROUPS);
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(GROUPS - 1);
  // a frame's longest run: every step under the largest cap, the pipeline and the weight count
  localparam int FRAME_LIMIT = 31 * GROUPS + 4 * STALE;

  logic open;
  logic [4:0] open_cap;
  int open_cycles;
  logic wrote;
  logic [WORD_W-1:0] next_word;
  logic [STALE-2:0] read_due;
  logic [WORD_W-1:0] read_word[STALE-1];

  // last commit, and the reads of the last D - 1 cycles that no stop has squashed since
  always_ff @(posedge clk) begin
    wrote <= core_wr_en && !rst;
    next_word <= (core_wr_word == LAST_WORD) ? '0 : core_wr_word + 1'b1;
    read_due <= rst ? '0 : {read_due[STALE-3:0], core_rd_en} & {(STALE - 1) {!(stop_event && running)}};
    read_word[0] <= core_rd_word;
    for (int i = 1; i < STALE - 1; i++) read_word[i] <= read_word[i-1];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      open <= 1'b0;
      open_cycles <= 0;
    end else if (core_start) begin
      open <= 1'b1;
      open_cap <= core_cap;
      open_cycles <= 0;
    end else if (core_done) begin
      open <= 1'b0;
    end else if (open) begin
      open_cycles <= open_cycles + 1;
    end
  end

  // frame handshake
  assert property (@(posedge clk) disable iff (rst) core_start |-> core_idle && !open)
  else $error("erf_hd_core: start while a frame is in the core");

  assert property (@(posedge clk) disable iff (rst) core_start |-> core_syndrome != '0 && core_cap != 5'd0)
  else $error("erf_hd_core: start with a zero syndrome or a zero cap");

  assert property (@(posedge clk) disable iff (rst) core_done |-> open && !core_idle)
  else $error("erf_hd_core: done without a frame");

  assert property (@(posedge clk) disable iff (rst) open_cycles <= FRAME_LIMIT)
  else $error("erf_hd_core: frame open for %0d cycles without done", open_cycles);

  assert property (@(posedge clk) disable iff (rst) open |-> !core_idle)
  else $error("erf_hd_core: idle with a frame inside");

  // reads and writes of the decode buffer
  assert property (@(posedge clk) disable iff (rst) core_rd_en || core_wr_en |-> open)
  else $error("erf_hd_core: frame buffer access outside a frame");

  assert property (@(posedge clk) disable iff (rst) !(core_rd_en && core_wr_en && core_rd_word == core_wr_word))
  else $error("erf_hd_core: read and write of word %0d in one cycle", core_wr_word);

  assert property (@(posedge clk) disable iff (rst) core_wr_en && wrote |-> core_wr_word == next_word)
  else $error("erf_hd_core: commit of word %0d out of group order", core_wr_word);

  // A step reads the syndrome in the cycle of its frame buffer read and commits D - 1 cycles later unless the frame
  // stops first, which makes the stale window D.
  assert property (@(posedge clk) disable iff (rst) read_due[STALE-2] && !(stop_event && running) |-> core_wr_en &&
      core_wr_word == read_word[STALE-2])
  else $error("erf_hd_core: a step did not commit D - 1 cycles after its read");

  // nothing changes once a commit has left the syndrome zero
  assert property (@(posedge clk) disable iff (rst) open && syndrome == '0 |-> !core_wr_en)
  else $error("erf_hd_core: commit after the zero-syndrome commit");

  assert property (@(posedge clk) disable iff (rst) open && syndrome == '0 && !core_start |=> syndrome == '0)
  else $error("erf_hd_core: syndrome changed after the zero-syndrome commit");

  // step counter and iteration
  assert property (@(posedge clk) disable iff (rst) int'(group) < GROUPS)
  else $error("erf_hd_core: group %0d past the last group", group);

  assert property (@(posedge clk) disable iff (rst) running |-> iteration < cap || issue_done)
  else $error("erf_hd_core: iteration %0d issued at cap %0d", iteration, cap);

  assert property (@(posedge clk) disable iff (rst) core_wr_en |-> running)
  else $error("erf_hd_core: commit outside a run");

  // results
  assert property (@(posedge clk) disable iff (rst) core_done |-> core_iterations >= 5'd1 && core_iterations <= open_cap)
  else $error("erf_hd_core: %0d iterations at cap %0d", core_iterations, open_cap);

  assert property (@(posedge clk) disable iff (rst) core_done |-> core_weight == 13'($countones(syndrome)))
  else $error("erf_hd_core: weight %0d of a syndrome with %0d ones", core_weight, $countones(syndrome));

  assert property (@(posedge clk) disable iff (rst) core_done |-> core_zero == (core_weight == '0) && core_zero == (
      core_stop == `ERF_HD_STOP_ZERO))
  else $error("erf_hd_core: zero flag %0d with weight %0d and stop rule %0d", core_zero, core_weight, core_stop);

  assert property (@(posedge clk) disable iff (rst) core_done |-> core_stop != `ERF_HD_STOP_NONE)
  else $error("erf_hd_core: done without a stop rule");

  assert property (@(posedge clk) disable iff (rst) core_done && core_stop == `ERF_HD_STOP_CAP |-> core_iterations == open_cap)
  else $error("erf_hd_core: cap stop after %0d iterations at cap %0d", core_iterations, open_cap);

  // stop rules and the squash
  cover property (@(posedge clk) disable iff (rst) core_done && core_stop == `ERF_HD_STOP_ZERO);
  cover property (@(posedge clk) disable iff (rst) core_done && core_stop == `ERF_HD_STOP_STUCK);
  cover property (@(posedge clk) disable iff (rst) core_done && core_stop == `ERF_HD_STOP_CAP);
  cover property (@(posedge clk) disable iff (rst) zero && commit_valid);
  cover property (@(posedge clk) disable iff (rst) core_done && core_stop == `ERF_HD_STOP_CAP && core_zero == 1'b0);
  cover property (@(posedge clk) disable iff (rst) core_done ##1 core_start);

  // reset with a frame in the core
  logic live;
  always_ff @(posedge clk) live <= !rst;

  cover property (@(posedge clk) rst && live && open);

endmodule

bind erf_hd_core erf_hd_core_checker #(
    .CIRC(CIRC)
) u_erf_hd_core_checker (
    .clk            (clk),
    .rst            (rst),
    .core_idle      (core_idle),
    .core_start     (core_start),
    .core_syndrome  (core_syndrome),
    .core_cap       (core_cap),
    .core_rd_en     (core_rd_en),
    .core_rd_word   (core_rd_word),
    .core_wr_en     (core_wr_en),
    .core_wr_word   (core_wr_word),
    .core_done      (core_done),
    .core_iterations(core_iterations),
    .core_stop      (core_stop),
    .core_zero      (core_zero),
    .core_weight    (core_weight),
    .syndrome       (u_synd.syndrome_reg),
    .running        (u_ctrl.running),
    .stop_event     (u_ctrl.stop_event),
    .commit_valid   (u_ctrl.valid_reg[5]),
    .zero           (u_synd.zero_reg),
    .group          (u_ctrl.group_reg),
    .iteration      (u_ctrl.iteration_reg),
    .cap            (u_ctrl.cap_reg),
    .issue_done     (u_ctrl.issue_done_reg)
);
