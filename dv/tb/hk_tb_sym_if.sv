interface hk_tb_sym_if (
    input logic clk,
    input logic rst_n
);
  import hk_pkg::*;

  logic                   tvalid;
  logic                   tready;
  logic [SYM_TDATA_W-1:0] tdata;
  logic                   tuser;
  logic                   tlast;

endinterface
