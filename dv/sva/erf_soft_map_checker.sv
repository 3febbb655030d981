// Checker for erf_llr_map: configuration answers and defect bitmap ports
module erf_soft_map_checker #(
    parameter int SEL_W = 3
) (
    input logic clk,
    input logic rst,
    input logic cfg_valid,
    input logic cfg_ready,
    input logic map_valid,
    input logic [SEL_W-1:0] map_sel,
    input logic [1:0] map_defect,
    input logic tally_valid,
    input logic [1:0] tally_defect,
    input logic [1:0] map_use,
    input logic [1:0] tally_use,
    input logic [1:0] cfg_use
);

  localparam logic [SEL_W-1:0] SEL_UNUSED = 3'd6;

  logic cfg_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      cfg_open <= 1'b0;
    end else if (cfg_valid) begin
      cfg_open <= 1'b1;
    end else if (cfg_ready) begin
      cfg_open <= 1'b0;
    end
  end

  // one answer per request, never in the request cycle
  assert property (@(posedge clk) disable iff (rst) cfg_valid |-> !cfg_open || cfg_ready)
  else $error("erf_llr_map: request while the last one is unanswered");

  assert property (@(posedge clk) disable iff (rst) cfg_ready |-> cfg_open)
  else $error("erf_llr_map: answer without a request");

  // decoder requests
  assert property (@(posedge clk) disable iff (rst) map_valid |-> map_sel != SEL_UNUSED && map_defect != 2'd3)
  else $error("erf_llr_map: map request with table %0d, defect field %0d", map_sel, map_defect);

  assert property (@(posedge clk) disable iff (rst) tally_valid |-> tally_defect != 2'd3)
  else $error("erf_llr_map: tally request with defect field 3");

  // one user of each defect bitmap port per cycle
  for (genvar s = 0; s < 2; s++) begin : g_slot
    assert property (@(posedge clk) disable iff (rst) !(map_use[s] && tally_use[s]))
    else $error("erf_llr_map: map and tally read defect slot %0d in one cycle", s);

    assert property (@(posedge clk) disable iff (rst) cfg_use[s] |-> !map_use[s] && !tally_use[s])
    else $error("erf_llr_map: configuration access to defect slot %0d while the decoder reads it", s);
  end

endmodule

bind erf_llr_map erf_soft_map_checker #(
    .SEL_W(SEL_W)
) u_erf_soft_map_checker (
    .clk         (clk),
    .rst         (rst),
    .cfg_valid   (cfg_valid),
    .cfg_ready   (cfg_ready),
    .map_valid   (map_valid),
    .map_sel     (map_sel),
    .map_defect  (map_defect),
    .tally_valid (tally_valid),
    .tally_defect(tally_defect),
    .map_use     (map_use),
    .tally_use   (tally_use),
    .cfg_use     (cfg_use)
);
