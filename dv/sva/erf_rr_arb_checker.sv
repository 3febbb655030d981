// Checker for erf_rr_arb, bound to every instance
module erf_rr_arb_checker #(
    parameter int N = 8,
    parameter int INDEX_W = 3
) (
    input logic clk,
    input logic rst,
    input logic [N-1:0] req,
    input logic accept,
    input logic [N-1:0] grant,
    input logic [INDEX_W-1:0] grant_index,
    input logic grant_valid
);

  localparam int WAIT_W = $clog2(N + 1) + 1;

  // grant shape
  assert property (@(posedge clk) !rst |-> $onehot0(grant))
  else $error("erf_rr_arb: grant %b not one-hot", grant);

  assert property (@(posedge clk) !rst |-> (grant & ~req) == '0)
  else $error("erf_rr_arb: grant %b to an idle requester, req %b", grant, req);

  assert property (@(posedge clk) !rst |-> grant_valid == (|req) && grant_valid == (|grant))
  else $error("erf_rr_arb: grant_valid %b, req %b, grant %b", grant_valid, req, grant);

  assert property (@(posedge clk) !rst && grant_valid |-> grant[grant_index])
  else $error("erf_rr_arb: grant_index %0d does not match grant %b", grant_index, grant);

  assert property (@(posedge clk) !rst && accept |-> grant_valid)
  else $error("erf_rr_arb: accept without a grant");

  // fairness: a requester that holds its request sees at most N - 1 other accepts
  for (genvar i = 0; i < N; i++) begin : g_wait
    logic [WAIT_W-1:0] others_reg;

    always @(posedge clk) begin
      if (rst || !req[i] || (accept && grant[i])) begin
        others_reg <= '0;
      end else if (accept) begin
        others_reg <= others_reg + 1'b1;
      end
    end

    assert property (@(posedge clk) !rst |-> others_reg < N)
    else $error("erf_rr_arb: requester %0d passed over %0d times", i, $sampled(others_reg));
  end

endmodule

bind erf_rr_arb erf_rr_arb_checker #(
    .N      (N),
    .INDEX_W(INDEX_W)
) u_erf_rr_arb_checker (
    .clk        (clk),
    .rst        (rst),
    .req        (req),
    .accept     (accept),
    .grant      (grant),
    .grant_index(grant_index),
    .grant_valid(grant_valid)
);
