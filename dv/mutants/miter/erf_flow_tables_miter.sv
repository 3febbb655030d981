// Miter for mutants of the flow tables' read data: two register blocks, one fed the tables' read data and one the
// mutated copy of it, must answer alike. Both share the tables, which are driven by the first block, and the miter
// also checks that the second block would drive them the same, so a separate mutated copy would hold the same state.
module erf_flow_tables_miter (
    input logic        clk,
    input logic        rst,
    input logic        rst_por,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [15:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [ 3:0] s_apb_pstrb,
    input logic [ 2:0] s_apb_pprot,
    input logic [ 4:0] other_ready,
    input logic [ 4:0] other_error,
    input logic [31:0] other_rdata,
    input logic [ 5:0] err_set,
    input logic [ 7:0] busy_contexts,
    input logic        flow_idle,
    input logic        dec_busy,
    input logic        writer_idle,
    input logic        guard_active,
    input logic        quarantine_active,
    input logic [31:0] cycle_count,
    input logic        prog_rd_en,
    input logic [ 6:0] prog_rd_addr,
    input logic [ 6:0] oset_index,
    input logic        retry_rd_en,
    input logic [ 9:0] retry_rd_addr,
    input logic        retry_wr_en,
    input logic [ 9:0] retry_wr_addr,
    input logic [31:0] retry_wr_data
);

  localparam OUT_W = 32 + 1 + 1 + 1 + 14 + 32 + 6 + 1 + 8 + 96 + 16 * 4 + 2 + 24 + 1 + 1 + 16 + 1;

  logic             cfg_ready_flow;
  logic [     31:0] cfg_rdata_flow;
  logic [     31:0] cfg_rdata_mutant;
  logic             cfg_error_flow;
  logic [OUT_W-1:0] regs_gold;
  logic [OUT_W-1:0] regs_mutant;
  logic [     63:0] prog_rd_data;
  logic [     31:0] oset_data;
  logic [     31:0] retry_rd_data;
  logic [    127:0] raid_steps;

  // cfg_write, cfg_addr, cfg_wdata and cfg_valid_flow of the gold block, in the bit order of regs_out
  wire              cfg_write = regs_gold[OUT_W-35];
  wire  [     13:0] cfg_addr = regs_gold[OUT_W-36-:14];
  wire  [     31:0] cfg_wdata = regs_gold[OUT_W-50-:32];
  wire              cfg_valid_flow = regs_gold[OUT_W-87];

  // reset in the first cycle
  logic             started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) begin
      assume (rst && rst_por);
    end
  end

  always @* begin
    if (started) begin
      assert (regs_gold == regs_mutant);
    end
  end

  // copy 0 reads the tables' own data, copy 1 the mutated data
  wire [31:0] read_data[0:1];
  logic [OUT_W-1:0] regs_out[0:1];

  assign read_data[0] = cfg_rdata_flow;
  assign read_data[1] = cfg_rdata_mutant;
  assign regs_gold = regs_out[0];
  assign regs_mutant = regs_out[1];

  generate
    genvar copy;
    for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
      erf_flow_tables_miter_regs u_regs (
          .clk              (clk),
          .rst              (rst),
          .s_apb_psel       (s_apb_psel),
          .s_apb_penable    (s_apb_penable),
          .s_apb_pwrite     (s_apb_pwrite),
          .s_apb_paddr      (s_apb_paddr),
          .s_apb_pwdata     (s_apb_pwdata),
          .s_apb_pstrb      (s_apb_pstrb),
          .s_apb_pprot      (s_apb_pprot),
          .other_ready      (other_ready),
          .other_error      (other_error),
          .other_rdata      (other_rdata),
          .err_set          (err_set),
          .busy_contexts    (busy_contexts),
          .flow_idle        (flow_idle),
          .dec_busy         (dec_busy),
          .writer_idle      (writer_idle),
          .guard_active     (guard_active),
          .quarantine_active(quarantine_active),
          .cycle_count      (cycle_count),
          .cfg_ready_flow   (cfg_ready_flow),
          .cfg_rdata_flow   (read_data[copy]),
          .cfg_error_flow   (cfg_error_flow),
          .regs_out         (regs_out[copy])
      );
    end
  endgenerate

  erf_flow_tables_shadow u_tables (
      .clk             (clk),
      .rst             (rst),
      .rst_por         (rst_por),
      .cfg_valid       (cfg_valid_flow),
      .cfg_write       (cfg_write),
      .cfg_addr        (cfg_addr),
      .cfg_wdata       (cfg_wdata),
      .cfg_ready       (cfg_ready_flow),
      .cfg_rdata       (cfg_rdata_flow),
      .cfg_rdata_mutant(cfg_rdata_mutant),
      .cfg_error       (cfg_error_flow),
      .prog_rd_en      (prog_rd_en),
      .prog_rd_addr    (prog_rd_addr),
      .prog_rd_data    (prog_rd_data),
      .oset_index      (oset_index),
      .oset_data       (oset_data),
      .retry_rd_en     (retry_rd_en),
      .retry_rd_addr   (retry_rd_addr),
      .retry_rd_data   (retry_rd_data),
      .retry_wr_en     (retry_wr_en),
      .retry_wr_addr   (retry_wr_addr),
      .retry_wr_data   (retry_wr_data),
      .raid_steps      (raid_steps)
  );

