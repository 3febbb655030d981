// Read plan of a step: whether a soft step extends the held buffer, and how many reads the step issues.
module erf_flow_step_plan (
    step_word,
    held_reads,
    held_delta,
    center,
    offsets,
    ptype,
    wl,
    extend,
    count,
    full,
    sweep_mask
);

  `include "erf_defs.vh"

  localparam OW = `ERF_OFFSET_W;

  // fields of other opcodes are not looked at
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [63:0] step_word;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [2:0] held_reads;
  input wire [7:0] held_delta;
  input wire [`ERF_OFFSETS_W-1:0] center;
  input wire [`ERF_OFFSETS_W-1:0] offsets;
  input wire [`ERF_PTYPE_W-1:0] ptype;
  input wire [`ERF_WL_W-1:0] wl;
  output reg extend;
  output reg [5:0] count;
  output reg [5:0] full;
  output wire [3:0] sweep_mask;

  wire [`ERF_OP_W-1:0] opcode = step_word[`ERF_STEP_OPCODE];
  wire [2:0] reads = step_word[`ERF_STEP_READS];
  wire [7:0] delta = step_word[`ERF_STEP_DELTA];

  // offsets within half a delta of the held center
  wire [8:0] delta_size = delta[7] ? (9'd0 - {1'b1, delta}) : {1'b0, delta};
  reg [`ERF_OFFSETS-1:0] near;
  reg [8:0] distance;
  integer k;

  always @* begin
    for (k = 0; k < `ERF_OFFSETS; k = k + 1) begin
      distance = {offsets[k*OW+OW-1], offsets[k*OW+:OW]} - {center[k*OW+OW-1], center[k*OW+:OW]};
      if (distance[8]) begin
        distance = 9'd0 - distance;
      end
      near[k] = {distance, 1'b0} < {1'b0, delta_size};
    end
  end

  wire held_fits = (held_reads != 3'd0) && (held_reads < reads) && ((held_reads == 3'd1) || (held_delta == delta));

  // thresholds that the page type senses
  reg [3:0] used_slots;

  always @* begin
    case (ptype)
      2'd0: used_slots = 4'b0011;
      2'd1: used_slots = 4'b0111;
      2'd2: used_slots = 4'b0011;
      default: used_slots = 4'b0000;
    endcase
  end

  assign sweep_mask = step_word[`ERF_STEP_THR_MASK] & used_slots;
  wire [1:0] swept = {1'b0, sweep_mask[0]} + {1'b0, sweep_mask[1]} + {1'b0, sweep_mask[2]};

  always @* begin
    extend = (opcode == `ERF_OP_SOFT) && step_word[`ERF_STEP_EXTEND] && held_fits && (&near);
    case (opcode)
      `ERF_OP_HARD: count = 6'd1;
      `ERF_OP_SOFT: count = extend ? {3'd0, reads - held_reads} : {3'd0, reads};
      `ERF_OP_SWEEP: count = {swept, 4'd0};
      `ERF_OP_NEIGHBOR: count = (wl == {`ERF_WL_W{1'b1}}) ? 6'd0 : 6'd1;
      default: count = 6'd0;
    endcase
    full = (opcode == `ERF_OP_SOFT) ? {3'd0, reads} : count;
  end

endmodule
