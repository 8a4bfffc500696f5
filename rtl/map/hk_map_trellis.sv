module hk_map_trellis
  import hk_pkg::*;
(
    input  logic [           2:0]      nu,
    input  logic [    MAX_NU-1:0]      fb,
    input  logic [           4:0]      ff,
    output logic [MAX_STATES-1:0][1:0] branch_u,
    output logic [MAX_STATES-1:0][1:0] branch_z
);

  logic [MAX_NU-1:0] state_mask;
  logic              ff_top;

  always_comb begin
    unique case (nu)
      3'd2: begin
        state_mask = 4'b0011;
        ff_top = ff[2];
      end
      3'd3: begin
        state_mask = 4'b0111;
        ff_top = ff[3];
      end
      default: begin
        state_mask = 4'b1111;
        ff_top = ff[4];
      end
    endcase
  end

  for (genvar s = 0; s < MAX_STATES; s++) begin : g_state
    logic [MAX_NU-1:0] state;
    logic              fb_parity;
    logic              ff_parity;

    assign state = MAX_NU'(s) & state_mask;
    assign fb_parity = ^(fb & state);
    assign ff_parity = ^(ff[MAX_NU-1:0] & state);

    // the register input a names the branch, the next state is successor(s, a)
    for (genvar a = 0; a < 2; a++) begin : g_branch
      assign branch_u[s][a] = 1'(a) ^ fb_parity;
      assign branch_z[s][a] = (ff_top & 1'(a)) ^ ff_parity;
    end
  end

endmodule
