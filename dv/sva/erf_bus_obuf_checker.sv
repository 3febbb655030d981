// Checker for erf_obuf: slot ownership and column order
module erf_bus_obuf_checker (
    input logic clk,
    input logic rst,
    input logic ob_req,
    input logic ob_gnt,
    input logic ob_gnt_slot,
    input logic ob_wr_valid,
    input logic ob_wr_slot,
    input logic [6:0] ob_wr_col,
    input logic ob_cancel,
    input logic ob_crc_valid,
    input logic ob_crc_ok,
    input logic dd_valid,
    input logic dd_ready,
    input logic ob_rd_valid,
    input logic ob_rd_slot,
    input logic ob_free_valid,
    input logic ob_free_slot,
    input logic [1:0] slot0_state,
    input logic [1:0] slot1_state,
    input logic dec_slot,
    input logic word_write,
    input logic word_slot
);

  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_FILL = 2'd1;
  localparam logic [1:0] SLOT_CHECK = 2'd2;
  localparam logic [1:0] SLOT_FULL = 2'd3;

  logic [6:0] next_col;
  logic [1:0] wr_state;
  logic [1:0] rd_state;
  logic [1:0] free_state;

  assign wr_state   = ob_wr_slot ? slot1_state : slot0_state;
  assign rd_state   = ob_rd_slot ? slot1_state : slot0_state;
  assign free_state = ob_free_slot ? slot1_state : slot0_state;

  logic [1:0] dec_state;
  logic [1:0] word_state;
  logic holder;

  assign dec_state  = dec_slot ? slot1_state : slot0_state;
  assign word_state = word_slot ? slot1_state : slot0_state;

  // The decoder holds a slot from its grant until a cancel, a bad CRC, or the flow taking its result once the slot is
  // full.
  always @(posedge clk) begin
    if (rst) begin
      holder <= 1'b0;
    end else if (ob_gnt) begin
      holder <= 1'b1;
    end else if (ob_cancel || (ob_crc_valid && !ob_crc_ok) || (dd_valid && dd_ready && dec_state == SLOT_FULL)) begin
      holder <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst || ob_gnt || ob_cancel) begin
      next_col <= 7'd0;
    end else if (ob_wr_valid) begin
      next_col <= ob_wr_col + 7'd1;
    end
  end

  assert property (@(posedge clk) rst |-> !ob_gnt && !ob_crc_valid)
  else $error("erf_obuf: grant or CRC event in reset");

  assert property (@(posedge clk) ob_gnt |-> ob_req)
  else $error("erf_obuf: grant without a request");

  assert property (@(posedge clk) disable iff (rst) ob_wr_valid && !ob_cancel |-> wr_state == SLOT_FILL &&
                   ob_wr_slot == dec_slot && ob_wr_col == next_col)
  else $error("erf_obuf: column %0d to slot %0d out of order or not owned", ob_wr_col, ob_wr_slot);

  assert property (@(posedge clk) disable iff (rst) ob_rd_valid |-> rd_state == SLOT_FULL)
  else $error("erf_obuf: read of slot %0d that is not full", ob_rd_slot);

  assert property (@(posedge clk) disable iff (rst) ob_free_valid |-> free_state == SLOT_FULL)
  else $error("erf_obuf: free of slot %0d that is not full", ob_free_slot);

  assert property (@(posedge clk) disable iff (rst) ob_crc_valid |=> !ob_crc_valid)
  else $error("erf_obuf: CRC event longer than one cycle");

  assert property (@(posedge clk) disable iff (rst) ob_gnt |-> (ob_gnt_slot ? slot1_state : slot0_state) == SLOT_FREE &&
                   !(slot0_state inside {SLOT_FILL, SLOT_CHECK}) && !(slot1_state inside {SLOT_FILL, SLOT_CHECK}))
  else $error("erf_obuf: grant of a busy slot or while the decoder holds one");

  assert property (@(posedge clk) disable iff (rst) ob_gnt |-> !holder)
  else $error("erf_obuf: second grant while the decoder still holds a slot");

  // slot handover
  assert property (@(posedge clk) disable iff (rst) ob_crc_valid |-> dec_state == SLOT_CHECK)
  else $error("erf_obuf: CRC verdict while the decoder's slot %0d is not being checked", dec_slot);

  assert property (@(posedge clk) disable iff (rst) word_write |-> word_state != SLOT_FULL)
  else $error("erf_obuf: column write into full slot %0d", word_slot);

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    logic [1:0] state;
    assign state = slot ? slot1_state : slot0_state;

    assert property (@(posedge clk) disable iff (rst) state == SLOT_FREE && !(ob_gnt && ob_gnt_slot == slot) |=>
                     state == SLOT_FREE)
    else $error("erf_obuf: slot %0d taken without a grant", slot);

    assert property (@(posedge clk) disable iff (rst) state == SLOT_FULL && !(ob_free_valid && ob_free_slot == slot) &&
                     !(ob_cancel && dec_slot == slot) |=> state == SLOT_FULL)
    else $error("erf_obuf: full slot %0d left without a free or a cancel", slot);
  end

endmodule

bind erf_obuf erf_bus_obuf_checker u_erf_bus_obuf_checker (
    .clk          (clk),
    .rst          (rst),
    .ob_req       (ob_req),
    .ob_gnt       (ob_gnt),
    .ob_gnt_slot  (ob_gnt_slot),
    .ob_wr_valid  (ob_wr_valid),
    .ob_wr_slot   (ob_wr_slot),
    .ob_wr_col    (ob_wr_col),
    .ob_cancel    (ob_cancel),
    .ob_crc_valid (ob_crc_valid),
    .ob_crc_ok    (ob_crc_ok),
    .dd_valid     (dd_valid),
    .dd_ready     (dd_ready),
    .ob_rd_valid  (ob_rd_valid),
    .ob_rd_slot   (ob_rd_slot),
    .ob_free_valid(ob_free_valid),
    .ob_free_slot (ob_free_slot),
    .slot0_state  (slot_state_reg[0]),
    .slot1_state  (slot_state_reg[1]),
    .dec_slot     (dec_slot_reg),
    .word_write   (word_ready),
    .word_slot    (col_slot_reg)
);
