module hk_crc_engine_cov
  import hk_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     load,
    input crc_sel_e crc_sel
);

  // every CRC size, and none
  c_crc_none :
  cover property (@(posedge clk) disable iff (!rst_n) load && crc_sel == CRC_NONE);
  c_crc_16 :
  cover property (@(posedge clk) disable iff (!rst_n) load && crc_sel == CRC_16);
  c_crc_24 :
  cover property (@(posedge clk) disable iff (!rst_n) load && crc_sel == CRC_24);
  c_crc_32 :
  cover property (@(posedge clk) disable iff (!rst_n) load && crc_sel == CRC_32);

endmodule

bind hk_crc_engine hk_crc_engine_cov u_hk_crc_engine_cov (
    .clk(clk),
    .rst_n(rst_n),
    .load(load),
    .crc_sel(crc_sel)
);
