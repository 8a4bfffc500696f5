module hk_dma_tb;

  import hk_pkg::*;
  import hk_dma_env_pkg::*;
  import hk_dma_tests_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = !clk;

  hk_dma_tb_if tb (.clk(clk));
  hk_dma_rd_if rd[DMA_RD_CLIENTS] ();
  hk_dma_wr_if wr[DMA_WR_CLIENTS] ();
  hk_kill_if kill ();
  hk_csr_if csr ();
  hk_axi_bus_if bus (
      .clk  (clk),
      .rst_n(tb.rst_n)
  );

  hk_dma u_dma (
      .clk(clk),
      .rst_n(tb.rst_n),
      .rd(rd),
      .wr(wr),
      .kill(kill),
      .csr(csr),
      .m_axi_awid(bus.awid),
      .m_axi_awaddr(bus.awaddr),
      .m_axi_awlen(bus.awlen),
      .m_axi_awsize(bus.awsize),
      .m_axi_awburst(bus.awburst),
      .m_axi_awlock(bus.awlock),
      .m_axi_awcache(bus.awcache),
      .m_axi_awprot(bus.awprot),
      .m_axi_awqos(bus.awqos),
      .m_axi_awvalid(bus.awvalid),
      .m_axi_awready(bus.awready),
      .m_axi_wdata(bus.wdata),
      .m_axi_wstrb(bus.wstrb),
      .m_axi_wlast(bus.wlast),
      .m_axi_wvalid(bus.wvalid),
      .m_axi_wready(bus.wready),
      .m_axi_bid(bus.bid),
      .m_axi_bresp(bus.bresp),
      .m_axi_bvalid(bus.bvalid),
      .m_axi_bready(bus.bready),
      .m_axi_arid(bus.arid),
      .m_axi_araddr(bus.araddr),
      .m_axi_arlen(bus.arlen),
      .m_axi_arsize(bus.arsize),
      .m_axi_arburst(bus.arburst),
      .m_axi_arlock(bus.arlock),
      .m_axi_arcache(bus.arcache),
      .m_axi_arprot(bus.arprot),
      .m_axi_arqos(bus.arqos),
      .m_axi_arvalid(bus.arvalid),
      .m_axi_arready(bus.arready),
      .m_axi_rid(bus.rid),
      .m_axi_rdata(bus.rdata),
      .m_axi_rresp(bus.rresp),
      .m_axi_rlast(bus.rlast),
      .m_axi_rvalid(bus.rvalid),
      .m_axi_rready(bus.rready)
  );

  initial begin
    virtual hk_dma_rd_if rd_vif[DMA_RD_CLIENTS];
    virtual hk_dma_wr_if wr_vif[DMA_WR_CLIENTS];
    hk_dma_env env;
    hk_dma_tests tests;
    string name;
    int seed;
    int watchdog;

    if (!$value$plusargs("TEST=%s", name)) name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 400000;

    tb.rst_n = 1'b0;
    kill.kill = '0;
    csr.dma_timeout = 16'(DMA_TIMEOUT_DEFAULT);
    rd_vif[0] = rd[0];
    rd_vif[1] = rd[1];
    rd_vif[2] = rd[2];
    wr_vif[0] = wr[0];
    wr_vif[1] = wr[1];
    wr_vif[2] = wr[2];
    env = new(tb, rd_vif, wr_vif, kill, csr, bus, longint'(seed));
    tests = new(env);

    fork
      tests.run(name);
      begin
        repeat (watchdog) @(posedge clk);
        $fatal(1, "dma %s: watchdog expired after %0d cycles", name, watchdog);
      end
    join_any
    disable fork;

    if (env.errors != 0 || env.checks == 0) begin
      $fatal(1, "FAIL dma %s seed %0d: %0d errors in %0d checks", name, seed, env.errors,
             env.checks);
    end
    $display("PASS dma %s seed %0d: %0d checks", name, seed, env.checks);
    $finish;
  end

endmodule
