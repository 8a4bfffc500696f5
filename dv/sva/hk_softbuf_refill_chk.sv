module hk_softbuf_refill_chk
  import hk_pkg::*;
  import hk_softbuf_pkg::*;
#(
    parameter  int CODE_W = 55,
    parameter  int ADDR_W = 12,
    localparam int PACK   = spill_pack(CODE_W)
) (
    input logic clk,
    input logic rst_n,

    input logic                        start_valid,
    input logic    [ SPILL_ADDR_W-1:0] start_addr,
    input logic    [IMAGE_WORDS_W-1:0] start_words,
    input logic                        busy,
    input logic    [    JOB_SLOTS-1:0] kill,
    input handle_t                     handle_q,

    input logic              wr_valid,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              done_valid,
    input logic              done_err,

    input logic                     req_valid,
    input logic                     req_ready,
    input logic    [AXI_ADDR_W-1:0] req_addr,
    input logic    [ DMA_LEN_W-1:0] req_beats,
    input logic    [ DMA_OFS_W-1:0] req_ofs,
    input handle_t                  req_handle,
    input logic                     dma_done_valid,

    input logic beat,
    input logic buffer_ready,
    input logic open_any
);

  logic [SPILL_ADDR_W-1:0] base_q;
  int                      words_q;
  int                      beats_q;
  logic [   2**ADDR_W-1:0] written_q;
  int                      distinct_q;
  logic                    killed_q;

  // image as ordered, and the distinct words written since
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q  <= '0;
      distinct_q <= 0;
      killed_q   <= 1'b0;
    end else if (start_valid && !busy) begin
      base_q     <= start_addr;
      words_q    <= int'(start_words);
      beats_q    <= (int'(start_words) + PACK - 1) / PACK;
      written_q  <= '0;
      distinct_q <= 0;
      killed_q   <= 1'b0;
    end else begin
      if (wr_valid && !written_q[wr_addr]) begin
        written_q[wr_addr] <= 1'b1;
        distinct_q <= distinct_q + 1;
      end
      if (busy && kill[handle_q]) killed_q <= 1'b1;
    end
  end

  // read requests
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid
      && $stable(
      req_addr
  ) && $stable(
      req_beats
  ) && $stable(
      req_ofs
  ) && $stable(
      req_handle
  ));

  a_req_inside :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_beats != '0
      && int'(req_ofs) + int'(req_beats) <= beats_q
      && req_addr == {base_q + SPILL_ADDR_W'(req_ofs), 4'b0});

  a_req_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(req_valid) |-> !killed_q);

  a_status_owed :
  assert property (@(posedge clk) disable iff (!rst_n) busy && dma_done_valid |-> open_any);

  // every good beat is taken, and every word lands inside the image
  a_beat_taken :
  assert property (@(posedge clk) disable iff (!rst_n) beat |-> buffer_ready);

  a_write_inside :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> int'(wr_addr) < words_q);

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !written_q[wr_addr]);

  a_done_written :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid && !done_err |-> distinct_q == words_q);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> !req_valid && !wr_valid);

endmodule

bind hk_softbuf_refill hk_softbuf_refill_chk #(
    .CODE_W(CODE_W),
    .ADDR_W(ADDR_W)
) u_hk_softbuf_refill_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start_valid(start_valid),
    .start_addr(start_addr),
    .start_words(start_words),
    .busy(busy),
    .kill(kill),
    .handle_q(handle_q),
    .wr_valid(wr_valid),
    .wr_addr(wr_addr),
    .done_valid(done_valid),
    .done_err(done_err),
    .req_valid(dma.req_valid),
    .req_ready(dma.req_ready),
    .req_addr(dma.req_addr),
    .req_beats(dma.req_beats),
    .req_ofs(dma.req_ofs),
    .req_handle(dma.req_handle),
    .dma_done_valid(dma.done_valid),
    .beat(beat),
    .buffer_ready(buffer_ready),
    .open_any(open_q != '0)
);
