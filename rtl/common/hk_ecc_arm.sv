module hk_ecc_arm #(
    parameter int TARGET_W = 1
) (
    input logic clk,
    input logic rst_n,

    // a request sets or clears the arm, and an injected word clears it
    input logic                req_valid,
    input logic                req_arm,
    input logic                req_double,
    input logic [TARGET_W-1:0] req_target,
    input logic                taken,

    // state for the words written in the next cycle
    output logic                next_armed,
    output logic                next_double,
    output logic [TARGET_W-1:0] next_target,

    // state for the words written in this cycle
    output logic                armed,
    output logic                armed_double,
    output logic [TARGET_W-1:0] armed_target
);

  logic                armed_q;
  logic                double_q;
  logic [TARGET_W-1:0] target_q;

  // a request in the same cycle as an injection wins
  assign next_armed  = req_valid ? req_arm : armed_q && !taken;
  assign next_double = req_valid ? req_double : double_q;
  assign next_target = req_valid ? req_target : target_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q  <= 1'b0;
      double_q <= 1'b0;
      target_q <= '0;
    end else begin
      armed_q  <= next_armed;
      double_q <= next_double;
      target_q <= next_target;
    end
  end

  assign armed        = armed_q;
  assign armed_double = double_q;
  assign armed_target = target_q;

endmodule
