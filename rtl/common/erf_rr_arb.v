// Round-robin arbiter for up to 64 requesters.
// A thermometer mask holds the requesters above the last one accepted. The grant goes to the lowest masked request,
// or to the lowest request when no masked one is left. Each search runs in two levels, over groups of eight and then
// inside the chosen group, so no carry or priority chain spans all N bits.
module erf_rr_arb (
    clk,
    rst,
    req,
    accept,
    grant,
    grant_index,
    grant_valid
);

  parameter N = 8;

  localparam INDEX_W = (N > 1) ? $clog2(N) : 1;
  localparam GROUP_SIZE = 8;
  localparam GROUPS = (N + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam WIDE = GROUPS * GROUP_SIZE;

  input wire clk;
  input wire rst;
  input wire [N-1:0] req;
  input wire accept;
  output wire [N-1:0] grant;
  output wire [INDEX_W-1:0] grant_index;
  output wire grant_valid;

  reg [N-1:0] mask_reg;
  reg [N-1:0] mask_next;
  reg [WIDE-1:0] masked_wide;
  reg [WIDE-1:0] plain_wide;
  reg [GROUPS-1:0] masked_group_any;
  reg [GROUPS-1:0] plain_group_any;
  reg [GROUPS-1:0] masked_group_first;
  reg [GROUPS-1:0] plain_group_first;
  reg [WIDE-1:0] masked_first;
  reg [WIDE-1:0] plain_first;
  reg [WIDE-1:0] wide_grant;
  reg [INDEX_W-1:0] index;
  reg group_found;
  reg bit_found;
  integer g;
  integer b;
  integer i;

  // padded request vectors
  always @* begin
    masked_wide = {WIDE{1'b0}};
    plain_wide = {WIDE{1'b0}};
    masked_wide[N-1:0] = req & mask_reg;
    plain_wide[N-1:0] = req;
  end

  // first group with a request
  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      masked_group_any[g] = |masked_wide[g*GROUP_SIZE+:GROUP_SIZE];
      plain_group_any[g]  = |plain_wide[g*GROUP_SIZE+:GROUP_SIZE];
    end
    group_found = 1'b0;
    for (g = 0; g < GROUPS; g = g + 1) begin
      masked_group_first[g] = masked_group_any[g] && !group_found;
      group_found = group_found || masked_group_any[g];
    end
    group_found = 1'b0;
    for (g = 0; g < GROUPS; g = g + 1) begin
      plain_group_first[g] = plain_group_any[g] && !group_found;
      group_found = group_found || plain_group_any[g];
    end
  end

  // first request inside each group
  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      bit_found = 1'b0;
      for (b = 0; b < GROUP_SIZE; b = b + 1) begin
        masked_first[g*GROUP_SIZE+b] = masked_wide[g*GROUP_SIZE+b] && !bit_found && masked_group_first[g];
        bit_found = bit_found || masked_wide[g*GROUP_SIZE+b];
      end
      bit_found = 1'b0;
      for (b = 0; b < GROUP_SIZE; b = b + 1) begin
        plain_first[g*GROUP_SIZE+b] = plain_wide[g*GROUP_SIZE+b] && !bit_found && plain_group_first[g];
        bit_found = bit_found || plain_wide[g*GROUP_SIZE+b];
      end
    end
  end

  // grant and its index
  always @* begin
    wide_grant = (|masked_group_any) ? masked_first : plain_first;
    index = {INDEX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      index = index | ({INDEX_W{wide_grant[i]}} & i[INDEX_W-1:0]);
    end
  end

  assign grant = wide_grant[N-1:0];
  assign grant_index = index;
  assign grant_valid = |req;

  // mask moves past the accepted requester
  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      mask_next[i] = (i[INDEX_W-1:0] > index);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mask_reg <= {N{1'b1}};
    end else if (accept && grant_valid) begin
      mask_reg <= mask_next;
    end
  end

endmodule
