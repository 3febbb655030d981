// Event kind of the decision stage: one flag per event type, the piece that owns the event and the first tests of it.
// Stage 2 registers these beside the event, so the decision stage starts its long paths from flops.
module erf_flow_decide_kind (
    ev_type,
    ev_ghost,
    rec,
    reads_used,
    kind
);

  `include "erf_defs.vh"
  `include "erf_flow_defs.vh"
  `include "erf_flow_decide_defs.vh"

  input wire [`ERF_EV_W-1:0] ev_type;
  input wire ev_ghost;
  // only the phase, opcode, budget, read counts and landing buffers of the record are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [`ERF_FREC_W-1:0] rec;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [`ERF_BUDGET_W-1:0] reads_used;
  output reg [`ERF_DKIND_W-1:0] kind;

  wire [`ERF_PHASE_W-1:0] phase = rec[`ERF_FREC_PHASE];
  wire raid_opcode = (rec[`ERF_FREC_OPCODE] == `ERF_OP_RAID);
  wire raid_members = (phase == `ERF_PHASE_RAID_ROUND) || (phase == `ERF_PHASE_RAID_WALK);
  wire sweep_opcode = (rec[`ERF_FREC_OPCODE] == `ERF_OP_SWEEP);
  wire [5:0] grant_count = sweep_opcode ? rec[`ERF_FREC_FULL] : {1'b0, rec[`ERF_FREC_EXPECTED]};
  wire [`ERF_BUDGET_W-1:0] budget = rec[`ERF_FREC_BUDGET];
  wire [`ERF_RSTATE_W-1:0] other_state = rec[`ERF_FREC_RAID_FILL] ? rec[`ERF_FREC_RAID_STATE0] :
      rec[`ERF_FREC_RAID_STATE1];
  wire other_planned = (other_state == `ERF_RSTATE_PENDING);

  always @* begin
    kind = {`ERF_DKIND_W{1'b0}};

    // event type
    kind[`ERF_DKIND_JOB] = (ev_type == `ERF_EV_JOB);
    kind[`ERF_DKIND_GRANT] = (ev_type == `ERF_EV_GRANT);
    kind[`ERF_DKIND_READ_DONE] = (ev_type == `ERF_EV_RD_DONE);
    kind[`ERF_DKIND_BUDGET_CUT] = (ev_type == `ERF_EV_BUDGET_CUT);
    kind[`ERF_DKIND_DECODE] = (ev_type == `ERF_EV_DECODE);
    kind[`ERF_DKIND_BIAS] = (ev_type == `ERF_EV_BIAS);
    kind[`ERF_DKIND_WRITE_DONE] = (ev_type == `ERF_EV_WR_DONE);
    kind[`ERF_DKIND_STEP] = (ev_type == `ERF_EV_STEP);
    kind[`ERF_DKIND_KILL] = (ev_type == `ERF_EV_KILL);
    kind[`ERF_DKIND_CPL] = (ev_type == `ERF_EV_CPL);
    kind[`ERF_DKIND_FIT] = (ev_type == `ERF_EV_FIT);
    kind[`ERF_DKIND_LLR] = (ev_type == `ERF_EV_LLR);
    kind[`ERF_DKIND_RAID] = (ev_type == `ERF_EV_RAID);

    // owning piece, and whether the record is written
    kind[`ERF_DKIND_WRITES] = !ev_ghost;
    case (ev_type)
      `ERF_EV_JOB, `ERF_EV_STEP, `ERF_EV_FIT: kind[`ERF_DKIND_PIECE_STEP] = 1'b1;
      `ERF_EV_GRANT: begin
        kind[`ERF_DKIND_PIECE_REBUILD] = raid_opcode;
        kind[`ERF_DKIND_PIECE_STEP] = !raid_opcode;
      end
      `ERF_EV_RD_DONE: begin
        kind[`ERF_DKIND_PIECE_REBUILD] = raid_members;
        kind[`ERF_DKIND_PIECE_STEP] = !raid_members;
      end
      `ERF_EV_DECODE: begin
        kind[`ERF_DKIND_PIECE_REBUILD] = !ev_ghost && raid_members;
        kind[`ERF_DKIND_PIECE_RESULT]  = !(!ev_ghost && raid_members);
      end
      `ERF_EV_LLR, `ERF_EV_BIAS: kind[`ERF_DKIND_PIECE_RESULT] = 1'b1;
      `ERF_EV_RAID: kind[`ERF_DKIND_PIECE_REBUILD] = 1'b1;
      `ERF_EV_BUDGET_CUT, `ERF_EV_WR_DONE, `ERF_EV_KILL: begin
      end
      // a completion, like an unused code, goes to the job-end piece and writes no record
      default: kind[`ERF_DKIND_WRITES] = 1'b0;
    endcase

    // a grant in the wait for buffers, and a decode result that is counted
    kind[`ERF_DKIND_GRANTING] = (ev_type == `ERF_EV_GRANT) && (phase == `ERF_PHASE_WAIT_BUF);
    kind[`ERF_DKIND_COUNTED] = (ev_type == `ERF_EV_DECODE) && !ev_ghost &&
        ((phase == `ERF_PHASE_DECODING) || raid_members);

    // phase of the record
    kind[`ERF_DKIND_WAIT_BUF] = (phase == `ERF_PHASE_WAIT_BUF);
    kind[`ERF_DKIND_READING] = (phase == `ERF_PHASE_READING);
    kind[`ERF_DKIND_DECODING] = (phase == `ERF_PHASE_DECODING);
    kind[`ERF_DKIND_BIASING] = (phase == `ERF_PHASE_BIASING);
    kind[`ERF_DKIND_WRITING] = (phase == `ERF_PHASE_WRITING);
    kind[`ERF_DKIND_STEP_WAIT] = (phase == `ERF_PHASE_STEP_WAIT);
    kind[`ERF_DKIND_FITTING] = (phase == `ERF_PHASE_FITTING);
    kind[`ERF_DKIND_CALIBRATING] = (phase == `ERF_PHASE_CALIBRATING);
    kind[`ERF_DKIND_WAIT_RAID] = (phase == `ERF_PHASE_WAIT_RAID);
    kind[`ERF_DKIND_RAID_WALK] = (phase == `ERF_PHASE_RAID_WALK);
    kind[`ERF_DKIND_MEMBERS] = raid_members;
    kind[`ERF_DKIND_ACTIVE] = (phase == `ERF_PHASE_WAIT_BUF) || (phase == `ERF_PHASE_READING) ||
        (phase == `ERF_PHASE_DECODING) || (phase == `ERF_PHASE_FITTING) || (phase == `ERF_PHASE_CALIBRATING) ||
        (phase == `ERF_PHASE_WAIT_RAID) || raid_members;

    // budget checks of a grant, a packet rerun and the next stripe member
    kind[`ERF_DKIND_GRANT_FITS] = ({1'b0, reads_used} + {1'b0, grant_count}) <= {1'b0, budget};
    kind[`ERF_DKIND_RERUN_FITS] = ({1'b0, reads_used} + {1'b0, rec[`ERF_FREC_FULL]}) <= {1'b0, budget};
    kind[`ERF_DKIND_WALK_FITS] = ({1'b0, reads_used} + (other_planned ? 7'd2 : 7'd1)) <= {1'b0, budget};

    // whether the other landing buffer decodes
    kind[`ERF_DKIND_OTHER_DECODING] = (other_state == `ERF_RSTATE_DECODING);
  end

endmodule
