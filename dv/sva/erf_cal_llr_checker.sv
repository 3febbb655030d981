// Checker for erf_cal_llr: queue room, class order, answers and the tally it reads
module erf_cal_llr_checker (
    input logic clk,
    input logic rst,
    input logic llr_req_valid,
    input logic queue_ready,
    input logic pick_valid,
    input logic [15:0] cells,
    input logic [15:0] ones,
    input logic cal_wr_valid,
    input logic [3:0] cal_wr_class,
    input logic [4:0] cal_wr_llr,
    input logic write_last,
    input logic llr_rsp_valid
);

  logic open;
  logic [3:0] next_class;

  always_ff @(posedge clk) begin
    if (rst) begin
      open <= 1'b0;
      next_class <= 4'd0;
    end else if (cal_wr_valid) begin
      open <= !write_last;
      next_class <= write_last ? 4'd0 : cal_wr_class + 4'd1;
    end
  end

  assert property (@(posedge clk) disable iff (rst) llr_req_valid |-> queue_ready)
  else $error("erf_cal_llr: request with the queue full");

  // classes 0 to 15, one per cycle
  assert property (@(posedge clk) disable iff (rst) cal_wr_valid |-> cal_wr_class == next_class)
  else $error("erf_cal_llr: class %0d written, expected %0d", cal_wr_class, next_class);

  assert property (@(posedge clk) disable iff (rst) open |-> cal_wr_valid)
  else $error("erf_cal_llr: gap in a table");

  assert property (@(posedge clk) disable iff (rst) cal_wr_valid && write_last |-> cal_wr_class == 4'd15)
  else $error("erf_cal_llr: table ends at class %0d", cal_wr_class);

  assert property (@(posedge clk) disable iff (rst) cal_wr_valid && write_last |=> llr_rsp_valid)
  else $error("erf_cal_llr: no answer after the last class");

  assert property (@(posedge clk) disable iff (rst) llr_rsp_valid |-> $past(cal_wr_valid && write_last))
  else $error("erf_cal_llr: answer without a table");

  assert property (@(posedge clk) disable iff (rst) cal_wr_valid |-> cal_wr_llr != 5'h10)
  else $error("erf_cal_llr: LLR -16 written");

  // The mapper never counts a decided-1 cell that it did not count as a cell.
  assert property (@(posedge clk) disable iff (rst) pick_valid |-> ones <= cells)
  else $error("erf_cal_llr: tally has %0d ones among %0d cells", ones, cells);

endmodule

bind erf_cal_llr erf_cal_llr_checker u_erf_cal_llr_checker (
    .clk          (clk),
    .rst          (rst),
    .llr_req_valid(llr_req_valid),
    .queue_ready  (queue_ready),
    .pick_valid   (pick_valid_reg),
    .cells        (cells),
    .ones         (ones),
    .cal_wr_valid (cal_wr_valid),
    .cal_wr_class (cal_wr_class),
    .cal_wr_llr   (cal_wr_llr),
    .write_last   (write_last_reg),
    .llr_rsp_valid(llr_rsp_valid)
);
