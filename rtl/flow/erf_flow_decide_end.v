// Job end of the decision stage: budget cuts, write results, deadlines and aborts, and the completion record.
// Every ending sets the outcome and reason in the record, and the completion event that follows pushes the record
// built from it. Events of other kinds leave the record and the commands as they are.
module erf_flow_decide_end (
    is_budget_cut,
    is_write_done,
    is_kill,
    is_completion,
    in_writing,
    in_active,
    ev_wr_ok,
    ev_kill_abort,
    rec,
    reads_used,
    retry_loaded,
    defaults,
    retry_write_next,
    cpl_push_next,
    cpl_done_next,
    requests,
    cpl_record
);

  `include "erf_defs.vh"
  `include "erf_flow_defs.vh"
  `include "erf_raid_defs.vh"
  `include "erf_flow_decide_defs.vh"

  localparam REC_W = `ERF_FREC_W;

  input wire is_budget_cut;
  input wire is_write_done;
  input wire is_kill;
  input wire is_completion;
  input wire in_writing;
  input wire in_active;
  input wire ev_wr_ok;
  input wire ev_kill_abort;
  input wire [REC_W-1:0] rec;
  input wire [`ERF_BUDGET_W-1:0] reads_used;
  input wire retry_loaded;
  input wire [`ERF_DCMD_W-1:0] defaults;
  output wire retry_write_next;
  output wire cpl_push_next;
  output wire cpl_done_next;
  output wire [`ERF_DREQ_W-1:0] requests;
  output reg [255:0] cpl_record;

  // Every ending goes through the exits, so the piece changes no record field itself and passes on only its own
  // commands. Its copy of the record stays equal to the record and only feeds the completion record.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [REC_W-1:0] rec_next;
  `include "erf_flow_decide_common.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  assign retry_write_next = retry_write;
  assign cpl_push_next = cpl_push;
  assign cpl_done_next = act_cpl_done;
  assign requests = `ERF_DREQ_FIELDS;

  always @* begin
    clear_commands(rec, defaults);

    if (is_budget_cut) begin
      trace(`ERF_TRC_BUDGET);
      end_job(`ERF_OUT_UNCORR, `ERF_RSN_BUDGET);
    end else if (is_write_done) begin
      if (in_writing) begin
        if (ev_wr_ok && rec[`ERF_FREC_RAID_FINAL]) begin
          end_job(`ERF_OUT_REBUILT, `ERF_RSN_NONE);
        end else if (ev_wr_ok) begin
          retry_write = retry_loaded;
          end_job(`ERF_OUT_CORRECTED, `ERF_RSN_NONE);
        end else begin
          end_job(`ERF_OUT_DRAM_ERROR, `ERF_RSN_NONE);
        end
      end
    end else if (is_kill) begin
      if (in_active) begin
        trace(`ERF_TRC_ABANDONED);
      end
      end_job(ev_kill_abort ? `ERF_OUT_ABORTED : `ERF_OUT_TIMEOUT, `ERF_RSN_NONE);
    end else if (is_completion) begin
      cpl_push = 1'b1;
      act_cpl_done = 1'b1;
    end
  end

  // completion record, beat 0 in bits 63:0
  always @* begin
    cpl_record = 256'd0;
    cpl_record[`ERF_CPL_TAG] = rec_next[`ERF_FREC_TAG];
    cpl_record[`ERF_CPL_OUTCOME] = rec_next[`ERF_FREC_OUTCOME];
    cpl_record[`ERF_CPL_REASON] = rec_next[`ERF_FREC_REASON];
    cpl_record[`ERF_CPL_READS] = rec_next[`ERF_FREC_STARTED] ? reads_used : {`ERF_BUDGET_W{1'b0}};
    cpl_record[`ERF_CPL_ITERS] = rec_next[`ERF_FREC_ITERS];
    cpl_record[`ERF_CPL_WEIGHT_VALID] = rec_next[`ERF_FREC_WEIGHT_VALID];
    cpl_record[`ERF_CPL_STEPS] = rec_next[`ERF_FREC_STEPS];
    cpl_record[`ERF_CPL_WEIGHT] = rec_next[`ERF_FREC_WEIGHT];
    cpl_record[64+:64] = {rec_next[`ERF_FREC_CNT10], rec_next[`ERF_FREC_CNT01], rec_next[`ERF_FREC_ACCEPT]};
    cpl_record[128+:64] = {
      8'd0,
      rec_next[`ERF_FREC_TRACE_COUNT],
      rec_next[`ERF_FREC_DECODES],
      4'd0,
      rec_next[`ERF_FREC_LAST_STEP],
      rec_next[`ERF_FREC_OFFSETS]
    };
    cpl_record[192+:64] = rec_next[`ERF_FREC_TRACE];
  end

endmodule
