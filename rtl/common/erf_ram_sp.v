// Single-port RAM wrapper with a registered read.
// A read returns the word one cycle later, and rdata keeps its value through idle cycles and writes. The behavioral
// array is used by default. With ERF_ASAP7_MACROS defined, arrays over 4,096 bits are built from ASAP7 fakeram tiles,
// and a hold register keeps rdata steady because the macros give no defined output after a write or an idle cycle.
module erf_ram_sp (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  parameter DEPTH = 64;
  parameter WIDTH = 32;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_WORD = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_ADDR = LAST_WORD[ADDR_W-1:0];

  input wire clk;
  input wire en;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

  `include "erf_asap7_tiling.vh"
  `include "erf_asap7_sp_shapes.vh"

`ifdef ERF_ASAP7_MACROS
  localparam USE_MACROS = (DEPTH * WIDTH > 4096) ? 1 : 0;
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS == 0) begin : g_flops
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;
      wire [WIDTH-1:0] word;

      // An address past DEPTH reads zero, so simulation and netlist agree.
      if (DEPTH == (1 << ADDR_W)) begin : g_full
        assign word = memory[addr];
      end else begin : g_part
        assign word = (addr <= LAST_ADDR) ? memory[addr] : {WIDTH{1'b0}};
      end

      always @(posedge clk) begin
        if (en && we) begin
          memory[addr] <= wdata;
        end
        if (en && !we) begin
          rdata_reg <= word;
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macros
      localparam KIND = erf_sp_pick(DEPTH, WIDTH);
      localparam MACRO_DEPTH = erf_sp_depth(KIND);
      localparam MACRO_WIDTH = erf_sp_width(KIND);
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam FULL_ADDR_W = MACRO_ADDR_W + ROW_W;
      localparam ROW_BITS = COLS * MACRO_WIDTH;

      wire [FULL_ADDR_W-1:0] full_addr;
      wire [ROW_W-1:0] row;
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [ROW_BITS-1:0] wide_wdata;
      wire [ROWS*ROW_BITS-1:0] tile_rdata;
      reg read_reg;
      reg [ROW_W-1:0] read_row_reg;
      reg [WIDTH-1:0] row_rdata;
      reg [WIDTH-1:0] hold_reg;

      // address and data padding
      if (FULL_ADDR_W > ADDR_W) begin : g_addr_pad
        assign full_addr = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, addr};
      end else begin : g_addr_fit
        assign full_addr = addr;
      end
      assign row = full_addr[FULL_ADDR_W-1:MACRO_ADDR_W];
      assign macro_addr = full_addr[MACRO_ADDR_W-1:0];

      if (ROW_BITS > WIDTH) begin : g_data_pad
        assign wide_wdata = {{(ROW_BITS - WIDTH) {1'b0}}, wdata};
      end else begin : g_data_fit
        assign wide_wdata = wdata;
      end

      // tile grid
      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = r;

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          erf_ram_sp_tile #(
              .KIND  (KIND),
              .ADDR_W(MACRO_ADDR_W),
              .DATA_W(MACRO_WIDTH)
          ) u_tile (
              .clk  (clk),
              .ce   (en && (row == ROW_INDEX)),
              .we   (we),
              .addr (macro_addr),
              .wdata(wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata(tile_rdata[r*ROW_BITS+c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // read row select and hold
      always @(posedge clk) begin
        read_reg <= en && !we;
        if (en && !we) begin
          read_row_reg <= row;
        end
      end

      integer i;
      always @* begin
        row_rdata = {WIDTH{1'b0}};
        for (i = 0; i < ROWS; i = i + 1) begin
          row_rdata = row_rdata | ({WIDTH{read_row_reg == i[ROW_W-1:0]}} & tile_rdata[i*ROW_BITS+:WIDTH]);
        end
      end

      // pad bits of the last column are never read
      if (ROW_BITS > WIDTH) begin : g_unused
        wire [ROWS*(ROW_BITS-WIDTH)-1:0] unused_pad;

        for (r = 0; r < ROWS; r = r + 1) begin : g_row_pad
          assign unused_pad[r*(ROW_BITS-WIDTH)+:ROW_BITS-WIDTH] = tile_rdata[r*ROW_BITS+WIDTH+:ROW_BITS-WIDTH];
        end
      end

      assign rdata = read_reg ? row_rdata : hold_reg;

      always @(posedge clk) begin
        hold_reg <= rdata;
      end
    end
  endgenerate

endmodule
