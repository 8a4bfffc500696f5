module hk_iter_stop_cov
  import hk_pkg::*;
#(
    parameter int HD_BUFS = 2
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           stop,
    input logic                           stable,
    input logic                           at_max,
    input logic                           crc_pass,
    input logic                           nonconv,
    input logic [ ITER_W-1:0]             half,
    input logic [HD_BUFS-1:0]             buf_fin,
    input logic [HD_BUFS-1:0]             buf_stable,
    input logic [HD_BUFS-1:0][ITER_W-1:0] buf_half
);

  logic later_stable;

  always_comb begin
    later_stable = 1'b0;
    for (int buffer = 0; buffer < HD_BUFS; buffer++) begin
      if (buf_fin[buffer] && buf_stable[buffer] && buf_half[buffer] == half + 1'b1) begin
        later_stable = 1'b1;
      end
    end
  end

  // each stop rule ends a job, alone
  c_stop_crc :
  cover property (@(posedge clk) disable iff (!rst_n) stop && crc_pass && !stable && !at_max);
  c_stop_stable :
  cover property (@(posedge clk) disable iff (!rst_n) stop && stable && !crc_pass && !at_max);
  c_stop_limit :
  cover property (@(posedge clk) disable iff (!rst_n) stop && at_max && !crc_pass && !stable);
  c_stop_nonconv :
  cover property (@(posedge clk) disable iff (!rst_n) stop && nonconv);

  // the crc passes after the first half-iteration
  c_stop_crc_first_half :
  cover property (@(posedge clk) disable iff (!rst_n) stop && crc_pass && half == ITER_W'(1));

  // the crc result arrives after the next half-iteration has ended stable
  c_stop_crc_late :
  cover property (@(posedge clk) disable iff (!rst_n) stop && crc_pass && later_stable);

endmodule

bind hk_iter_stop hk_iter_stop_cov #(
    .HD_BUFS(HD_BUFS)
) u_hk_iter_stop_cov (
    .clk(clk),
    .rst_n(rst_n),
    .stop(stop),
    .stable(stab_stop),
    .at_max(at_max),
    .crc_pass(stop_crc && crc_pass),
    .nonconv(at_max && !stable_q[dec_buf] && !crc_pass),
    .half(h_dec_q),
    .buf_fin(dec_q & fin_q),
    .buf_stable(stable_q),
    .buf_half(h_q)
);
