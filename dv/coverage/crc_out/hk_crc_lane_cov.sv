module hk_crc_lane_cov #(
    parameter  int CHK_W   = 8,
    localparam int BYTES   = CHK_W / 8,
    localparam int BYTES_W = $clog2(BYTES + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               data_valid,
    input logic               data_first,
    input logic [BYTES_W-1:0] lead_bytes,
    input logic [BYTES_W-1:0] step_bytes
);

  // every check lane width, each at its own build
  c_check_width_8 :
  cover property (@(posedge clk) disable iff (!rst_n) data_valid && CHK_W == 8);
  c_check_width_16 :
  cover property (@(posedge clk) disable iff (!rst_n) data_valid && CHK_W == 16);
  c_check_width_32 :
  cover property (@(posedge clk) disable iff (!rst_n) data_valid && CHK_W == 32);

  // blocks that start or end inside a word
  c_check_short_step :
  cover property (@(posedge clk) disable iff (!rst_n) data_valid && step_bytes < BYTES_W'(BYTES));
  c_check_filler_in_word :
  cover property (@(posedge clk) disable iff (!rst_n) data_valid && data_first && lead_bytes != '0);

endmodule

bind hk_crc_lane hk_crc_lane_cov #(
    .CHK_W(CHK_W)
) u_hk_crc_lane_cov (
    .clk(clk),
    .rst_n(rst_n),
    .data_valid(data_valid_q),
    .data_first(data_first_q),
    .lead_bytes(lead_bytes_q),
    .step_bytes(step_bytes)
);
