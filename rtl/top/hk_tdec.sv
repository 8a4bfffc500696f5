module hk_tdec
  import hk_pkg::*;
#(
    parameter int NUM_MAP = 8,
    parameter int KMAX = 8192,
    parameter int LLR_W = 6,
    parameter int RADIX = 2
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // apb4 register port
    input  logic [ APB_ADDR_W-1:0] paddr,
    input  logic                   psel,
    input  logic                   penable,
    input  logic                   pwrite,
    input  logic [ APB_DATA_W-1:0] pwdata,
    input  logic [            3:0] pstrb,
    input  logic [            2:0] pprot,
    output logic                   pready,
    output logic [ APB_DATA_W-1:0] prdata,
    output logic                   pslverr,
    // symbol stream from the demodulator
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,
    input  logic [SYM_TDATA_W-1:0] s_axis_tdata,
    input  logic                   s_axis_tuser,
    input  logic                   s_axis_tlast,
    // label stream to the modulator
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [LBL_TDATA_W-1:0] m_axis_tdata,
    output logic                   m_axis_tuser,
    output logic                   m_axis_tlast,
    // write address channel
    output logic [   AXI_ID_W-1:0] m_axi_awid,
    output logic [ AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [            7:0] m_axi_awlen,
    output logic [            2:0] m_axi_awsize,
    output logic [            1:0] m_axi_awburst,
    output logic                   m_axi_awlock,
    output logic [            3:0] m_axi_awcache,
    output logic [            2:0] m_axi_awprot,
    output logic [            3:0] m_axi_awqos,
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    // write data channel
    output logic [ AXI_DATA_W-1:0] m_axi_wdata,
    output logic [ AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                   m_axi_wlast,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    // write response channel
    input  logic [   AXI_ID_W-1:0] m_axi_bid,
    input  logic [            1:0] m_axi_bresp,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,
    // read address channel
    output logic [   AXI_ID_W-1:0] m_axi_arid,
    output logic [ AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [            7:0] m_axi_arlen,
    output logic [            2:0] m_axi_arsize,
    output logic [            1:0] m_axi_arburst,
    output logic                   m_axi_arlock,
    output logic [            3:0] m_axi_arcache,
    output logic [            2:0] m_axi_arprot,
    output logic [            3:0] m_axi_arqos,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,
    // read data channel
    input  logic [   AXI_ID_W-1:0] m_axi_rid,
    input  logic [ AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [            1:0] m_axi_rresp,
    input  logic                   m_axi_rlast,
    input  logic                   m_axi_rvalid,
    output logic                   m_axi_rready,
    // interrupts
    output logic [  NUM_RINGS-1:0] irq
);

  localparam int L_MAX = hk_iter_pkg::seg_max(KMAX, NUM_MAP);
  localparam int BANK_W = hk_iter_pkg::bank_w(NUM_MAP);
  localparam int OFS_W = $clog2(L_MAX);
  localparam int LOAD_WORD_W = hk_iter_pkg::load_word_w(L_MAX);
  localparam int HD_BUFS = hd_bufs(NUM_MAP);
  localparam int BUF_W = hk_iter_pkg::buf_w(HD_BUFS);
  localparam int BYTE_W = $clog2(KMAX / 8);
  localparam int SB_ADDR_W = $clog2(ncb_max(KMAX) / 8);
  localparam int CHK_W = check_w(NUM_MAP, RADIX);

  if (RADIX != 2 && RADIX != 4) begin : g_radix_check
    $error("hk_tdec: RADIX must be 2 or 4");
  end

  logic                 unit_rst_n;
  logic                 unit_pready;
  logic                 unit_pslverr;
  logic                 unit_s_axis_tready;
  logic                 unit_m_axis_tvalid;
  logic                 unit_m_axi_awvalid;
  logic                 unit_m_axi_wvalid;
  logic                 unit_m_axi_bready;
  logic                 unit_m_axi_arvalid;
  logic                 unit_m_axi_rready;
  logic [NUM_RINGS-1:0] unit_irq;

  // The units take the reset from a register, so that the reset terms of their handshakes are
  // timed from a flop and not from the port. rst_n itself holds every handshake port low. That
  // also hides the step that the units still take at the first edge of every reset, which at
  // power-up starts from an unknown state.
  always_ff @(posedge clk) begin
    unit_rst_n <= rst_n;
  end

  assign pready        = rst_n && unit_pready;
  assign pslverr       = rst_n && unit_pslverr;
  assign s_axis_tready = rst_n && unit_s_axis_tready;
  assign m_axis_tvalid = rst_n && unit_m_axis_tvalid;
  assign m_axi_awvalid = rst_n && unit_m_axi_awvalid;
  assign m_axi_wvalid  = rst_n && unit_m_axi_wvalid;
  assign m_axi_bready  = rst_n && unit_m_axi_bready;
  assign m_axi_arvalid = rst_n && unit_m_axi_arvalid;
  assign m_axi_rready  = rst_n && unit_m_axi_rready;
  assign irq           = rst_n ? unit_irq : '0;

  // shared job control
  hk_ctx_if ctx[NUM_UNITS] ();
  hk_evt_if events[NUM_UNITS] ();
  hk_kill_if kill_vec ();
  hk_csr_if csr ();
  hk_stat_if stat ();
  hk_tag_if tag ();
  hk_post_if post ();
  hk_job_if enc_job ();

  // dma clients
  hk_dma_rd_if dma_rd[DMA_RD_CLIENTS] ();
  hk_dma_wr_if dma_wr[DMA_WR_CLIENTS] ();

  // receive path
  hk_llr_if #(.LLR_W(LLR_W)) llr_stream ();
  hk_bind_if binding ();
  hk_cmb_if #(
      .LLR_W (LLR_W),
      .ADDR_W(SB_ADDR_W)
  ) cmb ();
  hk_sbrd_if #(
      .LLR_W (LLR_W),
      .ADDR_W(SB_ADDR_W)
  ) sbrd ();
  hk_load_if #(
      .LLR_W (LLR_W),
      .BANK_W(BANK_W),
      .WORD_W(LOAD_WORD_W)
  ) load ();

  // decoder core
  hk_engine_if #(
      .LLR_W(LLR_W),
      .RADIX(RADIX)
  ) eng[NUM_MAP] ();
  hk_addr_if #(
      .NUM_MAP(NUM_MAP),
      .BANK_W (BANK_W),
      .OFS_W  (OFS_W),
      .RADIX  (RADIX)
  ) addr ();
  hk_hd_if #(
      .BUF_W (BUF_W),
      .BYTE_W(BYTE_W),
      .CHK_W (CHK_W)
  ) hd ();

  hk_regs_jobq #(
      .NUM_MAP(NUM_MAP),
      .KMAX(KMAX),
      .LLR_W(LLR_W),
      .RADIX(RADIX)
  ) u_regs_jobq (
      .clk(clk),
      .rst_n(unit_rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(unit_pready),
      .prdata(prdata),
      .pslverr(unit_pslverr),
      .irq(unit_irq),
      .ctx(ctx),
      .events(events),
      .kill(kill_vec),
      .tag(tag),
      .post(post),
      .enc_job(enc_job),
      .desc_rd(dma_rd[int'(DMA_RD_DESC)]),
      .cpl_wr(dma_wr[int'(DMA_WR_CPL)]),
      .csr(csr),
      .stat(stat)
  );

  hk_dma u_dma (
      .clk(clk),
      .rst_n(unit_rst_n),
      .rd(dma_rd),
      .wr(dma_wr),
      .kill(kill_vec),
      .csr(csr),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awvalid(unit_m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(unit_m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(unit_m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(unit_m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(unit_m_axi_rready)
  );

  hk_demap #(
      .LLR_W(LLR_W)
  ) u_demap (
      .clk(clk),
      .rst_n(unit_rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(unit_s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .s_axis_tlast(s_axis_tlast),
      .tag(tag),
      .binding(binding),
      .llr(llr_stream),
      .ctx(ctx[UNIT_DEMAP]),
      .evt(events[UNIT_DEMAP]),
      .kill(kill_vec)
  );

  hk_ratematch #(
      .LLR_W (LLR_W),
      .KMAX  (KMAX),
      .BANK_W(BANK_W),
      .WORD_W(LOAD_WORD_W)
  ) u_ratematch (
      .clk  (clk),
      .rst_n(unit_rst_n),
      .llr  (llr_stream),
      .cmb  (cmb),
      .sbrd (sbrd),
      .load (load),
      .ctx  (ctx[UNIT_RATEMATCH]),
      .evt  (events[UNIT_RATEMATCH]),
      .kill (kill_vec)
  );

  hk_softbuf #(
      .LLR_W(LLR_W),
      .KMAX (KMAX)
  ) u_softbuf (
      .clk(clk),
      .rst_n(unit_rst_n),
      .binding(binding),
      .post(post),
      .cmb(cmb),
      .sbrd(sbrd),
      .evt(events[UNIT_SOFTBUF]),
      .kill(kill_vec),
      .csr(csr),
      .ctx(ctx[UNIT_SOFTBUF]),
      .refill(dma_rd[int'(DMA_RD_REFILL)]),
      .spill(dma_wr[int'(DMA_WR_SPILL)])
  );

  hk_qpp #(
      .NUM_MAP(NUM_MAP),
      .BANK_W (BANK_W),
      .OFS_W  (OFS_W),
      .RADIX  (RADIX)
  ) u_qpp (
      .clk  (clk),
      .rst_n(unit_rst_n),
      .addr (addr)
  );

  for (genvar engine = 0; engine < NUM_MAP; engine++) begin : g_map
    hk_map #(
        .LLR_W(LLR_W),
        .L_MAX(L_MAX),
        .RADIX(RADIX)
    ) u_map (
        .clk  (clk),
        .rst_n(unit_rst_n),
        .eng  (eng[engine])
    );
  end

  hk_iter #(
      .NUM_MAP(NUM_MAP),
      .KMAX(KMAX),
      .LLR_W(LLR_W),
      .RADIX(RADIX)
  ) u_iter (
      .clk  (clk),
      .rst_n(unit_rst_n),
      .load (load),
      .eng  (eng),
      .addr (addr),
      .hd   (hd),
      .ctx  (ctx[UNIT_ITER]),
      .evt  (events[UNIT_ITER]),
      .kill (kill_vec),
      .csr  (csr)
  );

  hk_crc_out #(
      .NUM_MAP(NUM_MAP),
      .RADIX  (RADIX),
      .BUF_W  (BUF_W),
      .BYTE_W (BYTE_W)
  ) u_crc_out (
      .clk  (clk),
      .rst_n(unit_rst_n),
      .hd   (hd),
      .ctx  (ctx[UNIT_CRC_OUT]),
      .evt  (events[UNIT_CRC_OUT]),
      .kill (kill_vec),
      .dma  (dma_wr[int'(DMA_WR_OUTPUT)]),
      .stat (stat)
  );

  hk_enc #(
      .KMAX(KMAX)
  ) u_enc (
      .clk(clk),
      .rst_n(unit_rst_n),
      .m_axis_tvalid(unit_m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tuser(m_axis_tuser),
      .m_axis_tlast(m_axis_tlast),
      .job(enc_job),
      .ctx(ctx[UNIT_ENC]),
      .evt(events[UNIT_ENC]),
      .kill(kill_vec),
      .payload(dma_rd[int'(DMA_RD_PAYLOAD)])
  );

endmodule
