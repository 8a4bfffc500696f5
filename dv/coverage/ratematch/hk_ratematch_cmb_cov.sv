module hk_ratematch_cmb_cov (
    input logic clk,
    input logic rst_n,
    input logic answer,
    input logic setup,
    input logic killed,
    input logic killed_held
);

  logic answer_q;
  logic kill_at_answer;
  logic kill_after_answer;
  logic kill_lifted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_q <= 1'b0;
    end else begin
      answer_q <= answer;
    end
  end

  // kill first taken with the answer or in the cycle after it
  assign kill_at_answer = answer && killed && !killed_held;
  assign kill_after_answer = answer_q && killed && !killed_held;

  // answer or setup decided by a held kill that has since been lifted
  assign kill_lifted = (answer || setup) && killed_held && !killed;

  c_ctx_kill_at_answer :
  cover property (@(posedge clk) disable iff (!rst_n) kill_at_answer);
  c_ctx_kill_after_answer :
  cover property (@(posedge clk) disable iff (!rst_n) kill_after_answer);
  c_ctx_kill_lifted :
  cover property (@(posedge clk) disable iff (!rst_n) kill_lifted);

endmodule

bind hk_ratematch_cmb hk_ratematch_cmb_cov u_hk_ratematch_cmb_cov (
    .clk(clk),
    .rst_n(rst_n),
    .answer(state_q == CMB_CTX_WAIT && ctx_rsp_valid),
    .setup(state_q == CMB_SETUP),
    .killed(killed),
    .killed_held(killed_q)
);
