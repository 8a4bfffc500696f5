module hk_softbuf_spill_chk
  import hk_pkg::*;
  import hk_softbuf_pkg::*;
#(
    parameter  int CODE_W = 55,
    parameter  int ADDR_W = 12,
    localparam int PACK   = spill_pack(CODE_W)
) (
    input logic clk,
    input logic rst_n,

    input logic                     start_valid,
    input logic [ SPILL_ADDR_W-1:0] start_addr,
    input logic [IMAGE_WORDS_W-1:0] start_words,
    input logic                     busy,

    input logic              rd_valid,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              drained,
    input logic              done_valid,

    input logic                  req_valid,
    input logic                  req_ready,
    input logic [AXI_ADDR_W-1:0] req_addr,
    input logic [ DMA_LEN_W-1:0] req_beats,
    input logic                  data_valid,
    input logic                  data_ready,
    input logic [AXI_STRB_W-1:0] data_strb,
    input logic                  data_last,

    input logic push,
    input logic buffer_ready
);

  logic [SPILL_ADDR_W-1:0] base_q;
  int                      words_q;
  int                      reads_q;
  int                      sent_q;

  // image as ordered, and the words and beats that have left since
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_q <= 0;
      sent_q  <= 0;
    end else if (start_valid && !busy) begin
      base_q  <= start_addr;
      words_q <= int'(start_words);
      reads_q <= 0;
      sent_q  <= 0;
    end else begin
      if (rd_valid) reads_q <= reads_q + 1;
      if (data_valid && data_ready) sent_q <= sent_q + 1;
    end
  end

  // one write of the whole image, two words to a beat where they fit
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid
      && $stable(
      req_addr
  ) && $stable(
      req_beats
  ));

  a_req_image :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_addr == {base_q, 4'b0}
      && int'(req_beats) == (words_q + PACK - 1) / PACK);

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> int'(rd_addr) == reads_q
      && reads_q < words_q);

  a_drained :
  assert property (@(posedge clk) disable iff (!rst_n) drained |-> reads_q == words_q);

  // the beat buffer never refuses a beat, and beats are whole and counted
  a_beat_taken :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> buffer_ready);

  a_beat_form :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> data_strb == '1
      && data_last == (sent_q == (words_q + PACK - 1) / PACK - 1));

  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid && !data_ready |=> data_valid);

  a_response_last :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> sent_q == (words_q + PACK - 1)
      / PACK);

endmodule

bind hk_softbuf_spill hk_softbuf_spill_chk #(
    .CODE_W(CODE_W),
    .ADDR_W(ADDR_W)
) u_hk_softbuf_spill_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start_valid(start_valid),
    .start_addr(start_addr),
    .start_words(start_words),
    .busy(busy),
    .rd_valid(rd_valid),
    .rd_addr(rd_addr),
    .drained(drained),
    .done_valid(done_valid),
    .req_valid(dma.req_valid),
    .req_ready(dma.req_ready),
    .req_addr(dma.req_addr),
    .req_beats(dma.req_beats),
    .data_valid(dma.data_valid),
    .data_ready(dma.data_ready),
    .data_strb(dma.data_strb),
    .data_last(dma.data_last),
    .push(push),
    .buffer_ready(fifo_in_ready)
);
