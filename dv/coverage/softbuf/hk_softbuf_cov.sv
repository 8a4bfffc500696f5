module hk_softbuf_cov (
    input logic clk,
    input logic rst_n,
    input logic corrected,
    input logic uncorrectable,
    input logic spill_done,
    input logic spill_err,
    input logic refill_done,
    input logic refill_err
);

  // corrected and uncorrectable words in the soft buffer
  c_ecc_single_softbuf :
  cover property (@(posedge clk) disable iff (!rst_n) corrected);
  c_ecc_double_softbuf :
  cover property (@(posedge clk) disable iff (!rst_n) uncorrectable);

  // spill and refill outcomes
  c_spill_done :
  cover property (@(posedge clk) disable iff (!rst_n) spill_done && !spill_err);
  c_spill_failed :
  cover property (@(posedge clk) disable iff (!rst_n) spill_done && spill_err);
  c_refill_done :
  cover property (@(posedge clk) disable iff (!rst_n) refill_done && !refill_err);
  c_refill_failed :
  cover property (@(posedge clk) disable iff (!rst_n) refill_done && refill_err);

endmodule

bind hk_softbuf hk_softbuf_cov u_hk_softbuf_cov (
    .clk(clk),
    .rst_n(rst_n),
    .corrected(cmb_corr || ld_corr),
    .uncorrectable(cmb_uncorr || ld_uncorr),
    .spill_done(spill_done),
    .spill_err(spill_done_err),
    .refill_done(fill_done),
    .refill_err(fill_done_err)
);
