// Decode results of the decision stage, with the calibration and bias results around them.
// A good decode goes to the writer, a failed one asks the calibration for a bias and then takes the step's failure
// target, and a first syndrome weight past the threshold escalates to RAID. The rebuilt page of a RAID step ends here
// too, and its accumulator goes back to the RAID unit whatever the result.
module erf_flow_decide_result (
    is_llr,
    is_decode,
    is_bias,
    in_calibrating,
    in_decoding,
    in_biasing,
    ev_ghost,
    ev_dd_converged,
    ev_dd_crc_ok,
    ev_dd_early,
    ev_dd_slot,
    ev_bias_offsets,
    rec,
    defaults,
    phase_next,
    offsets_next,
    slot_next,
    tally_valid_next,
    cal_valid_next,
    raid_final_next,
    write_next,
    write_pending_next,
    raid_release_next,
    bias_next,
    requests
);

  `include "erf_defs.vh"
  `include "erf_flow_defs.vh"
  `include "erf_raid_defs.vh"
  `include "erf_flow_decide_defs.vh"

  localparam REC_W = `ERF_FREC_W;

  input wire is_llr;
  input wire is_decode;
  input wire is_bias;
  input wire in_calibrating;
  input wire in_decoding;
  input wire in_biasing;
  input wire ev_ghost;
  input wire ev_dd_converged;
  input wire ev_dd_crc_ok;
  input wire ev_dd_early;
  input wire ev_dd_slot;
  input wire [`ERF_OFFSETS_W-1:0] ev_bias_offsets;
  input wire [REC_W-1:0] rec;
  input wire [`ERF_DCMD_W-1:0] defaults;
  output wire [`ERF_PHASE_W-1:0] phase_next;
  output wire [`ERF_OFFSETS_W-1:0] offsets_next;
  output wire slot_next;
  output wire tally_valid_next;
  output wire cal_valid_next;
  output wire raid_final_next;
  output wire write_next;
  output wire write_pending_next;
  output wire raid_release_next;
  output wire bias_next;
  output wire [`ERF_DREQ_W-1:0] requests;

  // The piece passes on only the record fields and commands it changes, so the rest of its working copies is unread.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [REC_W-1:0] rec_next;
  `include "erf_flow_decide_common.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  assign phase_next = rec_next[`ERF_FREC_PHASE];
  assign offsets_next = rec_next[`ERF_FREC_OFFSETS];
  assign slot_next = rec_next[`ERF_FREC_SLOT];
  assign tally_valid_next = rec_next[`ERF_FREC_TALLY_VALID];
  assign cal_valid_next = rec_next[`ERF_FREC_CAL_VALID];
  assign raid_final_next = rec_next[`ERF_FREC_RAID_FINAL];
  assign write_next = write;
  assign write_pending_next = act_write_pending;
  assign raid_release_next = raid_cmd;
  assign bias_next = bias;
  assign requests = `ERF_DREQ_FIELDS;


  // a corrected page goes to the writer from its output slot
  task write_page;
    input slot;
    begin
      trace(`ERF_TRC_DECODE_OK);
      rec_next[`ERF_FREC_SLOT] = slot;
      rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_WRITING;
      write = 1'b1;
      act_write_pending = 1'b1;
    end
  endtask

  always @* begin
    clear_commands(rec, defaults);

    if (is_llr) begin
      if (in_calibrating) begin
        trace(`ERF_TRC_CAL_OK);
        rec_next[`ERF_FREC_CAL_VALID] = 1'b1;
        start_decode(`ERF_LLR_CAL, rec[`ERF_FREC_TALLY_NEIGHBOR]);
      end
    end else if (is_decode) begin
      if (ev_ghost) begin
        write = 1'b1;
      end else if (in_decoding) begin
        rec_next[`ERF_FREC_TALLY_VALID] = 1'b1;
        if (rec[`ERF_FREC_RAID_FINAL]) begin
          // rebuilt page
          rec_next[`ERF_FREC_TALLY_VALID] = 1'b0;
          raid_cmd = 1'b1;
          raid_kind = `ERF_RC_RELEASE;
          if (ev_dd_converged && ev_dd_crc_ok) begin
            write_page(ev_dd_slot);
          end else begin
            trace(ev_dd_converged ? `ERF_TRC_CRC_FAIL : `ERF_TRC_DECODE_FAIL);
            rec_next[`ERF_FREC_RAID_FINAL] = 1'b0;
            take_target(rec[`ERF_FREC_FAIL_TGT]);
          end
        end else if (ev_dd_early) begin
          trace(`ERF_TRC_EARLY_RAID);
          escalate;
        end else if (ev_dd_converged && ev_dd_crc_ok) begin
          write_page(ev_dd_slot);
        end else begin
          trace(ev_dd_converged ? `ERF_TRC_CRC_FAIL : `ERF_TRC_DECODE_FAIL);
          rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_BIASING;
          bias = 1'b1;
        end
      end
    end else if (is_bias) begin
      if (in_biasing) begin
        rec_next[`ERF_FREC_OFFSETS] = ev_bias_offsets;
        take_target(rec[`ERF_FREC_FAIL_TGT]);
      end
    end
  end

endmodule
