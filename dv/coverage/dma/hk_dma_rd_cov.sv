module hk_dma_rd_cov #(
    parameter int CLIENTS = 3
) (
    input logic clk,
    input logic rst_n,
    input logic active [CLIENTS],
    input logic stop   [CLIENTS],
    input logic slot_avail,
    input logic id_avail
);

  logic waiting;

  always_comb begin
    waiting = 1'b0;
    for (int c = 0; c < CLIENTS; c++) begin
      waiting |= active[c] && !stop[c];
    end
  end

  // a read waits because every read ID is in use
  c_dma_rd_ids_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && slot_avail && !id_avail);

endmodule

bind hk_dma_rd hk_dma_rd_cov #(
    .CLIENTS(CLIENTS)
) u_hk_dma_rd_cov (
    .clk(clk),
    .rst_n(rst_n),
    .active(active_q),
    .stop(stop),
    .slot_avail(slot_avail),
    .id_avail(id_avail)
);
