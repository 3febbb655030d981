// Formal wrapper of erf_hd_top: one output packet per input packet, in input order, between resets
`include "erf_hd_defs.vh"

module erf_hd_order_formal #(
    parameter int CIRC = 64
) (
    input logic clk,
    input logic rst,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [`ERF_HD_ADDR_W-1:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [3:0] s_apb_pstrb,
    input logic [2:0] s_apb_pprot,
    input logic s_cw_tvalid,
    input logic [`ERF_HD_BEAT_BITS-1:0] s_cw_tdata,
    input logic s_cw_tlast,
    input logic [`ERF_HD_TAG_W:0] s_cw_tuser,
    input logic m_cw_tready
);

  localparam int TAG_W = `ERF_HD_TAG_W;
  localparam int COUNT_W = 3;

  `include "erf_hd_top_formal.svh"

  // An accepted beat with the first-beat flag starts an input packet, and an output beat with TLAST ends one.
  wire packet_in = s_cw_tvalid && s_cw_tready && s_cw_tuser[0];
  wire packet_out = m_cw_tvalid && m_cw_tready && m_cw_tlast;
  wire [TAG_W-1:0] tag_in = s_cw_tuser[TAG_W:1];
  wire [TAG_W-1:0] tag_out = m_cw_tuser[TAG_W:1];

  // steps of a packet through the units
  wire take_first = u_dut.u_in.take_first;
  wire move = u_dut.u_in.move;
  wire hand_take = u_dut.hand_valid && u_dut.hand_ready;
  wire wait_go = u_dut.u_frames.wait_go;
  wire drain_take = u_dut.drain_valid && u_dut.drain_ready;
  wire last_issue = u_dut.u_out.last_issue;
  wire finish = u_dut.u_out.finish;

  // Packets are numbered from reset, modulo 8, and each step counts the packets that passed it. The tag of packet n
  // is kept in tag_reg[n], so every step can be checked against it.
  logic [COUNT_W-1:0] in_count_reg;
  logic [COUNT_W-1:0] take_count_reg;
  logic [COUNT_W-1:0] move_count_reg;
  logic [COUNT_W-1:0] hand_count_reg;
  logic [COUNT_W-1:0] go_count_reg;
  logic [COUNT_W-1:0] drain_count_reg;
  logic [COUNT_W-1:0] issue_count_reg;
  logic [COUNT_W-1:0] finish_count_reg;
  logic [COUNT_W-1:0] out_count_reg;
  logic [TAG_W-1:0] tag_reg[1<<COUNT_W];

  always @(posedge clk) begin
    if (rst) begin
      in_count_reg <= '0;
      take_count_reg <= '0;
      move_count_reg <= '0;
      hand_count_reg <= '0;
      go_count_reg <= '0;
      drain_count_reg <= '0;
      issue_count_reg <= '0;
      finish_count_reg <= '0;
      out_count_reg <= '0;
    end else begin
      in_count_reg <= in_count_reg + COUNT_W'(packet_in);
      take_count_reg <= take_count_reg + COUNT_W'(take_first);
      move_count_reg <= move_count_reg + COUNT_W'(move);
      hand_count_reg <= hand_count_reg + COUNT_W'(hand_take);
      go_count_reg <= go_count_reg + COUNT_W'(wait_go);
      drain_count_reg <= drain_count_reg + COUNT_W'(drain_take);
      issue_count_reg <= issue_count_reg + COUNT_W'(last_issue);
      finish_count_reg <= finish_count_reg + COUNT_W'(finish);
      out_count_reg <= out_count_reg + COUNT_W'(packet_out);
    end
  end

  always @(posedge clk) begin
    if (packet_in) begin
      tag_reg[in_count_reg] <= tag_in;
    end
  end

  wire [COUNT_W-1:0] open_packets = in_count_reg - out_count_reg;

  // the property: no output packet without an input packet, and each carries the tag of the input packet of its number
  always @* if (live && packet_out) assert (open_packets != '0);
  always @* if (live && packet_out) assert (tag_out == tag_reg[out_count_reg]);

  // At most six packets are open. The input's closing and receive places are held together only while the wait
  // role is free, so the block never holds a packet in each of its seven places.
  always @* if (!init) assert (open_packets != 3'd7);
  always @* if (!init && u_dut.u_in.cl_valid_reg && u_dut.u_in.rx_valid_reg) assert (!u_dut.u_frames.wait_busy_reg);

  // Steps that lead there, each asserted too: one packet at most between two steps, held in the unit's own slot,
  // and with the tag of its number.
  wire first_waiting = u_dut.u_in.valid_a_reg && u_dut.u_in.first_a_reg;

  always @* if (!init) assert ((in_count_reg - take_count_reg) == COUNT_W'(first_waiting));
  always @* if (!init) assert ((take_count_reg - move_count_reg) == COUNT_W'(u_dut.u_in.rx_valid_reg));
  always @* if (!init) assert ((move_count_reg - hand_count_reg) == COUNT_W'(u_dut.u_in.cl_valid_reg));
  always @* if (!init) assert ((hand_count_reg - go_count_reg) == COUNT_W'(u_dut.u_frames.wait_busy_reg));
  always @* if (!init) assert ((go_count_reg - drain_count_reg) == COUNT_W'(u_dut.u_frames.decode_busy_reg));
  always @* if (!init) assert ((drain_count_reg - issue_count_reg) == COUNT_W'(u_dut.u_out.active_reg));
  always @* if (!init) assert ((issue_count_reg - out_count_reg) <= COUNT_W'(1));
  always @* if (!init) assert ((issue_count_reg - finish_count_reg) <= COUNT_W'(1));

  always @* if (!init && first_waiting) assert (u_dut.u_in.tag_a_reg == tag_reg[take_count_reg]);
  always @* if (!init && u_dut.u_in.rx_valid_reg) assert (u_dut.u_in.rx_tag_reg == tag_reg[move_count_reg]);
  always @* if (!init && u_dut.u_in.cl_valid_reg) assert (u_dut.u_in.cl_tag_reg == tag_reg[hand_count_reg]);
  always @*
    if (!init && u_dut.u_frames.wait_busy_reg)
      assert (u_dut.u_frames.wait_record_reg[`ERF_HD_HAND_TAG] == tag_reg[go_count_reg]);
  always @*
    if (!init && u_dut.u_frames.decode_busy_reg)
      assert (u_dut.u_frames.decode_record_reg[`ERF_HD_DRAIN_TAG] == tag_reg[drain_count_reg]);
  always @*
    if (!init && u_dut.u_out.active_reg)
      assert (u_dut.u_out.record_reg[`ERF_HD_DRAIN_TAG] == tag_reg[issue_count_reg]);
  always @*
    if (!init && (issue_count_reg != finish_count_reg))
      assert (u_dut.u_out.finish_record_reg[`ERF_HD_DRAIN_TAG] == tag_reg[finish_count_reg]);
  always @*
    if (!init && (finish_count_reg != out_count_reg))
      assert (u_dut.u_out.status_reg[`ERF_HD_REC_TAG] == tag_reg[out_count_reg]);

  // The output unit holds its beats in a read pipeline of two stages, a delay line of three and the FIFO. Its credit
  // count covers all of them, the CRC stages run beside the delay line, and a packet's last beat is among them from
  // its last read until it leaves. Until then the next packet cannot issue its last read.
  localparam int ENTRY_LAST = `ERF_HD_BEAT_BITS + 1;
  localparam int FIFO_DEPTH = 8;

  wire [1:0] read_valid = u_dut.u_out.read_valid_reg;
  wire [1:0] read_last = u_dut.u_out.read_last_reg;
  wire [2:0] delay_valid = u_dut.u_out.delay_valid_reg;
  wire [2:0] delay_last = {
    u_dut.u_out.delay_entry_reg[2][ENTRY_LAST],
    u_dut.u_out.delay_entry_reg[1][ENTRY_LAST],
    u_dut.u_out.delay_entry_reg[0][ENTRY_LAST]
  };
  wire [3:0] fifo_count = u_dut.u_out.u_fifo.count_reg;
  wire [2:0] fifo_read = u_dut.u_out.u_fifo.read_ptr_reg;
  wire [2:0] fifo_write = u_dut.u_out.u_fifo.write_ptr_reg;
  wire [3:0] outstanding = u_dut.u_out.outstanding_reg;

  logic [FIFO_DEPTH-1:0] fifo_last;
  logic [3:0] fifo_lasts;
  logic [3:0] pipe_beats;
  logic [3:0] pipe_lasts;

  always @* begin
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      fifo_last[i] = u_dut.u_out.u_fifo.storage[i][ENTRY_LAST];
    end
    fifo_lasts = '0;
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      if (4'(i) < fifo_count) begin
        fifo_lasts = fifo_lasts + 4'(fifo_last[3'(fifo_read+3'(i))]);
      end
    end
    pipe_beats = 4'(read_valid[0]) + 4'(read_valid[1]) + 4'(delay_valid[0]) + 4'(delay_valid[1]) + 4'(delay_valid[2]);
    pipe_lasts = 4'(read_valid[0] && read_last[0]) + 4'(read_valid[1] && read_last[1]) +
        4'(delay_valid[0] && delay_last[0]) + 4'(delay_valid[1] && delay_last[1]) + 4'(delay_valid[2] && delay_last[2]);
  end

  // packets between their last read and their verdict, and between their verdict and their last beat leaving
  wire [COUNT_W-1:0] finishing = issue_count_reg - finish_count_reg;
  wire [COUNT_W-1:0] leaving = finish_count_reg - out_count_reg;

  // FIFO bookkeeping
  always @* if (!init) assert (fifo_count <= 4'(FIFO_DEPTH));
  always @* if (!init) assert (fifo_write == 3'(fifo_read + 3'(fifo_count)));
  always @* if (!init) assert (u_dut.u_out.u_fifo.empty_reg == (fifo_count == '0));
  always @* if (!init) assert (u_dut.u_out.u_fifo.full_reg == (fifo_count == 4'(FIFO_DEPTH)));

  // credits and last beats
  always @* if (!init) assert (outstanding == pipe_beats + fifo_count);
  always @* if (!init) assert (outstanding <= 4'(FIFO_DEPTH));
  always @* if (!init) assert (4'(finishing) == pipe_lasts);
  always @* if (!init) assert (4'(leaving) == fifo_lasts);

  // Beats in flight, oldest first: the FIFO from its head, then the delay line and the read pipeline. At most one of
  // them is a last beat, and the beats behind it are those the active packet has read so far.
  localparam int SPOTS = FIFO_DEPTH + 5;

  logic [SPOTS-1:0] spot_valid;
  logic [SPOTS-1:0] spot_last;
  logic [3:0] lasts;
  logic [4:0] behind;
  logic seen_last;

  always @* begin
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      spot_valid[i] = 4'(i) < fifo_count;
      spot_last[i]  = spot_valid[i] && fifo_last[3'(fifo_read+3'(i))];
    end
    spot_valid[FIFO_DEPTH+0] = delay_valid[2];
    spot_valid[FIFO_DEPTH+1] = delay_valid[1];
    spot_valid[FIFO_DEPTH+2] = delay_valid[0];
    spot_valid[FIFO_DEPTH+3] = read_valid[1];
    spot_valid[FIFO_DEPTH+4] = read_valid[0];
    spot_last[FIFO_DEPTH+0] = delay_valid[2] && delay_last[2];
    spot_last[FIFO_DEPTH+1] = delay_valid[1] && delay_last[1];
    spot_last[FIFO_DEPTH+2] = delay_valid[0] && delay_last[0];
    spot_last[FIFO_DEPTH+3] = read_valid[1] && read_last[1];
    spot_last[FIFO_DEPTH+4] = read_valid[0] && read_last[0];
    lasts = '0;
    behind = '0;
    seen_last = 1'b0;
    for (int i = 0; i < SPOTS; i++) begin
      if (seen_last && spot_valid[i]) behind = behind + 1'b1;
      if (spot_last[i]) begin
        lasts = lasts + 1'b1;
        seen_last = 1'b1;
      end
    end
  end

  always @* if (!init) assert (lasts == 4'(finishing + leaving));
  always @* if (!init) assert (lasts <= 4'd1);
  always @* if (!init && (lasts == 4'd1)) assert (behind == (u_dut.u_out.active_reg ? u_dut.u_out.beat_reg : 5'd0));

  // CRC stages beside the delay line, so its verdict comes with the last beat's push
  always @* if (!init) assert (u_dut.u_out.u_crc.stage1_valid_reg == delay_valid[0]);
  always @* if (!init) assert (u_dut.u_out.u_crc.stage2_valid_reg == delay_valid[1]);
  always @* if (!init) assert (u_dut.u_out.u_crc.done_reg == (delay_valid[2] && delay_last[2]));
  always @* if (!init && delay_valid[0]) assert (u_dut.u_out.u_crc.stage1_last_reg == delay_last[0]);
  always @* if (!init && delay_valid[1]) assert (u_dut.u_out.u_crc.stage2_last_reg == delay_last[1]);

  // reach the input's three places held at once, the units after it each holding a packet, and a packet leaving
  always @* if (live) cover (first_waiting && u_dut.u_in.rx_valid_reg && u_dut.u_in.cl_valid_reg);
  always @*
    if (live)
      cover (u_dut.u_in.cl_valid_reg && u_dut.u_frames.wait_busy_reg && u_dut.u_frames.decode_busy_reg &&
      u_dut.u_out.active_reg);
  always @* if (live) cover (packet_out);

endmodule
