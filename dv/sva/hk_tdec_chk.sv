module hk_tdec_chk
  import hk_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 unit_rst_n,
    input logic                 pready,
    input logic                 s_axis_tready,
    input logic                 m_axis_tvalid,
    input logic                 m_axi_awvalid,
    input logic                 m_axi_wvalid,
    input logic                 m_axi_bready,
    input logic                 m_axi_arvalid,
    input logic                 m_axi_rready,
    input logic [NUM_RINGS-1:0] irq
);

  logic quiet;

  assign quiet = !pready && !s_axis_tready && !m_axis_tvalid && !m_axi_awvalid && !m_axi_wvalid
      && !m_axi_bready && !m_axi_arvalid && !m_axi_rready && irq == '0;

  // handshake ports in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> quiet);

  a_quiet_in_unit_reset :
  assert property (@(posedge clk) !unit_rst_n |-> quiet);

  // Sampled mid-cycle as well, because the ports must follow a fall of rst_n before the edge
  // that samples it.
  a_quiet_mid_cycle :
  assert property (@(negedge clk) !rst_n |-> quiet);

  // ports once the units run
  a_pready :
  assert property (@(posedge clk) pready == (rst_n && unit_rst_n && $past(unit_rst_n)));

  a_axi_ready :
  assert property (@(posedge clk) rst_n && unit_rst_n |-> m_axi_rready && m_axi_bready);

  a_symbol_ready :
  assert property (@(posedge clk) rst_n && unit_rst_n && !$past(unit_rst_n) |-> s_axis_tready);

endmodule

bind hk_tdec hk_tdec_chk u_hk_tdec_chk (
    .clk(clk),
    .rst_n(rst_n),
    .unit_rst_n(unit_rst_n),
    .pready(pready),
    .s_axis_tready(s_axis_tready),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_rready(m_axi_rready),
    .irq(irq)
);
