`include "erf_hd_defs.vh"

// Energies and flip decisions of one group.
// A cell's energy counts its four unsatisfied checks, taken from the four edge slots of its block column, plus one
// when its decision differs from the received bit. The new decisions ride along to the commit stage, and the OR of
// the flips is registered a stage later for the no-progress rule.
module erf_hd_core_flip #(
    parameter CIRC  = 256,
    parameter DELAY = 0
) (
    clk,
    seen,
    dec,
    rec,
    threshold,
    flips,
    flip_any,
    commit_dec
);

  localparam Z = CIRC;
  localparam COLUMNS = `ERF_HD_GROUP_BITS / Z;
  localparam SLOTS = COLUMNS * `ERF_HD_WEIGHT;
  localparam SEEN_W = SLOTS * Z;
  localparam BITS = `ERF_HD_GROUP_BITS;
  localparam ENERGY_W = 3;

  input wire clk;
  input wire [SEEN_W-1:0] seen;
  input wire [BITS-1:0] dec;
  input wire [BITS-1:0] rec;
  input wire [`ERF_HD_THR_W-1:0] threshold;
  output wire [BITS-1:0] flips;
  output wire flip_any;
  output wire [BITS-1:0] commit_dec;

  reg [BITS-1:0] flip_next;
  reg [ENERGY_W-1:0] energy;
  reg [BITS-1:0] back_flips_reg;
  reg [BITS-1:0] back_dec_reg;
  reg [BITS-1:0] merge_dec_reg;
  reg [BITS-1:0] commit_dec_reg;
  reg flip_any_reg;

  integer c;
  integer j;
  integer k;

  // energies
  always @* begin
    flip_next = {BITS{1'b0}};
    energy = {ENERGY_W{1'b0}};
    for (c = 0; c < COLUMNS; c = c + 1) begin
      for (j = 0; j < Z; j = j + 1) begin
        energy = {{(ENERGY_W - 1) {1'b0}}, dec[c*Z+j] ^ rec[c*Z+j]};
        for (k = 0; k < `ERF_HD_WEIGHT; k = k + 1) begin
          energy = energy + {{(ENERGY_W - 1) {1'b0}}, seen[(c*`ERF_HD_WEIGHT+k)*Z+j]};
        end
        flip_next[c*Z+j] = (energy >= threshold);
      end
    end
  end

  // flips and decisions to the commit
  always @(posedge clk) begin
    back_flips_reg <= flip_next;
    back_dec_reg   <= dec ^ flip_next;
    merge_dec_reg  <= back_dec_reg;
    commit_dec_reg <= merge_dec_reg;
    flip_any_reg   <= |back_flips_reg;
  end

  assign flips = back_flips_reg;
  assign flip_any = flip_any_reg;

  // pad stages of a stale window above six
  generate
    if (DELAY > 0) begin : g_delay
      reg [BITS-1:0] delay_reg[0:DELAY-1];
      integer d;

      always @(posedge clk) begin
        delay_reg[0] <= commit_dec_reg;
        for (d = 1; d < DELAY; d = d + 1) begin
          delay_reg[d] <= delay_reg[d-1];
        end
      end

      assign commit_dec = delay_reg[DELAY-1];
    end else begin : g_direct
      assign commit_dec = commit_dec_reg;
    end
  endgenerate

endmodule
