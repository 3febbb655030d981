// Elaboration top for the common blocks in several sizes, until erf_top exists
module erf_common_top (
    input wire clk,
    input wire rst,
    input wire s_valid,
    input wire m_ready,
    input wire [36:0] s_data,
    input wire [63:0] req,
    input wire accept,
    input wire en,
    input wire we,
    input wire [9:0] addr,
    input wire [767:0] wdata,
    input wire rd_en,
    input wire [7:0] rd_addr,
    input wire wr_en,
    input wire [7:0] wr_addr,
    output wire fifo0_s_ready,
    output wire fifo0_m_valid,
    output wire [0:0] fifo0_m_data,
    output wire [0:0] fifo0_count,
    output wire fifo1_s_ready,
    output wire fifo1_m_valid,
    output wire [36:0] fifo1_m_data,
    output wire [2:0] fifo1_count,
    output wire fifo2_s_ready,
    output wire fifo2_m_valid,
    output wire [15:0] fifo2_m_data,
    output wire [3:0] fifo2_count,
    output wire [0:0] arb0_grant,
    output wire [0:0] arb0_grant_index,
    output wire arb0_grant_valid,
    output wire [4:0] arb1_grant,
    output wire [2:0] arb1_grant_index,
    output wire arb1_grant_valid,
    output wire [63:0] arb2_grant,
    output wire [5:0] arb2_grant_index,
    output wire arb2_grant_valid,
    output wire [767:0] ram0_rdata,
    output wire [16:0] ram1_rdata,
    output wire [31:0] ram2_rdata,
    output wire [7:0] ram3_rdata,
    output wire [16:0] ram4_rdata,
    output wire [99:0] file3_rd_data,
    output wire [511:0] file0_rd_data,
    output wire [19:0] file1_rd_data,
    output wire [63:0] file2_rd_data,
    output wire [3:0] sel0_field,
    output wire [2:0] sel1_field
);

  erf_fifo #(
      .WIDTH(1),
      .DEPTH(1)
  ) u_fifo0 (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(fifo0_s_ready),
      .s_data (s_data[0:0]),
      .m_valid(fifo0_m_valid),
      .m_ready(m_ready),
      .m_data (fifo0_m_data),
      .count  (fifo0_count)
  );

  erf_fifo #(
      .WIDTH(37),
      .DEPTH(5)
  ) u_fifo1 (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(fifo1_s_ready),
      .s_data (s_data[36:0]),
      .m_valid(fifo1_m_valid),
      .m_ready(m_ready),
      .m_data (fifo1_m_data),
      .count  (fifo1_count)
  );

  erf_fifo #(
      .WIDTH(16),
      .DEPTH(8)
  ) u_fifo2 (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(fifo2_s_ready),
      .s_data (s_data[15:0]),
      .m_valid(fifo2_m_valid),
      .m_ready(m_ready),
      .m_data (fifo2_m_data),
      .count  (fifo2_count)
  );

  erf_ctx_sel #(
      .COUNT(12),
      .WIDTH(4)
  ) u_sel0 (
      .index (addr[3:0]),
      .fields(wdata[47:0]),
      .field (sel0_field)
  );

  erf_ctx_sel #(
      .COUNT(1),
      .WIDTH(3)
  ) u_sel1 (
      .index (addr[0:0]),
      .fields(wdata[50:48]),
      .field (sel1_field)
  );

  erf_rr_arb #(
      .N(1)
  ) u_arb0 (
      .clk        (clk),
      .rst        (rst),
      .req        (req[0:0]),
      .accept     (accept),
      .grant      (arb0_grant),
      .grant_index(arb0_grant_index),
      .grant_valid(arb0_grant_valid)
  );

  erf_rr_arb #(
      .N(5)
  ) u_arb1 (
      .clk        (clk),
      .rst        (rst),
      .req        (req[4:0]),
      .accept     (accept),
      .grant      (arb1_grant),
      .grant_index(arb1_grant_index),
      .grant_valid(arb1_grant_valid)
  );

  erf_rr_arb #(
      .N(64)
  ) u_arb2 (
      .clk        (clk),
      .rst        (rst),
      .req        (req[63:0]),
      .accept     (accept),
      .grant      (arb2_grant),
      .grant_index(arb2_grant_index),
      .grant_valid(arb2_grant_valid)
  );

  erf_ram_sp #(
      .DEPTH(144),
      .WIDTH(768)
  ) u_ram0 (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr[7:0]),
      .wdata(wdata[767:0]),
      .rdata(ram0_rdata)
  );

  erf_ram_sp #(
      .DEPTH(10),
      .WIDTH(17)
  ) u_ram1 (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr[3:0]),
      .wdata(wdata[16:0]),
      .rdata(ram1_rdata)
  );

  erf_ram_sp #(
      .DEPTH(1024),
      .WIDTH(32)
  ) u_ram2 (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr[9:0]),
      .wdata(wdata[31:0]),
      .rdata(ram2_rdata)
  );

  erf_ram_sp #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_ram3 (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr[3:0]),
      .wdata(wdata[7:0]),
      .rdata(ram3_rdata)
  );

  erf_ram_1r1w #(
      .DEPTH(144),
      .WIDTH(512)
  ) u_file0 (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr[7:0]),
      .rd_data(file0_rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr[7:0]),
      .wr_data(wdata[511:0])
  );

  erf_ram_1r1w #(
      .DEPTH(16),
      .WIDTH(20)
  ) u_file1 (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr[3:0]),
      .rd_data(file1_rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr[3:0]),
      .wr_data(wdata[19:0])
  );

  erf_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_file2 (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr[5:0]),
      .rd_data(file2_rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr[5:0]),
      .wr_data(wdata[63:0])
  );

  erf_ram_sp #(
      .DEPTH(576),
      .WIDTH(17)
  ) u_ram4 (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr[9:0]),
      .wdata(wdata[16:0]),
      .rdata(ram4_rdata)
  );

  erf_ram_1r1w #(
      .DEPTH(200),
      .WIDTH(100)
  ) u_file3 (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr[7:0]),
      .rd_data(file3_rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr[7:0]),
      .wr_data(wdata[99:0])
  );

endmodule
