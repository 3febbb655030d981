// Synchronous FIFO in flops for any DEPTH of one or more.
// m_data is read straight from the storage at the read pointer. s_ready is low when full and while rst is asserted,
// and m_valid is low while rst is asserted.
module erf_fifo (
    clk,
    rst,
    s_valid,
    s_ready,
    s_data,
    m_valid,
    m_ready,
    m_data,
    count
);

  parameter WIDTH = 8;
  parameter DEPTH = 4;

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_SLOT = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_SLOT[PTR_W-1:0];
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [COUNT_W-1:0] FULL = DEPTH_VALUE[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ONE = 1;

  input wire clk;
  input wire rst;
  input wire s_valid;
  output wire s_ready;
  input wire [WIDTH-1:0] s_data;
  output wire m_valid;
  input wire m_ready;
  output wire [WIDTH-1:0] m_data;
  output wire [COUNT_W-1:0] count;

  reg [WIDTH-1:0] storage[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg full_reg;
  reg empty_reg;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  assign s_ready = !full_reg && !rst;
  assign m_valid = !empty_reg && !rst;
  assign count   = count_reg;

  // output word
  generate
    if (DEPTH == (1 << PTR_W)) begin : g_full
      assign m_data = storage[read_ptr_reg];
    end else begin : g_part
      assign m_data = (read_ptr_reg <= LAST) ? storage[read_ptr_reg] : {WIDTH{1'b0}};
    end
  endgenerate

  // storage
  always @(posedge clk) begin
    if (push) begin
      storage[write_ptr_reg] <= s_data;
    end
  end

  // pointers and occupancy
  always @(posedge clk) begin
    if (rst) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      full_reg <= 1'b0;
      empty_reg <= 1'b1;
    end else begin
      if (push) begin
        write_ptr_reg <= (write_ptr_reg == LAST) ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;
      end
      if (pop) begin
        read_ptr_reg <= (read_ptr_reg == LAST) ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
        full_reg  <= (count_reg == FULL - ONE);
        empty_reg <= 1'b0;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
        full_reg  <= 1'b0;
        empty_reg <= (count_reg == ONE);
      end
    end
  end

endmodule
