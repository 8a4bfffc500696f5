module hk_map_neighbour
  import hk_pkg::*;
  import hk_map_pkg::*;
#(
    parameter bit BACKWARD = 1'b0,
    parameter int STATE = 0,
    parameter int PATH = 0,
    parameter int DISTANCE = 1,
    parameter int WIDTH = 1
) (
    input  logic [           2:0]            nu,
    input  logic [MAX_STATES-1:0][WIDTH-1:0] values,
    output logic [     WIDTH-1:0]            value
);

  localparam int NEIGHBOUR_NU2 = neighbour(BACKWARD, STATE, PATH, DISTANCE, 2);
  localparam int NEIGHBOUR_NU3 = neighbour(BACKWARD, STATE, PATH, DISTANCE, 3);
  localparam int NEIGHBOUR_NU4 = neighbour(BACKWARD, STATE, PATH, DISTANCE, 4);

  always_comb begin
    unique case (nu)
      3'd2:    value = values[NEIGHBOUR_NU2];
      3'd3:    value = values[NEIGHBOUR_NU3];
      default: value = values[NEIGHBOUR_NU4];
    endcase
  end

endmodule
