module hk_map_bmu
  import hk_pkg::*;
  import hk_map_pkg::*;
#(
    parameter int LLR_W   = 6,
    parameter int EXT_W   = LLR_W + 1,
    parameter int GAMMA_W = LLR_W + 2
) (
    input  logic                                            clk,
    input  logic                                            advance,
    input  logic signed  [     EXT_W-1:0]                   apriori_sum,
    input  logic signed  [     LLR_W-1:0]                   parity,
    input  branch_code_t [MAX_STATES-1:0][1:0]              code,
    output logic         [MAX_STATES-1:0][1:0][GAMMA_W-1:0] gamma_q
);

  logic signed [GAMMA_W-1:0] gamma_u0_z0;
  logic signed [GAMMA_W-1:0] gamma_u0_z1;
  logic signed [GAMMA_W-1:0] gamma_u1_z0;

  // gamma = [u = 0] * A + [z = 0] * Lp
  assign gamma_u0_z0 = GAMMA_W'(apriori_sum) + GAMMA_W'(parity);
  assign gamma_u0_z1 = GAMMA_W'(apriori_sum);
  assign gamma_u1_z0 = GAMMA_W'(parity);

  for (genvar s = 0; s < MAX_STATES; s++) begin : g_state
    for (genvar b = 0; b < 2; b++) begin : g_branch
      always_ff @(posedge clk) begin
        if (advance) begin
          unique case (code[s][b])
            CODE_U0_Z0: gamma_q[s][b] <= gamma_u0_z0;
            CODE_U0_Z1: gamma_q[s][b] <= gamma_u0_z1;
            CODE_U1_Z0: gamma_q[s][b] <= gamma_u1_z0;
            CODE_U1_Z1: gamma_q[s][b] <= '0;
          endcase
        end
      end
    end
  end

endmodule
