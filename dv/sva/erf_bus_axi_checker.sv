// Checker for erf_axi_wr: AXI4 write channels, commit handshake and the write-burst guard
module erf_bus_axi_checker #(
    parameter int CIRC = 256
) (
    input logic clk,
    input logic rst,
    input logic rst_por,
    input logic awvalid,
    input logic awready,
    input logic [47:0] awaddr,
    input logic [3:0] awid,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [3:0] awcache,
    input logic [2:0] awprot,
    input logic wvalid,
    input logic wready,
    input logic [127:0] wdata,
    input logic [15:0] wstrb,
    input logic wlast,
    input logic bvalid,
    input logic bready,
    input logic commit_req,
    input logic commit_ack,
    input logic commit_ok,
    input logic wr_done_valid,
    input logic ob_rd_valid,
    input logic ob_free_valid,
    input logic guard_active
);

  localparam int PAGE_BYTES = 16 * CIRC;
  localparam int OFFSET_W = $clog2(PAGE_BYTES);

  // bursts and responses seen at the ports, kept across rst like the fabric
  int beats;
  int bursts_open;
  int responses_open;

  always @(posedge clk) begin
    if (rst_por) begin
      beats <= 0;
      bursts_open <= 0;
      responses_open <= 0;
    end else begin
      bursts_open <= bursts_open + int'(awvalid && awready) - int'(wvalid && wready && wlast);
      responses_open <= responses_open + int'(awvalid && awready) - int'(bvalid && bready);
      if (wvalid && wready) begin
        beats <= wlast ? 0 : beats + 1;
      end
    end
  end

  // reset
  assert property (@(posedge clk) rst |-> !awvalid && !wvalid && !bready && !commit_req && !wr_done_valid &&
                   !ob_rd_valid && !ob_free_valid)
  else $error("erf_axi_wr: valid or ready output in reset");

  // stability under backpressure
  assert property (@(posedge clk) disable iff (rst) awvalid && !awready |=> awvalid && $stable(awaddr))
  else $error("erf_axi_wr: AW changed while stalled");

  assert property (@(posedge clk) disable iff (rst) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ) && $stable(
      wlast
  ))
  else $error("erf_axi_wr: W changed while stalled");

  // burst shape
  assert property (@(posedge clk) awvalid |-> awid == 4'd0 && awlen == 8'(CIRC - 1) && awsize == 3'b100 &&
                   awburst == 2'b01 && awcache == 4'b0011 && awprot == 3'b000)
  else $error("erf_axi_wr: AW fields");

  assert property (@(posedge clk) awvalid |-> awaddr[OFFSET_W-1:0] == '0)
  else $error("erf_axi_wr: burst at %h leaves its page", awaddr);

  assert property (@(posedge clk) wvalid |-> wlast == (beats == CIRC - 1))
  else $error("erf_axi_wr: WLAST at beat %0d", beats);

  assert property (@(posedge clk) wvalid |-> bursts_open > 0)
  else $error("erf_axi_wr: W beat before its burst address");

  assert property (@(posedge clk) responses_open <= 2 && bursts_open <= 2)
  else $error("erf_axi_wr: %0d writes outstanding", responses_open);

  // commit and guard
  assert property (@(posedge clk) disable iff (rst) commit_ack && commit_ok |=> awvalid)
  else $error("erf_axi_wr: no address the cycle after commit");

  assert property (@(posedge clk) disable iff (rst) $rose(awvalid) |-> $past(commit_ack && commit_ok))
  else $error("erf_axi_wr: address without a commit");

  assert property (@(posedge clk) guard_active |-> !awvalid && !commit_req)
  else $error("erf_axi_wr: new write while the guard is active");

  assert property (@(posedge clk) guard_active && wvalid |-> wstrb == 16'h0000)
  else $error("erf_axi_wr: guard beat with strobes");

  assert property (@(posedge clk) disable iff (rst) $fell(guard_active) |-> bursts_open == 0 && responses_open == 0)
  else $error("erf_axi_wr: guard ended with bursts or responses open");

endmodule

bind erf_axi_wr erf_bus_axi_checker #(
    .CIRC(CIRC)
) u_erf_bus_axi_checker (
    .clk          (clk),
    .rst          (rst),
    .rst_por      (rst_por),
    .awvalid      (m_axi_awvalid),
    .awready      (m_axi_awready),
    .awaddr       (m_axi_awaddr),
    .awid         (m_axi_awid),
    .awlen        (m_axi_awlen),
    .awsize       (m_axi_awsize),
    .awburst      (m_axi_awburst),
    .awcache      (m_axi_awcache),
    .awprot       (m_axi_awprot),
    .wvalid       (m_axi_wvalid),
    .wready       (m_axi_wready),
    .wdata        (m_axi_wdata),
    .wstrb        (m_axi_wstrb),
    .wlast        (m_axi_wlast),
    .bvalid       (m_axi_bvalid),
    .bready       (m_axi_bready),
    .commit_req   (commit_req),
    .commit_ack   (commit_ack),
    .commit_ok    (commit_ok),
    .wr_done_valid(wr_done_valid),
    .ob_rd_valid  (ob_rd_valid),
    .ob_free_valid(ob_free_valid),
    .guard_active (guard_active)
);
