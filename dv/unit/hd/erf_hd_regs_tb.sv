// Unit test of erf_hd_regs with the column table: a register walk against the interface specification
`include "erf_hd_defs.vh"

module erf_hd_regs_tb;

  parameter int CIRC = 64;

  localparam int Z = CIRC;
  localparam int SHIFT_W = $clog2(Z);
  localparam int ENTRY_W = 4 + SHIFT_W;
  localparam int IN_BEATS = 9 * Z / 16;
  localparam int BEAT_W = $clog2(IN_BEATS);
  localparam int GROUPS = 9 * Z / 64;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int GROUP_ENTRIES = 4096 / Z;
  localparam int BEAT_ENTRIES = 1024 / Z;

  // values from the specification's register table
  localparam logic [31:0] ID_VALUE = 32'h48444310;
  localparam logic [31:0] BUILD_VALUE = CIRC | (6 << 12) | (GROUPS << 16);
  localparam int TABLE_REFUSED = 0;
  localparam int ENABLE_REFUSED = 1;
  localparam int LENGTH = 2;
  localparam int BAD_ACCESS = 3;

  logic clk;
  logic rst;
  logic psel;
  logic penable;
  logic pwrite;
  logic [12:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic enable;
  logic [4:0] iter_cap;
  logic [15:0] erased_limit;
  logic [15:0] zero_limit;
  logic [95:0] schedule;
  logic col_wr_en;
  logic [9:0] col_wr_index;
  logic [11:0] col_wr_entry;
  logic [9:0] col_rd_index;
  logic [11:0] col_rd_entry;
  logic packet_open;
  logic [2:0] frames_inside;
  logic ev_leave;
  logic [2:0] ev_outcome;
  logic [4:0] ev_iterations;
  logic ev_dropped;
  logic ev_length;
  logic in_valid;
  logic in_ready;
  logic out_valid;
  logic out_ready;
  logic irq;
  logic [GROUP_ENTRIES*ENTRY_W-1:0] core_entries;
  logic [BEAT_ENTRIES*ENTRY_W-1:0] in_entries;

  erf_hd_regs #(
      .CIRC(CIRC)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .s_apb_psel   (psel),
      .s_apb_penable(penable),
      .s_apb_pwrite (pwrite),
      .s_apb_paddr  (paddr),
      .s_apb_pwdata (pwdata),
      .s_apb_pstrb  (pstrb),
      .s_apb_pprot  (3'd0),
      .s_apb_prdata (prdata),
      .s_apb_pready (pready),
      .s_apb_pslverr(pslverr),
      .enable       (enable),
      .iter_cap     (iter_cap),
      .erased_limit (erased_limit),
      .zero_limit   (zero_limit),
      .schedule     (schedule),
      .col_wr_en    (col_wr_en),
      .col_wr_index (col_wr_index),
      .col_wr_entry (col_wr_entry),
      .col_rd_index (col_rd_index),
      .col_rd_entry (col_rd_entry),
      .packet_open  (packet_open),
      .frames_inside(frames_inside),
      .ev_leave     (ev_leave),
      .ev_outcome   (ev_outcome),
      .ev_iterations(ev_iterations),
      .ev_dropped   (ev_dropped),
      .ev_length    (ev_length),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .irq          (irq)
  );

  erf_hd_coltab #(
      .CIRC(CIRC)
  ) u_coltab (
      .clk         (clk),
      .wr_en       (col_wr_en),
      .wr_index    (col_wr_index),
      .wr_entry    (col_wr_entry),
      .rd_index    (col_rd_index),
      .rd_entry    (col_rd_entry),
      .core_group  ('0),
      .core_entries(core_entries),
      .in_beat     ('0),
      .in_entries  (in_entries)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  int errors;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR: %s", message);
  endtask

  // one APB4 transfer, returning read data and PSLVERR
  task automatic apb_access(input logic write, input logic [12:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] rdata, output logic error);
    int waits;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = strobe;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    @(posedge clk);
    while (!pready) begin
      waits++;
      if (waits > 20) begin
        fail($sformatf("no PREADY for address %h", address));
        break;
      end
      @(posedge clk);
    end
    if (waits == 0) fail($sformatf("no wait state at address %h", address));
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic expect_read(input logic [12:0] address, input logic [31:0] value, input string name);
    logic [31:0] rdata;
    logic error;
    apb_access(1'b0, address, 32'd0, 4'h0, rdata, error);
    if (error) fail($sformatf("%s read refused", name));
    else if (rdata !== value) fail($sformatf("%s reads %h, expected %h", name, rdata, value));
  endtask

  task automatic expect_write(input logic [12:0] address, input logic [31:0] value, input logic refused,
                              input int cause, input string name);
    logic [31:0] rdata;
    logic error;
    logic [31:0] causes;
    apb_access(1'b1, address, value, 4'hF, rdata, error);
    if (error !== refused) fail($sformatf("%s write PSLVERR %b, expected %b", name, error, refused));
    if (rdata !== 32'd0) fail($sformatf("%s write returned read data %h", name, rdata));
    apb_access(1'b0, `ERF_HD_REG_ERR_CAUSE, 32'd0, 4'h0, causes, error);
    if (refused && causes !== (32'd1 << cause)) fail($sformatf("%s causes %h, expected bit %0d", name, causes, cause));
    if (!refused && causes !== 32'd0) fail($sformatf("%s accepted but causes %h", name, causes));
    apb_access(1'b1, `ERF_HD_REG_ERR_CAUSE, 32'hF, 4'hF, rdata, error);
  endtask

  task automatic expect_refused_read(input logic [12:0] address);
    logic [31:0] rdata;
    logic error;
    logic [31:0] causes;
    apb_access(1'b0, address, 32'd0, 4'h0, rdata, error);
    if (!error || rdata !== 32'd0)
      fail($sformatf("read of unmapped %h answered %h, PSLVERR %b", address, rdata, error));
    apb_access(1'b0, `ERF_HD_REG_ERR_CAUSE, 32'd0, 4'h0, causes, error);
    if (causes !== (32'd1 << BAD_ACCESS)) fail($sformatf("unmapped read %h left causes %h", address, causes));
    apb_access(1'b1, `ERF_HD_REG_ERR_CAUSE, 32'hF, 4'hF, rdata, error);
  endtask

  task automatic pulse_events(input int leaves, input logic [2:0] outcome, input logic [4:0] iterations);
    for (int i = 0; i < leaves; i++) begin
      @(negedge clk);
      ev_leave = 1'b1;
      ev_outcome = outcome;
      ev_iterations = iterations;
    end
    @(negedge clk);
    ev_leave = 1'b0;
  endtask

  initial begin
    logic [31:0] rdata;
    logic error;
    logic [31:0] threshold;
    int shift;
    int layer;
    logic [12:0] unmapped[9] = '{13'h02C, 13'h03C, 13'h05C, 13'h070, 13'h0FC, 13'h180, 13'h0FFC, 13'h1900, 13'h1FFC};

    errors = 0;
    rst = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    packet_open = 1'b0;
    frames_inside = '0;
    ev_leave = 1'b0;
    ev_outcome = '0;
    ev_iterations = '0;
    ev_dropped = 1'b0;
    ev_length = 1'b0;
    in_valid = 1'b0;
    in_ready = 1'b0;
    out_valid = 1'b0;
    out_ready = 1'b0;
    repeat (4) @(negedge clk);
    if (pready || irq) fail("PREADY or irq during reset");
    rst = 1'b0;

    // reset values, starting in the first cycle after reset
    expect_read(`ERF_HD_REG_ID, ID_VALUE, "ID");
    expect_read(`ERF_HD_REG_BUILD, BUILD_VALUE, "BUILD");
    expect_read(`ERF_HD_REG_CTRL, 32'd0, "CTRL");
    expect_read(`ERF_HD_REG_STATUS, 32'h4, "STATUS");
    expect_read(`ERF_HD_REG_CODE_VALID, 32'd0, "CODE_VALID");
    expect_read(`ERF_HD_REG_ITER_CAP, 32'd20, "ITER_CAP");
    expect_read(`ERF_HD_REG_ERASED, 32'h200, "ERASED_LIMIT");
    expect_read(`ERF_HD_REG_ZERO, 32'h200, "ZERO_LIMIT");
    expect_read(`ERF_HD_REG_ERR_CAUSE, 32'd0, "ERR_CAUSE");
    expect_read(`ERF_HD_REG_ERR_MASK, 32'd0, "ERR_MASK");
    expect_read(`ERF_HD_REG_STAT_CLEAR, 32'd0, "STAT_CLEAR");
    for (int o = 0; o < 7; o++) expect_read(13'h040 + 13'(4 * o), 32'd0, "STAT_OUTCOME");
    for (int s = 0; s < 4; s++) expect_read(13'h060 + 13'(4 * s), 32'd0, "statistics");
    for (int i = 0; i < 32; i++)
    expect_read(13'h100 + 13'(4 * i), (i == 0) ? 32'd4 : 32'd3, $sformatf("SCHEDULE[%0d]", i));

    // malformed accesses
    foreach (unmapped[a]) expect_refused_read(unmapped[a]);
    expect_write(`ERF_HD_REG_ID, 32'h1, 1'b1, BAD_ACCESS, "ID");
    expect_write(`ERF_HD_REG_BUILD, 32'h1, 1'b1, BAD_ACCESS, "BUILD");
    expect_write(`ERF_HD_REG_STATUS, 32'h1, 1'b1, BAD_ACCESS, "STATUS");
    expect_write(13'h044, 32'h1, 1'b1, BAD_ACCESS, "STAT_OUTCOME");
    expect_write(13'h06C, 32'h1, 1'b1, BAD_ACCESS, "STAT_DROPPED");
    expect_write(`ERF_HD_REG_ITER_CAP, 32'h20, 1'b1, BAD_ACCESS, "ITER_CAP of 0");
    expect_read(`ERF_HD_REG_ITER_CAP, 32'd20, "ITER_CAP after a refused write");
    apb_access(1'b1, `ERF_HD_REG_ERASED, 32'h1234, 4'h7, rdata, error);
    if (!error) fail("partial-strobe write accepted");
    expect_read(`ERF_HD_REG_ERASED, 32'h200, "ERASED_LIMIT after a partial-strobe write");
    apb_access(1'b1, `ERF_HD_REG_ERR_CAUSE, 32'hF, 4'hF, rdata, error);

    // settings
    expect_write(`ERF_HD_REG_ITER_CAP, 32'hFFFF_FFFF, 1'b0, 0, "ITER_CAP");
    expect_read(`ERF_HD_REG_ITER_CAP, 32'd31, "ITER_CAP");
    if (iter_cap !== 5'd31) fail("iter_cap output");
    expect_write(`ERF_HD_REG_ERASED, 32'h0001_ABCD, 1'b0, 0, "ERASED_LIMIT");
    expect_read(`ERF_HD_REG_ERASED, 32'hABCD, "ERASED_LIMIT");
    expect_write(`ERF_HD_REG_ZERO, 32'h0002_1234, 1'b0, 0, "ZERO_LIMIT");
    expect_read(`ERF_HD_REG_ZERO, 32'h1234, "ZERO_LIMIT");
    if (erased_limit !== 16'hABCD || zero_limit !== 16'h1234) fail("limit outputs");

    // enable needs the code table
    expect_write(`ERF_HD_REG_CTRL, 32'h1, 1'b1, ENABLE_REFUSED, "CTRL without a code");
    expect_read(`ERF_HD_REG_CTRL, 32'd0, "CTRL after a refused enable");

    // column table: shift modulo Z, layer kept, CODE_VALID cleared by a write
    expect_write(`ERF_HD_REG_CODE_VALID, 32'h1, 1'b0, 0, "CODE_VALID");
    for (int e = 0; e < 576; e += 37) begin
      shift = (e * 7 + 200) % 256;
      layer = e % 16;
      expect_write(13'h1000 + 13'(4 * e), 32'hFFFF_F000 | (layer << 8) | shift, 1'b0, 0, "COLUMN");
    end
    expect_read(`ERF_HD_REG_CODE_VALID, 32'd0, "CODE_VALID after a column write");
    for (int e = 0; e < 576; e += 37) begin
      shift = (e * 7 + 200) % 256;
      layer = e % 16;
      expect_read(13'h1000 + 13'(4 * e), (layer << 8) | (shift % Z), "COLUMN");
    end
    expect_write(13'h1000 + 13'(4 * 575), 32'h0F3F, 1'b0, 0, "last COLUMN");
    expect_read(13'h1000 + 13'(4 * 575), 32'h0F00 | (32'h3F % Z), "last COLUMN");

    // schedule
    expect_write(13'h100 + 13'(4 * 9), 32'hFFFF_FFF6, 1'b0, 0, "SCHEDULE");
    expect_read(13'h100 + 13'(4 * 9), 32'd6, "SCHEDULE");
    if (schedule[29:27] !== 3'd6 || schedule[26:24] !== 3'd3) fail("schedule output");

    // tables refused while not empty
    packet_open = 1'b1;
    expect_write(13'h1000, 32'h0, 1'b1, TABLE_REFUSED, "COLUMN with a packet open");
    expect_write(13'h100, 32'h1, 1'b1, TABLE_REFUSED, "SCHEDULE with a packet open");
    expect_write(`ERF_HD_REG_CODE_VALID, 32'h1, 1'b1, TABLE_REFUSED, "CODE_VALID with a packet open");
    expect_read(`ERF_HD_REG_STATUS, 32'h0, "STATUS with a packet open");
    packet_open   = 1'b0;
    frames_inside = 3'd3;
    expect_read(`ERF_HD_REG_STATUS, 32'h30, "STATUS with three frames");
    expect_write(13'h1000, 32'h0, 1'b1, TABLE_REFUSED, "COLUMN with frames inside");
    frames_inside = 3'd0;
    expect_read(13'h100, 32'd4, "SCHEDULE after a refused write");
    expect_read(13'h1000, 32'h0000 | (200 % Z), "COLUMN after a refused write");

    // enable, then tables refused while enabled
    expect_write(`ERF_HD_REG_CODE_VALID, 32'h1, 1'b0, 0, "CODE_VALID");
    expect_write(`ERF_HD_REG_CTRL, 32'h1, 1'b0, 0, "CTRL");
    if (!enable) fail("enable output");
    expect_read(`ERF_HD_REG_STATUS, 32'h7, "STATUS enabled");
    expect_write(13'h1004, 32'h0, 1'b1, TABLE_REFUSED, "COLUMN while enabled");
    expect_write(13'h17C, 32'h1, 1'b1, TABLE_REFUSED, "SCHEDULE while enabled");
    expect_write(`ERF_HD_REG_CODE_VALID, 32'h0, 1'b1, TABLE_REFUSED, "CODE_VALID while enabled");
    expect_read(`ERF_HD_REG_CODE_VALID, 32'd1, "CODE_VALID after a refused write");

    // error causes and irq
    @(negedge clk);
    ev_length = 1'b1;
    @(negedge clk);
    ev_length = 1'b0;
    @(negedge clk);
    if (!irq) fail("irq low with an unmasked cause");
    expect_read(`ERF_HD_REG_ERR_CAUSE, 32'h4, "ERR_CAUSE after a length error");
    expect_write(`ERF_HD_REG_ERR_CAUSE, 32'h4, 1'b0, 0, "ERR_CAUSE clear");
    if (irq) fail("irq high after the cause was cleared");
    expect_write(`ERF_HD_REG_ERR_MASK, 32'h4, 1'b0, 0, "ERR_MASK");
    @(negedge clk);
    ev_length = 1'b1;
    @(negedge clk);
    ev_length = 1'b0;
    @(negedge clk);
    if (irq) fail("irq high with the cause masked");
    expect_read(`ERF_HD_REG_ERR_CAUSE, 32'h4, "ERR_CAUSE with the cause masked");
    apb_access(1'b1, `ERF_HD_REG_ERR_CAUSE, 32'h4, 4'hF, rdata, error);
    expect_read(`ERF_HD_REG_ERR_CAUSE, 32'h0, "ERR_CAUSE after a clear");

    // statistics
    pulse_events(3, 3'd1, 5'd7);
    pulse_events(2, 3'd6, 5'd0);
    pulse_events(1, 3'd2, 5'd20);
    @(negedge clk);
    in_valid  = 1'b1;
    in_ready  = 1'b0;
    out_valid = 1'b1;
    out_ready = 1'b0;
    repeat (5) @(negedge clk);
    in_ready  = 1'b1;
    out_ready = 1'b1;
    repeat (3) @(negedge clk);
    in_valid   = 1'b0;
    out_valid  = 1'b0;
    ev_dropped = 1'b1;
    repeat (4) @(negedge clk);
    ev_dropped = 1'b0;
    repeat (2) @(negedge clk);
    expect_read(13'h044, 32'd3, "STAT_OUTCOME[1]");
    expect_read(13'h048, 32'd1, "STAT_OUTCOME[2]");
    expect_read(13'h058, 32'd2, "STAT_OUTCOME[6]");
    expect_read(13'h040, 32'd0, "STAT_OUTCOME[0]");
    expect_read(13'h060, 32'd41, "STAT_ITERATIONS");
    expect_read(13'h064, 32'd5, "STAT_IN_STALL");
    expect_read(13'h068, 32'd5, "STAT_OUT_HOLD");
    expect_read(13'h06C, 32'd4, "STAT_DROPPED");

    // saturation, from a count placed near the top
    @(negedge clk);
    u_dut.count_reg[(`ERF_HD_OUTCOMES+3)*32+:32] = 32'hFFFF_FFFD;
    u_dut.count_reg[`ERF_HD_OUTCOMES*32+:32] = 32'hFFFF_FFF0;
    ev_dropped = 1'b1;
    repeat (6) @(negedge clk);
    ev_dropped = 1'b0;
    pulse_events(1, 3'd1, 5'd31);
    repeat (2) @(negedge clk);
    expect_read(13'h06C, 32'hFFFF_FFFF, "saturated STAT_DROPPED");
    expect_read(13'h060, 32'hFFFF_FFFF, "saturated STAT_ITERATIONS");

    expect_write(`ERF_HD_REG_STAT_CLEAR, 32'h0, 1'b0, 0, "STAT_CLEAR");
    expect_read(13'h06C, 32'd0, "STAT_DROPPED after a clear");
    expect_read(13'h044, 32'd0, "STAT_OUTCOME[1] after a clear");

    // disable, reset in mid-access, and an access in the first cycle after reset
    expect_write(`ERF_HD_REG_CTRL, 32'h0, 1'b0, 0, "CTRL disable");
    @(negedge clk);
    psel   = 1'b1;
    paddr  = `ERF_HD_REG_ID;
    pwrite = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    rst = 1'b1;
    @(negedge clk);
    if (pready) fail("PREADY in reset");
    psel = 1'b0;
    penable = 1'b0;
    rst = 1'b0;
    expect_read(`ERF_HD_REG_CODE_VALID, 32'd0, "CODE_VALID after reset");
    expect_read(`ERF_HD_REG_ITER_CAP, 32'd20, "ITER_CAP after reset");
    expect_read(13'h100 + 13'(4 * 9), 32'd3, "SCHEDULE after reset");
    expect_read(13'h1000 + 13'(4 * 575), 32'h0F00 | (32'h3F % Z), "COLUMN kept through reset");

    $display("erf_hd_regs_tb: CIRC %0d", CIRC);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
