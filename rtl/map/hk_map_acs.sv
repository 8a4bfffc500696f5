module hk_map_acs
  import hk_pkg::*;
  import hk_map_pkg::*;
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

    // trellis neighbours for nu = 2, 3, 4
    for (genvar b = 0; b < 2; b++) begin : g_branch
      localparam int NEIGHBOUR_NU2 = BACKWARD ? successor(s, b, 2) : predecessor(s, b, 2);
      localparam int NEIGHBOUR_NU3 = BACKWARD ? successor(s, b, 3) : predecessor(s, b, 3);
      localparam int NEIGHBOUR_NU4 = BACKWARD ? successor(s, b, 4) : predecessor(s, b, 4);

      logic [MET_W-1:0] neighbour_metric;
      logic             neighbour_reach;

      always_comb begin
        unique case (nu)
          3'd2: begin
            neighbour_metric = metric_used[NEIGHBOUR_NU2];
            neighbour_reach  = reach_used[NEIGHBOUR_NU2];
          end
          3'd3: begin
            neighbour_metric = metric_used[NEIGHBOUR_NU3];
            neighbour_reach  = reach_used[NEIGHBOUR_NU3];
          end
          default: begin
            neighbour_metric = metric_used[NEIGHBOUR_NU4];
            neighbour_reach  = reach_used[NEIGHBOUR_NU4];
          end
        endcase
      end

      assign candidate[b] = neighbour_metric + MET_W'($signed(gamma[s][b]));
      assign candidate_reach[b] = neighbour_reach;
    end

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
