module hk_tb_top #(
    parameter int NUM_MAP = 8,
    parameter int KMAX = 8192,
    parameter int LLR_W = 6,
    parameter int RADIX = 2
);

  import hk_tb_pkg::*;
  import hk_top_tests_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // The units take their reset from a register, which holds a random value until the first edge,
  // so the units make one step from their random power-up state there. Their checkers and cover
  // points start after that edge, from which on the units are in reset.
  initial begin
    $assertoff;
    @(posedge clk);
    #0.5 $asserton;
  end

  hk_tb_ctl_if ctl (.clk(clk));
  hk_tb_apb_if apb (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  hk_tb_sym_if sym (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  hk_tb_lbl_if lbl (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  hk_axi_bus_if bus (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );

  hk_tdec #(
      .NUM_MAP(NUM_MAP),
      .KMAX   (KMAX),
      .LLR_W  (LLR_W),
      .RADIX  (RADIX)
  ) u_tdec (
      .clk          (clk),
      .rst_n        (ctl.rst_n),
      .paddr        (apb.paddr),
      .psel         (apb.psel),
      .penable      (apb.penable),
      .pwrite       (apb.pwrite),
      .pwdata       (apb.pwdata),
      .pstrb        (apb.pstrb),
      .pprot        (apb.pprot),
      .pready       (apb.pready),
      .prdata       (apb.prdata),
      .pslverr      (apb.pslverr),
      .s_axis_tvalid(sym.tvalid),
      .s_axis_tready(sym.tready),
      .s_axis_tdata (sym.tdata),
      .s_axis_tuser (sym.tuser),
      .s_axis_tlast (sym.tlast),
      .m_axis_tvalid(lbl.tvalid),
      .m_axis_tready(lbl.tready),
      .m_axis_tdata (lbl.tdata),
      .m_axis_tuser (lbl.tuser),
      .m_axis_tlast (lbl.tlast),
      .m_axi_awid   (bus.awid),
      .m_axi_awaddr (bus.awaddr),
      .m_axi_awlen  (bus.awlen),
      .m_axi_awsize (bus.awsize),
      .m_axi_awburst(bus.awburst),
      .m_axi_awlock (bus.awlock),
      .m_axi_awcache(bus.awcache),
      .m_axi_awprot (bus.awprot),
      .m_axi_awqos  (bus.awqos),
      .m_axi_awvalid(bus.awvalid),
      .m_axi_awready(bus.awready),
      .m_axi_wdata  (bus.wdata),
      .m_axi_wstrb  (bus.wstrb),
      .m_axi_wlast  (bus.wlast),
      .m_axi_wvalid (bus.wvalid),
      .m_axi_wready (bus.wready),
      .m_axi_bid    (bus.bid),
      .m_axi_bresp  (bus.bresp),
      .m_axi_bvalid (bus.bvalid),
      .m_axi_bready (bus.bready),
      .m_axi_arid   (bus.arid),
      .m_axi_araddr (bus.araddr),
      .m_axi_arlen  (bus.arlen),
      .m_axi_arsize (bus.arsize),
      .m_axi_arburst(bus.arburst),
      .m_axi_arlock (bus.arlock),
      .m_axi_arcache(bus.arcache),
      .m_axi_arprot (bus.arprot),
      .m_axi_arqos  (bus.arqos),
      .m_axi_arvalid(bus.arvalid),
      .m_axi_arready(bus.arready),
      .m_axi_rid    (bus.rid),
      .m_axi_rdata  (bus.rdata),
      .m_axi_rresp  (bus.rresp),
      .m_axi_rlast  (bus.rlast),
      .m_axi_rvalid (bus.rvalid),
      .m_axi_rready (bus.rready),
      .irq          (ctl.irq)
  );

  initial begin
    hk_tb_env env;
    hk_top_tests tests;
    string name;
    int seed;
    int watchdog;

    if (!$value$plusargs("TEST=%s", name)) name = "directed";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 2_000_000;
    void'($value$plusargs("ERROR_LIMIT=%d", hk_tb_log::error_limit));
    $display("top test %s seed %0d, NUM_MAP %0d KMAX %0d LLR_W %0d RADIX %0d", name, seed, NUM_MAP,
             KMAX, LLR_W, RADIX);

    env   = new(NUM_MAP, KMAX, LLR_W, longint'(seed), ctl, apb, sym, lbl, bus, RADIX);
    tests = new(env);

    fork
      tests.run(name);
      begin
        repeat (watchdog) @(posedge clk);
        $display("watchdog: %0d cycles", watchdog);
        env.dump(env.jobs);
        $fatal(1, "FAIL top %s seed %0d: watchdog expired", name, seed);
      end
    join_any
    disable fork;

    if (hk_tb_log::errors != 0 || hk_tb_log::checks == 0) begin
      $fatal(1, "FAIL top %s seed %0d: %0d errors in %0d checks", name, seed, hk_tb_log::errors,
             hk_tb_log::checks);
    end
    $display("PASS top %s seed %0d: %0d checks in %0d cycles", name, seed, hk_tb_log::checks,
             hk_tb_log::cycle);
    $finish;
  end

endmodule
