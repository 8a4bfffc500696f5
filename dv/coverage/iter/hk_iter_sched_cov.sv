module hk_iter_sched_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic [2:0] nu
);

  // every trellis size
  c_nu2_4_states :
  cover property (@(posedge clk) disable iff (!rst_n) start && nu == 3'd2);
  c_nu3_8_states :
  cover property (@(posedge clk) disable iff (!rst_n) start && nu == 3'd3);
  c_nu4_16_states :
  cover property (@(posedge clk) disable iff (!rst_n) start && nu == 3'd4);

endmodule

bind hk_iter_sched hk_iter_sched_cov u_hk_iter_sched_cov (
    .clk(clk),
    .rst_n(rst_n),
    .start(start_hi),
    .nu(cfg_q.nu)
);
