// Job intake of the flow sequencer.
// Beats are collected into a job, checked against the bad-job rules in the order the specification gives, and
// queued for the step engine together with the free context picked for it. A job that lacks TLAST on its third beat
// is queued as bad and the beats up to the next TLAST are thrown away.
module erf_flow_intake (
    clk,
    rst,
    s_job_tvalid,
    s_job_tready,
    s_job_tlast,
    s_job_tdata,
    ctrl_enable,
    table_valid,
    cycle_count,
    ctx_alloc,
    accept_valid,
    accept_ctx,
    accept_tag,
    deadline_valid,
    deadline_ctx,
    deadline_cycle,
    job_valid,
    job_ready,
    job_ctx,
    job_data,
    intake_idle
);

  `include "erf_defs.vh"
  `include "erf_flow_defs.vh"

  parameter CIRC = 256;
  parameter CONTEXTS = 32;

  localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam PAGE_LOG2 = 4 + $clog2(CIRC);
  localparam HOLD_DEPTH = 2;
  localparam HOLD_W = CTX_W + `ERF_FJOB_W;

  localparam [1:0] BEAT_0 = 2'd0;
  localparam [1:0] BEAT_1 = 2'd1;
  localparam [1:0] BEAT_2 = 2'd2;

  input wire clk;
  input wire rst;
  input wire s_job_tvalid;
  output wire s_job_tready;
  input wire s_job_tlast;
  input wire [63:0] s_job_tdata;
  input wire ctrl_enable;
  // retry-state and stripe-map bits do not gate acceptance
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [7:0] table_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [31:0] cycle_count;
  input wire [CONTEXTS-1:0] ctx_alloc;
  output wire accept_valid;
  output wire [CTX_W-1:0] accept_ctx;
  output wire [`ERF_JOB_TAG_W-1:0] accept_tag;
  output wire deadline_valid;
  output wire [CTX_W-1:0] deadline_ctx;
  output wire [31:0] deadline_cycle;
  output wire job_valid;
  input wire job_ready;
  output wire [CTX_W-1:0] job_ctx;
  output wire [`ERF_FJOB_W-1:0] job_data;
  output wire intake_idle;

  reg [1:0] beat_reg;
  reg discard_reg;
  reg [63:0] beat0_reg;
  reg [63:0] beat1_reg;
  reg free_any_reg;
  reg [CTX_W-1:0] free_ctx_reg;
  reg [31:0] deadline_field_reg;
  (* keep *) reg [31:0] cycle_ahead_reg;
  reg deadline_valid_reg;
  reg [CTX_W-1:0] deadline_ctx_reg;
  reg [31:0] deadline_cycle_reg;

  reg [63:0] word0;
  reg [63:0] word1;
  reg [63:0] word2;
  reg job_end;
  reg [`ERF_REASON_W-1:0] reason;
  reg bad;
  reg [`ERF_FJOB_W-1:0] job_word;
  reg [CONTEXTS-1:0] alloc_accepted;
  reg [CTX_W-1:0] free_ctx_held;
  reg [CTX_W-1:0] free_ctx_accepted;
  reg [CTX_W-1:0] free_ctx_next;
  reg free_any_next;
  integer i;

  wire hold_ready;
  wire [HOLD_W-1:0] hold_data;
  wire [$clog2(HOLD_DEPTH+1)-1:0] hold_count;

  assign s_job_tready = !rst && (discard_reg || (free_any_reg && hold_ready));

  wire beat_fire = s_job_tvalid && s_job_tready;
  wire job_fire = beat_fire && !discard_reg && job_end;

  // job words with the beats seen so far
  always @* begin
    word0   = (beat_reg == BEAT_0) ? s_job_tdata : beat0_reg;
    word1   = (beat_reg == BEAT_1) ? s_job_tdata : ((beat_reg == BEAT_2) ? beat1_reg : 64'd0);
    word2   = (beat_reg == BEAT_2) ? s_job_tdata : 64'd0;
    job_end = s_job_tlast || (beat_reg == BEAT_2);
  end

  // bad-job rules in order
  wire tlast_bad = (beat_reg != BEAT_2) || !s_job_tlast;
  wire defect_named = (word1[`ERF_JOB_DEFECT] == 2'd1) || (word1[`ERF_JOB_DEFECT] == 2'd2);
  wire unloaded = !ctrl_enable || !(&table_valid[4:0]) || (defect_named && !table_valid[7]);
  wire reserved_set = word0[`ERF_JOB_RSVD0A] || word0[`ERF_JOB_RSVD0B] || word0[`ERF_JOB_RSVD0C] ||
      (|word0[`ERF_JOB_RSVD0D]) || (|word1[`ERF_JOB_RSVD1A]) || (|word1[`ERF_JOB_RSVD1B]) ||
      (|word2[`ERF_JOB_RSVD2]);
  wire field_bad = reserved_set || (word1[`ERF_JOB_BUDGET] == 6'd0) || (word1[`ERF_JOB_DEADLINE] == 32'd0) ||
      (word1[`ERF_JOB_DEFECT] == 2'd3);
  wire align_bad = |word2[PAGE_LOG2-1:0];

  always @* begin
    bad = 1'b1;
    if (tlast_bad) begin
      reason = `ERF_RSN_TLAST;
    end else if (unloaded) begin
      reason = `ERF_RSN_UNLOADED;
    end else if (field_bad) begin
      reason = `ERF_RSN_FIELD;
    end else if (align_bad) begin
      reason = `ERF_RSN_ALIGN;
    end else begin
      reason = `ERF_RSN_NONE;
      bad = 1'b0;
    end
  end

  always @* begin
    job_word = {`ERF_FJOB_W{1'b0}};
    job_word[`ERF_FJOB_TAG] = word0[`ERF_JOB_TAG];
    job_word[`ERF_FJOB_ACCEPT] = cycle_count;
    job_word[`ERF_FJOB_BAD] = bad;
    job_word[`ERF_FJOB_REASON] = reason;
    if (!bad) begin
      job_word[`ERF_FJOB_PROG] = word0[`ERF_JOB_PROG];
      job_word[`ERF_FJOB_CHAN] = word0[`ERF_JOB_CHAN];
      job_word[`ERF_FJOB_DIE] = word0[`ERF_JOB_DIE];
      job_word[`ERF_FJOB_PLANE] = word0[`ERF_JOB_PLANE];
      job_word[`ERF_FJOB_PTYPE] = word0[`ERF_JOB_PTYPE];
      job_word[`ERF_FJOB_BLOCK] = word0[`ERF_JOB_BLOCK];
      job_word[`ERF_FJOB_WL] = word0[`ERF_JOB_WL];
      job_word[`ERF_FJOB_BUDGET] = word1[`ERF_JOB_BUDGET];
      job_word[`ERF_FJOB_DEFECT] = word1[`ERF_JOB_DEFECT];
      job_word[`ERF_FJOB_DRAM] = word2[`ERF_JOB_DRAM];
    end
  end

  // The deadline is summed from registers only. The field is cleared at the end of every job, so a job cut short by
  // TLAST gets no deadline, which is harmless because it completes as bad at once. The counter copy runs one ahead,
  // so it equals cycle_count in every cycle after reset, and keep stops synthesis from merging it into the counter.
  always @(posedge clk) begin
    if (rst) begin
      deadline_field_reg <= 32'd0;
    end else if (beat_fire && !discard_reg) begin
      if (job_end) begin
        deadline_field_reg <= 32'd0;
      end else if (beat_reg == BEAT_1) begin
        deadline_field_reg <= s_job_tdata[`ERF_JOB_DEADLINE];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cycle_ahead_reg <= 32'd0;
    end else begin
      cycle_ahead_reg <= cycle_count + 32'd1;
    end
  end

  assign accept_valid = job_fire;
  assign accept_ctx   = free_ctx_reg;
  assign accept_tag   = word0[`ERF_JOB_TAG];

  // absolute deadline
  // The sum is registered before it fans out to the contexts, so the deadline lands one cycle after acceptance. The
  // watch covers that cycle with its own compare of this register.
  always @(posedge clk) begin
    if (rst) begin
      deadline_valid_reg <= 1'b0;
    end else begin
      deadline_valid_reg <= job_fire;
    end
    deadline_ctx_reg   <= free_ctx_reg;
    deadline_cycle_reg <= cycle_ahead_reg + deadline_field_reg;
  end

  assign deadline_valid = deadline_valid_reg;
  assign deadline_ctx   = deadline_ctx_reg;
  assign deadline_cycle = deadline_cycle_reg;

  // beat counter and discard
  always @(posedge clk) begin
    if (rst) begin
      beat_reg <= BEAT_0;
      discard_reg <= 1'b0;
    end else if (beat_fire) begin
      if (discard_reg) begin
        discard_reg <= !s_job_tlast;
      end else if (job_end) begin
        beat_reg <= BEAT_0;
        discard_reg <= (beat_reg == BEAT_2) && !s_job_tlast;
      end else begin
        beat_reg <= beat_reg + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_fire && !discard_reg && (beat_reg == BEAT_0)) begin
      beat0_reg <= s_job_tdata;
    end
    if (beat_fire && !discard_reg && (beat_reg == BEAT_1)) begin
      beat1_reg <= s_job_tdata;
    end
  end

  // free context for the next job
  // The pick is taken from the allocation state after this cycle's acceptance, so two jobs accepted in
  // consecutive cycles never get the same context. Both picks are made ahead and the acceptance only chooses
  // between them, which keeps the job stream's handshake off the priority encoder.
  always @* begin
    alloc_accepted = ctx_alloc;
    alloc_accepted[free_ctx_reg] = 1'b1;
    free_ctx_held = {CTX_W{1'b0}};
    free_ctx_accepted = {CTX_W{1'b0}};
    for (i = CONTEXTS - 1; i >= 0; i = i - 1) begin
      if (!ctx_alloc[i]) begin
        free_ctx_held = i[CTX_W-1:0];
      end
      if (!alloc_accepted[i]) begin
        free_ctx_accepted = i[CTX_W-1:0];
      end
    end
    free_any_next = job_fire ? !(&alloc_accepted) : !(&ctx_alloc);
    free_ctx_next = job_fire ? free_ctx_accepted : free_ctx_held;
  end

  always @(posedge clk) begin
    if (rst) begin
      free_any_reg <= 1'b1;
      free_ctx_reg <= {CTX_W{1'b0}};
    end else begin
      free_any_reg <= free_any_next;
      free_ctx_reg <= free_ctx_next;
    end
  end

  // jobs waiting for the engine
  erf_fifo #(
      .WIDTH(HOLD_W),
      .DEPTH(HOLD_DEPTH)
  ) u_hold (
      .clk    (clk),
      .rst    (rst),
      .s_valid(job_fire),
      .s_ready(hold_ready),
      .s_data ({free_ctx_reg, job_word}),
      .m_valid(job_valid),
      .m_ready(job_ready),
      .m_data (hold_data),
      .count  (hold_count)
  );

  assign job_ctx = hold_data[HOLD_W-1-:CTX_W];
  assign job_data = hold_data[`ERF_FJOB_W-1:0];
  assign intake_idle = (beat_reg == BEAT_0) && !discard_reg && (hold_count == 0);

endmodule
