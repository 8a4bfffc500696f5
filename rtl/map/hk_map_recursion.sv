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

    // load and start vector of a run, a tick ahead of its first step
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

  // the start of a run is registered here, so that no port feeds the ACS loop
  logic                             load_q;
  logic [CANDIDATES-1:0]            allow_q;
  logic [MAX_STATES-1:0][MET_W-1:0] start_metric_q;
  logic [MAX_STATES-1:0]            start_reach_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      load_q  <= load;
      allow_q <= allow;
    end
    if (start_take) begin
      start_metric_q <= start_metric;
      start_reach_q  <= start_reach;
    end
  end

  if (RADIX == 4) begin : g_radix
    localparam int PAIR_GAMMA_W = GAMMA_W + 1;

    logic [MAX_STATES-1:0][1:0][1:0][PAIR_GAMMA_W-1:0] gamma_q;
    logic [           2:0]                             nu_q;

    // nu holds through a half-iteration, whose first step comes ticks after it is set, so a
    // copy one cycle late keeps the port off the ACS loop
    always_ff @(posedge clk) begin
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
        .load        (load_q),
        .nu          (nu_q),
        .start_metric(start_metric_q),
        .start_reach (start_reach_q),
        .allow       (allow_q),
        .gamma       (gamma_q),
        .metric_q    (metric_q),
        .reach_q     (reach_q),
        .metric_used (metric_used),
        .reach_used  (reach_used)
    );
  end else begin : g_radix
    logic unused_couple;
    assign unused_couple = ^{db, couple_gamma, pair, allow_q};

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
        .load        (load_q),
        .nu          (nu),
        .start_metric(start_metric_q),
        .start_reach (start_reach_q),
        .gamma       (gamma_q),
        .metric_q    (metric_q),
        .reach_q     (reach_q),
        .metric_used (metric_used),
        .reach_used  (reach_used)
    );

    assign step_gamma_q = gamma_q;
  end

endmodule
