// Checker for erf_flow_alloc: ownership follows grants and releases, and no buffer has two owners
module erf_flow_alloc_owner_checker #(
    parameter int NB = 4,
    parameter int BW = 2,
    parameter int CTX_W = 5
) (
    input logic clk,
    input logic rst,
    input logic grant_fire,
    input logic two,
    input logic [BW-1:0] first_buf,
    input logic [BW-1:0] second_buf,
    input logic [CTX_W-1:0] head_ctx,
    input logic release_valid,
    input logic [CTX_W-1:0] release_ctx,
    input logic [NB-1:0] owned
);

  // owners as seen from grants and releases
  logic [NB-1:0] held_reg;
  logic [CTX_W-1:0] holder_reg[NB];
  always_ff @(posedge clk) begin
    if (rst) begin
      held_reg <= '0;
    end else begin
      for (int b = 0; b < NB; b++) begin
        if (release_valid && held_reg[b] && holder_reg[b] == release_ctx) held_reg[b] <= 1'b0;
        if (grant_fire && (first_buf == BW'(b) || (two && second_buf == BW'(b)))) begin
          held_reg[b]   <= 1'b1;
          holder_reg[b] <= head_ctx;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst) grant_fire |-> !held_reg[first_buf] &&
                   !(two && held_reg[second_buf]))
  else $error("erf_flow_alloc: buffer granted to context %0d while another context holds it", head_ctx);

  assert property (@(posedge clk) disable iff (rst) owned == held_reg)
  else $error("erf_flow_alloc: owned buffers %b, grants and releases give %b", owned, held_reg);

endmodule

bind erf_flow_alloc erf_flow_alloc_owner_checker #(
    .NB   (NB),
    .BW   (BW),
    .CTX_W(CTX_W)
) u_erf_flow_alloc_owner_checker (
    .clk          (clk),
    .rst          (rst),
    .grant_fire   (grant_fire),
    .two          (head_two),
    .first_buf    (first_buf),
    .second_buf   (second_buf),
    .head_ctx     (head_ctx),
    .release_valid(release_valid),
    .release_ctx  (release_ctx),
    .owned        (owned_reg)
);
