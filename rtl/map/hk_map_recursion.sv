module hk_map_recursion
  import hk_pkg::*;
  import hk_map_pkg::*;
#(
    parameter  bit BACKWARD = 1'b0,
    parameter  int RADIX    = 2,
    parameter  int LLR_W    = 6,
    parameter  int EXT_W    = LLR_W + 1,
    parameter  int MET_W    = met_w(LLR_W, RADIX),
    localparam int STEPS    = radix_steps(RADIX),
    localparam int GAMMA_W  = LLR_W + 2,
    localparam int CANDIDATES = RADIX
) (
    input logic clk,
    input logic advance,
    input logic step,

    // start of a run, a tick ahead of its first step and taken by start_take at RADIX = 4
    input logic                             load,
    input logic                             start_take,
    input logic [MAX_STATES-1:0][MET_W-1:0] start_metric,
    input logic [MAX_STATES-1:0]            start_reach,

    // one step, or one step pair
    input logic         [           2:0]            nu,
    input logic         [     STEPS-1:0][EXT_W-1:0] apriori_sum,
    input logic         [     STEPS-1:0][LLR_W-1:0] parity,
    input branch_code_t [MAX_STATES-1:0][      1:0] code,

    // couple steps at RADIX = 4 only, and the candidates a step may take a tick ahead
    input logic                                     db,
    input logic       [           2:0][GAMMA_W-1:0] couple_gamma,
    input pair_code_t [MAX_STATES-1:0][        3:0] pair,
    input logic       [CANDIDATES-1:0]              allow,

    // state metrics, and the branch metrics of the even step alone
    output logic [MAX_STATES-1:0][MET_W-1:0]              metric_q,
    output logic [MAX_STATES-1:0]                         reach_q,
    output logic [MAX_STATES-1:0][MET_W-1:0]              metric_used,
    output logic [MAX_STATES-1:0]                         reach_used,
    output logic [MAX_STATES-1:0][      1:0][GAMMA_W-1:0] step_gamma_q
);

  // start of a run as the ACS takes it
  logic                             acs_load;
  logic [MAX_STATES-1:0][MET_W-1:0] acs_start_metric;
  logic [MAX_STATES-1:0]            acs_start_reach;

  if (RADIX == 4) begin : g_radix
    localparam int PAIR_GAMMA_W = GAMMA_W + 1;

    logic [MAX_STATES-1:0][1:0][1:0][PAIR_GAMMA_W-1:0] gamma_q;
    logic [           2:0]                             nu_q;
    logic [CANDIDATES-1:0]                             allow_q;

    // The start of a run is registered here, so that no port feeds the ACS loop. nu holds
    // through a half-iteration, whose first step comes ticks after it is set, so a copy one
    // cycle late is safe.
    always_ff @(posedge clk) begin
      if (advance) begin
        acs_load <= load;
        allow_q  <= allow;
      end
      if (start_take) begin
        acs_start_metric <= start_metric;
        acs_start_reach  <= start_reach;
      end
      nu_q <= nu;
    end

    hk_map_bmu4 #(
        .BACKWARD(BACKWARD),
        .LLR_W   (LLR_W),
        .EXT_W   (EXT_W),
        .GAMMA_W (GAMMA_W),
        .PAIR_W  (PAIR_GAMMA_W)
    ) u_bmu (
        .clk         (clk),
        .advance     (advance),
        .db          (db),
        .apriori_sum (apriori_sum),
        .parity      (parity),
        .couple_gamma(couple_gamma),
        .code        (code),
        .pair        (pair),
        .gamma_q     (gamma_q),
        .step_gamma_q(step_gamma_q)
    );

    hk_map_acs4 #(
        .BACKWARD(BACKWARD),
        .MET_W   (MET_W),
        .GAMMA_W (PAIR_GAMMA_W)
    ) u_acs (
        .clk         (clk),
        .step        (step),
        .load        (acs_load),
        .nu          (nu_q),
        .start_metric(acs_start_metric),
        .start_reach (acs_start_reach),
        .allow       (allow_q),
        .gamma       (gamma_q),
        .metric_q    (metric_q),
        .reach_q     (reach_q),
        .metric_used (metric_used),
        .reach_used  (reach_used)
    );
  end else begin : g_radix
    logic unused_couple;
    assign unused_couple = ^{db, couple_gamma, pair, allow, start_take};

    assign acs_load = load;
    assign acs_start_metric = start_metric;
    assign acs_start_reach = start_reach;

    logic [MAX_STATES-1:0][1:0][GAMMA_W-1:0] gamma_q;

    hk_map_bmu #(
        .LLR_W  (LLR_W),
        .EXT_W  (EXT_W),
        .GAMMA_W(GAMMA_W)
    ) u_bmu (
        .clk        (clk),
        .advance    (advance),
        .apriori_sum(apriori_sum[0]),
        .parity     (parity[0]),
        .code       (code),
        .gamma_q    (gamma_q)
    );

    hk_map_acs #(
        .BACKWARD(BACKWARD),
        .MET_W   (MET_W),
        .GAMMA_W (GAMMA_W)
    ) u_acs (
        .clk         (clk),
        .step        (step),
        .load        (acs_load),
        .nu          (nu),
        .start_metric(acs_start_metric),
        .start_reach (acs_start_reach),
        .gamma       (gamma_q),
        .metric_q    (metric_q),
        .reach_q     (reach_q),
        .metric_used (metric_used),
        .reach_used  (reach_used)
    );

    assign step_gamma_q = gamma_q;
  end

endmodule
