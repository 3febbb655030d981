// Step word check, used at program write and again when a step starts.
module erf_flow_step_check (
    step_word,
    low_ok,
    high_ok
);

  `include "erf_defs.vh"

  parameter SOFT_BITS = 3;

  // fields that carry step parameters are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [63:0] step_word;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire low_ok;
  output wire high_ok;

  wire [`ERF_OP_W-1:0] opcode = step_word[`ERF_STEP_OPCODE];
  wire [4:0] target = step_word[`ERF_STEP_FAIL_TGT];
  wire [`ERF_ITER_W-1:0] iter_limit = step_word[`ERF_STEP_ITER];
  wire [2:0] reads = step_word[`ERF_STEP_READS];

  wire opcode_built = (opcode <= `ERF_OP_RAID);

  wire decodes = (opcode == `ERF_OP_HARD) || (opcode == `ERF_OP_SOFT) || (opcode == `ERF_OP_LLR_CAL) ||
      (opcode == `ERF_OP_RAID);

  wire iter_ok = !decodes || ((iter_limit != 5'd0) && (iter_limit <= `ERF_ITER_MAX));
  wire reads_ok = (opcode != `ERF_OP_SOFT) ||
      (reads == 3'd3) || ((SOFT_BITS > 2) && ((reads == 3'd5) || (reads == 3'd7)));

  wire low_reserved = |step_word[`ERF_STEP_RSVD_LO];

  assign low_ok = opcode_built && (target <= `ERF_FAIL_END) && iter_ok && reads_ok && !low_reserved;
  assign high_ok = !(|step_word[`ERF_STEP_RSVD_HI]);

endmodule
