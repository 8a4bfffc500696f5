module hk_desc_qpp_chk (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic done,
    input logic final_valid,
    input logic fetch_err
);

  logic [1:0] open_q;
  logic       join_now;

  assign join_now = final_valid && !fetch_err;

  // remainder runs started and not yet joined with their descriptor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + 2'(start) - 2'(join_now);
    end
  end

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> done);

  a_one_run_open :
  assert property (@(posedge clk) disable iff (!rst_n) open_q <= 2'd1);

  // the remainders of a read descriptor are in when its outcome is given
  a_result_at_join :
  assert property (@(posedge clk) disable iff (!rst_n)
      join_now |-> done && open_q == 2'd1 && !start);

  c_join :
  cover property (@(posedge clk) disable iff (!rst_n) join_now);

endmodule

bind hk_desc_check hk_desc_qpp_chk u_hk_desc_qpp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(qpp_start_q),
    .done(qpp_done),
    .final_valid(final_valid),
    .fetch_err(last.entry.err)
);
