// Checker for erf_ldpc_dec: APP memory reads and writes against the scoreboard
module erf_ldpc_scoreboard_checker #(
    parameter int COLS = 144
) (
    input logic clk,
    input logic rst,
    input logic [COLS-1:0] pending,
    input logic iss_valid,
    input logic [7:0] iss_col,
    input logic final_issue,
    input logic app_rd_en,
    input logic [7:0] app_rd_addr,
    input logic app_wr_en,
    input logic [7:0] app_wr_addr,
    input logic init_wr_en,
    input logic update_wr_en,
    input logic dec_busy
);

  // a pass-1 read never sees a column still waiting for its write-back
  assert property (@(posedge clk) disable iff (rst) iss_valid |-> !pending[iss_col])
  else $error("erf_ldpc_dec: pass-1 read of column %0d with a write pending", iss_col);

  // every write-back belongs to a read that marked the column
  assert property (@(posedge clk) disable iff (rst) app_wr_en |-> pending[app_wr_addr])
  else $error("erf_ldpc_dec: APP write of column %0d that no read marked", app_wr_addr);

  assert property (@(posedge clk) disable iff (rst) !(app_rd_en && app_wr_en && app_rd_addr == app_wr_addr))
  else $error("erf_ldpc_dec: APP read and write of column %0d in one cycle", app_rd_addr);

  assert property (@(posedge clk) disable iff (rst) !(init_wr_en && update_wr_en))
  else $error("erf_ldpc_dec: initialization and pass-2 writes meet");

  // the final pass reads settled posteriors only
  assert property (@(posedge clk) disable iff (rst) final_issue |-> pending == '0 && !app_wr_en)
  else $error("erf_ldpc_dec: final pass with writes outstanding");

  assert property (@(posedge clk) disable iff (rst) !dec_busy |-> pending == '0)
  else $error("erf_ldpc_dec: scoreboard not empty while idle");

endmodule

bind erf_ldpc_dec erf_ldpc_scoreboard_checker u_erf_ldpc_scoreboard_checker (
    .clk         (clk),
    .rst         (rst),
    .pending     (u_scoreboard.pending_reg),
    .iss_valid   (iss_valid),
    .iss_col     (iss_col),
    .final_issue (final_issue),
    .app_rd_en   (app_rd_live),
    .app_rd_addr (app_rd_addr),
    .app_wr_en   (app_wr_en),
    .app_wr_addr (app_wr_addr),
    .init_wr_en  (init_wr_live),
    .update_wr_en(update_wr_live),
    .dec_busy    (dec_busy)
);
