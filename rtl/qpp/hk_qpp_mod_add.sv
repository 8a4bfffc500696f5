module hk_qpp_mod_add #(
    parameter int WIDTH = 4
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic [  WIDTH:0] modulus,
    output logic [WIDTH-1:0] result
);

  logic [WIDTH:0] sum;

  // one subtraction is enough, because both inputs are below the modulus
  always_comb begin
    sum = {1'b0, a} + {1'b0, b};
    if (sum >= modulus) begin
      sum = sum - modulus;
    end
  end

  assign result = sum[WIDTH-1:0];

endmodule
