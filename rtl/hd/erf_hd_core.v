`include "erf_hd_defs.vh"

// Bit-flip core of the hard decoder.
// One group of 1,024 cells enters per cycle. The syndrome rows of every edge slot are selected and rotated, the
// energies decide the flips when the decisions arrive from the frame buffer, and the flips are rotated back, merged per
// layer and committed to the syndrome and the decision word in one cycle. The syndrome is read D - 1 cycles before the
// commit, so a step sees the commits of every step up to D before it, and a D above six adds pad stages.
module erf_hd_core #(
    parameter CIRC = 256
) (
    clk,
    rst,
    schedule,
    core_idle,
    core_start,
    core_syndrome,
    core_cap,
    core_group,
    core_entries,
    core_rd_en,
    core_rd_word,
    core_rd_dec,
    core_rd_rec,
    core_wr_en,
    core_wr_word,
    core_wr_dec,
    core_done,
    core_iterations,
    core_stop,
    core_zero,
    core_weight
);

  localparam Z = CIRC;
  localparam SHIFT_W = $clog2(Z);
  localparam ENTRY_W = `ERF_HD_LAYER_W + SHIFT_W;
  localparam GROUPS = 9 * Z / 64;
  localparam GROUP_W = $clog2(GROUPS);
  localparam GROUP_ENTRIES = 4096 / Z;
  localparam ENTRIES_W = GROUP_ENTRIES * ENTRY_W;
  localparam SEEN_W = GROUP_ENTRIES * Z;
  localparam SYND_W = `ERF_HD_LAYERS * Z;
  localparam BITS = `ERF_HD_GROUP_BITS;
  localparam COUNT_W = $clog2(SYND_W + 1);

  // The datapath needs six stages from the syndrome read to the commit, so a window below six does not fit.
  localparam PAD = `ERF_HD_STALE - 6;

  input wire clk;
  input wire rst;
  input wire [`ERF_HD_SCHED_W-1:0] schedule;
  output wire core_idle;
  input wire core_start;
  input wire [SYND_W-1:0] core_syndrome;
  input wire [`ERF_HD_ITER_W-1:0] core_cap;
  output wire [GROUP_W-1:0] core_group;
  input wire [ENTRIES_W-1:0] core_entries;
  output wire core_rd_en;
  output wire [GROUP_W-1:0] core_rd_word;
  input wire [BITS-1:0] core_rd_dec;
  input wire [BITS-1:0] core_rd_rec;
  output wire core_wr_en;
  output wire [GROUP_W-1:0] core_wr_word;
  output wire [BITS-1:0] core_wr_dec;
  output wire core_done;
  output wire [`ERF_HD_ITER_W-1:0] core_iterations;
  output wire [1:0] core_stop;
  output wire core_zero;
  output wire [`ERF_HD_WEIGHT_W-1:0] core_weight;

  wire load;
  wire commit;
  wire zero;
  wire [`ERF_HD_THR_W-1:0] threshold;
  wire [SYND_W-1:0] syndrome;
  wire [SEEN_W-1:0] seen;
  wire [ENTRIES_W-1:0] flip_entries;
  wire [BITS-1:0] flips;
  wire flip_any;
  wire [SYND_W-1:0] merged;
  wire count_start;
  wire count_valid;
  wire [COUNT_W-1:0] count;

  erf_hd_core_ctrl #(
      .CIRC(CIRC)
  ) u_ctrl (
      .clk            (clk),
      .rst            (rst),
      .schedule       (schedule),
      .core_idle      (core_idle),
      .core_start     (core_start),
      .core_cap       (core_cap),
      .core_group     (core_group),
      .core_rd_en     (core_rd_en),
      .core_rd_word   (core_rd_word),
      .core_wr_en     (core_wr_en),
      .core_wr_word   (core_wr_word),
      .load           (load),
      .threshold      (threshold),
      .flip_any       (flip_any),
      .zero           (zero),
      .commit         (commit),
      .count_start    (count_start),
      .count_valid    (count_valid),
      .count          (count),
      .core_done      (core_done),
      .core_iterations(core_iterations),
      .core_stop      (core_stop),
      .core_zero      (core_zero),
      .core_weight    (core_weight)
  );

  erf_hd_core_select #(
      .CIRC(CIRC)
  ) u_select (
      .clk        (clk),
      .syndrome   (syndrome),
      .in_entries (core_entries),
      .seen       (seen),
      .out_entries(flip_entries)
  );

  erf_hd_core_flip #(
      .CIRC (CIRC),
      .DELAY(PAD)
  ) u_flip (
      .clk       (clk),
      .seen      (seen),
      .dec       (core_rd_dec),
      .rec       (core_rd_rec),
      .threshold (threshold),
      .flips     (flips),
      .flip_any  (flip_any),
      .commit_dec(core_wr_dec)
  );

  erf_hd_core_merge #(
      .CIRC (CIRC),
      .DELAY(PAD)
  ) u_merge (
      .clk       (clk),
      .in_entries(flip_entries),
      .in_flips  (flips),
      .merged    (merged)
  );

  erf_hd_core_synd #(
      .CIRC(CIRC)
  ) u_synd (
      .clk          (clk),
      .rst          (rst),
      .load         (load),
      .load_syndrome(core_syndrome),
      .commit       (commit),
      .merged       (merged),
      .syndrome     (syndrome),
      .zero         (zero)
  );

  erf_hd_core_count #(
      .BITS (SYND_W),
      .RADIX(16)
  ) u_count (
      .clk      (clk),
      .rst      (rst),
      .in_valid (count_start),
      .in_bits  (syndrome),
      .out_valid(count_valid),
      .out_count(count)
  );

endmodule
