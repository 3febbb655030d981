// APB4 master with response checks

class erf_apb_agent;
  virtual erf_apb_if vif;
  virtual erf_tb_ctl_if ctl;
  int timeout = 2000;
  int accesses;
  erf_stripe_map stripes;  // mirrors accepted stripe-map writes

  function new(virtual erf_apb_if vif, virtual erf_tb_ctl_if ctl);
    this.vif = vif;
    this.ctl = ctl;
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

  // One access from the next clock edge. Returns PSLVERR, or 1 on a time-out.
  task access (input bit write, input bit [15:0] addr, input bit [31:0] wdata, input bit [3:0] strb,
               output bit [31:0] rdata, output bit slverr);
    int waited;
    bit done;
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= wdata;
    vif.pstrb   <= write ? strb : 4'h0;
    vif.pprot   <= 3'b000;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    waited = 0;
    done   = 0;
    slverr = 1'b1;
    rdata  = '0;
    while (!done) begin
      @(negedge vif.clk);
      if (vif.pready === 1'b1 && !ctl.rst) begin
        done   = 1;
        slverr = vif.pslverr;
        rdata  = vif.prdata;
      end else if (++waited > timeout) begin
        erf_log::error($sformatf("APB access to 0x%04h got no PREADY", addr));
        done = 1;
      end
      @(posedge vif.clk);
    end
    accesses++;
    if (write && !slverr && strb == 4'hF && stripes != null) stripes.written(addr, wdata);
    idle();
  endtask

  task write(input bit [15:0] addr, input bit [31:0] data, input bit expect_error = 0);
    bit [31:0] unused;
    bit slverr;
    access (1'b1, addr, data, 4'hF, unused, slverr);
    erf_log::check(slverr == expect_error, $sformatf(
                   "APB write 0x%04h <- 0x%08h: PSLVERR %0d, expected %0d", addr, data, slverr, expect_error));
  endtask

  task write_strobe(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb, input bit expect_error);
    bit [31:0] unused;
    bit slverr;
    access (1'b1, addr, data, strb, unused, slverr);
    erf_log::check(slverr == expect_error, $sformatf(
                   "APB write 0x%04h strobes %b: PSLVERR %0d, expected %0d", addr, strb, slverr, expect_error));
  endtask

  task read(input bit [15:0] addr, output bit [31:0] data, input bit expect_error = 0);
    bit slverr;
    access (1'b0, addr, '0, 4'h0, data, slverr);
    erf_log::check(slverr == expect_error, $sformatf(
                   "APB read 0x%04h: PSLVERR %0d, expected %0d", addr, slverr, expect_error));
  endtask

  task read_check(input bit [15:0] addr, input bit [31:0] expected, input bit [31:0] mask = '1, input string what = "");
    bit [31:0] data;
    read(addr, data);
    erf_log::check((data & mask) == (expected & mask), $sformatf(
                   "APB read 0x%04h %s: 0x%08h, expected 0x%08h under mask 0x%08h", addr, what, data, expected, mask));
  endtask
endclass
