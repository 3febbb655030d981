`include "erf_defs.vh"

// Code table: pass-1 entries and pass-2 write order in two single-port RAMs.
// Firmware writes are checked and taken only while the engine is disabled and the decoder idle. Firmware reads are
// served at any time and take the read port from the decoder's prefetch for one cycle. Every request is answered two
// cycles after cfg_valid.
module erf_ldpc_code_table #(
    parameter CIRC = 256
) (
    clk,
    rst,
    cfg_valid,
    cfg_write,
    cfg_addr,
    cfg_wdata,
    cfg_ready,
    cfg_rdata,
    cfg_error,
    ctrl_enable,
    dec_busy,
    fetch_req,
    fetch_index,
    fetch_grant,
    fetch_col,
    fetch_shift,
    fetch_pos2
);

  localparam CFG_ADDR_W = 14;
  localparam CFG_DATA_W = 32;
  localparam SHIFT_W = (CIRC > 1) ? $clog2(CIRC) : 1;
  localparam integer CIRC_INT = CIRC;
  localparam [8:0] CIRC_LIMIT = CIRC_INT[8:0];
  localparam P1_W = 17;
  localparam P2_W = `ERF_POS_W;
  localparam INDEX_W = `ERF_CIRC_IDX_W;

  input wire clk;
  input wire rst;
  input wire cfg_valid;
  input wire cfg_write;
  input wire [CFG_ADDR_W-1:0] cfg_addr;
  input wire [CFG_DATA_W-1:0] cfg_wdata;
  output wire cfg_ready;
  output wire [CFG_DATA_W-1:0] cfg_rdata;
  output wire cfg_error;
  input wire ctrl_enable;
  input wire dec_busy;
  input wire fetch_req;
  input wire [INDEX_W-1:0] fetch_index;
  output wire fetch_grant;
  output wire [`ERF_COL_W-1:0] fetch_col;
  output wire [SHIFT_W-1:0] fetch_shift;
  output wire [`ERF_POS_W-1:0] fetch_pos2;

  // request register
  reg request_reg;
  reg write_reg;
  reg pass2_reg;
  reg window_reg;
  reg [CFG_ADDR_W-5:0] index_reg;
  reg [CFG_DATA_W-1:0] wdata_reg;

  // answer register
  reg answer_reg;
  reg answer_error_reg;
  reg answer_read_reg;
  reg answer_pass2_reg;

  wire in_range;
  wire last_position;
  wire pass1_ok;
  wire pass2_ok;
  wire write_ok;
  wire read_now;
  wire write_now;
  wire [P1_W-1:0] p1_rdata;
  wire [P2_W-1:0] p2_rdata;
  wire ram_p1_en;
  wire ram_p2_en;
  wire [INDEX_W-1:0] ram_addr;

  always @(posedge clk) begin
    if (rst) begin
      request_reg <= 1'b0;
    end else begin
      request_reg <= cfg_valid;
    end
  end

  always @(posedge clk) begin
    if (cfg_valid) begin
      write_reg  <= cfg_write;
      window_reg <= (cfg_addr[13:11] == 3'b001);
      pass2_reg  <= cfg_addr[10];
      index_reg  <= cfg_addr[9:0];
      wdata_reg  <= cfg_wdata;
    end
  end

  // write checks
  assign in_range = window_reg && (index_reg < `ERF_CIRCULANTS);

  genvar layer;
  wire [`ERF_LAYERS-1:0] last_hits;
  generate
    for (layer = 0; layer < `ERF_LAYERS; layer = layer + 1) begin : g_last
      localparam integer LAST_INT = layer * `ERF_LAYER_CIRCS + `ERF_LAYER_CIRCS - 1;
      localparam [INDEX_W-1:0] LAST_INDEX = LAST_INT[INDEX_W-1:0];
      assign last_hits[layer] = (index_reg == LAST_INDEX);
    end
  endgenerate
  assign last_position = |last_hits;

  assign pass1_ok = (wdata_reg[7:0] < `ERF_BLOCK_COLS)
                  && ({1'b0, wdata_reg[15:8]} < CIRC_LIMIT)
                  && (wdata_reg[16] == last_position)
                  && (wdata_reg[31:17] == 15'd0);
  assign pass2_ok = (wdata_reg[5:0] < `ERF_LAYER_CIRCS) && (wdata_reg[31:6] == 26'd0);
  assign write_ok = in_range && !ctrl_enable && !dec_busy && (pass2_reg ? pass2_ok : pass1_ok);

  assign read_now = request_reg && !write_reg && in_range;
  assign write_now = request_reg && write_reg && write_ok;

  always @(posedge clk) begin
    if (rst) begin
      answer_reg <= 1'b0;
      answer_error_reg <= 1'b0;
      answer_read_reg <= 1'b0;
      answer_pass2_reg <= 1'b0;
    end else begin
      answer_reg <= request_reg;
      answer_error_reg <= request_reg && (write_reg ? !write_ok : !in_range);
      answer_read_reg <= read_now;
      answer_pass2_reg <= pass2_reg;
    end
  end

  // RAM port: firmware first, then prefetch. The address follows the request register alone, so the write checks
  // stay out of the RAM's address path.
  assign fetch_grant = fetch_req && !request_reg;
  assign ram_addr = request_reg ? index_reg : fetch_index;
  assign ram_p1_en = !rst && (fetch_grant || ((read_now || write_now) && !pass2_reg));
  assign ram_p2_en = !rst && (fetch_grant || ((read_now || write_now) && pass2_reg));

  erf_ram_sp #(
      .DEPTH(`ERF_CIRCULANTS),
      .WIDTH(P1_W)
  ) u_pass1_ram (
      .clk  (clk),
      .en   (ram_p1_en),
      .we   (write_now && !pass2_reg && !rst),
      .addr (ram_addr),
      .wdata(wdata_reg[P1_W-1:0]),
      .rdata(p1_rdata)
  );

  erf_ram_sp #(
      .DEPTH(`ERF_CIRCULANTS),
      .WIDTH(P2_W)
  ) u_pass2_ram (
      .clk  (clk),
      .en   (ram_p2_en),
      .we   (write_now && pass2_reg && !rst),
      .addr (ram_addr),
      .wdata(wdata_reg[P2_W-1:0]),
      .rdata(p2_rdata)
  );

  assign fetch_col = p1_rdata[7:0];
  assign fetch_shift = p1_rdata[8+:SHIFT_W];
  assign fetch_pos2 = p2_rdata;

  assign cfg_ready = answer_reg;
  assign cfg_error = answer_error_reg;
  assign cfg_rdata = !answer_read_reg ? {CFG_DATA_W{1'b0}}
                   : answer_pass2_reg ? {{(CFG_DATA_W - P2_W) {1'b0}}, p2_rdata}
                   : {{(CFG_DATA_W - P1_W) {1'b0}}, p1_rdata};

endmodule
