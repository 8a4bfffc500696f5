interface hk_tb_lbl_if (
    input logic clk,
    input logic rst_n
);
  import hk_pkg::*;

  logic                   tvalid;
  logic                   tready;
  logic [LBL_TDATA_W-1:0] tdata;
  logic                   tuser;
  logic                   tlast;

endinterface
