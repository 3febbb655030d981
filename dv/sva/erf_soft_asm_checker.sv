// Checker for erf_soft_asm: buffer ports, fold pairing and the written-word map
module erf_soft_asm_checker #(
    parameter int WORDS   = 144,
    parameter int ADDR_W  = 8,
    parameter int BUFFERS = 4,
    parameter int BUF_W   = 2
) (
    input logic clk,
    input logic rst,
    input logic fa_valid,
    input logic [7:0] fa_word,
    input logic buf_setup_valid,
    input logic [BUF_W-1:0] buf_setup_buf,
    input logic buf_setup_clear,
    input logic [BUFFERS-1:0] buf_quiet,
    input logic [BUFFERS-1:0] dec_buf_active,
    input logic arr_valid,
    input logic arr_live,
    input logic arr_half,
    input logic [BUF_W-1:0] arr_buf,
    input logic [1:0] arr_fold,
    input logic pend_match,
    input logic pend_load,
    input logic fold_read_want,
    input logic fold_write_want,
    input logic [BUFFERS-1:0] dec_use,
    input logic [BUFFERS-1:0] ram_fold,
    input logic [BUFFERS-1:0] ram_en,
    input logic [BUFFERS-1:0] ram_we,
    input logic [BUFFERS*ADDR_W-1:0] ram_addr
);

  localparam logic [1:0] FOLD_NEIGHBOR = 2'd1;

  logic [  WORDS-1:0] map_model [BUFFERS];
  logic [BUFFERS-1:0] read_open;
  logic [ ADDR_W-1:0] read_word [BUFFERS];

  // intake and flow sequencer contracts
  assert property (@(posedge clk) disable iff (rst) fa_valid |-> fa_word < WORDS)
  else $error("erf_soft_asm: beat for word %0d past the buffer", fa_word);

  assert property (@(posedge clk) disable iff (rst)
    buf_setup_valid |-> buf_quiet[buf_setup_buf] && !dec_buf_active[buf_setup_buf])
  else $error("erf_soft_asm: setup of buffer %0d while not quiet or decoding", buf_setup_buf);

  assert property (@(posedge clk) disable iff (rst) arr_live && arr_half |-> pend_match)
  else $error("erf_soft_asm: second beat of buffer %0d without its first beat", arr_buf);

  // read-only while decoding
  assert property (@(posedge clk) disable iff (rst) fold_write_want |-> !dec_buf_active[arr_buf])
  else $error("erf_soft_asm: fold write to buffer %0d while it is decoded", arr_buf);

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    // The allocator checks kept buffers a cycle ahead of their grant, so a quiet buffer has no arrival a cycle later.
    assert property (@(posedge clk) disable iff (rst) buf_quiet[b] |=> !(arr_valid && arr_buf == b))
    else $error("erf_soft_asm: beat of buffer %0d arrived the cycle after the buffer was quiet", b);

    // one user of each port per cycle
    assert property (@(posedge clk) disable iff (rst)
      (fold_read_want || fold_write_want) && arr_buf == b |-> !dec_use[b])
    else $error("erf_soft_asm: fold and decoder meet on buffer %0d", b);

    assert property (@(posedge clk) disable iff (rst) ram_we[b] |-> !dec_buf_active[b] && !dec_use[b])
    else $error("erf_soft_asm: buffer %0d written while the decoder owns it", b);

    // read on the first beat, write on the second
    assert property (@(posedge clk) disable iff (rst) ram_fold[b] && !ram_we[b] |-> !arr_half)
    else $error("erf_soft_asm: buffer %0d read on a second beat", b);

    assert property (@(posedge clk) disable iff (rst)
      ram_we[b] |-> arr_half && read_open[b] && read_word[b] == ram_addr[b*ADDR_W+:ADDR_W])
    else $error("erf_soft_asm: buffer %0d word %0d written without its read", b, ram_addr[b*ADDR_W+:ADDR_W]);

    // load exactly when the word has not been written since the last clear
    assert property (@(posedge clk) disable iff (rst)
      ram_we[b] |-> pend_load == (!map_model[b][ram_addr[b*ADDR_W+:ADDR_W]] || arr_fold == FOLD_NEIGHBOR))
    else
      $error(
          "erf_soft_asm: buffer %0d word %0d load decision %0d against the map",
          b,
          ram_addr[b*ADDR_W+:ADDR_W],
          pend_load
      );
  end

  // reference map and open reads
  always_ff @(posedge clk) begin
    if (rst) begin
      read_open <= '0;
      for (int b = 0; b < BUFFERS; b++) begin
        map_model[b] <= '0;
      end
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (ram_en[b] && !ram_we[b]) begin
          read_open[b] <= ram_fold[b];
          read_word[b] <= ram_addr[b*ADDR_W+:ADDR_W];
        end else if (ram_we[b]) begin
          read_open[b] <= 1'b0;
          map_model[b][ram_addr[b*ADDR_W+:ADDR_W]] <= 1'b1;
        end
      end
      if (buf_setup_valid && buf_setup_clear) begin
        map_model[buf_setup_buf] <= '0;
      end
    end
  end

endmodule

bind erf_soft_asm erf_soft_asm_checker #(
    .WORDS  (WORDS),
    .ADDR_W (ADDR_W),
    .BUFFERS(BUFFERS),
    .BUF_W  (BUF_W)
) u_erf_soft_asm_checker (
    .clk            (clk),
    .rst            (rst),
    .fa_valid       (fa_valid),
    .fa_word        (fa_word),
    .buf_setup_valid(buf_setup_valid),
    .buf_setup_buf  (buf_setup_buf),
    .buf_setup_clear(buf_setup_clear),
    .buf_quiet      (buf_quiet),
    .dec_buf_active (dec_buf_active),
    .arr_valid      (arr_valid_reg),
    .arr_live       (arr_live),
    .arr_half       (arr_half_reg),
    .arr_buf        (arr_buf_reg),
    .arr_fold       (arr_fold_reg),
    .pend_match     (pend_match),
    .pend_load      (pend_load_reg),
    .fold_read_want (fold_read_want),
    .fold_write_want(fold_write_want),
    .dec_use        (dec_use),
    .ram_fold       (ram_fold),
    .ram_en         (ram_en),
    .ram_we         (ram_we),
    .ram_addr       (ram_addr)
);
