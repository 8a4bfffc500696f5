module hk_map_candidates
  import hk_pkg::*;
#(
    parameter bit BACKWARD = 1'b0,
    parameter int STATE = 0,
    parameter int CANDIDATES = 2,
    parameter int MET_W = 10,
    parameter int GAMMA_W = 8
) (
    input  logic [           2:0]              nu,
    input  logic [MAX_STATES-1:0][  MET_W-1:0] metric,
    input  logic [MAX_STATES-1:0]              reach,
    input  logic [CANDIDATES-1:0][GAMMA_W-1:0] gamma,
    output logic [CANDIDATES-1:0][  MET_W-1:0] candidate,
    output logic [CANDIDATES-1:0]              candidate_reach
);

  // the top bit of the candidate index names the branch at this state
  localparam int DISTANCE = $clog2(CANDIDATES);

  for (genvar c = 0; c < CANDIDATES; c++) begin : g_candidate
    logic [MET_W-1:0] neighbour_metric;

    hk_map_neighbour #(
        .BACKWARD(BACKWARD),
        .STATE   (STATE),
        .PATH    (c),
        .DISTANCE(DISTANCE),
        .WIDTH   (MET_W)
    ) u_metric (
        .nu    (nu),
        .values(metric),
        .value (neighbour_metric)
    );

    hk_map_neighbour #(
        .BACKWARD(BACKWARD),
        .STATE   (STATE),
        .PATH    (c),
        .DISTANCE(DISTANCE),
        .WIDTH   (1)
    ) u_reach (
        .nu    (nu),
        .values(reach),
        .value (candidate_reach[c])
    );

    assign candidate[c] = neighbour_metric + MET_W'($signed(gamma[c]));
  end

endmodule
