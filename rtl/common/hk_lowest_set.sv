module hk_lowest_set #(
    parameter int WIDTH = 8,
    parameter int GROUP = 8
) (
    input  logic [WIDTH-1:0] bits,
    output logic [WIDTH-1:0] lowest
);

  localparam int SPAN = WIDTH < GROUP ? WIDTH : GROUP;
  localparam int GROUPS = WIDTH / SPAN;

  logic [GROUPS-1:0] any;
  logic [GROUPS-1:0] first;

  if (GROUPS * SPAN != WIDTH) begin : g_width_check
    $error("WIDTH must be below GROUP or a multiple of it");
  end

  // The lowest group with a bit set is found first and then the lowest bit inside each group,
  // to keep the carry chains short.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      any[g] = bits[g*SPAN+:SPAN] != '0;
    end
    first = any & (~any + 1'b1);
    for (int g = 0; g < GROUPS; g++) begin
      logic [SPAN-1:0] part;
      part = bits[g*SPAN+:SPAN];
      lowest[g*SPAN+:SPAN] = first[g] ? part & (~part + 1'b1) : '0;
    end
  end

endmodule
