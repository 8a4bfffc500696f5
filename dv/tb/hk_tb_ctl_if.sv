interface hk_tb_ctl_if (
    input logic clk
);
  import hk_pkg::*;

  logic                 rst_n;
  logic [NUM_RINGS-1:0] irq;

endinterface
