// Checker for erf_cal_sweep: request queue, RAM port and the counts each write and fit sees
module erf_cal_sweep_checker #(
    parameter int CONTEXTS = 32,
    parameter int CTX_W = 5,
    parameter int LEVEL_W = 3,
    parameter int QUEUE_DEPTH = 4
) (
    input logic clk,
    input logic rst,
    input logic [LEVEL_W-1:0] queue_level,
    input logic [LEVEL_W-1:0] pushes,
    input logic issue,
    input logic writing,
    input logic ram_en,
    input logic [CTX_W-1:0] word_ctx,
    input logic [3:0] word_sense,
    input logic [15:0] word_ones,
    input logic [255:0] merged_word,
    input logic fit_valid,
    input logic [CTX_W-1:0] fit_ctx,
    input logic [255:0] fit_counts
);

  // Shadow of the sweep RAM, per count, filled by the writes themselves. A count that was never written is unknown,
  // because the RAM keeps no reset value.
  logic [15:0] shadow[CONTEXTS][16];
  logic known[CONTEXTS][16];

  initial begin
    for (int c = 0; c < CONTEXTS; c++) for (int k = 0; k < 16; k++) known[c][k] = 1'b0;
  end

  always @(posedge clk) begin
    if (writing && ram_en) begin
      for (int k = 0; k < 16; k++) begin
        if (k == int'(word_sense)) begin
          assert (merged_word[k*16+:16] == word_ones)
          else
            $error(
                "erf_cal_sweep: context %0d count %0d written as %0d, not the sense's %0d",
                word_ctx,
                k,
                merged_word[k*16+:16],
                word_ones
            );
        end else if (known[word_ctx][k]) begin
          assert (merged_word[k*16+:16] == shadow[word_ctx][k])
          else
            $error(
                "erf_cal_sweep: context %0d count %0d lost, %0d written back over %0d",
                word_ctx,
                k,
                merged_word[k*16+:16],
                shadow[word_ctx][k]
            );
        end
        shadow[word_ctx][k] <= merged_word[k*16+:16];
      end
      known[word_ctx][word_sense] <= 1'b1;
    end

    if (fit_valid && !rst) begin
      for (int k = 0; k < 16; k++) begin
        if (known[fit_ctx][k]) begin
          assert (fit_counts[k*16+:16] == shadow[fit_ctx][k])
          else
            $error(
                "erf_cal_sweep: fit of context %0d sees count %0d as %0d, last written %0d",
                fit_ctx,
                k,
                fit_counts[k*16+:16],
                shadow[fit_ctx][k]
            );
        end
      end
    end
  end

  // queue and port
  assert property (@(posedge clk) disable iff (rst) int'(queue_level) + int'(pushes) <= QUEUE_DEPTH + int'(issue))
  else $error("erf_cal_sweep: request queue overflow, %0d queued and %0d arriving", queue_level, pushes);

  assert property (@(posedge clk) disable iff (rst) !(issue && writing))
  else $error("erf_cal_sweep: read and write of the sweep RAM in one cycle");

  assert property (@(posedge clk) rst |-> !issue)
  else $error("erf_cal_sweep: read issued in reset");

endmodule

bind erf_cal_sweep erf_cal_sweep_checker #(
    .CONTEXTS   (CONTEXTS),
    .CTX_W      (CTX_W),
    .LEVEL_W    (LEVEL_W),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_erf_cal_sweep_checker (
    .clk        (clk),
    .rst        (rst),
    .queue_level(queue_level_reg),
    .pushes     (pushes),
    .issue      (issue),
    .writing    (writing),
    .ram_en     (ram_en),
    .word_ctx   (word_ctx),
    .word_sense (word_sense),
    .word_ones  (word_ones),
    .merged_word(merged_word),
    .fit_valid  (fit_valid),
    .fit_ctx    (fit_ctx),
    .fit_counts (fit_counts)
);
