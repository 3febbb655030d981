// Field of one context out of a packed per-context vector, as an AND-OR of one-hot compares. No part-select is
// indexed by the context, so a COUNT that is not a power of two never reads past the end of the vector.
module erf_ctx_sel (
    index,
    fields,
    field
);

  parameter COUNT = 32;
  parameter WIDTH = 4;

  localparam INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1;

  input wire [INDEX_W-1:0] index;
  input wire [COUNT*WIDTH-1:0] fields;
  output reg [WIDTH-1:0] field;

  integer entry;

  always @(*) begin
    field = {WIDTH{1'b0}};
    for (entry = 0; entry < COUNT; entry = entry + 1) begin
      field = field | ({WIDTH{index == entry[INDEX_W-1:0]}} & fields[entry*WIDTH+:WIDTH]);
    end
  end

endmodule
