interface hk_dma_tb_if (
    input logic clk
);
  logic rst_n;
endinterface
