`include "erf_defs.vh"

// Block columns read in pass 1 and not yet written back
module erf_ldpc_scoreboard (
    clk,
    rst,
    flush,
    set_valid,
    set_col,
    clear_valid,
    clear_col,
    query_col,
    query_pending
);

  input wire clk;
  input wire rst;
  input wire flush;
  input wire set_valid;
  input wire [`ERF_COL_W-1:0] set_col;
  input wire clear_valid;
  input wire [`ERF_COL_W-1:0] clear_col;
  input wire [`ERF_COL_W-1:0] query_col;
  output wire query_pending;

  reg [`ERF_BLOCK_COLS-1:0] pending_reg;
  reg [`ERF_BLOCK_COLS-1:0] pending_next;

  integer c;

  always @* begin
    pending_next = pending_reg;
    for (c = 0; c < `ERF_BLOCK_COLS; c = c + 1) begin
      if (clear_valid && (clear_col == c[`ERF_COL_W-1:0])) begin
        pending_next[c] = 1'b0;
      end
      if (set_valid && (set_col == c[`ERF_COL_W-1:0])) begin
        pending_next[c] = 1'b1;
      end
    end
    if (flush) begin
      pending_next = {`ERF_BLOCK_COLS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= {`ERF_BLOCK_COLS{1'b0}};
    end else begin
      pending_reg <= pending_next;
    end
  end

  // A column cleared in this cycle still reads as pending, so its write and a new read never share a cycle.
  assign query_pending = (query_col < `ERF_BLOCK_COLS) ? pending_reg[query_col] : 1'b0;

endmodule
