// APB4 master with response checks

class erf_hd_tb_apb;
  virtual erf_hd_tb_apb_if        vif;
  virtual erf_hd_tb_ctl_if        ctl;
  erf_hd_tb_rng                   rng;
  int                             timeout       = 200;
  bit                             busy;
  bit                             busy_write;
  bit                      [15:0] busy_address;

  function new(virtual erf_hd_tb_apb_if vif, virtual erf_hd_tb_ctl_if ctl, erf_hd_tb_rng rng);
    this.vif = vif;
    this.ctl = ctl;
    this.rng = rng;
  endfunction

  function void idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endfunction

  // Starts at the current clock edge and returns at the edge that completes the access.
  task access (input bit write, input bit [15:0] address, input bit [31:0] wdata, input bit [3:0] strobe,
               output bit [31:0] rdata, output bit slverr);
    int waited;
    busy = 1;
    busy_write = write;
    busy_address = address;
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= address[12:0];
    vif.pwdata  <= wdata;
    vif.pstrb   <= write ? strobe : 4'h0;
    vif.pprot   <= 3'(rng.range(0, 7));
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    waited = 0;
    slverr = 1'b1;
    rdata  = '0;
    forever begin
      @(negedge vif.clk);
      if (vif.pready === 1'b1 && ctl.rst === 1'b0) begin
        slverr = vif.pslverr;
        rdata  = vif.prdata;
        @(posedge vif.clk);
        break;
      end
      if (++waited > timeout) begin
        erf_hd_tb_log::error($sformatf("APB access to 0x%04h got no PREADY", address));
        @(posedge vif.clk);
        break;
      end
      @(posedge vif.clk);
    end
    if (slverr === 1'b1) begin
      erf_hd_tb_log::check(rdata == 0, $sformatf("APB 0x%04h answered PSLVERR with PRDATA 0x%08h", address, rdata));
    end
    idle();
    busy = 0;
  endtask

  task write(input bit [15:0] address, input bit [31:0] data, input bit expect_error, input bit [3:0] strobe = 4'hF);
    bit [31:0] unused;
    bit slverr;
    access (1'b1, address, data, strobe, unused, slverr);
    erf_hd_tb_log::check(
        slverr == expect_error, $sformatf(
        "APB write 0x%04h <- 0x%08h strobes %b: PSLVERR %0d, expected %0d", address, data, strobe, slverr, expect_error
        ));
  endtask

  task read(input bit [15:0] address, output bit [31:0] data, input bit expect_error = 0);
    bit slverr;
    access (1'b0, address, '0, 4'h0, data, slverr);
    erf_hd_tb_log::check(slverr == expect_error, $sformatf(
                         "APB read 0x%04h: PSLVERR %0d, expected %0d", address, slverr, expect_error));
  endtask

  task read_check(input bit [15:0] address, input bit [31:0] expected, input bit [31:0] mask, input string what);
    bit [31:0] data;
    read(address, data);
    erf_hd_tb_log::check(
        (data & mask) == (expected & mask), $sformatf(
        "%s: read 0x%04h gave 0x%08h, expected 0x%08h under mask 0x%08h", what, address, data, expected, mask));
  endtask
endclass
