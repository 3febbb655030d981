`include "erf_hd_defs.vh"

// Output unit of the hard decoder, one information beat per cycle from the drain buffer.
// Parity beat p is read with info beat p + 1 on a bank that read leaves idle, so the difference counts and the CRC-32C
// are final with the last info beat. Reads run ahead on credit into a small FIFO, and the drain buffer is released as
// its last read is issued. Every beat waits in a delay line as long as the CRC and the counts take, so the status
// record is ready when the last beat reaches the FIFO.
module erf_hd_out (
    clk,
    rst,
    drain_valid,
    drain_ready,
    drain_record,
    out_rd_en,
    out_rd_word,
    out_rd_dec,
    out_rd_rec,
    drain_release,
    m_cw_tdata,
    m_cw_tvalid,
    m_cw_tready,
    m_cw_tlast,
    m_cw_tuser,
    ev_leave,
    ev_outcome,
    ev_iterations
);

  parameter CIRC = 256;

  localparam Z = CIRC;
  localparam GROUPS = 9 * Z / 64;
  localparam GROUP_W = $clog2(GROUPS);
  localparam integer OUT_BEATS = Z / 2;
  localparam BEAT_W = $clog2(OUT_BEATS);
  localparam integer PARITY_BEATS = Z / 16;
  localparam integer PARITY_WORD = OUT_BEATS / 4;
  localparam BANKS = `ERF_HD_BANKS;
  localparam BEAT_BITS = `ERF_HD_BEAT_BITS;
  localparam WORD_BITS = `ERF_HD_GROUP_BITS;
  localparam DRAIN_W = `ERF_HD_DRAIN_W;
  localparam REC_W = `ERF_HD_REC_W;
  localparam ITER_W = `ERF_HD_ITER_W;
  localparam BEATS_W = `ERF_HD_BEATS_W;
  localparam FLIPS_W = `ERF_HD_FLIPS_W;
  localparam ENTRY_W = BEAT_BITS + 2;
  localparam DELAY = 3;

  // Eight entries cover the six cycles from a read to the FIFO head, so reads never wait on an always ready stream.
  localparam FIFO_DEPTH = 8;
  localparam CREDIT_W = 4;
  localparam [CREDIT_W-1:0] CREDITS = FIFO_DEPTH;

  localparam integer LAST_BEAT_INDEX = OUT_BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_INDEX[BEAT_W-1:0];
  localparam [BEAT_W-1:0] PARITY_LAST = PARITY_BEATS[BEAT_W-1:0];
  localparam [GROUP_W-1:0] PARITY_BASE = PARITY_WORD[GROUP_W-1:0];
  localparam [BEATS_W-1:0] OUT_BEATS_COUNT = OUT_BEATS[BEATS_W-1:0];

  input wire clk;
  input wire rst;

  // drain buffer
  input wire drain_valid;
  output wire drain_ready;
  input wire [DRAIN_W-1:0] drain_record;
  output wire [BANKS-1:0] out_rd_en;
  output wire [BANKS*GROUP_W-1:0] out_rd_word;
  input wire [WORD_BITS-1:0] out_rd_dec;
  input wire [WORD_BITS-1:0] out_rd_rec;
  output wire drain_release;

  // codeword output
  output wire [BEAT_BITS-1:0] m_cw_tdata;
  output wire m_cw_tvalid;
  input wire m_cw_tready;
  output wire m_cw_tlast;
  output wire [REC_W:0] m_cw_tuser;

  // events
  output wire ev_leave;
  output wire [2:0] ev_outcome;
  output wire [ITER_W-1:0] ev_iterations;

  // read issue
  reg active_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg [DRAIN_W-1:0] record_reg;
  reg [DRAIN_W-1:0] finish_record_reg;
  reg [CREDIT_W-1:0] outstanding_reg;

  wire pop;
  wire issue = active_reg && (outstanding_reg < CREDITS);
  wire last_issue = issue && (beat_reg == LAST_BEAT);

  assign drain_ready   = !active_reg || last_issue;
  assign drain_release = last_issue;
  wire take = drain_valid && drain_ready;

  always @(posedge clk) begin
    if (rst) begin
      active_reg <= 1'b0;
      beat_reg <= {BEAT_W{1'b0}};
      outstanding_reg <= {CREDIT_W{1'b0}};
    end else begin
      if (take) begin
        active_reg <= 1'b1;
        beat_reg   <= {BEAT_W{1'b0}};
      end else if (last_issue) begin
        active_reg <= 1'b0;
      end else if (issue) begin
        beat_reg <= beat_reg + 1'b1;
      end
      outstanding_reg <= outstanding_reg + {{(CREDIT_W - 1) {1'b0}}, issue} - {{(CREDIT_W - 1) {1'b0}}, pop};
    end
  end

  // The record of the frame being read is replaced as its last read goes out, so the status uses a copy.
  always @(posedge clk) begin
    if (take) begin
      record_reg <= drain_record;
    end
    if (last_issue) begin
      finish_record_reg <= record_reg;
    end
  end

  // info and parity addresses
  wire [BEATS_W-1:0] beats = record_reg[`ERF_HD_DRAIN_BEATS];
  wire [BEATS_W-1:0] beat_wide = {{(BEATS_W - BEAT_W) {1'b0}}, beat_reg};
  wire [BEAT_W-1:0] parity_beat = beat_reg - 1'b1;
  wire parity_issue = issue && (beat_reg != {BEAT_W{1'b0}}) && (beat_reg <= PARITY_LAST);
  wire [1:0] info_bank = beat_reg[1:0];
  wire [1:0] parity_bank = parity_beat[1:0];
  wire [GROUP_W-1:0] info_word = {{(GROUP_W - BEAT_W + 2) {1'b0}}, beat_reg[BEAT_W-1:2]};
  wire [GROUP_W-1:0] parity_word = PARITY_BASE + {{(GROUP_W - BEAT_W + 2) {1'b0}}, parity_beat[BEAT_W-1:2]};

  // Beats at or past the packet's length read as zero.
  wire info_zero = (beat_wide >= beats);
  wire parity_zero = (beat_wide + OUT_BEATS_COUNT - 1'b1 >= beats);

  genvar k;
  generate
    for (k = 0; k < BANKS; k = k + 1) begin : g_bank
      localparam [1:0] BANK = k;

      assign out_rd_en[k] = issue && ((info_bank == BANK) || (parity_issue && (parity_bank == BANK)));
      assign out_rd_word[k*GROUP_W+:GROUP_W] = (info_bank == BANK) ? info_word : parity_word;
    end
  endgenerate

  // read pipeline, two cycles to the data
  reg [1:0] read_valid_reg;
  reg [1:0] read_first_reg;
  reg [1:0] read_last_reg;
  reg [1:0] read_zero_reg;
  reg [1:0] read_parity_reg;
  reg [1:0] read_parity_zero_reg;
  reg [1:0] read_bank_reg[0:1];
  reg [1:0] read_parity_bank_reg[0:1];

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg  <= 2'b00;
      read_parity_reg <= 2'b00;
    end else begin
      read_valid_reg  <= {read_valid_reg[0], issue};
      read_parity_reg <= {read_parity_reg[0], parity_issue};
    end
  end

  always @(posedge clk) begin
    read_first_reg <= {read_first_reg[0], beat_reg == {BEAT_W{1'b0}}};
    read_last_reg <= {read_last_reg[0], beat_reg == LAST_BEAT};
    read_zero_reg <= {read_zero_reg[0], info_zero};
    read_parity_zero_reg <= {read_parity_zero_reg[0], parity_zero};
    read_bank_reg[0] <= info_bank;
    read_bank_reg[1] <= read_bank_reg[0];
    read_parity_bank_reg[0] <= parity_bank;
    read_parity_bank_reg[1] <= read_parity_bank_reg[0];
  end

  wire data_valid = read_valid_reg[1];
  wire data_first = read_first_reg[1];
  wire data_last = read_last_reg[1];
  wire info_keep = !read_zero_reg[1];
  wire parity_keep = read_parity_reg[1] && !read_parity_zero_reg[1];

  // bank select and zero mask
  reg [BEAT_BITS-1:0] info_dec;
  reg [BEAT_BITS-1:0] info_rec;
  reg [BEAT_BITS-1:0] parity_dec;
  reg [BEAT_BITS-1:0] parity_rec;
  integer b;

  always @* begin
    info_dec   = {BEAT_BITS{1'b0}};
    info_rec   = {BEAT_BITS{1'b0}};
    parity_dec = {BEAT_BITS{1'b0}};
    parity_rec = {BEAT_BITS{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      if (info_keep && (read_bank_reg[1] == b[1:0])) begin
        info_dec = out_rd_dec[b*BEAT_BITS+:BEAT_BITS];
        info_rec = out_rd_rec[b*BEAT_BITS+:BEAT_BITS];
      end
      if (parity_keep && (read_parity_bank_reg[1] == b[1:0])) begin
        parity_dec = out_rd_dec[b*BEAT_BITS+:BEAT_BITS];
        parity_rec = out_rd_rec[b*BEAT_BITS+:BEAT_BITS];
      end
    end
  end

  // CRC-32C of the information bits
  wire crc_valid;
  wire crc_match;

  erf_crc32c #(
      .DATA_W(BEAT_BITS)
  ) u_crc (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (data_valid),
      .in_first (data_first),
      .in_last  (data_last),
      .in_data  (info_dec),
      .crc_valid(crc_valid),
      .crc_match(crc_match)
  );

  // difference counts
  wire [FLIPS_W-1:0] flips_up;
  wire [FLIPS_W-1:0] flips_down;

  erf_hd_out_flips u_flips (
      .clk       (clk),
      .rst       (rst),
      .in_valid  (data_valid),
      .in_first  (data_first),
      .info_dec  (info_dec),
      .info_rec  (info_rec),
      .parity_dec(parity_dec),
      .parity_rec(parity_rec),
      .up        (flips_up),
      .down      (flips_down)
  );

  // delay line
  reg [DELAY-1:0] delay_valid_reg;
  reg [ENTRY_W-1:0] delay_entry_reg[0:DELAY-1];
  integer d;

  always @(posedge clk) begin
    if (rst) begin
      delay_valid_reg <= {DELAY{1'b0}};
    end else begin
      delay_valid_reg <= {delay_valid_reg[DELAY-2:0], data_valid};
    end
  end

  always @(posedge clk) begin
    delay_entry_reg[0] <= {data_last, data_first, info_dec};
    for (d = 1; d < DELAY; d = d + 1) begin
      delay_entry_reg[d] <= delay_entry_reg[d-1];
    end
  end

  wire push = delay_valid_reg[DELAY-1];
  wire [ENTRY_W-1:0] push_entry = delay_entry_reg[DELAY-1];
  // The CRC's verdict comes with the last beat's push.
  wire finish = crc_valid;

  // outcome, in order of precedence
  reg [2:0] outcome;
  always @* begin
    if (finish_record_reg[`ERF_HD_DRAIN_LENGTH]) begin
      outcome = `ERF_HD_OUT_LENGTH;
    end else if (finish_record_reg[`ERF_HD_DRAIN_ERASED]) begin
      outcome = `ERF_HD_OUT_ERASED;
    end else if (finish_record_reg[`ERF_HD_DRAIN_ALL_ZERO]) begin
      outcome = `ERF_HD_OUT_ALL_ZERO;
    end else if (!finish_record_reg[`ERF_HD_DRAIN_ZERO]) begin
      outcome = `ERF_HD_OUT_UNCORR;
    end else if (!crc_match) begin
      outcome = `ERF_HD_OUT_CRC;
    end else if (finish_record_reg[`ERF_HD_DRAIN_DECODED]) begin
      outcome = `ERF_HD_OUT_CORRECTED;
    end else begin
      outcome = `ERF_HD_OUT_CLEAN;
    end
  end

  // status record
  wire [REC_W-1:0] status;

  assign status[`ERF_HD_REC_TAG] = finish_record_reg[`ERF_HD_DRAIN_TAG];
  assign status[`ERF_HD_REC_OUTCOME] = outcome;
  assign status[`ERF_HD_REC_STOP] = finish_record_reg[`ERF_HD_DRAIN_STOP];
  assign status[`ERF_HD_REC_ITER] = finish_record_reg[`ERF_HD_DRAIN_ITER];
  assign status[31:26] = 6'd0;
  assign status[`ERF_HD_REC_WEIGHT_IN] = finish_record_reg[`ERF_HD_DRAIN_W_IN];
  assign status[47:45] = 3'd0;
  assign status[`ERF_HD_REC_WEIGHT_OUT] = finish_record_reg[`ERF_HD_DRAIN_W_OUT];
  assign status[63:61] = 3'd0;
  assign status[`ERF_HD_REC_FLIPS_UP] = flips_up;
  assign status[`ERF_HD_REC_FLIPS_DOWN] = flips_down;
  assign status[`ERF_HD_REC_BEATS] = finish_record_reg[`ERF_HD_DRAIN_BEATS];
  assign status[127:112] = 16'd0;

  // One status register is enough: the FIFO is shorter than a packet, so a frame's last beat has left before the
  // next frame's last beat is read.
  reg [REC_W-1:0] status_reg;

  always @(posedge clk) begin
    if (finish) begin
      status_reg <= status;
    end
  end

  // output FIFO
  wire fifo_ready_unused;
  wire [CREDIT_W-1:0] fifo_count_unused;
  wire [ENTRY_W-1:0] head;
  wire head_last;

  erf_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push),
      .s_ready(fifo_ready_unused),
      .s_data (push_entry),
      .m_valid(m_cw_tvalid),
      .m_ready(m_cw_tready),
      .m_data (head),
      .count  (fifo_count_unused)
  );

  // The FIFO's storage has no reset, so the sideband is qualified with valid to leave reset known.
  assign pop = m_cw_tvalid && m_cw_tready;
  assign head_last = m_cw_tvalid && head[ENTRY_W-1];
  assign m_cw_tdata = head[BEAT_BITS-1:0];
  assign m_cw_tlast = head_last;
  assign m_cw_tuser = {head_last ? status_reg : {REC_W{1'b0}}, m_cw_tvalid && head[BEAT_BITS]};

  // leave event
  reg leave_reg;
  reg [2:0] leave_outcome_reg;
  reg [ITER_W-1:0] leave_iterations_reg;

  always @(posedge clk) begin
    if (rst) begin
      leave_reg <= 1'b0;
    end else begin
      leave_reg <= pop && head_last;
    end
  end

  always @(posedge clk) begin
    if (pop && head_last) begin
      leave_outcome_reg <= status_reg[`ERF_HD_REC_OUTCOME];
      leave_iterations_reg <= status_reg[`ERF_HD_REC_ITER];
    end
  end

  assign ev_leave = leave_reg;
  assign ev_outcome = leave_outcome_reg;
  assign ev_iterations = leave_iterations_reg;

endmodule
