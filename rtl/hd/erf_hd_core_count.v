// Pipelined population count, one register per level of RADIX-input sums, held between inputs
module erf_hd_core_count #(
    parameter BITS  = 4096,
    parameter RADIX = 16
) (
    clk,
    rst,
    in_valid,
    in_bits,
    out_valid,
    out_count
);

  // items and width of the sums after a number of levels
  function integer items_at;
    input integer level;
    integer items;
    integer i;
    begin
      items = BITS;
      for (i = 0; i < level; i = i + 1) begin
        items = (items + RADIX - 1) / RADIX;
      end
      items_at = items;
    end
  endfunction

  function integer width_at;
    input integer level;
    integer span;
    integer i;
    begin
      span = 1;
      for (i = 0; i < level; i = i + 1) begin
        span = (span * RADIX < BITS) ? span * RADIX : BITS;
      end
      width_at = $clog2(span + 1);
    end
  endfunction

  function integer levels_for;
    input integer bits;
    integer items;
    integer level;
    begin
      items = bits;
      level = 0;
      while (items > 1 || level == 0) begin
        items = (items + RADIX - 1) / RADIX;
        level = level + 1;
      end
      levels_for = level;
    end
  endfunction

  function integer offset_at;
    input integer level;
    integer offset;
    integer i;
    begin
      offset = 0;
      for (i = 0; i < level; i = i + 1) begin
        offset = offset + items_at(i) * width_at(i);
      end
      offset_at = offset;
    end
  endfunction

  localparam LEVELS = levels_for(BITS);
  localparam COUNT_W = width_at(LEVELS);
  localparam BUS_W = offset_at(LEVELS + 1);

  input wire clk;
  input wire rst;
  input wire in_valid;
  input wire [BITS-1:0] in_bits;
  output wire out_valid;
  output wire [COUNT_W-1:0] out_count;

  reg  [LEVELS-1:0] valid_reg;
  wire [LEVELS-1:0] level_load;

  // Level k of the sums sits at offset_at(k), level 0 being the input bits.
  wire [ BUS_W-1:0] sums;

  assign sums[BITS-1:0] = in_bits;

  genvar k;

  generate
    for (k = 1; k <= LEVELS; k = k + 1) begin : g_level
      localparam IN_ITEMS = items_at(k - 1);
      localparam IN_W = width_at(k - 1);
      localparam IN_AT = offset_at(k - 1);
      localparam OUT_ITEMS = items_at(k);
      localparam OUT_W = width_at(k);
      localparam OUT_AT = offset_at(k);

      reg [OUT_ITEMS*OUT_W-1:0] sum_next;
      reg [OUT_ITEMS*OUT_W-1:0] sum_reg;

      integer i;
      integer b;

      always @* begin
        sum_next = {(OUT_ITEMS * OUT_W) {1'b0}};
        for (i = 0; i < OUT_ITEMS; i = i + 1) begin
          for (b = 0; b < RADIX; b = b + 1) begin
            if (i * RADIX + b < IN_ITEMS) begin
              sum_next[i*OUT_W+:OUT_W] = sum_next[i*OUT_W+:OUT_W]
                                       + {{(OUT_W - IN_W) {1'b0}}, sums[IN_AT+(i*RADIX+b)*IN_W+:IN_W]};
            end
          end
        end
      end

      // Each level loads only behind a valid input and then holds, so the count stays readable after out_valid.
      always @(posedge clk) begin
        if (level_load[k-1]) begin
          sum_reg <= sum_next;
        end
      end

      assign sums[OUT_AT+:OUT_ITEMS*OUT_W] = sum_reg;
    end
  endgenerate

  // valid beside the sums
  generate
    if (LEVELS > 1) begin : g_valid_chain
      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= {LEVELS{1'b0}};
        end else begin
          valid_reg <= {valid_reg[LEVELS-2:0], in_valid};
        end
      end
    end else begin : g_valid_one
      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= in_valid;
        end
      end
    end
  endgenerate

  generate
    if (LEVELS > 1) begin : g_load_chain
      assign level_load = {valid_reg[LEVELS-2:0], in_valid};
    end else begin : g_load_one
      assign level_load = in_valid;
    end
  endgenerate

  assign out_valid = valid_reg[LEVELS-1];
  assign out_count = sums[offset_at(LEVELS)+:COUNT_W];

endmodule
