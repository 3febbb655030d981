// Checker for erf_regs: APB4 responses and the configuration bus
module erf_bus_regs_checker (
    input logic clk,
    input logic rst,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [3:0] pstrb,
    input logic pready,
    input logic pslverr,
    input logic [31:0] prdata,
    input logic [5:0] cfg_valid,
    input logic cfg_write,
    input logic [5:0] cfg_ready,
    input logic [5:0] cfg_error,
    input logic [6*32-1:0] cfg_rdata,
    input logic [5:0] err_cause,
    input logic [5:0] err_mask,
    input logic irq
);

  logic access;
  logic setup_seen;
  logic first_access;
  logic cfg_open;
  logic stray_rdata;

  assign access = psel && penable;
  assign first_access = access && setup_seen;

  always @(posedge clk) begin
    setup_seen <= psel && !penable;
  end

  // unit answer with data on a write or an error
  always_comb begin
    stray_rdata = 1'b0;
    for (int unit = 0; unit < 6; unit++) begin
      if (cfg_ready[unit] && (cfg_write || cfg_error[unit]) && cfg_rdata[unit*32+:32] != 32'd0) begin
        stray_rdata = 1'b1;
      end
    end
  end

  // request sent and not yet answered
  always @(posedge clk) begin
    if (rst) begin
      cfg_open <= 1'b0;
    end else if (cfg_valid != 6'd0) begin
      cfg_open <= 1'b1;
    end else if (pready) begin
      cfg_open <= 1'b0;
    end
  end

  // reset
  assert property (@(posedge clk) rst |-> !pready && !pslverr && !irq && cfg_valid == 6'd0)
  else $error("erf_regs: response, request or irq in reset");

  // response rules
  assert property (@(posedge clk) pready |-> access)
  else $error("erf_regs: PREADY outside an access phase");

  assert property (@(posedge clk) pslverr |-> pready)
  else $error("erf_regs: PSLVERR without PREADY");

  assert property (@(posedge clk) first_access |-> !pready)
  else $error("erf_regs: access without a wait state");

  assert property (@(posedge clk) disable iff (rst) pready |=> !pready)
  else $error("erf_regs: PREADY held past the transfer");

  assert property (@(posedge clk) pready && pwrite && pstrb != 4'hF |-> pslverr)
  else $error("erf_regs: partial-strobe write accepted");

  assert property (@(posedge clk) pready && (pslverr || pwrite) |-> prdata == 32'd0)
  else $error("erf_regs: read data on a write or an error");

  // configuration bus
  assert property (@(posedge clk) $onehot0(cfg_valid))
  else $error("erf_regs: two units requested at once");

  assert property (@(posedge clk) disable iff (rst) cfg_valid != 6'd0 |-> !cfg_open && access)
  else $error("erf_regs: request while one is open or outside an access");

  assert property (@(posedge clk) disable iff (rst) cfg_valid != 6'd0 |=> cfg_valid == 6'd0)
  else $error("erf_regs: request longer than one cycle");

  assert property (@(posedge clk) disable iff (rst) !stray_rdata)
  else $error("erf_regs: unit answered a write or an error with read data");

  // interrupt
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> irq == |($past(err_cause) & $past(err_mask)))
  else $error("erf_regs: irq does not follow the masked causes");

endmodule

bind erf_regs erf_bus_regs_checker u_erf_bus_regs_checker (
    .clk      (clk),
    .rst      (rst),
    .psel     (s_apb_psel),
    .penable  (s_apb_penable),
    .pwrite   (s_apb_pwrite),
    .pstrb    (s_apb_pstrb),
    .pready   (s_apb_pready),
    .pslverr  (s_apb_pslverr),
    .prdata   (s_apb_prdata),
    .cfg_valid({cfg_valid_flow, cfg_valid_llr, cfg_valid_cal, cfg_valid_dec, cfg_valid_stats, cfg_valid_raid}),
    .cfg_write(cfg_write_reg),
    .cfg_ready({cfg_ready_flow, cfg_ready_llr, cfg_ready_cal, cfg_ready_dec, cfg_ready_stats, cfg_ready_raid}),
    .cfg_error({cfg_error_flow, cfg_error_llr, cfg_error_cal, cfg_error_dec, cfg_error_stats, cfg_error_raid}),
    .cfg_rdata({cfg_rdata_flow, cfg_rdata_llr, cfg_rdata_cal, cfg_rdata_dec, cfg_rdata_stats, cfg_rdata_raid}),
    .err_cause(err_cause_reg),
    .err_mask (err_mask_reg),
    .irq      (irq)
);
