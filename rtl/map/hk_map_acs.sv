module hk_map_acs
  import hk_pkg::*;
#(
    parameter bit BACKWARD = 1'b0,
    parameter int MET_W = 10,
    parameter int GAMMA_W = 8
) (
    input  logic                                          clk,
    input  logic                                          step,
    input  logic                                          load,
    input  logic [           2:0]                         nu,
    input  logic [MAX_STATES-1:0][MET_W-1:0]              start_metric,
    input  logic [MAX_STATES-1:0]                         start_reach,
    input  logic [MAX_STATES-1:0][      1:0][GAMMA_W-1:0] gamma,
    output logic [MAX_STATES-1:0][MET_W-1:0]              metric_q,
    output logic [MAX_STATES-1:0]                         reach_q,
    output logic [MAX_STATES-1:0][MET_W-1:0]              metric_used,
    output logic [MAX_STATES-1:0]                         reach_used
);

  // the step that follows a load starts from the start vector, not from the register
  assign metric_used = load ? start_metric : metric_q;
  assign reach_used  = load ? start_reach : reach_q;

  for (genvar s = 0; s < MAX_STATES; s++) begin : g_state
    logic [      1:0][MET_W-1:0] candidate;
    logic [      1:0]            candidate_reach;
    logic [MET_W-1:0]            difference;
    logic                        take_second;

    hk_map_candidates #(
        .BACKWARD  (BACKWARD),
        .STATE     (s),
        .CANDIDATES(2),
        .MET_W     (MET_W),
        .GAMMA_W   (GAMMA_W)
    ) u_candidates (
        .nu             (nu),
        .metric         (metric_used),
        .reach          (reach_used),
        .gamma          (gamma[s]),
        .candidate      (candidate),
        .candidate_reach(candidate_reach)
    );

    // modulo compare by the sign of the difference
    assign difference = candidate[0] - candidate[1];

    always_comb begin
      unique case (candidate_reach)
        2'b10:   take_second = 1'b1;
        2'b11:   take_second = difference[MET_W-1];
        default: take_second = 1'b0;
      endcase
    end

    always_ff @(posedge clk) begin
      if (step) begin
        metric_q[s] <= take_second ? candidate[1] : candidate[0];
        reach_q[s]  <= |candidate_reach;
      end
    end
  end

endmodule
