// Per-context state of the flow sequencer kept in flops.
// These are the bits that other units or parallel logic must see at once: allocation, job progress, queue
// occupancy and the generation. A context that has ended is freed only once its completion is out, its reads are
// idle and no decode or write command of it is left in a queue.
module erf_flow_contexts (
    clk,
    rst,
    accept_valid,
    accept_ctx,
    act_valid,
    act_ctx,
    act_start,
    act_end,
    act_gen_inc,
    act_write_pending,
    act_cpl_done,
    dc_push,
    dc_push_ctx,
    dc_pop,
    dc_pop_ctx,
    wr_push,
    wr_push_ctx,
    wr_pop,
    wr_pop_ctx,
    ctx_reads_idle,
    ctx_lock,
    ctx_alloc,
    ctx_started,
    ctx_ended,
    ctx_live,
    write_pending,
    cpl_pending,
    ctx_gen,
    busy_count
);

  `include "erf_defs.vh"

  parameter CONTEXTS = 32;

  localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam G = `ERF_GEN_W;
  localparam GROUPS = (CONTEXTS + 7) / 8;

  input wire clk;
  input wire rst;
  input wire accept_valid;
  input wire [CTX_W-1:0] accept_ctx;
  input wire act_valid;
  input wire [CTX_W-1:0] act_ctx;
  input wire act_start;
  input wire act_end;
  input wire act_gen_inc;
  input wire act_write_pending;
  input wire act_cpl_done;
  input wire dc_push;
  input wire [CTX_W-1:0] dc_push_ctx;
  input wire dc_pop;
  input wire [CTX_W-1:0] dc_pop_ctx;
  input wire wr_push;
  input wire [CTX_W-1:0] wr_push_ctx;
  input wire wr_pop;
  input wire [CTX_W-1:0] wr_pop_ctx;
  input wire [CONTEXTS-1:0] ctx_reads_idle;
  input wire [CONTEXTS-1:0] ctx_lock;
  output wire [CONTEXTS-1:0] ctx_alloc;
  output wire [CONTEXTS-1:0] ctx_started;
  output wire [CONTEXTS-1:0] ctx_ended;
  output wire [CONTEXTS-1:0] ctx_live;
  output wire [CONTEXTS-1:0] write_pending;
  output wire [CONTEXTS-1:0] cpl_pending;
  output wire [CONTEXTS*G-1:0] ctx_gen;
  output reg [7:0] busy_count;

  reg [CONTEXTS-1:0] alloc_reg;
  reg [CONTEXTS-1:0] started_reg;
  reg [CONTEXTS-1:0] ended_reg;
  reg [CONTEXTS-1:0] write_pending_reg;
  reg [CONTEXTS-1:0] cpl_pending_reg;
  reg [CONTEXTS-1:0] dc_queued_reg;
  reg [CONTEXTS-1:0] wr_queued_reg;
  reg [CONTEXTS-1:0] free_now;
  reg [G-1:0] gen_reg[0:CONTEXTS-1];
  reg [7:0] count;
  reg [3:0] group_count[0:GROUPS-1];
  reg [3:0] group_count_reg[0:GROUPS-1];
  integer c;
  integer g;

  always @* begin
    free_now = alloc_reg & ended_reg & ~cpl_pending_reg & ctx_reads_idle & ~dc_queued_reg & ~wr_queued_reg &
        ~ctx_lock;
  end

  always @(posedge clk) begin
    if (rst) begin
      alloc_reg <= {CONTEXTS{1'b0}};
      started_reg <= {CONTEXTS{1'b0}};
      ended_reg <= {CONTEXTS{1'b0}};
      write_pending_reg <= {CONTEXTS{1'b0}};
      cpl_pending_reg <= {CONTEXTS{1'b0}};
      dc_queued_reg <= {CONTEXTS{1'b0}};
      wr_queued_reg <= {CONTEXTS{1'b0}};
    end else begin
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        if (accept_valid && (accept_ctx == c[CTX_W-1:0])) begin
          alloc_reg[c] <= 1'b1;
          started_reg[c] <= 1'b0;
          ended_reg[c] <= 1'b0;
          write_pending_reg[c] <= 1'b0;
          cpl_pending_reg[c] <= 1'b0;
        end else if (free_now[c]) begin
          alloc_reg[c] <= 1'b0;
        end else if (act_valid && (act_ctx == c[CTX_W-1:0])) begin
          if (act_start) begin
            started_reg[c] <= 1'b1;
          end
          if (act_end) begin
            ended_reg[c] <= 1'b1;
            cpl_pending_reg[c] <= 1'b1;
            write_pending_reg[c] <= 1'b0;
          end else if (act_write_pending) begin
            write_pending_reg[c] <= 1'b1;
          end
          if (act_cpl_done) begin
            cpl_pending_reg[c] <= 1'b0;
          end
        end
      end

      // command queue occupancy
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        if (dc_push && (dc_push_ctx == c[CTX_W-1:0])) begin
          dc_queued_reg[c] <= 1'b1;
        end else if (dc_pop && (dc_pop_ctx == c[CTX_W-1:0])) begin
          dc_queued_reg[c] <= 1'b0;
        end
        if (wr_push && (wr_push_ctx == c[CTX_W-1:0])) begin
          wr_queued_reg[c] <= 1'b1;
        end else if (wr_pop && (wr_pop_ctx == c[CTX_W-1:0])) begin
          wr_queued_reg[c] <= 1'b0;
        end
      end
    end
  end

  // generations
  always @(posedge clk) begin
    if (rst) begin
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        gen_reg[c] <= {G{1'b0}};
      end
    end else begin
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        if (act_valid && act_gen_inc && (act_ctx == c[CTX_W-1:0])) begin
          gen_reg[c] <= gen_reg[c] + 1'b1;
        end
      end
    end
  end

  // busy count for the status register, two register stages over groups of eight
  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_count[g] = 4'd0;
      for (c = g * 8; c < (g + 1) * 8; c = c + 1) begin
        if (c < CONTEXTS) begin
          group_count[g] = group_count[g] + {3'd0, alloc_reg[c]};
        end
      end
    end
    count = 8'd0;
    for (g = 0; g < GROUPS; g = g + 1) begin
      count = count + {4'd0, group_count_reg[g]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        group_count_reg[g] <= 4'd0;
      end
      busy_count <= 8'd0;
    end else begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        group_count_reg[g] <= group_count[g];
      end
      busy_count <= count;
    end
  end

  assign ctx_alloc = alloc_reg;
  assign ctx_started = started_reg;
  assign ctx_ended = ended_reg;
  assign ctx_live = alloc_reg & ~ended_reg;
  assign write_pending = write_pending_reg;
  assign cpl_pending = cpl_pending_reg;

  generate
    genvar k;
    for (k = 0; k < CONTEXTS; k = k + 1) begin : g_gen
      assign ctx_gen[k*G+:G] = gen_reg[k];
    end
  endgenerate

endmodule
