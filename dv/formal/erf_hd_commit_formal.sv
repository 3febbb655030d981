// Formal wrapper of erf_hd_core: nothing is written after the zero-syndrome commit until the next frame starts
`include "erf_hd_defs.vh"

module erf_hd_commit_formal #(
    parameter int CIRC = 64
) (
    input logic clk,
    input logic rst,
    input logic [`ERF_HD_SCHED_W-1:0] schedule,
    input logic core_start,
    input logic [16*CIRC-1:0] core_syndrome,
    input logic [`ERF_HD_ITER_W-1:0] core_cap,
    input logic [(4096/CIRC)*(`ERF_HD_LAYER_W+$clog2(CIRC))-1:0] core_entries,
    input logic [`ERF_HD_GROUP_BITS-1:0] core_rd_dec,
    input logic [`ERF_HD_GROUP_BITS-1:0] core_rd_rec
);

  localparam int SYND_W = 16 * CIRC;
  localparam int GROUP_W = $clog2(9 * CIRC / 64);
  localparam int INDEX_W = $clog2(SYND_W);

  logic core_idle;
  logic [GROUP_W-1:0] core_group;
  logic core_rd_en;
  logic [GROUP_W-1:0] core_rd_word;
  logic core_wr_en;
  logic [GROUP_W-1:0] core_wr_word;
  logic [`ERF_HD_GROUP_BITS-1:0] core_wr_dec;
  logic core_done;
  logic [`ERF_HD_ITER_W-1:0] core_iterations;
  logic [1:0] core_stop;
  logic core_zero;
  logic [`ERF_HD_WEIGHT_W-1:0] core_weight;

  erf_hd_core #(
      .CIRC(CIRC)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .schedule       (schedule),
      .core_idle      (core_idle),
      .core_start     (core_start),
      .core_syndrome  (core_syndrome),
      .core_cap       (core_cap),
      .core_group     (core_group),
      .core_entries   (core_entries),
      .core_rd_en     (core_rd_en),
      .core_rd_word   (core_rd_word),
      .core_rd_dec    (core_rd_dec),
      .core_rd_rec    (core_rd_rec),
      .core_wr_en     (core_wr_en),
      .core_wr_word   (core_wr_word),
      .core_wr_dec    (core_wr_dec),
      .core_done      (core_done),
      .core_iterations(core_iterations),
      .core_stop      (core_stop),
      .core_zero      (core_zero),
      .core_weight    (core_weight)
  );

  // start in reset
  logic init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (rst);

  wire live = !init && !rst;

  // control and syndrome register
  wire running = u_dut.u_ctrl.running;
  wire zero = u_dut.u_ctrl.zero;
  wire commit = u_dut.u_ctrl.commit;
  wire load = u_dut.u_synd.load;
  wire [SYND_W-1:0] syndrome = u_dut.u_synd.syndrome_reg;

  // One syndrome bit, chosen freely, stands for all of them.
  (* anyconst *) logic [INDEX_W-1:0] watch;

  // The zero stop is seen the cycle after the commit that left the syndrome zero. From then until the next start
  // the frame is settled.
  wire zero_seen = running && zero;
  logic settled_reg;

  always @(posedge clk) begin
    if (rst || load) begin
      settled_reg <= 1'b0;
    end else if (zero_seen) begin
      settled_reg <= 1'b1;
    end
  end

  wire settled = live && (zero_seen || settled_reg);

  // no commit strobe and no decision write once settled
  always @* if (settled) assert (!commit);
  always @* if (settled) assert (!core_wr_en);

  // the syndrome stays zero until the next load
  always @* if (settled) assert (!syndrome[watch]);

  // and the frame reports the zero stop
  always @* if (live && settled_reg && core_done) assert (core_zero && (core_stop == `ERF_HD_STOP_ZERO));
  always @* if (live && settled_reg && core_done) assert (core_weight == '0);

  // reach a zero stop and its done, and a new frame after it
  always @* if (live) cover (settled_reg && core_done);
  always @* if (live) cover (settled_reg && load);

endmodule
