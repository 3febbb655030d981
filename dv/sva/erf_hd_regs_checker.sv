// Checker for erf_hd_regs: APB4 responses, table write rules, error causes and statistics counters
`include "erf_hd_defs.vh"

module erf_hd_regs_checker #(
    parameter int COUNTERS = 11
) (
    input logic clk,
    input logic rst,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [`ERF_HD_ADDR_W-1:0] paddr,
    input logic [3:0] pstrb,
    input logic pready,
    input logic pslverr,
    input logic [31:0] prdata,
    input logic enable,
    input logic code_valid,
    input logic empty,
    input logic [`ERF_HD_ITER_W-1:0] iter_cap,
    input logic [`ERF_HD_SCHED_W-1:0] schedule,
    input logic col_wr_en,
    input logic [`ERF_HD_ERR_W-1:0] err_cause,
    input logic [`ERF_HD_ERR_W-1:0] err_mask,
    input logic irq,
    input logic stat_clear,
    input logic [COUNTERS*32-1:0] counts
);

  localparam logic [`ERF_HD_ADDR_W-1:0] SCHEDULE_FIRST = `ERF_HD_REG_SCHEDULE;
  localparam logic [`ERF_HD_ADDR_W-1:0] SCHEDULE_END = `ERF_HD_REG_SCHEDULE + 13'h080;
  localparam logic [`ERF_HD_ADDR_W-1:0] COLUMN_FIRST = `ERF_HD_REG_COLUMN;
  localparam logic [`ERF_HD_ADDR_W-1:0] COLUMN_END = `ERF_HD_REG_COLUMN + 13'h900;

  // Checking starts with the first reset, since the block may start from any state.
  logic seen_reset;
  always_ff @(posedge clk) begin
    if (rst) seen_reset <= 1'b1;
    else if (seen_reset !== 1'b1) seen_reset <= 1'b0;
  end
  wire  active = (seen_reset === 1'b1) && !rst;

  logic access;
  logic setup_seen;
  logic table_address;
  assign access = psel && penable;
  assign table_address = (paddr >= SCHEDULE_FIRST && paddr < SCHEDULE_END) ||
      (paddr >= COLUMN_FIRST && paddr < COLUMN_END) || (paddr[`ERF_HD_ADDR_W-1:2] == (`ERF_HD_REG_CODE_VALID >> 2));

  always_ff @(posedge clk) begin
    setup_seen <= psel && !penable;
  end

  // reset
  assert property (@(posedge clk) rst |-> !pready && !pslverr && !irq && !col_wr_en)
  else $error("erf_hd_regs: response, table write or irq in reset");

  assert property (@(posedge clk) disable iff (!active) !$isunknown({pready, pslverr, irq, col_wr_en, enable}))
  else $error("erf_hd_regs: control output unknown");

  // response rules
  assert property (@(posedge clk) disable iff (!active) pready |-> access)
  else $error("erf_hd_regs: PREADY outside an access phase");

  assert property (@(posedge clk) pslverr |-> pready)
  else $error("erf_hd_regs: PSLVERR without PREADY");

  assert property (@(posedge clk) disable iff (!active) access && setup_seen |-> !pready)
  else $error("erf_hd_regs: access without a wait state");

  assert property (@(posedge clk) disable iff (!active) pready |=> !pready)
  else $error("erf_hd_regs: PREADY held past the transfer");

  assert property (@(posedge clk) disable iff (!active) pready && pwrite && pstrb != 4'hF |-> pslverr)
  else $error("erf_hd_regs: partial-strobe write accepted");

  assert property (@(posedge clk) disable iff (!active) pready && (pslverr || pwrite) |-> prdata == 32'd0)
  else $error("erf_hd_regs: read data on a write or an error");

  // tables and enable
  assert property (@(posedge clk) disable iff (!active) pready && pwrite && !pslverr && table_address |->
                   !enable && empty)
  else $error("erf_hd_regs: table write accepted while enabled or not empty");

  assert property (@(posedge clk) disable iff (!active) enable || !empty |=> !col_wr_en)
  else $error("erf_hd_regs: column write while enabled or not empty");

  assert property (@(posedge clk) disable iff (!active) enable || !empty |=> $stable(schedule))
  else $error("erf_hd_regs: schedule changed while enabled or not empty");

  assert property (@(posedge clk) disable iff (!active) $rose(code_valid) |-> $past(!enable && empty))
  else $error("erf_hd_regs: CODE_VALID set while enabled or not empty");

  assert property (@(posedge clk) disable iff (!active) $rose(enable) |-> $past(code_valid))
  else $error("erf_hd_regs: enabled without a valid code table");

  assert property (@(posedge clk) disable iff (!active) enable |-> code_valid)
  else $error("erf_hd_regs: code table invalid while enabled");

  assert property (@(posedge clk) disable iff (!active) iter_cap != '0)
  else $error("erf_hd_regs: iteration cap of zero");

  // interrupt
  assert property (@(posedge clk) disable iff (!active) irq == |(err_cause & ~err_mask))
  else $error("erf_hd_regs: irq does not follow the unmasked causes");

  // Counters only grow, up to saturation, until a clear.
  for (genvar k = 0; k < COUNTERS; k++) begin : g_count
    assert property (@(posedge clk) disable iff (!active) !stat_clear |=> counts[k*32+:32] >= $past(counts[k*32+:32]))
    else $error("erf_hd_regs: counter %0d went down or wrapped", k);
  end

endmodule

bind erf_hd_regs erf_hd_regs_checker #(
    .COUNTERS(COUNTERS)
) u_erf_hd_regs_checker (
    .clk       (clk),
    .rst       (rst),
    .psel      (s_apb_psel),
    .penable   (s_apb_penable),
    .pwrite    (s_apb_pwrite),
    .paddr     (s_apb_paddr),
    .pstrb     (s_apb_pstrb),
    .pready    (s_apb_pready),
    .pslverr   (s_apb_pslverr),
    .prdata    (s_apb_prdata),
    .enable    (enable_reg),
    .code_valid(code_valid_reg),
    .empty     (empty),
    .iter_cap  (iter_cap_reg),
    .schedule  (schedule_reg),
    .col_wr_en (col_wr_en),
    .err_cause (err_cause_reg),
    .err_mask  (err_mask_reg),
    .irq       (irq),
    .stat_clear(stat_clear),
    .counts    (count_reg)
);
