// Deadlines, abort by tag and the commit handshake of the flow sequencer.
// Every context keeps its job tag and absolute deadline in flops. All of them are compared with the cycle counter and
// with an abort tag in parallel, and the first hit is recorded as the kill cause until the engine ends the job. A
// commit request is refused while a kill is recorded or hits in that cycle, and a granted commit blocks later kills.
module erf_flow_watch (
    clk,
    rst,
    cycle_count,
    abort_valid,
    abort_tag,
    accept_valid,
    accept_ctx,
    accept_tag,
    deadline_valid,
    deadline_ctx,
    deadline_cycle,
    ctx_live,
    write_pending,
    ctx_gen,
    commit_req,
    commit_ctx,
    commit_gen,
    commit_ack,
    commit_ok,
    kill_pending,
    kill_abort,
    committed
);

  `include "erf_defs.vh"

  parameter CONTEXTS = 32;

  localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam G = `ERF_GEN_W;

  input wire clk;
  input wire rst;
  input wire [31:0] cycle_count;
  input wire abort_valid;
  input wire [`ERF_JOB_TAG_W-1:0] abort_tag;
  input wire accept_valid;
  input wire [CTX_W-1:0] accept_ctx;
  input wire [`ERF_JOB_TAG_W-1:0] accept_tag;
  input wire deadline_valid;
  input wire [CTX_W-1:0] deadline_ctx;
  input wire [31:0] deadline_cycle;
  input wire [CONTEXTS-1:0] ctx_live;
  input wire [CONTEXTS-1:0] write_pending;
  input wire [CONTEXTS*G-1:0] ctx_gen;
  input wire commit_req;
  input wire [CTX_W-1:0] commit_ctx;
  input wire [G-1:0] commit_gen;
  output wire commit_ack;
  output wire commit_ok;
  output wire [CONTEXTS-1:0] kill_pending;
  output wire [CONTEXTS-1:0] kill_abort;
  output wire [CONTEXTS-1:0] committed;

  reg [31:0] deadline_reg[0:CONTEXTS-1];
  reg [`ERF_JOB_TAG_W-1:0] tag_reg[0:CONTEXTS-1];
  reg [CONTEXTS-1:0] kill_reg;
  reg [CONTEXTS-1:0] abort_reg;
  reg [CONTEXTS-1:0] committed_reg;
  reg commit_req_reg;
  reg [CTX_W-1:0] commit_ctx_reg;
  reg [G-1:0] commit_gen_reg;
  reg [CONTEXTS-1:0] deadline_new;
  reg [CONTEXTS-1:0] deadline_hit;
  reg [CONTEXTS-1:0] abort_hit;
  reg [CONTEXTS-1:0] commit_grant;
  integer c;

  // parallel compare
  // A deadline arrives one cycle after its job's acceptance, while the context register still holds the previous
  // job's value. In that cycle the context takes the hit from the arriving deadline instead, which keeps a one-cycle
  // deadline exact.
  wire deadline_now = (deadline_cycle == cycle_count);

  always @* begin
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      deadline_new[c] = deadline_valid && (deadline_ctx == c[CTX_W-1:0]);
      deadline_hit[c] = ctx_live[c] && (deadline_new[c] ? deadline_now : (deadline_reg[c] == cycle_count));
      abort_hit[c] = ctx_live[c] && abort_valid && (tag_reg[c] == abort_tag);
    end
  end

  // commit answer, one cycle after the request
  wire [G-1:0] current_gen;

  erf_ctx_sel #(
      .COUNT(CONTEXTS),
      .WIDTH(G)
  ) u_commit_gen (
      .index (commit_ctx_reg),
      .fields(ctx_gen),
      .field (current_gen)
  );

  wire commit_clear;

  erf_ctx_sel #(
      .COUNT(CONTEXTS),
      .WIDTH(1)
  ) u_commit_clear (
      .index (commit_ctx_reg),
      .fields(ctx_live & write_pending & ~kill_reg & ~deadline_hit & ~abort_hit),
      .field (commit_clear)
  );

  wire commit_allowed = commit_clear && (commit_gen_reg == current_gen);

  assign commit_ack = commit_req_reg;
  assign commit_ok  = commit_req_reg && commit_allowed;

  always @* begin
    commit_grant = {CONTEXTS{1'b0}};
    commit_grant[commit_ctx_reg] = commit_ok;
  end

  always @(posedge clk) begin
    if (rst) begin
      commit_req_reg <= 1'b0;
    end else begin
      commit_req_reg <= commit_req;
    end
    commit_ctx_reg <= commit_ctx;
    commit_gen_reg <= commit_gen;
  end

  // job tags and deadlines
  always @(posedge clk) begin
    if (accept_valid) begin
      tag_reg[accept_ctx] <= accept_tag;
    end
    if (deadline_valid) begin
      deadline_reg[deadline_ctx] <= deadline_cycle;
    end
  end

  // kill causes and commit marks
  always @(posedge clk) begin
    if (rst) begin
      kill_reg <= {CONTEXTS{1'b0}};
      abort_reg <= {CONTEXTS{1'b0}};
      committed_reg <= {CONTEXTS{1'b0}};
    end else begin
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        if (accept_valid && (accept_ctx == c[CTX_W-1:0])) begin
          kill_reg[c] <= 1'b0;
          abort_reg[c] <= 1'b0;
          committed_reg[c] <= 1'b0;
        end else if (!ctx_live[c]) begin
          kill_reg[c] <= 1'b0;
        end else if (commit_grant[c]) begin
          committed_reg[c] <= 1'b1;
        end else if (!kill_reg[c] && !committed_reg[c] && (abort_hit[c] || deadline_hit[c])) begin
          kill_reg[c]  <= 1'b1;
          abort_reg[c] <= abort_hit[c];
        end
      end
    end
  end

  assign kill_pending = kill_reg;
  assign kill_abort = abort_reg;
  assign committed = committed_reg;

endmodule
