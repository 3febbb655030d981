// Rebuild steps of the decision stage: the RAID unit's answers and the reads and decodes of stripe members.
// Members land in two slots, one per landing buffer. The first two are read as a pair, and after that each slot asks
// for its next member as soon as its own member is folded or has failed, so one slot reads while the other decodes.
// A member that fails twice ends the job, and once the walk is empty the rebuilt page is decoded from the accumulator.
module erf_flow_decide_rebuild (
    is_grant,
    is_raid,
    is_read_done,
    is_decode,
    in_wait_buf,
    in_members,
    in_wait_raid,
    in_walk,
    walk_fits,
    other_decoding,
    ev_rd_status,
    ev_rd_slot,
    ev_dd_folded,
    ev_raid,
    grant_refused,
    rec,
    retry,
    retry_loaded,
    defaults,
    phase_next,
    decoded_next,
    raid_acc_next,
    raid_fill_next,
    raid_empty_next,
    raid_final_next,
    raid_slot0_next,
    raid_slot1_next,
    commands,
    requests
);

  `include "erf_defs.vh"
  `include "erf_flow_defs.vh"
  `include "erf_raid_defs.vh"
  `include "erf_flow_decide_defs.vh"

  localparam REC_W = `ERF_FREC_W;
  localparam MEMBER_W = `ERF_MEMBER_W;
  localparam SLOT_W = `ERF_RSLOT_W;

  input wire is_grant;
  input wire is_raid;
  input wire is_read_done;
  input wire is_decode;
  input wire in_wait_buf;
  input wire in_members;
  input wire in_wait_raid;
  input wire in_walk;
  input wire walk_fits;
  input wire other_decoding;
  input wire [`ERF_RDONE_W-1:0] ev_rd_status;
  input wire ev_rd_slot;
  input wire ev_dd_folded;
  // plane and page type of a member only address its retry state, which stage 1 reads
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [`ERF_FRAID_W-1:0] ev_raid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire grant_refused;
  input wire [REC_W-1:0] rec;
  input wire [`ERF_OFFSETS_W-1:0] retry;
  input wire retry_loaded;
  input wire [`ERF_DCMD_W-1:0] defaults;
  output wire [`ERF_PHASE_W-1:0] phase_next;
  output wire decoded_next;
  output wire raid_acc_next;
  output wire raid_fill_next;
  output wire raid_empty_next;
  output wire raid_final_next;
  output wire [SLOT_W-1:0] raid_slot0_next;
  output wire [SLOT_W-1:0] raid_slot1_next;
  output wire [`ERF_DCMD_W-1:0] commands;
  output wire [`ERF_DREQ_W-1:0] requests;

  // The piece passes on only the record fields it changes, so the rest of its working copy is unread.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [REC_W-1:0] rec_next;
  /* verilator lint_on UNUSEDSIGNAL */

  `include "erf_flow_decide_common.vh"

  assign phase_next = rec_next[`ERF_FREC_PHASE];
  assign decoded_next = rec_next[`ERF_FREC_DECODED];
  assign raid_acc_next = rec_next[`ERF_FREC_RAID_ACC];
  assign raid_fill_next = rec_next[`ERF_FREC_RAID_FILL];
  assign raid_empty_next = rec_next[`ERF_FREC_RAID_EMPTY];
  assign raid_final_next = rec_next[`ERF_FREC_RAID_FINAL];
  assign raid_slot0_next = rec_next[`ERF_FREC_RAID_SLOT0];
  assign raid_slot1_next = rec_next[`ERF_FREC_RAID_SLOT1];
  assign commands = `ERF_DCMD_FIELDS;
  assign requests = `ERF_DREQ_FIELDS;


  // landing slot of a read or decode result
  reg [SLOT_W-1:0] rd_slot;
  reg dd_which;

  // slot write-back into the working record
  task raid_put;
    input which;
    input [SLOT_W-1:0] slot;
    begin
      if (which) begin
        rec_next[`ERF_FREC_RAID_SLOT1] = slot;
      end else begin
        rec_next[`ERF_FREC_RAID_SLOT0] = slot;
      end
    end
  endtask

  // A rebuild lands its members in two slots, one per landing buffer. A slot asks the RAID unit for the next member
  // of the walk, or for its failed member again, and the phase stays in the walk until the answer is in.
  task raid_ask;
    input [`ERF_RC_W-1:0] kind;
    input which;
    input [MEMBER_W-1:0] index;
    begin
      raid_cmd = 1'b1;
      raid_kind = kind;
      raid_index = index;
      rec_next[`ERF_FREC_RAID_FILL] = which;
      rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_RAID_WALK;
    end
  endtask

  // Read group fields of the pending slots, both together when both wait. They are set whether or not the group
  // goes out, which keeps the refill decision off their path, since the issuer reads them only with the group.
  task raid_group;
    // a read takes only the state, channel, die and offsets of a slot
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SLOT_W-1:0] slot0;
    reg [SLOT_W-1:0] slot1;
    /* verilator lint_on UNUSEDSIGNAL */
    reg pend0;
    reg pend1;
    begin
      slot0 = rec_next[`ERF_FREC_RAID_SLOT0];
      slot1 = rec_next[`ERF_FREC_RAID_SLOT1];
      pend0 = (slot0[`ERF_RSLOT_STATE] == `ERF_RSTATE_PENDING);
      pend1 = (slot1[`ERF_RSLOT_STATE] == `ERF_RSTATE_PENDING);
      group_kind = `ERF_KIND_PAGE;
      group_fold = `ERF_FOLD_MEMBER;
      group_own_page = 1'b1;
      group_series = (pend0 && pend1) ? 2'd3 : 2'd0;
      group_first = pend0 ? 5'd0 : 5'd1;
      group_count = (pend0 && pend1) ? 5'd2 : 5'd1;
      group_offsets = pend0 ? slot0[`ERF_RSLOT_OFFSETS] : slot1[`ERF_RSLOT_OFFSETS];
      group_chan = pend0 ? slot0[`ERF_RSLOT_CHAN] : slot1[`ERF_RSLOT_CHAN];
      group_die = pend0 ? slot0[`ERF_RSLOT_DIE] : slot1[`ERF_RSLOT_DIE];
      group_buf = pend0 ? rec_next[`ERF_FREC_BUF] : rec_next[`ERF_FREC_NBUF];
      group_chan1 = slot1[`ERF_RSLOT_CHAN];
      group_die1 = slot1[`ERF_RSLOT_DIE];
      group_offsets1 = slot1[`ERF_RSLOT_OFFSETS];
      group_buf1 = rec_next[`ERF_FREC_NBUF];
    end
  endtask

  // reads of the pending slots go out
  task raid_post;
    reg [SLOT_W-1:0] slot0;
    reg [SLOT_W-1:0] slot1;
    begin
      slot0 = rec_next[`ERF_FREC_RAID_SLOT0];
      slot1 = rec_next[`ERF_FREC_RAID_SLOT1];
      read_group = 1'b1;
      if (slot0[`ERF_RSLOT_STATE] == `ERF_RSTATE_PENDING) begin
        slot0[`ERF_RSLOT_STATE] = `ERF_RSTATE_READING;
      end
      if (slot1[`ERF_RSLOT_STATE] == `ERF_RSTATE_PENDING) begin
        slot1[`ERF_RSLOT_STATE] = `ERF_RSTATE_READING;
      end
      rec_next[`ERF_FREC_RAID_SLOT0] = slot0;
      rec_next[`ERF_FREC_RAID_SLOT1] = slot1;
    end
  endtask

  // every surviving member is folded in, so the landing buffers go back and the accumulator is decoded
  task raid_rebuilt;
    begin
      drop_buffers;
      rec_next[`ERF_FREC_RAID_FINAL] = 1'b1;
      rec_next[`ERF_FREC_DECODED] = 1'b1;
      decode = 1'b1;
      decode_src_acc = 1'b1;
      decode_llr_sel = `ERF_LLR_RAID;
      decode_reads = 3'd1;
      decode_defect = 2'd0;
      decode_first = 1'b0;
      rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_DECODING;
    end
  endtask

  // hard decode of one landed member, checked and then folded by the decoder
  task raid_decode;
    input which;
    reg [SLOT_W-1:0] slot;
    begin
      slot = which ? rec_next[`ERF_FREC_RAID_SLOT1] : rec_next[`ERF_FREC_RAID_SLOT0];
      decode = 1'b1;
      decode_llr_sel = `ERF_LLR_HARD;
      decode_buf = which ? rec_next[`ERF_FREC_NBUF] : rec_next[`ERF_FREC_BUF];
      decode_nbuf = decode_buf;
      decode_reads = 3'd1;
      decode_first = 1'b0;
      decode_member = 1'b1;
      decode_parity = slot[`ERF_RSLOT_PARITY];
      decode_index = slot[`ERF_RSLOT_INDEX];
      decode_defect = 2'd0;
      decode_output = !slot[`ERF_RSLOT_PARITY];
      rec_next[`ERF_FREC_DECODED] = 1'b1;
      slot[`ERF_RSLOT_STATE] = `ERF_RSTATE_DECODING;
      raid_put(which, slot);
    end
  endtask

  // A member that fails a second time is lost, and the job ends on it once no member decode is out.
  task raid_failed;
    input which;
    reg [SLOT_W-1:0] slot;
    begin
      slot = which ? rec_next[`ERF_FREC_RAID_SLOT1] : rec_next[`ERF_FREC_RAID_SLOT0];
      slot[`ERF_RSLOT_STATE] = slot[`ERF_RSLOT_FAILED] ? `ERF_RSTATE_LOST : `ERF_RSTATE_FAILED;
      slot[`ERF_RSLOT_FAILED] = 1'b1;
      raid_put(which, slot);
    end
  endtask

  // a member on its second try, from its first failure until it is folded in or lost
  function retrying;
    input failed;
    input [`ERF_RSTATE_W-1:0] state;
    begin
      retrying = failed && (state != `ERF_RSTATE_DONE) && (state != `ERF_RSTATE_EMPTY);
    end
  endfunction

  // A free slot asks again as soon as its member is folded or has failed. It waits while the other slot has a read
  // out, because the read issuer holds one group per context and the budget check must see every read counted.
  // A failed member is asked for first, and no new member is walked while the other slot's member is on its second
  // try, so a rebuild that loses a member has read nothing past it that it did not already hold.
  // A pending member waits for the other slot's answer when that slot is free too, so the two go out as a pair.
  task raid_refill;
    reg [SLOT_W-1:0] slot0;
    reg [SLOT_W-1:0] slot1;
    reg walk_empty;
    reg reading0;
    reg reading1;
    reg free0;
    reg free1;
    begin
      slot0 = rec_next[`ERF_FREC_RAID_SLOT0];
      slot1 = rec_next[`ERF_FREC_RAID_SLOT1];
      walk_empty = rec_next[`ERF_FREC_RAID_EMPTY];

      // folded slots with nothing left to walk
      if (walk_empty && (slot0[`ERF_RSLOT_STATE] == `ERF_RSTATE_DONE)) begin
        slot0[`ERF_RSLOT_STATE] = `ERF_RSTATE_EMPTY;
      end
      if (walk_empty && (slot1[`ERF_RSLOT_STATE] == `ERF_RSTATE_DONE)) begin
        slot1[`ERF_RSLOT_STATE] = `ERF_RSTATE_EMPTY;
      end
      rec_next[`ERF_FREC_RAID_SLOT0] = slot0;
      rec_next[`ERF_FREC_RAID_SLOT1] = slot1;
      raid_group;

      reading0 = (slot0[`ERF_RSLOT_STATE] == `ERF_RSTATE_READING);
      reading1 = (slot1[`ERF_RSLOT_STATE] == `ERF_RSTATE_READING);
      free0 = (slot0[`ERF_RSLOT_STATE] == `ERF_RSTATE_DONE) ||
          ((slot0[`ERF_RSLOT_STATE] == `ERF_RSTATE_EMPTY) && !walk_empty);
      free1 = (slot1[`ERF_RSLOT_STATE] == `ERF_RSTATE_DONE) ||
          ((slot1[`ERF_RSLOT_STATE] == `ERF_RSTATE_EMPTY) && !walk_empty);

      if ((slot0[`ERF_RSLOT_STATE] == `ERF_RSTATE_FAILED) && !reading1) begin
        raid_ask(`ERF_RC_REPEAT, 1'b0, slot0[`ERF_RSLOT_INDEX]);
      end else if ((slot1[`ERF_RSLOT_STATE] == `ERF_RSTATE_FAILED) && !reading0) begin
        raid_ask(`ERF_RC_REPEAT, 1'b1, slot1[`ERF_RSLOT_INDEX]);
      end else if (free0 && !reading1 && !retrying(slot1[`ERF_RSLOT_FAILED], slot1[`ERF_RSLOT_STATE])) begin
        raid_ask(`ERF_RC_NEXT, 1'b0, {MEMBER_W{1'b0}});
      end else if (free1 && !reading0 && !retrying(slot0[`ERF_RSLOT_FAILED], slot0[`ERF_RSLOT_STATE])) begin
        raid_ask(`ERF_RC_NEXT, 1'b1, {MEMBER_W{1'b0}});
      end else if ((slot0[`ERF_RSLOT_STATE] == `ERF_RSTATE_PENDING) ||
                   (slot1[`ERF_RSLOT_STATE] == `ERF_RSTATE_PENDING)) begin
        raid_post;
      end else if ((slot0[`ERF_RSLOT_STATE] == `ERF_RSTATE_EMPTY) &&
                   (slot1[`ERF_RSLOT_STATE] == `ERF_RSTATE_EMPTY)) begin
        raid_rebuilt;
      end
    end
  endtask

  // After every rebuild event: end on a lost member, start the next member decode, then walk or read.
  // The context keeps at most one decode in the decoder's queue, and no walk starts while an answer is due.
  task raid_settle;
    reg [`ERF_RSTATE_W-1:0] state0;
    reg [`ERF_RSTATE_W-1:0] state1;
    begin
      state0 = rec_next[`ERF_FREC_RAID_STATE0];
      state1 = rec_next[`ERF_FREC_RAID_STATE1];
      if (!end_request && (((state0 == `ERF_RSTATE_LOST) && (state1 != `ERF_RSTATE_DECODING)) ||
                           ((state1 == `ERF_RSTATE_LOST) && (state0 != `ERF_RSTATE_DECODING)))) begin
        trace(`ERF_TRC_MEMBER_FAIL);
        end_job(`ERF_OUT_UNCORR, `ERF_RSN_RAID_MEMBER);
      end

      if (!end_request && (state0 != `ERF_RSTATE_LOST) && (state1 != `ERF_RSTATE_LOST)) begin
        if ((state0 != `ERF_RSTATE_DECODING) && (state1 != `ERF_RSTATE_DECODING)) begin
          if (state0 == `ERF_RSTATE_READ_IN) begin
            raid_decode(1'b0);
          end else if (state1 == `ERF_RSTATE_READ_IN) begin
            raid_decode(1'b1);
          end
        end

        if (rec_next[`ERF_FREC_PHASE] != `ERF_PHASE_RAID_WALK) begin
          rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_RAID_ROUND;
          raid_refill;
        end
      end
    end
  endtask

  // a RAID unit answer: the rebuild's accumulator or a refusal, or the member for a slot
  task raid_event;
    input [`ERF_FRAID_W-1:`ERF_FRAID_PARITY] answer;
    input waiting;
    input walking;
    input member_allowed;
    input other_busy;
    input offsets_loaded;
    input [`ERF_OFFSETS_W-1:0] offsets;
    reg which;
    reg [SLOT_W-1:0] slot;
    begin
      which = rec_next[`ERF_FREC_RAID_FILL];
      slot  = which ? rec_next[`ERF_FREC_RAID_SLOT1] : rec_next[`ERF_FREC_RAID_SLOT0];
      if (!answer[`ERF_FRAID_MEMBER]) begin
        if (waiting) begin
          case (answer[`ERF_FRAID_ANSWER])
            `ERF_RA_READY: begin
              rec_next[`ERF_FREC_RAID_ACC] = answer[`ERF_FRAID_ACC];
              ask_buffers(1'b1, 1'b0);
            end
            `ERF_RA_BUDGET: begin
              trace(`ERF_TRC_BUDGET);
              end_job(`ERF_OUT_UNCORR, `ERF_RSN_BUDGET);
            end
            `ERF_RA_NOT_IN_GROUP: begin
              bad_job = 1'b1;
              end_job(`ERF_OUT_BAD_JOB, `ERF_RSN_NOT_IN_GROUP);
            end
            default: begin
              trace(`ERF_TRC_MEMBER_FAIL);
              end_job(`ERF_OUT_UNCORR, `ERF_RSN_RAID_MEMBER);
            end
          endcase
        end
      end else if (walking) begin
        if (answer[`ERF_FRAID_NONE]) begin
          rec_next[`ERF_FREC_RAID_EMPTY] = 1'b1;
          slot[`ERF_RSLOT_STATE] = `ERF_RSTATE_EMPTY;
        end else if (!member_allowed) begin
          // End the job here when no member decode is out, rather than through the settle step, to keep the
          // budget compare off the longer path into the generation update.
          if (other_busy) begin
            slot[`ERF_RSLOT_STATE]  = `ERF_RSTATE_LOST;
            slot[`ERF_RSLOT_FAILED] = 1'b1;
          end else begin
            trace(`ERF_TRC_MEMBER_FAIL);
            end_job(`ERF_OUT_UNCORR, `ERF_RSN_RAID_MEMBER);
          end
        end else begin
          slot[`ERF_RSLOT_FAILED] = (slot[`ERF_RSLOT_STATE] == `ERF_RSTATE_FAILED);
          slot[`ERF_RSLOT_STATE] = `ERF_RSTATE_PENDING;
          slot[`ERF_RSLOT_INDEX] = answer[`ERF_FRAID_INDEX];
          slot[`ERF_RSLOT_CHAN] = answer[`ERF_FRAID_CHAN];
          slot[`ERF_RSLOT_DIE] = answer[`ERF_FRAID_DIE];
          slot[`ERF_RSLOT_PARITY] = answer[`ERF_FRAID_PARITY];
          slot[`ERF_RSLOT_OFFSETS] = offsets_loaded ? offsets : {`ERF_OFFSETS_W{1'b0}};
          buf_setup = 1'b1;
          setup_buf = which ? rec_next[`ERF_FREC_NBUF] : rec_next[`ERF_FREC_BUF];
          setup_clear = 1'b1;
        end
        raid_put(which, slot);
        rec_next[`ERF_FREC_PHASE] = `ERF_PHASE_RAID_ROUND;
        raid_settle;
      end
    end
  endtask

  always @* begin
    clear_commands(rec, defaults);
    rd_slot  = rec[`ERF_FREC_RAID_SLOT0];
    dd_which = 1'b0;

    if (is_grant) begin
      if (in_wait_buf) begin
        if (!grant_refused) begin
          rec_next[`ERF_FREC_RAID_EMPTY] = 1'b0;
          rec_next[`ERF_FREC_RAID_SLOT0] = {SLOT_W{1'b0}};
          rec_next[`ERF_FREC_RAID_SLOT1] = {SLOT_W{1'b0}};
          raid_settle;
        end
      end
    end else if (is_raid) begin
      raid_event(ev_raid[`ERF_FRAID_W-1:`ERF_FRAID_PARITY], in_wait_raid, in_walk, walk_fits, other_decoding,
                 retry_loaded, retry);
    end else if (is_read_done) begin
      if (in_members) begin
        rd_slot = ev_rd_slot ? rec[`ERF_FREC_RAID_SLOT1] : rec[`ERF_FREC_RAID_SLOT0];
        if (rd_slot[`ERF_RSLOT_STATE] == `ERF_RSTATE_READING) begin
          if (ev_rd_status == `ERF_RDONE_OK) begin
            rd_slot[`ERF_RSLOT_STATE] = `ERF_RSTATE_READ_IN;
            raid_put(ev_rd_slot, rd_slot);
          end else begin
            raid_failed(ev_rd_slot);
          end
          raid_settle;
        end
      end
    end else if (is_decode) begin
      if (in_members) begin
        rd_slot  = rec[`ERF_FREC_RAID_SLOT0];
        dd_which = (rd_slot[`ERF_RSLOT_STATE] != `ERF_RSTATE_DECODING);
        rd_slot  = dd_which ? rec[`ERF_FREC_RAID_SLOT1] : rec[`ERF_FREC_RAID_SLOT0];
        if (ev_dd_folded) begin
          rd_slot[`ERF_RSLOT_STATE] = `ERF_RSTATE_DONE;
          raid_put(dd_which, rd_slot);
        end else begin
          raid_failed(dd_which);
        end
        raid_settle;
      end
    end
  end

endmodule
