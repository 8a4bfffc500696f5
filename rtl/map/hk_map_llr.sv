module hk_map_llr
  import hk_pkg::*;
  import hk_map_pkg::*;
#(
    parameter  int LLR_W   = 6,
    parameter  int EXT_W   = LLR_W + 1,
    parameter  int MET_W   = LLR_W + 4,
    parameter  int RADIX   = 2,
    localparam int STEPS   = RADIX / 2,
    localparam int GAMMA_W = LLR_W + 2,
    localparam int A_W     = LLR_W + 2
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
    input logic                               db,
    input couple_code_t [MAX_STATES-1:0][3:0] couple_code,

    // one step, or one step pair, from the backward unit
    input logic                                  in_valid,
    input logic [       K_W-1:0]                 in_step,
    input logic                                  in_final,
    input logic [MAX_STATES-1:0][     MET_W-1:0] in_alpha,
    input logic [     STEPS-1:0][MAX_STATES-1:0] in_alpha_reach,
    input logic [MAX_STATES-1:0][     MET_W-1:0] in_beta,
    input logic [     STEPS-1:0][     EXT_W-1:0] in_apriori_sum,
    input logic [     STEPS-1:0][     LLR_W-1:0] in_parity,
    input logic [           2:0][       A_W-1:0] in_couple_gamma,

    // extrinsic and hard decision
    output logic                        out_valid_q,
    output logic [  K_W-1:0]            out_step_q,
    output logic                        out_final_q,
    output logic [STEPS-1:0][EXT_W-1:0] out_le_q,
    output logic [STEPS-1:0]            out_hd_q,
    output logic [    EXT_W-1:0]        out_le_third_q
);

  // the middle metrics of a step pair take one stage more, and the saturation of a couple two
  localparam int STAGES = RADIX == 4 ? 10 : 9;
  localparam int COUPLE_STAGES = STAGES + 2;
  localparam int TOKEN_STAGES = RADIX == 4 ? COUPLE_STAGES : STAGES;

  typedef logic [MAX_STATES-1:0][MET_W-1:0] metric_vector_t;

  // token through the stages
  logic [TOKEN_STAGES-1:0]          valid_q;
  logic [TOKEN_STAGES-1:0][K_W-1:0] step_q;
  logic [TOKEN_STAGES-1:0]          final_q;

  always_ff @(posedge clk) begin
    if (en) begin
      step_q  <= {step_q[TOKEN_STAGES-2:0], in_step};
      final_q <= {final_q[TOKEN_STAGES-2:0], in_final};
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
  localparam int SUM_W = MET_W + 2;

  metric_vector_t [STEPS-1:0]                 lane_alpha;
  metric_vector_t [STEPS-1:0]                 lane_beta;
  logic           [STEPS-1:0][MAX_STATES-1:0] lane_alpha_reach;
  logic           [STEPS-1:0][     EXT_W-1:0] lane_apriori;
  logic           [STEPS-1:0][     LLR_W-1:0] lane_parity;
  logic                                       couple;
  logic [STEPS-1:0][MAX_STATES-1:0][1:0][MET_W-1:0] couple_beta;
  logic [STEPS-1:0][MAX_STATES-1:0][1:0][LLR_W:0] couple_parity;
  metric_vector_t [STEPS-1:0]                 lane_beta_rel;
  logic [STEPS-1:0][1:0][SUM_W-1:0]           lane_max;
  logic [STEPS-1:0][EXT_W-1:0]                lane_le;
  logic [STEPS-1:0]                           lane_hd;
  logic [2:0]                                 stage_nu;

  if (RADIX == 4) begin : g_token
    // the two couple stages stay empty on binary steps, so a couple half-iteration that follows
    // at once never sees a binary token
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        valid_q <= '0;
      end else if (en) begin
        valid_q <= {valid_q[TOKEN_STAGES-2:STAGES-1] & {2{db}}, valid_q[STAGES-2:0], in_valid};
      end
    end
  end else begin : g_token
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        valid_q <= '0;
      end else if (en) begin
        valid_q <= {valid_q[STAGES-2:0], in_valid};
      end
    end
  end

  // A radix-4 engine takes nu from a register of its own, so that no port feeds the lanes. nu
  // holds through a half-iteration, whose first step comes ticks after it is set, so a copy one
  // cycle late is safe.
  if (RADIX == 4) begin : g_nu
    logic [2:0] nu_q;

    always_ff @(posedge clk) begin
      nu_q <= nu;
    end

    assign stage_nu = nu_q;
  end else begin : g_nu
    assign stage_nu = nu;
  end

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
    logic           [           2:0][       A_W-1:0]              couple_gamma_q;
    logic           [           2:0][       A_W-1:0]              couple_gamma_delay_q;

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
        .start_take  (en),
        .start_metric(alpha_q),
        .start_reach (alpha_reach_q[0]),
        .nu          (stage_nu),
        .apriori_sum (in_apriori_sum[0]),
        .parity      (in_parity[0]),
        .code        (fwd_code),
        .db          (1'b0),
        .couple_gamma('0),
        .pair        ('0),
        .allow       ('1),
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
        .start_take  (en),
        .start_metric(beta_q),
        .start_reach ('1),
        .nu          (stage_nu),
        .apriori_sum (in_apriori_sum[1]),
        .parity      (in_parity[1]),
        .code        (code),
        .db          (1'b0),
        .couple_gamma('0),
        .pair        ('0),
        .allow       ('1),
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
        couple_gamma_q <= in_couple_gamma;
        couple_gamma_delay_q <= couple_gamma_q;
      end
    end

    // the rebuilt reachability of the odd step equals the middle one, which is left unused
    logic unused_middle;
    assign unused_middle = ^{unused_alpha_used, unused_beta_used, unused_alpha_reach_used,
                             unused_beta_reach, unused_beta_reach_used, alpha_middle_reach_q,
                             unused_fwd_gamma_q, unused_bwd_gamma_q};

    // a couple has alpha at its start and beta at its end in both lanes, and lane b takes the
    // sums of the couples u = 2a + b
    logic unused_beta_rel;
    assign unused_beta_rel = ^lane_beta_rel[0];

    assign couple = db;
    assign lane_alpha[0] = alpha_delay_q;
    assign lane_beta[0] = beta_middle_q;
    assign lane_alpha[1] = db ? alpha_delay_q : alpha_middle_q;
    assign lane_beta[1] = beta_delay_q;
    assign lane_alpha_reach[0] = alpha_reach_delay_q[0];
    assign lane_alpha_reach[1] = db ? alpha_reach_delay_q[0] : alpha_reach_delay_q[1];
    assign lane_apriori = apriori_delay_q;
    assign lane_parity = parity_delay_q;

    // [y = 0] * Ly + [w = 0] * Lw by {y, w}, level with the relative metrics of the lanes
    logic signed [3:0][LLR_W:0] couple_term_q;

    always_ff @(posedge clk) begin
      if (en) begin
        couple_term_q[0] <= (LLR_W + 1)'($signed(parity_delay_q[0])) +
            (LLR_W + 1)'($signed(parity_delay_q[1]));
        couple_term_q[1] <= (LLR_W + 1)'($signed(parity_delay_q[0]));
        couple_term_q[2] <= (LLR_W + 1)'($signed(parity_delay_q[1]));
        couple_term_q[3] <= '0;
      end
    end

    // beta after each branch of a couple, from the end metrics relative to state 0
    for (genvar s = 0; s < MAX_STATES; s++) begin : g_state
      logic [3:0][MET_W-1:0] beta_after;

      for (genvar branch = 0; branch < 4; branch++) begin : g_branch
        hk_map_neighbour #(
            .BACKWARD(1'b1),
            .STATE   (s),
            .PATH    (branch),
            .DISTANCE(2),
            .WIDTH   (MET_W)
        ) u_after (
            .nu    (stage_nu),
            .values(lane_beta_rel[1]),
            .value (beta_after[branch])
        );
      end

      for (genvar lane = 0; lane < 2; lane++) begin : g_lane
        for (genvar a = 0; a < 2; a++) begin : g_couple
          couple_code_t code_of_u;

          assign code_of_u = couple_code[s][2*a+lane];
          assign couple_beta[lane][s][a] = beta_after[code_of_u.branch];
          assign couple_parity[lane][s][a] = couple_term_q[{code_of_u.y, code_of_u.w}];
        end
      end
    end

    // terms -A(u) level with the maxima of the lanes
    logic [3:0][2:0][A_W-1:0] couple_gamma_lane_q;

    always_ff @(posedge clk) begin
      if (en) begin
        couple_gamma_lane_q <= {couple_gamma_lane_q[2:0], couple_gamma_delay_q};
      end
    end

    logic [2:0][EXT_W-1:0] couple_le_q;
    logic [1:0]            couple_hd_q;

    hk_map_llr_couple #(
        .LLR_W(LLR_W),
        .EXT_W(EXT_W),
        .MET_W(MET_W)
    ) u_couple (
        .clk           (clk),
        .en            (en),
        .scale         (scale),
        .max_q         ({lane_max[1][1], lane_max[0][1], lane_max[1][0], lane_max[0][0]}),
        .couple_gamma_q(couple_gamma_lane_q[3]),
        .out_le_q      (couple_le_q),
        .out_hd_q      (couple_hd_q)
    );

    // The outputs choose by a copy of db, because db itself fans out across the engine and
    // leaves no time after it at the port. The copy lags db by a cycle, which no output sees,
    // since db changes only at hi_start and the first output comes W'/2 + 14 ticks later.
    logic out_couple_q;

    always_ff @(posedge clk) begin
      out_couple_q <= db;
    end

    assign out_le_q[0] = out_couple_q ? couple_le_q[0] : lane_le[0];
    assign out_le_q[1] = out_couple_q ? couple_le_q[1] : lane_le[1];
    assign out_le_third_q = out_couple_q ? couple_le_q[2] : '0;
    assign out_hd_q = out_couple_q ? couple_hd_q : lane_hd;
    assign out_valid_q = out_couple_q ? valid_q[COUPLE_STAGES-1] : valid_q[STAGES-1];
    assign out_step_q = out_couple_q ? step_q[COUPLE_STAGES-1] : step_q[STAGES-1];
    assign out_final_q = out_couple_q ? final_q[COUPLE_STAGES-1] : final_q[STAGES-1];
  end else begin : g_middle
    logic unused_fwd_code;
    assign unused_fwd_code = ^{fwd_code, db, couple_code, in_couple_gamma, lane_beta_rel, lane_max};

    assign couple = 1'b0;
    assign couple_beta = '0;
    assign couple_parity = '0;
    assign lane_alpha[0] = alpha_q;
    assign lane_beta[0] = beta_q;
    assign lane_alpha_reach = alpha_reach_q;
    assign lane_apriori = apriori_q;
    assign lane_parity = parity_q;
    assign out_le_q = lane_le;
    assign out_hd_q = lane_hd;
    assign out_le_third_q = '0;
    assign out_valid_q = valid_q[STAGES-1];
    assign out_step_q = step_q[STAGES-1];
    assign out_final_q = final_q[STAGES-1];
  end

  for (genvar lane = 0; lane < STEPS; lane++) begin : g_lane
    hk_map_llr_lane #(
        .LLR_W (LLR_W),
        .EXT_W (EXT_W),
        .MET_W (MET_W),
        .COUPLE(RADIX == 4)
    ) u_lane (
        .clk          (clk),
        .en           (en),
        .nu           (stage_nu),
        .code         (code),
        .scale        (scale),
        .alpha_q      (lane_alpha[lane]),
        .alpha_reach_q(lane_alpha_reach[lane]),
        .beta_q       (lane_beta[lane]),
        .apriori_sum_q(lane_apriori[lane]),
        .parity_q     (lane_parity[lane]),
        .out_le_q     (lane_le[lane]),
        .out_hd_q     (lane_hd[lane]),
        .db           (couple),
        .couple_beta  (couple_beta[lane]),
        .couple_parity(couple_parity[lane]),
        .beta_rel_q   (lane_beta_rel[lane]),
        .max_q        (lane_max[lane])
    );
  end

endmodule
