`include "erf_defs.vh"

// One rebuild accumulator of N cells, a single-port RAM of two block columns per word.
// A fold reads a word when its even column arrives and writes it back, XORed with both columns, when the odd column
// follows, so the port alternates read and write at one column per cycle. The first fold of a rebuild loads instead.
module erf_raid_acc #(
    parameter CIRC = 256
) (
    clk,
    rst,
    fold_valid,
    fold_load,
    fold_col,
    fold_data,
    rd_valid,
    rd_col,
    rd_loaded,
    rd_bits
);

  localparam Z = CIRC;
  localparam WORDS = `ERF_BLOCK_COLS / 2;
  localparam ADDR_W = $clog2(WORDS);

  input wire clk;
  input wire rst;
  input wire fold_valid;
  input wire fold_load;
  input wire [`ERF_COL_W-1:0] fold_col;
  input wire [Z-1:0] fold_data;
  input wire rd_valid;
  input wire [`ERF_COL_W-1:0] rd_col;
  input wire rd_loaded;
  output wire [Z-1:0] rd_bits;

  reg [Z-1:0] even_reg;
  reg rd_half_reg;
  reg rd_loaded_reg;
  reg [Z-1:0] rd_bits_reg;

  wire [2*Z-1:0] word;
  wire fold_odd = fold_col[0];
  wire [ADDR_W-1:0] word_addr = fold_valid ? fold_col[ADDR_W:1] : rd_col[ADDR_W:1];
  wire [2*Z-1:0] pair = {fold_data, even_reg};

  always @(posedge clk) begin
    if (fold_valid && !fold_odd) begin
      even_reg <= fold_data;
    end
  end

  erf_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(2 * Z)
  ) u_cells (
      .clk  (clk),
      .en   (!rst && (fold_valid || rd_valid)),
      .we   (fold_valid && fold_odd),
      .addr (word_addr),
      .wdata(fold_load ? pair : (word ^ pair)),
      .rdata(word)
  );

  // column read, two cycles
  // An accumulator that no fold has loaded yet reads as all zero.
  always @(posedge clk) begin
    rd_half_reg   <= rd_col[0];
    rd_loaded_reg <= rd_loaded;
  end

  always @(posedge clk) begin
    rd_bits_reg <= rd_loaded_reg ? (rd_half_reg ? word[2*Z-1:Z] : word[Z-1:0]) : {Z{1'b0}};
  end

  assign rd_bits = rd_bits_reg;

endmodule
