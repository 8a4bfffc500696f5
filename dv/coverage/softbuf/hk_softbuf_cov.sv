module hk_softbuf_cov (
    input logic clk,
    input logic rst_n,
    input logic corrected,
    input logic uncorrectable
);

  // corrected and uncorrectable words in the soft buffer
  c_ecc_single_softbuf :
  cover property (@(posedge clk) disable iff (!rst_n) corrected);
  c_ecc_double_softbuf :
  cover property (@(posedge clk) disable iff (!rst_n) uncorrectable);

endmodule

bind hk_softbuf hk_softbuf_cov u_hk_softbuf_cov (
    .clk(clk),
    .rst_n(rst_n),
    .corrected(cmb_corr || ld_corr),
    .uncorrectable(cmb_uncorr || ld_uncorr)
);
