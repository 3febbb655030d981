// Formal wrapper of erf_rr_arb: grant shape, and every held request is accepted within N accepts
module erf_rr_arb_formal #(
    parameter int N = 4
) (
    input logic clk,
    input logic rst,
    input logic [N-1:0] req,
    input logic accept
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;
  localparam int WAIT_W = $clog2(N + 1) + 1;

  logic [N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic grant_valid;

  erf_rr_arb #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst        (rst),
      .req        (req),
      .accept     (accept),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // start in reset
  logic init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (rst);

  wire taken = accept && grant_valid;

  // grant shape
  always @* if (!init && !rst) assert ((grant & (grant - 1'b1)) == '0);
  always @* if (!init && !rst) assert ((grant & ~req) == '0);
  always @* if (!init && !rst) assert (grant_valid == (|grant));
  always @* if (!init && !rst && grant_valid) assert (grant[grant_index]);

  // accepts of other requesters while one holds its request
  for (genvar i = 0; i < N; i++) begin : g_wait
    logic [WAIT_W-1:0] others_reg;

    always @(posedge clk) begin
      if (rst || !req[i] || (taken && grant[i])) begin
        others_reg <= '0;
      end else if (taken) begin
        others_reg <= others_reg + 1'b1;
      end
    end

    always @* if (!init) assert (others_reg < WAIT_W'(N));
  end

endmodule
