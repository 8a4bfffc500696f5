module hk_ratematch_xpose #(
    parameter int LLR_W = 6
) (
    input logic clk,

    // one soft buffer word: eight rows of one column
    input logic                  wr_en,
    input logic                  wr_buf,
    input logic [4:0]            wr_col,
    input logic [7:0][LLR_W-1:0] wr_llr,

    // one natural-order word: eight columns of one row
    input  logic                  rd_buf,
    input  logic [2:0]            rd_row,
    input  logic [1:0]            rd_group,
    output logic [7:0][LLR_W-1:0] rd_llr
);

  logic [7:0][LLR_W-1:0] block_q[2][32];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      block_q[wr_buf][wr_col] <= wr_llr;
    end
  end

  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      rd_llr[lane] = block_q[rd_buf][{rd_group, 3'(lane)}][rd_row];
    end
  end

endmodule
