module hk_dma_cov
  import hk_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  arvalid,
    input logic                  arready,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [           7:0] arlen,
    input logic                  awvalid,
    input logic                  awready,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen
);

  localparam int BEAT_BYTES = AXI_DATA_W / 8;

  // a burst cut short where it meets a 4 KB page boundary
  function automatic logic page_cut(input logic [AXI_ADDR_W-1:0] addr, input logic [7:0] len);
    return 32'(len) + 1 < BURST_MAX && 32'(addr[11:0]) + (32'(len) + 1) * BEAT_BYTES == 4096;
  endfunction

  c_dma_rd_page_split :
  cover property (@(posedge clk) disable iff (!rst_n) arvalid && arready && page_cut(
      araddr, arlen
  ));
  c_dma_wr_page_split :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && awready && page_cut(
      awaddr, awlen
  ));

endmodule

bind hk_dma hk_dma_cov u_hk_dma_cov (
    .clk(clk),
    .rst_n(rst_n),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .araddr(m_axi_araddr),
    .arlen(m_axi_arlen),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .awaddr(m_axi_awaddr),
    .awlen(m_axi_awlen)
);
