module hk_map_llr
  import hk_pkg::*;
  import hk_map_pkg::*;
#(
    parameter  int LLR_W   = 6,
    parameter  int EXT_W   = LLR_W + 1,
    parameter  int MET_W   = LLR_W + 4,
    parameter  int RADIX   = 2,
    localparam int STEPS   = RADIX / 2,
    localparam int GAMMA_W = LLR_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic en,
    input logic clear,

    // settings
    input logic         [           2:0]      nu,
    input branch_code_t [MAX_STATES-1:0][1:0] code,
    input branch_code_t [MAX_STATES-1:0][1:0] fwd_code,
    input logic         [   SCALE_W-1:0]      scale,

    // one step, or one step pair, from the backward unit
    input logic                                  in_valid,
    input logic [       K_W-1:0]                 in_step,
    input logic                                  in_final,
    input logic [MAX_STATES-1:0][     MET_W-1:0] in_alpha,
    input logic [     STEPS-1:0][MAX_STATES-1:0] in_alpha_reach,
    input logic [MAX_STATES-1:0][     MET_W-1:0] in_beta,
    input logic [     STEPS-1:0][     EXT_W-1:0] in_apriori_sum,
    input logic [     STEPS-1:0][     LLR_W-1:0] in_parity,

    // extrinsic and hard decision
    output logic                        out_valid_q,
    output logic [  K_W-1:0]            out_step_q,
    output logic                        out_final_q,
    output logic [STEPS-1:0][EXT_W-1:0] out_le_q,
    output logic [STEPS-1:0]            out_hd_q
);

  // the middle metrics of a step pair take one stage more
  localparam int STAGES = RADIX == 4 ? 10 : 9;

  typedef logic [MAX_STATES-1:0][MET_W-1:0] metric_vector_t;

  // token through the stages
  logic [STAGES-1:0]          valid_q;
  logic [STAGES-1:0][K_W-1:0] step_q;
  logic [STAGES-1:0]          final_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q <= '0;
    end else if (en) begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      step_q  <= {step_q[STAGES-2:0], in_step};
      final_q <= {final_q[STAGES-2:0], in_final};
    end
  end

  // stage 0, capture
  metric_vector_t                             alpha_q;
  metric_vector_t                             beta_q;
  logic           [STEPS-1:0][MAX_STATES-1:0] alpha_reach_q;
  logic           [STEPS-1:0][     EXT_W-1:0] apriori_q;
  logic           [STEPS-1:0][     LLR_W-1:0] parity_q;

  always_ff @(posedge clk) begin
    if (en) begin
      alpha_q <= in_alpha;
      beta_q <= in_beta;
      alpha_reach_q <= in_alpha_reach;
      apriori_q <= in_apriori_sum;
      parity_q <= in_parity;
    end
  end

  // metrics around each step of the lanes
  metric_vector_t [STEPS-1:0]                 lane_alpha;
  metric_vector_t [STEPS-1:0]                 lane_beta;
  logic           [STEPS-1:0][MAX_STATES-1:0] lane_alpha_reach;
  logic           [STEPS-1:0][     EXT_W-1:0] lane_apriori;
  logic           [STEPS-1:0][     LLR_W-1:0] lane_parity;

  if (RADIX == 4) begin : g_middle
    // alpha after the even step and beta before the odd one, from one radix-2 step each
    metric_vector_t                                               alpha_middle_q;
    metric_vector_t                                               beta_middle_q;
    logic           [MAX_STATES-1:0]                              alpha_middle_reach_q;
    metric_vector_t                                               unused_alpha_used;
    metric_vector_t                                               unused_beta_used;
    logic           [MAX_STATES-1:0]                              unused_alpha_reach_used;
    logic           [MAX_STATES-1:0]                              unused_beta_reach;
    logic           [MAX_STATES-1:0]                              unused_beta_reach_used;
    logic           [MAX_STATES-1:0][           1:0][GAMMA_W-1:0] unused_fwd_gamma_q;
    logic           [MAX_STATES-1:0][           1:0][GAMMA_W-1:0] unused_bwd_gamma_q;
    metric_vector_t                                               alpha_delay_q;
    metric_vector_t                                               beta_delay_q;
    logic           [     STEPS-1:0][MAX_STATES-1:0]              alpha_reach_delay_q;
    logic           [     STEPS-1:0][     EXT_W-1:0]              apriori_delay_q;
    logic           [     STEPS-1:0][     LLR_W-1:0]              parity_delay_q;

    hk_map_recursion #(
        .BACKWARD(1'b0),
        .RADIX   (2),
        .LLR_W   (LLR_W),
        .EXT_W   (EXT_W),
        .MET_W   (MET_W)
    ) u_fwd (
        .clk         (clk),
        .advance     (en),
        .step        (en),
        .load        (1'b1),
        .nu          (nu),
        .apriori_sum (in_apriori_sum[0]),
        .parity      (in_parity[0]),
        .code        (fwd_code),
        .start_metric(alpha_q),
        .start_reach (alpha_reach_q[0]),
        .metric_q    (alpha_middle_q),
        .reach_q     (alpha_middle_reach_q),
        .metric_used (unused_alpha_used),
        .reach_used  (unused_alpha_reach_used),
        .step_gamma_q(unused_fwd_gamma_q)
    );

    // beta is fully reachable outside the tail, which produces no output
    hk_map_recursion #(
        .BACKWARD(1'b1),
        .RADIX   (2),
        .LLR_W   (LLR_W),
        .EXT_W   (EXT_W),
        .MET_W   (MET_W)
    ) u_bwd (
        .clk         (clk),
        .advance     (en),
        .step        (en),
        .load        (1'b1),
        .nu          (nu),
        .apriori_sum (in_apriori_sum[1]),
        .parity      (in_parity[1]),
        .code        (code),
        .start_metric(beta_q),
        .start_reach ('1),
        .metric_q    (beta_middle_q),
        .reach_q     (unused_beta_reach),
        .metric_used (unused_beta_used),
        .reach_used  (unused_beta_reach_used),
        .step_gamma_q(unused_bwd_gamma_q)
    );

    always_ff @(posedge clk) begin
      if (en) begin
        alpha_delay_q <= alpha_q;
        beta_delay_q <= beta_q;
        alpha_reach_delay_q <= alpha_reach_q;
        apriori_delay_q <= apriori_q;
        parity_delay_q <= parity_q;
      end
    end

    // the rebuilt reachability of the odd step equals the middle one, which is left unused
    logic unused_middle;
    assign unused_middle = ^{unused_alpha_used, unused_beta_used, unused_alpha_reach_used,
                             unused_beta_reach, unused_beta_reach_used, alpha_middle_reach_q,
                             unused_fwd_gamma_q, unused_bwd_gamma_q};

    assign lane_alpha[0] = alpha_delay_q;
    assign lane_beta[0] = beta_middle_q;
    assign lane_alpha[1] = alpha_middle_q;
    assign lane_beta[1] = beta_delay_q;
    assign lane_alpha_reach = alpha_reach_delay_q;
    assign lane_apriori = apriori_delay_q;
    assign lane_parity = parity_delay_q;
  end else begin : g_middle
    logic unused_fwd_code;
    assign unused_fwd_code = ^fwd_code;

    assign lane_alpha[0] = alpha_q;
    assign lane_beta[0] = beta_q;
    assign lane_alpha_reach = alpha_reach_q;
    assign lane_apriori = apriori_q;
    assign lane_parity = parity_q;
  end

  for (genvar lane = 0; lane < STEPS; lane++) begin : g_lane
    hk_map_llr_lane #(
        .LLR_W(LLR_W),
        .EXT_W(EXT_W),
        .MET_W(MET_W)
    ) u_lane (
        .clk          (clk),
        .en           (en),
        .nu           (nu),
        .code         (code),
        .scale        (scale),
        .alpha_q      (lane_alpha[lane]),
        .alpha_reach_q(lane_alpha_reach[lane]),
        .beta_q       (lane_beta[lane]),
        .apriori_sum_q(lane_apriori[lane]),
        .parity_q     (lane_parity[lane]),
        .out_le_q     (out_le_q[lane]),
        .out_hd_q     (out_hd_q[lane])
    );
  end

  assign out_valid_q = valid_q[STAGES-1];
  assign out_step_q  = step_q[STAGES-1];
  assign out_final_q = final_q[STAGES-1];

endmodule
