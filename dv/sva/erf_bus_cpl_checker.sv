// Checker for erf_cpl: completion stream and queue handshakes
module erf_bus_cpl_checker (
    input logic clk,
    input logic rst,
    input logic cq_valid,
    input logic cq_ready,
    input logic tvalid,
    input logic tready,
    input logic [63:0] tdata,
    input logic tlast
);

  logic [1:0] beat;

  always @(posedge clk) begin
    if (rst) begin
      beat <= 2'd0;
    end else if (tvalid && tready) begin
      beat <= beat + 2'd1;
    end
  end

  assert property (@(posedge clk) rst |-> !tvalid && !cq_ready)
  else $error("erf_cpl: valid or ready in reset");

  assert property (@(posedge clk) disable iff (rst) tvalid && !tready |=> tvalid && $stable(tdata) && $stable(tlast))
  else $error("erf_cpl: beat changed under backpressure");

  assert property (@(posedge clk) tvalid |-> tlast == (beat == 2'd3))
  else $error("erf_cpl: TLAST not on every fourth beat");

endmodule

bind erf_cpl erf_bus_cpl_checker u_erf_bus_cpl_checker (
    .clk     (clk),
    .rst     (rst),
    .cq_valid(cq_valid),
    .cq_ready(cq_ready),
    .tvalid  (m_cpl_tvalid),
    .tready  (m_cpl_tready),
    .tdata   (m_cpl_tdata),
    .tlast   (m_cpl_tlast)
);
