module hk_demap_cov
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input mod_e modulation
);

  // a burst of every modulation
  c_mod_qpsk :
  cover property (@(posedge clk) disable iff (!rst_n) start && modulation == MOD_QPSK);
  c_mod_8psk :
  cover property (@(posedge clk) disable iff (!rst_n) start && modulation == MOD_8PSK);
  c_mod_16apsk :
  cover property (@(posedge clk) disable iff (!rst_n) start && modulation == MOD_16APSK);

endmodule

bind hk_demap hk_demap_cov u_hk_demap_cov (
    .clk(clk),
    .rst_n(rst_n),
    .start(burst_q == BURST_CTX_WAIT && ctx.rsp_valid),
    .modulation(ctx.rsp_ctx.modulation)
);
