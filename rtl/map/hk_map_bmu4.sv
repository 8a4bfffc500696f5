module hk_map_bmu4
  import hk_pkg::*;
  import hk_map_pkg::*;
#(
    parameter bit BACKWARD = 1'b0,
    parameter int LLR_W = 6,
    parameter int EXT_W = LLR_W + 1,
    parameter int GAMMA_W = LLR_W + 2,
    parameter int PAIR_W = GAMMA_W + 1
) (
    input  logic                                                              clk,
    input  logic                                                              advance,
    input  logic         [           2:0]                                     nu,
    input  logic         [           1:0][EXT_W-1:0]                          apriori_sum,
    input  logic         [           1:0][LLR_W-1:0]                          parity,
    input  branch_code_t [MAX_STATES-1:0][      1:0]                          code,
    output logic         [MAX_STATES-1:0][      1:0][        1:0][PAIR_W-1:0] gamma_q,
    output logic         [MAX_STATES-1:0][      1:0][GAMMA_W-1:0]             step_gamma_q
);

  // the branch next to the state is the odd step going forward and the even step going back
  localparam int NEAR = BACKWARD ? 0 : 1;
  localparam int FAR = 1 - NEAR;

  // branch metrics of both steps, gamma = [u = 0] * A + [z = 0] * Lp
  logic [1:0][MAX_STATES-1:0][1:0][GAMMA_W-1:0] gamma;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    logic signed [GAMMA_W-1:0] gamma_u0_z0;
    logic signed [GAMMA_W-1:0] gamma_u0_z1;
    logic signed [GAMMA_W-1:0] gamma_u1_z0;

    assign gamma_u0_z0 = GAMMA_W'($signed(apriori_sum[lane])) + GAMMA_W'($signed(parity[lane]));
    assign gamma_u0_z1 = GAMMA_W'($signed(apriori_sum[lane]));
    assign gamma_u1_z0 = GAMMA_W'($signed(parity[lane]));

    for (genvar s = 0; s < MAX_STATES; s++) begin : g_state
      for (genvar b = 0; b < 2; b++) begin : g_branch
        always_comb begin
          unique case (code[s][b])
            CODE_U0_Z0: gamma[lane][s][b] = gamma_u0_z0;
            CODE_U0_Z1: gamma[lane][s][b] = gamma_u0_z1;
            CODE_U1_Z0: gamma[lane][s][b] = gamma_u1_z0;
            CODE_U1_Z1: gamma[lane][s][b] = '0;
          endcase
        end
      end
    end
  end

  // two-step sums along the four paths of each state
  for (genvar s = 0; s < MAX_STATES; s++) begin : g_state
    for (genvar near = 0; near < 2; near++) begin : g_near
      logic [1:0][GAMMA_W-1:0] far_gamma;

      // both branches of the middle state
      hk_map_neighbour #(
          .BACKWARD(BACKWARD),
          .STATE   (s),
          .PATH    (near),
          .DISTANCE(1),
          .WIDTH   (2 * GAMMA_W)
      ) u_middle (
          .nu    (nu),
          .values(gamma[FAR]),
          .value (far_gamma)
      );

      for (genvar far = 0; far < 2; far++) begin : g_far
        always_ff @(posedge clk) begin
          if (advance) begin
            gamma_q[s][near][far] <= PAIR_W'($signed(gamma[NEAR][s][near])) +
                PAIR_W'($signed(far_gamma[far]));
          end
        end
      end
    end

    // the single step that ends an odd tail uses the even step alone
    always_ff @(posedge clk) begin
      if (advance) begin
        step_gamma_q[s] <= gamma[0][s];
      end
    end
  end

endmodule
