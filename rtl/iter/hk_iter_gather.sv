module hk_iter_gather #(
    parameter int NUM_MAP = 8,
    parameter int BANK_W  = 3,
    parameter int DATA_W  = 8
) (
    input  logic                           clk,
    input  logic [NUM_MAP-1:0][BANK_W-1:0] sel,
    input  logic [NUM_MAP-1:0][DATA_W-1:0] bank_data,
    output logic [NUM_MAP-1:0][DATA_W-1:0] engine_data
);

  logic [NUM_MAP-1:0][DATA_W-1:0] data;

  always_comb begin
    data = '0;
    for (int engine = 0; engine < NUM_MAP; engine++) begin
      for (int bank = 0; bank < NUM_MAP; bank++) begin
        if (32'(sel[engine]) == bank) begin
          data[engine] = bank_data[bank];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    engine_data <= data;
  end

endmodule
