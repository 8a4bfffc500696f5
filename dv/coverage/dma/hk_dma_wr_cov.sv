module hk_dma_wr_cov #(
    parameter int CLIENTS = 3
) (
    input logic clk,
    input logic rst_n,
    input logic candidate [CLIENTS],
    input logic slot_avail,
    input logic id_avail
);

  logic waiting;

  always_comb begin
    waiting = 1'b0;
    for (int c = 0; c < CLIENTS; c++) begin
      waiting |= candidate[c];
    end
  end

  // a write waits because every write ID is in use
  c_dma_wr_ids_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && slot_avail && !id_avail);

endmodule

bind hk_dma_wr hk_dma_wr_cov #(
    .CLIENTS(CLIENTS)
) u_hk_dma_wr_cov (
    .clk(clk),
    .rst_n(rst_n),
    .candidate(cand_valid),
    .slot_avail(slot_avail),
    .id_avail(id_avail)
);
