module hk_iter_ext_cov #(
    parameter int NUM_MAP = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               mem_b,
    input logic [NUM_MAP-1:0] single,
    input logic [NUM_MAP-1:0] double
);

  // corrected and uncorrectable words in both extrinsic memories
  c_ecc_single_ext_a :
  cover property (@(posedge clk) disable iff (!rst_n) |single && !mem_b);
  c_ecc_single_ext_b :
  cover property (@(posedge clk) disable iff (!rst_n) |single && mem_b);
  c_ecc_double_ext_a :
  cover property (@(posedge clk) disable iff (!rst_n) |double && !mem_b);
  c_ecc_double_ext_b :
  cover property (@(posedge clk) disable iff (!rst_n) |double && mem_b);

endmodule

bind hk_iter_ext hk_iter_ext_cov #(
    .NUM_MAP(NUM_MAP)
) u_hk_iter_ext_cov (
    .clk(clk),
    .rst_n(rst_n),
    .mem_b(rd_mem_b),
    .single(rd_single),
    .double(rd_double)
);
