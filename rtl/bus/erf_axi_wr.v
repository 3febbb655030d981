// AXI4 writer of recovered pages, one INCR burst of Z beats per page.
// A request waits in a two-entry FIFO, asks the flow sequencer to commit, and raises AWVALID the cycle after the
// commit is granted. Beats are prefetched from the output buffer into a four-entry FIFO, which covers the read latency,
// and are sent once the burst's address has been accepted. At most two writes are outstanding, and their responses
// come back in order because every burst uses ID 0.
//
// The counters of owed W beats and expected B responses are cleared only by rst_por. After a reset of the block alone
// they still describe the bursts that the DRAM fabric has open, and the guard sends the owed beats with no strobes and
// takes the responses before any new address is issued.

`include "erf_defs.vh"

// BID is ignored because every burst uses ID 0. The prefetch credits keep the data FIFO from filling, so its s_ready
// is left unused.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
`pragma diagnostic ignore="-Wunused-but-set-net"
// verilog_format: on

module erf_axi_wr #(
    parameter CIRC     = 256,
    parameter CONTEXTS = 32,
    parameter CTX_W    = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input wire clk,
    input wire rst,
    input wire rst_por,

    // AXI4 write master
    output wire                   m_axi_awvalid,
    input  wire                   m_axi_awready,
    output wire [`ERF_ADDR_W-1:0] m_axi_awaddr,
    output wire [            3:0] m_axi_awid,
    output wire [            7:0] m_axi_awlen,
    output wire [            2:0] m_axi_awsize,
    output wire [            1:0] m_axi_awburst,
    output wire [            3:0] m_axi_awcache,
    output wire [            2:0] m_axi_awprot,
    output wire                   m_axi_wvalid,
    input  wire                   m_axi_wready,
    output wire [          127:0] m_axi_wdata,
    output wire [           15:0] m_axi_wstrb,
    output wire                   m_axi_wlast,
    input  wire                   m_axi_bvalid,
    output wire                   m_axi_bready,
    // every burst uses ID 0, and OKAY and EXOKAY are both good
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            3:0] m_axi_bid,
    input  wire [            1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */

    // write requests and commit
    input  wire                   wr_valid,
    output wire                   wr_ready,
    input  wire [      CTX_W-1:0] wr_ctx,
    input  wire [ `ERF_GEN_W-1:0] wr_gen,
    input  wire                   wr_slot,
    input  wire [`ERF_ADDR_W-1:0] wr_addr,
    output wire                   commit_req,
    output wire [      CTX_W-1:0] commit_ctx,
    output wire [ `ERF_GEN_W-1:0] commit_gen,
    input  wire                   commit_ack,
    input  wire                   commit_ok,
    output wire                   wr_done_valid,
    output wire [      CTX_W-1:0] wr_done_ctx,
    output wire [ `ERF_GEN_W-1:0] wr_done_gen,
    output wire                   wr_done_ok,

    // output buffer
    output wire         ob_rd_valid,
    output wire         ob_rd_slot,
    output wire [  7:0] ob_rd_beat,
    input  wire [127:0] ob_rd_data,
    output wire         ob_free_valid,
    output wire         ob_free_slot,

    // errors and status
    output wire [5:0] err_set,
    output wire       writer_idle,
    output wire       guard_active
);

  localparam GEN_W = `ERF_GEN_W;
  localparam ADDR_W = `ERF_ADDR_W;
  localparam Z = CIRC;
  localparam BEAT_W = 128;
  localparam integer LAST_BEAT_INDEX = Z - 1;
  localparam [7:0] LAST_BEAT = LAST_BEAT_INDEX[7:0];
  localparam REQ_W = CTX_W + GEN_W + 1 + ADDR_W;
  localparam DATA_DEPTH = 4;
  localparam DATA_COUNT_W = 3;
  localparam [DATA_COUNT_W-1:0] DATA_CREDITS = DATA_DEPTH;
  localparam [1:0] MAX_OUTSTANDING = 2'd2;
  localparam ERR_DRAM = 5;

  // commit states
  localparam [1:0] CM_IDLE = 2'd0;
  localparam [1:0] CM_REQ = 2'd1;
  localparam [1:0] CM_WAIT = 2'd2;
  localparam [1:0] CM_ADDR = 2'd3;

  // write-burst guard, cleared only by rst_por
  reg [1:0] por_bursts_reg;
  reg [7:0] por_beat_reg;
  reg [1:0] por_resps_reg;

  reg guard_reg;
  reg [1:0] commit_state_reg;
  reg awvalid_reg;
  reg [ADDR_W-1:0] awaddr_reg;

  // outstanding writes, committed and not yet answered
  reg [CTX_W-1:0] out_ctx_reg[0:1];
  reg [GEN_W-1:0] out_gen_reg[0:1];
  reg out_slot_reg[0:1];
  reg out_tail_reg;
  reg out_read_reg;
  reg out_head_reg;
  reg [1:0] out_count_reg;
  reg [1:0] unread_count_reg;

  reg [7:0] read_beat_reg;
  reg read_d1_reg;
  reg read_d2_reg;
  reg read_last_d1_reg;
  reg read_last_d2_reg;
  reg read_slot_d1_reg;
  reg read_slot_d2_reg;

  reg [1:0] free_pending_reg;
  reg free_valid_reg;
  reg free_slot_reg;

  reg done_valid_reg;
  reg [CTX_W-1:0] done_ctx_reg;
  reg [GEN_W-1:0] done_gen_reg;
  reg done_ok_reg;
  reg dram_error_reg;

  // request FIFO
  wire req_valid;
  wire req_pop;
  wire [REQ_W-1:0] req_data;
  wire [1:0] req_count;

  erf_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(2)
  ) u_req_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(wr_valid),
      .s_ready(wr_ready),
      .s_data ({wr_ctx, wr_gen, wr_slot, wr_addr}),
      .m_valid(req_valid),
      .m_ready(req_pop),
      .m_data (req_data),
      .count  (req_count)
  );

  wire [CTX_W-1:0] req_ctx = req_data[REQ_W-1-:CTX_W];
  wire [GEN_W-1:0] req_gen = req_data[ADDR_W+1+:GEN_W];
  wire req_slot = req_data[ADDR_W];
  wire [ADDR_W-1:0] req_addr = req_data[ADDR_W-1:0];

  // channel handshakes, none while rst is asserted
  wire aw_valid = awvalid_reg && !rst;
  wire aw_fire = aw_valid && m_axi_awready;
  wire data_valid;
  wire [BEAT_W-1:0] data_beat;
  wire [DATA_COUNT_W-1:0] data_count;
  wire w_valid = !rst && (por_bursts_reg != 2'd0) && (guard_reg || data_valid);
  wire w_fire = w_valid && m_axi_wready;
  wire w_last = (por_beat_reg == LAST_BEAT);
  wire b_ready = !rst;
  wire b_fire = m_axi_bvalid && b_ready;

  // commit sequence
  wire commit_start = (commit_state_reg == CM_IDLE) && req_valid && !guard_reg && (out_count_reg != MAX_OUTSTANDING);
  wire commit_answer = (commit_state_reg == CM_WAIT) && commit_ack;
  wire commit_granted = commit_answer && commit_ok;
  wire commit_refused = commit_answer && !commit_ok;
  wire b_pop = b_fire && !guard_reg && (out_count_reg != 2'd0);

  assign req_pop = commit_answer;

  always @(posedge clk) begin
    if (rst) begin
      commit_state_reg <= CM_IDLE;
      awvalid_reg <= 1'b0;
      awaddr_reg <= {ADDR_W{1'b0}};
    end else begin
      case (commit_state_reg)
        CM_IDLE: begin
          if (commit_start) begin
            commit_state_reg <= CM_REQ;
          end
        end
        CM_REQ: begin
          commit_state_reg <= CM_WAIT;
        end
        CM_WAIT: begin
          if (commit_granted) begin
            commit_state_reg <= CM_ADDR;
            awvalid_reg <= 1'b1;
            awaddr_reg <= req_addr;
          end else if (commit_refused) begin
            commit_state_reg <= CM_IDLE;
          end
        end
        default: begin
          if (aw_fire) begin
            commit_state_reg <= CM_IDLE;
            awvalid_reg <= 1'b0;
          end
        end
      endcase
    end
  end

  // outstanding table
  always @(posedge clk) begin
    if (commit_granted) begin
      out_ctx_reg[out_tail_reg]  <= req_ctx;
      out_gen_reg[out_tail_reg]  <= req_gen;
      out_slot_reg[out_tail_reg] <= req_slot;
    end
  end

  wire read_issue;
  wire read_last = read_issue && (read_beat_reg == LAST_BEAT);

  always @(posedge clk) begin
    if (rst) begin
      out_tail_reg <= 1'b0;
      out_read_reg <= 1'b0;
      out_head_reg <= 1'b0;
      out_count_reg <= 2'd0;
      unread_count_reg <= 2'd0;
    end else begin
      if (commit_granted) begin
        out_tail_reg <= !out_tail_reg;
      end
      if (read_last) begin
        out_read_reg <= !out_read_reg;
      end
      if (b_pop) begin
        out_head_reg <= !out_head_reg;
      end
      out_count_reg <= out_count_reg + {1'b0, commit_granted} - {1'b0, b_pop};
      unread_count_reg <= unread_count_reg + {1'b0, commit_granted} - {1'b0, read_last};
    end
  end

  // beat prefetch, counted against the data FIFO space
  wire [DATA_COUNT_W-1:0] data_in_use = data_count + {2'd0, read_d1_reg} + {2'd0, read_d2_reg};
  assign read_issue = !rst && (unread_count_reg != 2'd0) && (data_in_use < DATA_CREDITS);

  always @(posedge clk) begin
    if (rst) begin
      read_beat_reg <= 8'd0;
      read_d1_reg <= 1'b0;
      read_d2_reg <= 1'b0;
      read_last_d1_reg <= 1'b0;
      read_last_d2_reg <= 1'b0;
      read_slot_d1_reg <= 1'b0;
      read_slot_d2_reg <= 1'b0;
    end else begin
      if (read_issue) begin
        read_beat_reg <= read_last ? 8'd0 : read_beat_reg + 1'b1;
      end
      read_d1_reg <= read_issue;
      read_d2_reg <= read_d1_reg;
      read_last_d1_reg <= read_last;
      read_last_d2_reg <= read_last_d1_reg;
      read_slot_d1_reg <= out_slot_reg[out_read_reg];
      read_slot_d2_reg <= read_slot_d1_reg;
    end
  end

  wire data_ready_unused;

  erf_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(read_d2_reg),
      .s_ready(data_ready_unused),
      .s_data (ob_rd_data),
      .m_valid(data_valid),
      .m_ready(w_fire && !guard_reg),
      .m_data (data_beat),
      .count  (data_count)
  );

  // slot release, after the last beat has left the buffer or when the commit is refused
  always @(posedge clk) begin
    if (rst) begin
      free_pending_reg <= 2'd0;
      free_valid_reg <= 1'b0;
      free_slot_reg <= 1'b0;
    end else begin
      free_valid_reg <= (free_pending_reg != 2'd0);
      free_slot_reg <= !free_pending_reg[0];
      free_pending_reg <= (free_pending_reg & ~(free_pending_reg[0] ? 2'b01 : 2'b10)) |
          ((read_d2_reg && read_last_d2_reg) ? (2'b01 << read_slot_d2_reg) : 2'b00) |
          (commit_refused ? (2'b01 << req_slot) : 2'b00);
    end
  end

  // write responses
  always @(posedge clk) begin
    if (rst) begin
      done_valid_reg <= 1'b0;
      done_ctx_reg <= {CTX_W{1'b0}};
      done_gen_reg <= {GEN_W{1'b0}};
      done_ok_reg <= 1'b0;
      dram_error_reg <= 1'b0;
    end else begin
      done_valid_reg <= b_pop;
      dram_error_reg <= b_pop && m_axi_bresp[1];
      if (b_pop) begin
        done_ctx_reg <= out_ctx_reg[out_head_reg];
        done_gen_reg <= out_gen_reg[out_head_reg];
        done_ok_reg  <= !m_axi_bresp[1];
      end
    end
  end

  // burst and response counters
  always @(posedge clk) begin
    if (rst_por) begin
      por_bursts_reg <= 2'd0;
      por_beat_reg   <= 8'd0;
      por_resps_reg  <= 2'd0;
    end else begin
      por_bursts_reg <= por_bursts_reg + {1'b0, aw_fire} - {1'b0, w_fire && w_last};
      if (w_fire) begin
        por_beat_reg <= w_last ? 8'd0 : por_beat_reg + 1'b1;
      end
      por_resps_reg <= por_resps_reg + {1'b0, aw_fire} - {1'b0, b_fire && (por_resps_reg != 2'd0)};
    end
  end

  // The guard is armed by a reset that leaves bursts or responses open, and ends once both counters are zero.
  wire guard_owed = (por_bursts_reg != 2'd0) || (por_resps_reg != 2'd0);

  always @(posedge clk) begin
    if (rst) begin
      guard_reg <= !rst_por && guard_owed;
    end else if (!guard_owed) begin
      guard_reg <= 1'b0;
    end
  end

  // AXI outputs
  assign m_axi_awvalid = aw_valid;
  assign m_axi_awaddr = awaddr_reg;
  assign m_axi_awid = 4'd0;
  assign m_axi_awlen = LAST_BEAT;
  assign m_axi_awsize = 3'b100;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_wvalid = w_valid;
  assign m_axi_wdata = guard_reg ? {BEAT_W{1'b0}} : data_beat;
  assign m_axi_wstrb = guard_reg ? 16'h0000 : 16'hFFFF;
  assign m_axi_wlast = w_last;
  assign m_axi_bready = b_ready;

  // unit outputs
  assign commit_req = (commit_state_reg == CM_REQ) && !rst;
  assign commit_ctx = req_ctx;
  assign commit_gen = req_gen;
  assign wr_done_valid = done_valid_reg && !rst;
  assign wr_done_ctx = done_ctx_reg;
  assign wr_done_gen = done_gen_reg;
  assign wr_done_ok = done_ok_reg;
  assign ob_rd_valid = read_issue;
  assign ob_rd_slot = out_slot_reg[out_read_reg];
  assign ob_rd_beat = read_beat_reg;
  assign ob_free_valid = free_valid_reg && !rst;
  assign ob_free_slot = free_slot_reg;
  assign err_set = {dram_error_reg && !rst, {ERR_DRAM{1'b0}}};
  assign writer_idle = (req_count == 2'd0) && (commit_state_reg == CM_IDLE) && (out_count_reg == 2'd0) &&
      (free_pending_reg == 2'd0) && !free_valid_reg && !guard_reg;
  assign guard_active = guard_reg;

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
