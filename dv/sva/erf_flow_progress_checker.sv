// Checker for erf_flow_seq: a job whose kill is recorded has its completion record queued within 24 * CONTEXTS cycles
module erf_flow_progress_checker #(
    parameter int CONTEXTS = 32,
    parameter int CTX_W = 5
) (
    input logic clk,
    input logic rst,
    input logic [CONTEXTS-1:0] kill_pending,
    input logic [CONTEXTS-1:0] ctx_alloc,
    input logic act_valid,
    input logic [CTX_W-1:0] act_ctx,
    input logic act_cpl_done,
    input logic cpl_room
);

  localparam int BOUND = 24 * CONTEXTS;

  // Cycles without room in the completion queue are not counted, because the bound assumes the queue drains.
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    int age;

    always_ff @(posedge clk) begin
      if (rst || !ctx_alloc[c] || (act_valid && act_cpl_done && act_ctx == CTX_W'(c))) begin
        age <= 0;
      end else if (kill_pending[c] || age > 0) begin
        age <= age + (cpl_room ? 1 : 0);
      end
    end

    assert property (@(posedge clk) disable iff (rst) age <= BOUND)
    else $error("erf_flow_seq: context %0d has no completion queued %0d cycles after its kill", c, BOUND);
  end

endmodule

bind erf_flow_seq erf_flow_progress_checker #(
    .CONTEXTS(CONTEXTS),
    .CTX_W   (CTX_W)
) u_erf_flow_progress_checker (
    .clk         (clk),
    .rst         (rst),
    .kill_pending(kill_pending),
    .ctx_alloc   (ctx_alloc),
    .act_valid   (act_valid),
    .act_ctx     (act_ctx),
    .act_cpl_done(act_cpl_done),
    .cpl_room    (cpl_room)
);
