`include "erf_defs.vh"

// Code-table prefetch for pass 1.
// We walk the table in pass-1 order, one entry per granted read, and keep up to DEPTH entries ahead of the issue
// point, so a stall or a firmware read of the table does not starve the issue. Each entry carries its position,
// layer, table index and iteration.
module erf_ldpc_fetch #(
    parameter CIRC  = 256,
    parameter DEPTH = 4
) (
    clk,
    rst,
    start,
    flush,
    enable,
    iter_stop,
    fetch_req,
    fetch_index,
    fetch_grant,
    fetch_col,
    fetch_shift,
    fetch_pos2,
    pop,
    head_valid,
    head_col,
    head_shift,
    head_pos2,
    head_pos,
    head_layer,
    head_index,
    head_iter,
    next_col
);

  localparam SHIFT_W = (CIRC > 1) ? $clog2(CIRC) : 1;
  localparam INDEX_W = `ERF_CIRC_IDX_W;
  localparam LAYER_W = 4;
  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer DEPTH_INT = DEPTH;
  localparam [COUNT_W:0] DEPTH_LIMIT = DEPTH_INT[COUNT_W:0];
  localparam ENTRY_W = `ERF_COL_W + SHIFT_W + `ERF_POS_W + `ERF_POS_W + LAYER_W + INDEX_W + `ERF_ITER_W;

  input wire clk;
  input wire rst;
  input wire start;
  input wire flush;
  input wire enable;
  input wire [`ERF_ITER_W-1:0] iter_stop;
  output wire fetch_req;
  output wire [INDEX_W-1:0] fetch_index;
  input wire fetch_grant;
  input wire [`ERF_COL_W-1:0] fetch_col;
  input wire [SHIFT_W-1:0] fetch_shift;
  input wire [`ERF_POS_W-1:0] fetch_pos2;
  input wire pop;
  output wire head_valid;
  output wire [`ERF_COL_W-1:0] head_col;
  output wire [SHIFT_W-1:0] head_shift;
  output wire [`ERF_POS_W-1:0] head_pos2;
  output wire [`ERF_POS_W-1:0] head_pos;
  output wire [LAYER_W-1:0] head_layer;
  output wire [INDEX_W-1:0] head_index;
  output wire [`ERF_ITER_W-1:0] head_iter;
  output wire [`ERF_COL_W-1:0] next_col;

  // walk position
  reg [INDEX_W-1:0] index_reg;
  reg [`ERF_POS_W-1:0] pos_reg;
  reg [LAYER_W-1:0] layer_reg;
  reg [`ERF_ITER_W-1:0] iter_reg;

  // read in flight
  reg inflight_reg;
  reg [INDEX_W-1:0] inflight_index_reg;
  reg [`ERF_POS_W-1:0] inflight_pos_reg;
  reg [LAYER_W-1:0] inflight_layer_reg;
  reg [`ERF_ITER_W-1:0] inflight_iter_reg;

  // queue
  reg [ENTRY_W-1:0] entry_reg[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;

  wire [ENTRY_W-1:0] push_entry;
  wire [ENTRY_W-1:0] head_entry;
  wire push;
  wire do_pop;
  wire [PTR_W-1:0] step_ptr;
  wire [`ERF_COL_W-1:0] stay_col;
  wire [`ERF_COL_W-1:0] step_col;

  // The decoder starts and flushes the walk only while enable is low.
  assign fetch_req = enable && (iter_reg <= iter_stop)
                   && ({1'b0, count_reg} + {{COUNT_W{1'b0}}, inflight_reg} < DEPTH_LIMIT);
  assign fetch_index = index_reg;

  always @(posedge clk) begin
    if (rst || start) begin
      index_reg <= {INDEX_W{1'b0}};
      pos_reg   <= {`ERF_POS_W{1'b0}};
      layer_reg <= {LAYER_W{1'b0}};
      iter_reg  <= {{(`ERF_ITER_W - 1) {1'b0}}, 1'b1};
    end else if (fetch_grant) begin
      if (pos_reg == `ERF_LAYER_CIRCS - 1) begin
        pos_reg   <= {`ERF_POS_W{1'b0}};
        layer_reg <= layer_reg + 1'b1;
      end else begin
        pos_reg <= pos_reg + 1'b1;
      end
      if (index_reg == `ERF_CIRCULANTS - 1) begin
        index_reg <= {INDEX_W{1'b0}};
        iter_reg  <= iter_reg + 1'b1;
      end else begin
        index_reg <= index_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst || start || flush) begin
      inflight_reg <= 1'b0;
    end else begin
      inflight_reg <= fetch_grant;
    end
  end

  always @(posedge clk) begin
    if (fetch_grant) begin
      inflight_index_reg <= index_reg;
      inflight_pos_reg   <= pos_reg;
      inflight_layer_reg <= layer_reg;
      inflight_iter_reg  <= iter_reg;
    end
  end

  // queue update
  assign push = inflight_reg;
  assign do_pop = pop && (count_reg != 0);
  assign push_entry = {
    fetch_col, fetch_shift, fetch_pos2, inflight_pos_reg, inflight_layer_reg, inflight_index_reg, inflight_iter_reg
  };

  always @(posedge clk) begin
    if (push) begin
      entry_reg[write_ptr_reg] <= push_entry;
    end
  end

  always @(posedge clk) begin
    if (rst || start || flush) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (do_pop) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, do_pop};
    end
  end

  assign head_valid = (count_reg != 0);
  assign head_entry = entry_reg[read_ptr_reg];
  assign {head_col, head_shift, head_pos2, head_pos, head_layer, head_index, head_iter} = head_entry;

  // head column of the next cycle, for the APP read address registers
  // Both candidates are ready early and the pop, which waits for the scoreboard, picks one last. A column pushed
  // this cycle into the slot that becomes the head is taken from the table port.
  assign step_ptr = read_ptr_reg + 1'b1;
  assign stay_col = (push && (write_ptr_reg == read_ptr_reg)) ? fetch_col
                  : entry_reg[read_ptr_reg][ENTRY_W-1-:`ERF_COL_W];
  assign step_col = (push && (write_ptr_reg == step_ptr)) ? fetch_col : entry_reg[step_ptr][ENTRY_W-1-:`ERF_COL_W];
  assign next_col = do_pop ? step_col : stay_col;

endmodule
