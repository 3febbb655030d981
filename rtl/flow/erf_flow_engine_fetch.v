// Stages 1 and 2 of the step engine: table reads, table values and the step's read plan.
// Stage 1 reads the context record, the program RAM for job and step events and the retry-state RAM for jobs and
// stripe members. Stage 2 takes the RAM data, checks the step word, plans the step's reads, finds the program's first
// RAID step, picks the context's read count and decodes the event's kind, and registers all of it for the decision
// stage. It also drops a budget cut that finds no running job with reads out.
module erf_flow_engine_fetch (
    clk,
    rst,
    ev_valid,
    ev_type,
    ev_ctx,
    ev_gen,
    ev_ghost,
    ev_job,
    ev_step_prog,
    ev_step_index,
    ev_raid,
    ev_payload,
    raid_steps,
    prog_rd_en,
    prog_rd_addr,
    prog_rd_data,
    oset_index,
    oset_data,
    retry_rd_en,
    retry_rd_addr,
    retry_rd_data,
    reads_used,
    ctx_running,
    p4_valid,
    p4_rec_write,
    p4_ctx,
    p4_rec,
    p2_valid,
    p2_type,
    p3_valid,
    p3_type,
    p3_kind,
    p3_ctx,
    p3_gen,
    p3_gen_stepped,
    p3_ghost,
    p3_payload,
    p3_rec,
    p3_step_word,
    p3_step_ok,
    p3_oset,
    p3_retry,
    p3_used,
    p3_plan_extend,
    p3_plan_count,
    p3_plan_full,
    p3_plan_mask,
    p3_raid_valid,
    p3_raid_index
);

  `include "erf_defs.vh"
  `include "erf_flow_defs.vh"
  `include "erf_flow_decide_defs.vh"

  parameter CONTEXTS = 32;
  parameter SOFT_BITS = 3;
  parameter PAY_W = 1;

  localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam G = `ERF_GEN_W;
  localparam REC_W = `ERF_FREC_W;
  localparam PROG_ADDR_W = `ERF_PROG_W + `ERF_STEP_W;
  localparam OSET_ADDR_W = `ERF_OSET_W + `ERF_PTYPE_W;
  localparam PROG_WORDS = `ERF_PROGRAMS * `ERF_STEPS;

  input wire clk;
  input wire rst;
  input wire ev_valid;
  input wire [`ERF_EV_W-1:0] ev_type;
  input wire [CTX_W-1:0] ev_ctx;
  input wire [G-1:0] ev_gen;
  input wire ev_ghost;
  // only the fields that address the tables are read here, and the whole event travels in the payload
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [`ERF_FJOB_W-1:0] ev_job;
  input wire [`ERF_FRAID_W-1:0] ev_raid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [`ERF_PROG_W-1:0] ev_step_prog;
  input wire [`ERF_STEP_W-1:0] ev_step_index;
  input wire [PAY_W-1:0] ev_payload;
  input wire [PROG_WORDS-1:0] raid_steps;
  output wire prog_rd_en;
  output wire [PROG_ADDR_W-1:0] prog_rd_addr;
  input wire [63:0] prog_rd_data;
  output wire [OSET_ADDR_W-1:0] oset_index;
  input wire [`ERF_OFFSETS_W-1:0] oset_data;
  output wire retry_rd_en;
  output wire [`ERF_RETRY_IDX_W-1:0] retry_rd_addr;
  input wire [`ERF_OFFSETS_W-1:0] retry_rd_data;
  input wire [CONTEXTS*`ERF_BUDGET_W-1:0] reads_used;
  input wire [CONTEXTS-1:0] ctx_running;
  input wire p4_valid;
  input wire p4_rec_write;
  input wire [CTX_W-1:0] p4_ctx;
  input wire [REC_W-1:0] p4_rec;
  output reg p2_valid;
  output reg [`ERF_EV_W-1:0] p2_type;
  output reg p3_valid;
  output reg [`ERF_EV_W-1:0] p3_type;
  output reg [`ERF_DKIND_W-1:0] p3_kind;
  output reg [CTX_W-1:0] p3_ctx;
  output reg [G-1:0] p3_gen;
  output reg [G-1:0] p3_gen_stepped;
  output reg p3_ghost;
  output reg [PAY_W-1:0] p3_payload;
  output reg [REC_W-1:0] p3_rec;
  output reg [63:0] p3_step_word;
  output reg p3_step_ok;
  output reg [`ERF_OFFSETS_W-1:0] p3_oset;
  output reg [`ERF_OFFSETS_W-1:0] p3_retry;
  output reg [`ERF_BUDGET_W-1:0] p3_used;
  output reg p3_plan_extend;
  output reg [5:0] p3_plan_count;
  output reg [5:0] p3_plan_full;
  output reg [3:0] p3_plan_mask;
  output reg p3_raid_valid;
  output reg [`ERF_STEP_W-1:0] p3_raid_index;

  // stage 1, table reads
  wire ev_job_good = (ev_type == `ERF_EV_JOB) && !ev_job[`ERF_FJOB_BAD];
  wire ev_step = (ev_type == `ERF_EV_STEP);
  wire ev_needs_record = !ev_ghost && (ev_type != `ERF_EV_JOB);
  wire ev_member = (ev_type == `ERF_EV_RAID) && ev_raid[`ERF_FRAID_MEMBER] && !ev_raid[`ERF_FRAID_NONE];

  assign prog_rd_en = !rst && ev_valid && (ev_job_good || ev_step);
  assign prog_rd_addr = ev_step ? {ev_step_prog, ev_step_index} : {ev_job[`ERF_FJOB_PROG], {`ERF_STEP_W{1'b0}}};
  // a stripe member reads at the retry state of its own die
  assign retry_rd_en = !rst && ev_valid && (ev_job_good || ev_member);
  assign retry_rd_addr = ev_member ? {
    ev_raid[`ERF_FRAID_CHAN], ev_raid[`ERF_FRAID_DIE], ev_raid[`ERF_FRAID_PLANE], ev_raid[`ERF_FRAID_PTYPE]
  } : {
    ev_job[`ERF_FJOB_CHAN], ev_job[`ERF_FJOB_DIE], ev_job[`ERF_FJOB_PLANE], ev_job[`ERF_FJOB_PTYPE]
  };

  wire [REC_W-1:0] rec_rd_data;

  erf_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH(REC_W)
  ) u_records (
      .clk    (clk),
      .rd_en  (!rst && ev_valid && ev_needs_record),
      .rd_addr(ev_ctx),
      .rd_data(rec_rd_data),
      .wr_en  (!rst && p4_valid && p4_rec_write),
      .wr_addr(p4_ctx),
      .wr_data(p4_rec)
  );

  reg [CTX_W-1:0] p2_ctx;
  reg p2_ghost;
  reg [`ERF_PTYPE_W-1:0] p2_job_ptype;
  reg [`ERF_WL_W-1:0] p2_job_wl;
  reg [`ERF_PROG_W-1:0] p2_job_prog;
  reg [G-1:0] p2_gen;
  reg [PAY_W-1:0] p2_payload;

  always @(posedge clk) begin
    if (rst) begin
      p2_valid <= 1'b0;
    end else begin
      p2_valid <= ev_valid;
    end
    p2_type <= ev_type;
    p2_ctx <= ev_ctx;
    p2_gen <= ev_gen;
    p2_ghost <= ev_ghost;
    p2_payload <= ev_payload;
    p2_job_ptype <= ev_job[`ERF_FJOB_PTYPE];
    p2_job_wl <= ev_job[`ERF_FJOB_WL];
    p2_job_prog <= ev_job[`ERF_FJOB_PROG];
  end

  // stage 2, table values
  wire [`ERF_PTYPE_W-1:0] p2_ptype = (p2_type == `ERF_EV_JOB) ? p2_job_ptype : rec_rd_data[`ERF_FREC_PTYPE];
  wire step_low_ok;
  wire step_high_ok;

  assign oset_index = {prog_rd_data[`ERF_STEP_OSET], p2_ptype};

  erf_flow_step_check #(
      .SOFT_BITS(SOFT_BITS)
  ) u_step_check (
      .step_word(prog_rd_data),
      .low_ok   (step_low_ok),
      .high_ok  (step_high_ok)
  );

  // read plan of a starting step; a new job holds no buffer
  wire p2_job = (p2_type == `ERF_EV_JOB);
  wire plan_extend;
  wire [5:0] plan_count;
  wire [5:0] plan_full;
  wire [3:0] plan_mask;

  erf_flow_step_plan u_step_plan (
      .step_word (prog_rd_data),
      .held_reads(p2_job ? 3'd0 : rec_rd_data[`ERF_FREC_HELD_READS]),
      .held_delta(rec_rd_data[`ERF_FREC_HELD_DELTA]),
      .center    (rec_rd_data[`ERF_FREC_CENTER]),
      .offsets   (rec_rd_data[`ERF_FREC_OFFSETS]),
      .ptype     (p2_ptype),
      .wl        (p2_job ? p2_job_wl : rec_rd_data[`ERF_FREC_WL]),
      .extend    (plan_extend),
      .count     (plan_count),
      .full      (plan_full),
      .sweep_mask(plan_mask)
  );

  // first RAID step of the job's program, for a dead-die escalation
  wire [`ERF_PROG_W-1:0] p2_prog = p2_job ? p2_job_prog : rec_rd_data[`ERF_FREC_PROG];
  wire [`ERF_STEPS-1:0] p2_raid_steps = raid_steps[{p2_prog, {`ERF_STEP_W{1'b0}}}+:`ERF_STEPS];
  reg [`ERF_STEP_W-1:0] p2_raid_index;
  integer r;

  always @* begin
    p2_raid_index = {`ERF_STEP_W{1'b0}};
    for (r = `ERF_STEPS - 1; r >= 0; r = r - 1) begin
      if (p2_raid_steps[r]) begin
        p2_raid_index = r[`ERF_STEP_W-1:0];
      end
    end
  end

  wire [`ERF_BUDGET_W-1:0] p2_used;

  erf_ctx_sel #(
      .COUNT(CONTEXTS),
      .WIDTH(`ERF_BUDGET_W)
  ) u_p2_used (
      .index (p2_ctx),
      .fields(reads_used),
      .field (p2_used)
  );

  // budget cut check
  // A cut with the current generation ends the job only while the job runs and its step has reads out. Any other
  // cut goes on as an event that changes nothing. The test reads registered state only, so it stays off the event
  // selection and the decision stage.
  wire p2_running;

  erf_ctx_sel #(
      .COUNT(CONTEXTS),
      .WIDTH(1)
  ) u_p2_running (
      .index (p2_ctx),
      .fields(ctx_running),
      .field (p2_running)
  );

  wire [`ERF_PHASE_W-1:0] p2_phase = rec_rd_data[`ERF_FREC_PHASE];
  wire p2_reads_out = (p2_phase == `ERF_PHASE_READING) || (p2_phase == `ERF_PHASE_RAID_ROUND);
  wire p2_cut_dropped = (p2_type == `ERF_EV_BUDGET_CUT) && !(p2_running && p2_reads_out);
  wire [`ERF_EV_W-1:0] p2_type_kept = p2_cut_dropped ? `ERF_EV_NONE : p2_type;

  // event kind for the decision stage
  // The piece selects and event tests of stage 3 fan out to hundreds of record and command bits, so we decode them
  // here from the same event, record and read count that stage 3 receives.
  wire [`ERF_DKIND_W-1:0] p2_kind;

  erf_flow_decide_kind u_kind (
      .ev_type   (p2_type_kept),
      .ev_ghost  (p2_ghost),
      .rec       (rec_rd_data),
      .reads_used(p2_used),
      .kind      (p2_kind)
  );

  always @(posedge clk) begin
    if (rst) begin
      p3_valid <= 1'b0;
    end else begin
      p3_valid <= p2_valid;
    end
    p3_type <= p2_type_kept;
    p3_kind <= p2_kind;
    p3_ctx <= p2_ctx;
    p3_gen <= p2_gen;
    p3_gen_stepped <= p2_gen + {{(G - 1) {1'b0}}, 1'b1};
    p3_ghost <= p2_ghost;
    p3_payload <= p2_payload;
    p3_rec <= rec_rd_data;
    p3_step_word <= prog_rd_data;
    p3_step_ok <= step_low_ok && step_high_ok;
    p3_oset <= oset_data;
    p3_retry <= retry_rd_data;
    p3_used <= p2_used;
    p3_plan_extend <= plan_extend;
    p3_plan_count <= plan_count;
    p3_plan_full <= plan_full;
    p3_plan_mask <= plan_mask;
    p3_raid_valid <= |p2_raid_steps;
    p3_raid_index <= p2_raid_index;
  end

endmodule
