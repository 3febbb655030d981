// Sweep counts: one 256-bit word of 16 ones counts per context, in a single-port RAM.
// Good sweep senses and fit requests enter one queue in arrival order. A sense reads its context's word, and two
// cycles later writes it back with its count replaced. A fit reads the word once and hands it to the fit engine, so a
// fit sees every count that arrived before it and none that arrived after.

`include "erf_defs.vh"

module erf_cal_sweep (
    clk,
    rst,
    rd_done_valid,
    rd_done_ctx,
    rd_done_status,
    rd_done_fold,
    rd_done_index,
    rd_done_ones,
    fit_req_valid,
    fit_req_ctx,
    fit_req_gen,
    fit_req_offset,
    fit_req_step,
    fit_valid,
    fit_ctx,
    fit_gen,
    fit_offset,
    fit_step,
    fit_counts
);

  parameter CONTEXTS = 32;

  localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam G = `ERF_GEN_W;
  localparam OFFSET_W = `ERF_OFFSET_W;
  localparam COUNT_W = `ERF_COUNT_W;
  localparam SENSES = 16;
  localparam SENSE_W = 4;
  localparam WORD_W = SENSES * COUNT_W;
  localparam FIT_DATA_W = G + 2 * OFFSET_W;
  localparam DATA_W = FIT_DATA_W;
  localparam OP_W = 1 + CTX_W + DATA_W;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_W = 2;
  localparam LEVEL_W = QUEUE_W + 1;

  localparam OP_COUNT = 1'b0;
  localparam OP_FIT = 1'b1;

  input wire clk;
  input wire rst;

  input wire rd_done_valid;
  input wire [CTX_W-1:0] rd_done_ctx;
  input wire [`ERF_RDONE_W-1:0] rd_done_status;
  input wire [`ERF_FOLD_W-1:0] rd_done_fold;
  input wire [4:0] rd_done_index;
  input wire [COUNT_W-1:0] rd_done_ones;

  input wire fit_req_valid;
  input wire [CTX_W-1:0] fit_req_ctx;
  input wire [G-1:0] fit_req_gen;
  input wire [OFFSET_W-1:0] fit_req_offset;
  input wire [OFFSET_W-1:0] fit_req_step;

  output wire fit_valid;
  output wire [CTX_W-1:0] fit_ctx;
  output wire [G-1:0] fit_gen;
  output wire [OFFSET_W-1:0] fit_offset;
  output wire [OFFSET_W-1:0] fit_step;
  output wire [WORD_W-1:0] fit_counts;

  // Only good senses are counted, because a sweep with a short, long or failed sense is rerun or abandoned and never
  // fitted. Good senses are at least a page of beats apart, so the queue never fills.
  wire count_in = rd_done_valid && !rst && (rd_done_fold == `ERF_FOLD_SWEEP) && (rd_done_status == `ERF_RDONE_OK) &&
      !rd_done_index[4];
  wire fit_in = fit_req_valid && !rst;

  wire [OP_W-1:0] count_op = {
    OP_COUNT, rd_done_ctx, {(DATA_W - SENSE_W - COUNT_W) {1'b0}}, rd_done_index[SENSE_W-1:0], rd_done_ones
  };
  wire [OP_W-1:0] fit_op = {OP_FIT, fit_req_ctx, fit_req_gen, fit_req_offset, fit_req_step};

  // request queue
  // A fit and a sense may arrive in one cycle. The fit goes first, because the flow sequencer asked for it on counts
  // that had already arrived.
  reg [OP_W-1:0] queue_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_W-1:0] queue_write_reg;
  reg [QUEUE_W-1:0] queue_read_reg;
  reg [LEVEL_W-1:0] queue_level_reg;

  wire queue_empty = (queue_level_reg == {LEVEL_W{1'b0}});
  wire [OP_W-1:0] head = queue_reg[queue_read_reg];
  wire [CTX_W-1:0] head_ctx = head[OP_W-2-:CTX_W];

  wire [QUEUE_W-1:0] second_slot = queue_write_reg + 2'd1;
  wire [LEVEL_W-1:0] pushes = {{(LEVEL_W - 1) {1'b0}}, fit_in} + {{(LEVEL_W - 1) {1'b0}}, count_in};

  // port schedule, a write two cycles after its read
  reg write_valid_reg;
  wire writing = write_valid_reg;
  wire issue = !queue_empty && !writing && !rst;
  wire [LEVEL_W-1:0] pops = {{(LEVEL_W - 1) {1'b0}}, issue};

  always @(posedge clk) begin
    if (rst) begin
      queue_write_reg <= {QUEUE_W{1'b0}};
      queue_read_reg  <= {QUEUE_W{1'b0}};
      queue_level_reg <= {LEVEL_W{1'b0}};
    end else begin
      queue_write_reg <= queue_write_reg + pushes[QUEUE_W-1:0];
      queue_read_reg  <= queue_read_reg + {{(QUEUE_W - 1) {1'b0}}, issue};
      queue_level_reg <= queue_level_reg + pushes - pops;
    end
  end

  always @(posedge clk) begin
    if (fit_in) begin
      queue_reg[queue_write_reg] <= fit_op;
    end else if (count_in) begin
      queue_reg[queue_write_reg] <= count_op;
    end
    if (fit_in && count_in) begin
      queue_reg[second_slot] <= count_op;
    end
  end

  // read stage: the RAM returns the word
  reg read_valid_reg;
  reg [OP_W-1:0] read_op_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= issue;
    end
    if (issue) begin
      read_op_reg <= head;
    end
  end

  // word stage
  reg word_valid_reg;
  reg [OP_W-1:0] word_op_reg;
  reg [WORD_W-1:0] word_reg;
  wire [WORD_W-1:0] ram_rdata;

  always @(posedge clk) begin
    if (rst) begin
      word_valid_reg <= 1'b0;
    end else begin
      word_valid_reg <= read_valid_reg;
    end
    if (read_valid_reg) begin
      word_op_reg <= read_op_reg;
      word_reg <= ram_rdata;
    end
  end

  // A read issued the cycle before a write to the same context missed that write, so its word is taken from the
  // write instead. Writes two or more cycles back were already in the RAM when it was read.
  reg last_write_reg;
  reg [CTX_W-1:0] last_ctx_reg;
  reg [WORD_W-1:0] last_word_reg;

  wire word_is_fit = word_op_reg[OP_W-1];
  wire [CTX_W-1:0] word_ctx = word_op_reg[OP_W-2-:CTX_W];
  wire [SENSE_W-1:0] word_sense = word_op_reg[COUNT_W+:SENSE_W];
  wire [COUNT_W-1:0] word_ones = word_op_reg[COUNT_W-1:0];
  wire forward = last_write_reg && (last_ctx_reg == word_ctx);
  wire [WORD_W-1:0] current_word = forward ? last_word_reg : word_reg;
  wire [WORD_W-1:0] merged_word;

  genvar k;
  generate
    for (k = 0; k < SENSES; k = k + 1) begin : g_merge
      localparam [SENSE_W-1:0] SENSE = k;
      assign merged_word[k*COUNT_W+:COUNT_W] = (word_sense == SENSE) ? word_ones : current_word[k*COUNT_W+:COUNT_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      write_valid_reg <= 1'b0;
      last_write_reg  <= 1'b0;
    end else begin
      write_valid_reg <= read_valid_reg && (read_op_reg[OP_W-1] == OP_COUNT);
      last_write_reg  <= writing;
    end
    if (writing) begin
      last_ctx_reg  <= word_ctx;
      last_word_reg <= merged_word;
    end
  end

  // sweep RAM
  wire ram_en = issue || (writing && !rst);
  wire [CTX_W-1:0] ram_addr = writing ? word_ctx : head_ctx;

  erf_ram_sp #(
      .DEPTH(CONTEXTS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (writing),
      .addr (ram_addr),
      .wdata(merged_word),
      .rdata(ram_rdata)
  );

  assign fit_valid = word_valid_reg && word_is_fit;
  assign fit_ctx = word_ctx;
  assign fit_gen = word_op_reg[2*OFFSET_W+:G];
  assign fit_offset = word_op_reg[OFFSET_W+:OFFSET_W];
  assign fit_step = word_op_reg[OFFSET_W-1:0];
  assign fit_counts = current_word;

endmodule
