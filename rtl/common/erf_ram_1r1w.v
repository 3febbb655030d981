// One-read-one-write RAM wrapper with a registered read.
// rd_data shows the word one cycle after rd_en and keeps it until the next read. A read of the word written in the
// same cycle is undefined (X in simulation), and users must keep the two addresses apart. With ERF_ASAP7_MACROS
// defined, arrays over 4,096 bits are built from ASAP7 fakeregfile tiles.
module erf_ram_1r1w (
    clk,
    rd_en,
    rd_addr,
    rd_data,
    wr_en,
    wr_addr,
    wr_data
);

  parameter DEPTH = 64;
  parameter WIDTH = 32;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_WORD = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_ADDR = LAST_WORD[ADDR_W-1:0];

  input wire clk;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;

  `include "erf_asap7_tiling.vh"
  `include "erf_asap7_rf_shapes.vh"

`ifdef ERF_ASAP7_MACROS
  localparam USE_MACROS = (DEPTH * WIDTH > 4096) ? 1 : 0;
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS == 0) begin : g_flops
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;
      wire [WIDTH-1:0] word;

      // An address past DEPTH reads zero, so simulation and netlist agree.
      if (DEPTH == (1 << ADDR_W)) begin : g_full
        assign word = memory[rd_addr];
      end else begin : g_part
        assign word = (rd_addr <= LAST_ADDR) ? memory[rd_addr] : {WIDTH{1'b0}};
      end

      always @(posedge clk) begin
        if (wr_en) begin
          memory[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= word;
`ifndef SYNTHESIS
          if (wr_en && wr_addr == rd_addr) begin
            rd_data_reg <= {WIDTH{1'bx}};
          end
`endif
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macros
      localparam KIND = erf_rf_pick(DEPTH, WIDTH);
      localparam MACRO_DEPTH = erf_rf_depth(KIND);
      localparam MACRO_WIDTH = erf_rf_width(KIND);
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam FULL_ADDR_W = MACRO_ADDR_W + ROW_W;
      localparam ROW_BITS = COLS * MACRO_WIDTH;

      wire [FULL_ADDR_W-1:0] full_rd_addr;
      wire [FULL_ADDR_W-1:0] full_wr_addr;
      wire [ROW_W-1:0] rd_row;
      wire [ROW_W-1:0] wr_row;
      wire [ROW_BITS-1:0] wide_wr_data;
      wire [ROWS*ROW_BITS-1:0] tile_rd_data;
      reg read_reg;
      reg [ROW_W-1:0] read_row_reg;
      reg [WIDTH-1:0] row_rd_data;
      reg [WIDTH-1:0] hold_reg;

      // address and data padding
      if (FULL_ADDR_W > ADDR_W) begin : g_addr_pad
        assign full_rd_addr = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign full_wr_addr = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      end else begin : g_addr_fit
        assign full_rd_addr = rd_addr;
        assign full_wr_addr = wr_addr;
      end
      assign rd_row = full_rd_addr[FULL_ADDR_W-1:MACRO_ADDR_W];
      assign wr_row = full_wr_addr[FULL_ADDR_W-1:MACRO_ADDR_W];

      if (ROW_BITS > WIDTH) begin : g_data_pad
        assign wide_wr_data = {{(ROW_BITS - WIDTH) {1'b0}}, wr_data};
      end else begin : g_data_fit
        assign wide_wr_data = wr_data;
      end

      // tile grid
      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = r;

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          erf_ram_1r1w_tile #(
              .KIND  (KIND),
              .ADDR_W(MACRO_ADDR_W),
              .DATA_W(MACRO_WIDTH)
          ) u_tile (
              .clk    (clk),
              .rd_en  (rd_en && (rd_row == ROW_INDEX)),
              .rd_addr(full_rd_addr[MACRO_ADDR_W-1:0]),
              .rd_data(tile_rd_data[r*ROW_BITS+c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wr_en  (wr_en && (wr_row == ROW_INDEX)),
              .wr_addr(full_wr_addr[MACRO_ADDR_W-1:0]),
              .wr_data(wide_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // read row select and hold
      always @(posedge clk) begin
        read_reg <= rd_en;
        if (rd_en) begin
          read_row_reg <= rd_row;
        end
      end

      integer i;
      always @* begin
        row_rd_data = {WIDTH{1'b0}};
        for (i = 0; i < ROWS; i = i + 1) begin
          row_rd_data = row_rd_data | ({WIDTH{read_row_reg == i[ROW_W-1:0]}} & tile_rd_data[i*ROW_BITS+:WIDTH]);
        end
      end

      // pad bits of the last column are never read
      if (ROW_BITS > WIDTH) begin : g_unused
        wire [ROWS*(ROW_BITS-WIDTH)-1:0] unused_pad;

        for (r = 0; r < ROWS; r = r + 1) begin : g_row_pad
          assign unused_pad[r*(ROW_BITS-WIDTH)+:ROW_BITS-WIDTH] = tile_rd_data[r*ROW_BITS+WIDTH+:ROW_BITS-WIDTH];
        end
      end

      assign rd_data = read_reg ? row_rd_data : hold_reg;

      always @(posedge clk) begin
        hold_reg <= rd_data;
      end
    end
  endgenerate

endmodule