endmodule

// The register block with the other units' answers as inputs and every output in one vector
module erf_flow_tables_miter_regs (
    input  logic                                                  clk,
    input  logic                                                  rst,
    input  logic                                                  s_apb_psel,
    input  logic                                                  s_apb_penable,
    input  logic                                                  s_apb_pwrite,
    input  logic [                                          15:0] s_apb_paddr,
    input  logic [                                          31:0] s_apb_pwdata,
    input  logic [                                           3:0] s_apb_pstrb,
    input  logic [                                           2:0] s_apb_pprot,
    input  logic [                                           4:0] other_ready,
    input  logic [                                           4:0] other_error,
    input  logic [                                          31:0] other_rdata,
    input  logic [                                           5:0] err_set,
    input  logic [                                           7:0] busy_contexts,
    input  logic                                                  flow_idle,
    input  logic                                                  dec_busy,
    input  logic                                                  writer_idle,
    input  logic                                                  guard_active,
    input  logic                                                  quarantine_active,
    input  logic [                                          31:0] cycle_count,
    input  logic                                                  cfg_ready_flow,
    input  logic [                                          31:0] cfg_rdata_flow,
    input  logic                                                  cfg_error_flow,
    output logic [32+1+1+1+14+32+6+1+8+96+16*4+2+24+1+1+16+1-1:0] regs_out
);

  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        cfg_write;
  logic [13:0] cfg_addr;
  logic [31:0] cfg_wdata;
  logic        cfg_valid_flow;
  logic [ 4:0] cfg_valid_other;
  logic        ctrl_enable;
  logic [ 7:0] table_valid;
  logic [95:0] cap;
  logic [15:0] erased_limit;
  logic [15:0] zero_limit;
  logic [15:0] synd_limit;
  logic [ 1:0] dec_offset;
  logic [15:0] flat_limit;
  logic [23:0] quarantine_time;
  logic        quar_clear;
  logic        abort_valid;
  logic [15:0] abort_tag;
  logic        irq;

  erf_regs u_regs (
      .clk              (clk),
      .rst              (rst),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (prdata),
      .s_apb_pready     (pready),
      .s_apb_pslverr    (pslverr),
      .cfg_write        (cfg_write),
      .cfg_addr         (cfg_addr),
      .cfg_wdata        (cfg_wdata),
      .cfg_valid_flow   (cfg_valid_flow),
      .cfg_valid_llr    (cfg_valid_other[0]),
      .cfg_valid_cal    (cfg_valid_other[1]),
      .cfg_valid_dec    (cfg_valid_other[2]),
      .cfg_valid_stats  (cfg_valid_other[3]),
      .cfg_valid_raid   (cfg_valid_other[4]),
      .cfg_ready_flow   (cfg_ready_flow),
      .cfg_ready_llr    (other_ready[0]),
      .cfg_ready_cal    (other_ready[1]),
      .cfg_ready_dec    (other_ready[2]),
      .cfg_ready_stats  (other_ready[3]),
      .cfg_ready_raid   (other_ready[4]),
      .cfg_rdata_flow   (cfg_rdata_flow),
      .cfg_rdata_llr    (other_rdata),
      .cfg_rdata_cal    (other_rdata),
      .cfg_rdata_dec    (other_rdata),
      .cfg_rdata_stats  (other_rdata),
      .cfg_rdata_raid   (other_rdata),
      .cfg_error_flow   (cfg_error_flow),
      .cfg_error_llr    (other_error[0]),
      .cfg_error_cal    (other_error[1]),
      .cfg_error_dec    (other_error[2]),
      .cfg_error_stats  (other_error[3]),
      .cfg_error_raid   (other_error[4]),
      .ctrl_enable      (ctrl_enable),
      .table_valid      (table_valid),
      .cap              (cap),
      .erased_limit     (erased_limit),
      .zero_limit       (zero_limit),
      .synd_limit       (synd_limit),
      .dec_offset       (dec_offset),
      .flat_limit       (flat_limit),
      .quarantine_time  (quarantine_time),
      .quar_clear       (quar_clear),
      .abort_valid      (abort_valid),
      .abort_tag        (abort_tag),
      .err_set          (err_set),
      .busy_contexts    (busy_contexts),
      .flow_idle        (flow_idle),
      .dec_busy         (dec_busy),
      .writer_idle      (writer_idle),
      .guard_active     (guard_active),
      .quarantine_active(quarantine_active),
      .cycle_count      (cycle_count),
      .irq              (irq)
  );

  assign regs_out = {
    prdata,
    pready,
    pslverr,
    cfg_write,
    cfg_addr,
    cfg_wdata,
    cfg_valid_other,
    cfg_valid_flow,
    ctrl_enable,
    table_valid,
    cap,
    erased_limit,
    zero_limit,
    synd_limit,
    flat_limit,
    dec_offset,
    quarantine_time,
    quar_clear,
    abort_valid,
    abort_tag,
    irq
  };

endmodule
