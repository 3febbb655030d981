// Formal wrapper of erf_obuf: each slot has one owner at a time, and the slot states follow the handshakes
module erf_obuf_formal #(
    parameter int CIRC = 64
) (
    input logic clk,
    input logic rst,
    input logic ob_req,
    input logic ob_wr_valid,
    input logic [CIRC-1:0] ob_wr_data,
    input logic ob_cancel,
    input logic dd_valid,
    input logic dd_ready,
    input logic ob_rd_valid,
    input logic ob_rd_slot,
    input logic [7:0] ob_rd_beat,
    input logic ob_free_valid,
    input logic ob_free_slot
);

  // owners as seen from the handshakes
  localparam logic [1:0] OWN_FREE = 2'd0;
  localparam logic [1:0] OWN_DECODER = 2'd1;
  localparam logic [1:0] OWN_RESULT = 2'd2;
  localparam logic [1:0] OWN_WRITER = 2'd3;

  logic ob_gnt;
  logic ob_gnt_slot;
  logic ob_crc_valid;
  logic ob_crc_ok;
  logic [127:0] ob_rd_data;

  logic [1:0] owner_reg[2];
  logic dec_slot_reg;
  logic [7:0] cols_reg;

  erf_obuf #(
      .CIRC(CIRC)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .ob_req       (ob_req),
      .ob_gnt       (ob_gnt),
      .ob_gnt_slot  (ob_gnt_slot),
      .ob_wr_valid  (ob_wr_valid),
      .ob_wr_slot   (dec_slot_reg),
      .ob_wr_col    (cols_reg[6:0]),
      .ob_wr_data   (ob_wr_data),
      .ob_cancel    (ob_cancel),
      .ob_crc_valid (ob_crc_valid),
      .ob_crc_ok    (ob_crc_ok),
      .dd_valid     (dd_valid),
      .dd_ready     (dd_ready),
      .ob_rd_valid  (ob_rd_valid),
      .ob_rd_slot   (ob_rd_slot),
      .ob_rd_beat   (ob_rd_beat),
      .ob_rd_data   (ob_rd_data),
      .ob_free_valid(ob_free_valid),
      .ob_free_slot (ob_free_slot)
  );

  // start in reset
  logic init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (rst);

  wire live = !init && !rst;
  wire [1:0] dec_owner = owner_reg[dec_slot_reg];
  wire dec_holds = (dec_owner == OWN_DECODER) || (dec_owner == OWN_RESULT);
  wire filling = (dec_owner == OWN_DECODER) && !cols_reg[7];

  // A result taken by the flow hands a good page over to the writer. Requests and results are free, so the decoder
  // may ask for a slot while it holds one, and its result may be taken at any time. It writes the columns of the slot
  // it was granted in order, once each, and cancels only a slot it still holds. The writer reads and frees only a
  // slot that was handed over.
  wire hand_over = dd_valid && dd_ready && (dec_owner == OWN_RESULT);
  always @* if (ob_wr_valid) assume (filling);
  always @* if (ob_cancel) assume (dec_holds);
  always @* if (ob_rd_valid) assume (owner_reg[ob_rd_slot] == OWN_WRITER);
  always @* if (ob_free_valid) assume (owner_reg[ob_free_slot] == OWN_WRITER);

  always @(posedge clk) begin
    if (rst) begin
      owner_reg[0] <= OWN_FREE;
      owner_reg[1] <= OWN_FREE;
      dec_slot_reg <= 1'b0;
      cols_reg <= '0;
    end else begin
      if (ob_wr_valid && !ob_cancel) begin
        cols_reg <= cols_reg + 8'd1;
      end
      if (ob_crc_valid) begin
        owner_reg[dec_slot_reg] <= ob_crc_ok ? OWN_RESULT : OWN_FREE;
      end
      if (hand_over) begin
        owner_reg[dec_slot_reg] <= OWN_WRITER;
      end
      if (ob_free_valid) begin
        owner_reg[ob_free_slot] <= OWN_FREE;
      end
      if (ob_cancel) begin
        owner_reg[dec_slot_reg] <= OWN_FREE;
      end
      if (ob_gnt) begin
        owner_reg[ob_gnt_slot] <= OWN_DECODER;
        dec_slot_reg <= ob_gnt_slot;
        cols_reg <= '0;
      end
    end
  end

  // grants, and no second slot to a decoder that holds one
  always @* if (live && ob_gnt) assert (owner_reg[ob_gnt_slot] == OWN_FREE);
  always @* if (live && ob_gnt) assert (!dec_holds);

  // A CRC verdict comes only for the decoder's own slot once its last column is in.
  always @* if (live && ob_crc_valid) assert ((dec_owner == OWN_DECODER) && cols_reg[7]);

  // The RAM write of a column, one cycle late, never lands in a slot that holds a finished page.
  wire word_write = u_dut.word_ready;
  wire word_slot = u_dut.col_slot_reg;
  always @*
    if (live && word_write)
      assert ((owner_reg[word_slot] != OWN_RESULT) && (owner_reg[word_slot] != OWN_WRITER));

  // slot states against the owners
  wire [1:0] state0 = u_dut.slot_state_reg[0];
  wire [1:0] state1 = u_dut.slot_state_reg[1];
  always @* if (!init) assert ((state0 == 2'd0) == (owner_reg[0] == OWN_FREE));
  always @* if (!init) assert ((state1 == 2'd0) == (owner_reg[1] == OWN_FREE));
  always @* if (!init) assert ((state0 == 2'd3) == ((owner_reg[0] == OWN_RESULT) || (owner_reg[0] == OWN_WRITER)));
  always @* if (!init) assert ((state1 == 2'd3) == ((owner_reg[1] == OWN_RESULT) || (owner_reg[1] == OWN_WRITER)));
  always @*
    if (!init && ((dec_owner == OWN_DECODER) || (dec_owner == OWN_RESULT)))
      assert (u_dut.dec_slot_reg == dec_slot_reg);

endmodule
