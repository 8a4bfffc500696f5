`timescale 1ns / 1ps

module hk_gate_reset_tb;

  import hk_pkg::*;

  localparam int RESET_CYCLES = 1;
  localparam int CHECK_CYCLES = 32;

  logic                   clk;
  logic                   rst_n;
  logic [ APB_ADDR_W-1:0] paddr;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [ APB_DATA_W-1:0] pwdata;
  logic [            3:0] pstrb;
  logic [            2:0] pprot;
  logic                   pready;
  logic [ APB_DATA_W-1:0] prdata;
  logic                   pslverr;
  logic                   s_axis_tvalid;
  logic                   s_axis_tready;
  logic [SYM_TDATA_W-1:0] s_axis_tdata;
  logic                   s_axis_tuser;
  logic                   s_axis_tlast;
  logic                   m_axis_tvalid;
  logic                   m_axis_tready;
  logic [LBL_TDATA_W-1:0] m_axis_tdata;
  logic                   m_axis_tuser;
  logic                   m_axis_tlast;
  logic [   AXI_ID_W-1:0] m_axi_awid;
  logic [ AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [            7:0] m_axi_awlen;
  logic [            2:0] m_axi_awsize;
  logic [            1:0] m_axi_awburst;
  logic                   m_axi_awlock;
  logic [            3:0] m_axi_awcache;
  logic [            2:0] m_axi_awprot;
  logic [            3:0] m_axi_awqos;
  logic                   m_axi_awvalid;
  logic                   m_axi_awready;
  logic [ AXI_DATA_W-1:0] m_axi_wdata;
  logic [ AXI_STRB_W-1:0] m_axi_wstrb;
  logic                   m_axi_wlast;
  logic                   m_axi_wvalid;
  logic                   m_axi_wready;
  logic [   AXI_ID_W-1:0] m_axi_bid;
  logic [            1:0] m_axi_bresp;
  logic                   m_axi_bvalid;
  logic                   m_axi_bready;
  logic [   AXI_ID_W-1:0] m_axi_arid;
  logic [ AXI_ADDR_W-1:0] m_axi_araddr;
  logic [            7:0] m_axi_arlen;
  logic [            2:0] m_axi_arsize;
  logic [            1:0] m_axi_arburst;
  logic                   m_axi_arlock;
  logic [            3:0] m_axi_arcache;
  logic [            2:0] m_axi_arprot;
  logic [            3:0] m_axi_arqos;
  logic                   m_axi_arvalid;
  logic                   m_axi_arready;
  logic [   AXI_ID_W-1:0] m_axi_rid;
  logic [ AXI_DATA_W-1:0] m_axi_rdata;
  logic [            1:0] m_axi_rresp;
  logic                   m_axi_rlast;
  logic                   m_axi_rvalid;
  logic                   m_axi_rready;
  logic [  NUM_RINGS-1:0] irq;

  // the synthesized top takes its parameters from synthesis
  hk_tdec u_tdec (
      .clk          (clk),
      .rst_n        (rst_n),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .irq          (irq)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // idle inputs
  initial begin
    rst_n         = 1'b0;
    paddr         = '0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tuser  = 1'b0;
    s_axis_tlast  = 1'b0;
    m_axis_tready = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready  = 1'b0;
    m_axi_bid     = '0;
    m_axi_bresp   = '0;
    m_axi_bvalid  = 1'b0;
    m_axi_arready = 1'b0;
    m_axi_rid     = '0;
    m_axi_rdata   = '0;
    m_axi_rresp   = '0;
    m_axi_rlast   = 1'b0;
    m_axi_rvalid  = 1'b0;
  end

  function automatic int differs(input string name, input logic [NUM_RINGS-1:0] value,
                                 input logic [NUM_RINGS-1:0] expected);
    if (value !== expected) begin
      $display("FAIL gate reset: %s is %b, not %b, at %0t", name, value, expected, $time);
      return 1;
    end
    return 0;
  endfunction

  // Every value is taken mid-cycle, where it is the value that the next rising edge samples.
  // Edge n is the first edge at which rst_n is high.
  initial begin
    int errors;
    logic [NUM_RINGS-1:0] pready_expected;
    errors = 0;

    for (int edge_index = 0; edge_index <= RESET_CYCLES + CHECK_CYCLES; edge_index++) begin
      if (edge_index == 0) #0.5;
      else @(negedge clk);
      if (edge_index == RESET_CYCLES) rst_n = 1'b1;
      #0.25;

      // the handshake ports follow rst_n from X, and stay low while the logic is in reset
      if (edge_index <= RESET_CYCLES) begin
        errors += differs("pready", pready, '0);
        errors += differs("s_axis_tready", s_axis_tready, '0);
        errors += differs("m_axis_tvalid", m_axis_tvalid, '0);
        errors += differs("m_axi_awvalid", m_axi_awvalid, '0);
        errors += differs("m_axi_wvalid", m_axi_wvalid, '0);
        errors += differs("m_axi_bready", m_axi_bready, '0);
        errors += differs("m_axi_arvalid", m_axi_arvalid, '0);
        errors += differs("m_axi_rready", m_axi_rready, '0);
        errors += differs("irq", irq, '0);
      end else begin
        // idle inputs, so nothing but the ready ports may rise
        pready_expected = edge_index > RESET_CYCLES + 1 ? 1 : 0;
        errors += differs("pready", pready, pready_expected);
        errors += differs("s_axis_tready", s_axis_tready, 1);
        errors += differs("m_axis_tvalid", m_axis_tvalid, '0);
        errors += differs("m_axi_awvalid", m_axi_awvalid, '0);
        errors += differs("m_axi_wvalid", m_axi_wvalid, '0);
        errors += differs("m_axi_bready", m_axi_bready, 1);
        errors += differs("m_axi_arvalid", m_axi_arvalid, '0);
        errors += differs("m_axi_rready", m_axi_rready, 1);
        errors += differs("irq", irq, '0);
      end
      errors += differs("pslverr", pslverr, '0);
    end

    if (errors != 0) begin
      $display("FAIL gate reset: %0d wrong or unknown outputs", errors);
      $fatal(1);
    end
    $display({"PASS gate reset: 10 control outputs as specified from X through a reset of %0d ",
              "cycles, the first cycle after it and %0d cycles more"}, RESET_CYCLES, CHECK_CYCLES);
    $finish;
  end

endmodule
