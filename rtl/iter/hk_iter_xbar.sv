module hk_iter_xbar #(
    parameter int NUM_MAP = 8,
    parameter int BANK_W  = 3,
    parameter int DATA_W  = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  logic [NUM_MAP-1:0]             src_valid,
    input  logic [NUM_MAP-1:0][BANK_W-1:0] src_bank,
    input  logic [NUM_MAP-1:0][DATA_W-1:0] src_data,
    output logic [NUM_MAP-1:0]             dst_valid,
    output logic [NUM_MAP-1:0][DATA_W-1:0] dst_data
);

  logic [NUM_MAP-1:0]             hit;
  logic [NUM_MAP-1:0][DATA_W-1:0] data;

  // one-hot select per bank; two engines on one bank only happen with an
  // interleaver error, and the job is discarded then
  always_comb begin
    hit  = '0;
    data = '0;
    for (int bank = 0; bank < NUM_MAP; bank++) begin
      for (int engine = 0; engine < NUM_MAP; engine++) begin
        if (src_valid[engine] && 32'(src_bank[engine]) == bank) begin
          hit[bank]  = 1'b1;
          data[bank] = data[bank] | src_data[engine];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      dst_valid <= '0;
    end else begin
      dst_valid <= hit;
    end
  end

  always_ff @(posedge clk) begin
    dst_data <= data;
  end

endmodule
