// Hard decoder top in a formal wrapper, started in reset, for the wrappers of erf_hd_top

  logic [31:0] s_apb_prdata;
  logic s_apb_pready;
  logic s_apb_pslverr;
  logic s_cw_tready;
  logic m_cw_tvalid;
  logic [`ERF_HD_BEAT_BITS-1:0] m_cw_tdata;
  logic m_cw_tlast;
  logic [`ERF_HD_REC_W:0] m_cw_tuser;
  logic irq;

  erf_hd_top #(
      .CIRC(CIRC)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .s_cw_tvalid  (s_cw_tvalid),
      .s_cw_tready  (s_cw_tready),
      .s_cw_tdata   (s_cw_tdata),
      .s_cw_tlast   (s_cw_tlast),
      .s_cw_tuser   (s_cw_tuser),
      .m_cw_tvalid  (m_cw_tvalid),
      .m_cw_tready  (m_cw_tready),
      .m_cw_tdata   (m_cw_tdata),
      .m_cw_tlast   (m_cw_tlast),
      .m_cw_tuser   (m_cw_tuser),
      .irq          (irq)
  );

  // start in reset
  logic init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (rst);

  wire live = !init && !rst;
