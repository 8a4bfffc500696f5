module hk_kill_reg #(
    parameter int WIDTH = 64
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] kill,
    output logic [WIDTH-1:0] kill_q
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_q <= '0;
    end else begin
      kill_q <= kill;
    end
  end

endmodule
