// Checker for erf_read_issue: channel counts match the busy tags and stay within the caps
module erf_io_issue_credit_checker #(
    parameter int TAGS = 64,
    parameter int CHANNELS = 16,
    parameter int CHAN_W = 4,
    parameter int CAP_W = 6,
    parameter int COUNT_W = 7
) (
    input logic clk,
    input logic rst,
    input logic [CHANNELS*CAP_W-1:0] cap,
    input logic [TAGS-1:0] busy,
    input logic [CHAN_W-1:0] tag_chan[TAGS],
    input logic [COUNT_W-1:0] chan_count[CHANNELS]
);

  // A cap lowered under traffic may leave a channel above it until reads return, so the cap check holds only
  // while every cap has kept its value since reset.
  logic cap_changed;
  logic [CHANNELS*CAP_W-1:0] cap_past;
  always_ff @(posedge clk) begin
    cap_past <= cap;
    if (rst) cap_changed <= 1'b0;
    else if (cap != cap_past) cap_changed <= 1'b1;
  end

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_chan
    logic [COUNT_W-1:0] held;
    always_comb begin
      held = '0;
      for (int t = 0; t < TAGS; t++) begin
        held += COUNT_W'(busy[t] && (tag_chan[t] == CHAN_W'(ch)));
      end
    end

    assert property (@(posedge clk) disable iff (rst) chan_count[ch] == held)
    else $error("erf_read_issue: channel %0d counts %0d reads, %0d tags busy on it", ch, chan_count[ch], held);

    assert property (@(posedge clk) disable iff (rst) !cap_changed && cap == cap_past |->
                     chan_count[ch] <= {1'b0, cap[ch*CAP_W+:CAP_W]})
    else $error("erf_read_issue: channel %0d holds %0d reads, cap %0d", ch, chan_count[ch], cap[ch*CAP_W+:CAP_W]);
  end

endmodule

bind erf_read_issue erf_io_issue_credit_checker #(
    .TAGS    (TAGS),
    .CHANNELS(CHANNELS),
    .CHAN_W  (CHAN_W),
    .CAP_W   (CAP_W),
    .COUNT_W (COUNT_W)
) u_erf_io_issue_credit_checker (
    .clk       (clk),
    .rst       (rst),
    .cap       (cap),
    .busy      (busy_reg),
    .tag_chan  (tag_chan_reg),
    .chan_count(chan_count_reg)
);
