module hk_dma_intake_chk #(
    parameter int ADDR_W = 5
) (
    input logic              clk,
    input logic              rst_n,
    input logic              read_valid,
    input logic [ADDR_W-1:0] read_addr,
    input logic              write_pending,
    input logic [ADDR_W-1:0] write_addr
);

  // a beat is never read in the cycle that its delayed write lands
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read_valid && write_pending && read_addr == write_addr));

endmodule

bind hk_dma_wr_intake hk_dma_intake_chk #(
    .ADDR_W(BUF_W + BEAT_W)
) u_hk_dma_intake_chk (
    .clk(clk),
    .rst_n(rst_n),
    .read_valid(read_valid),
    .read_addr({read_buf, read_beat}),
    .write_pending(write_q),
    .write_addr({write_buf_q, write_beat_q})
);
