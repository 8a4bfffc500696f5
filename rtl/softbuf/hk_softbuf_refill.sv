module hk_softbuf_refill
  import hk_pkg::*;
  import hk_softbuf_pkg::*;
#(
    parameter  int CODE_W = 55,
    parameter  int ADDR_W = 12,
    localparam int SLOT_W = SB_SLOT_W
) (
    input logic clk,
    input logic rst_n,

    // refill order from the slot control, read on the job's handle
    input  logic                        start_valid,
    input  logic    [       SLOT_W-1:0] start_slot,
    input  handle_t                     start_handle,
    input  logic    [ SPILL_ADDR_W-1:0] start_addr,
    input  logic    [IMAGE_WORDS_W-1:0] start_words,
    output logic                        busy,

    // bank writes
    output logic              wr_valid,
    output logic [SLOT_W-1:0] wr_slot,
    output logic [ADDR_W-1:0] wr_addr,
    output logic [CODE_W-1:0] wr_code,

    // every word is written or the read failed
    output logic done_valid,
    output logic done_err,

    hk_dma_rd_if.client dma
);

  logic                        active_q;
  logic                        req_pending_q;
  logic                        ended_q;
  logic                        err_q;
  logic    [       SLOT_W-1:0] slot_q;
  handle_t                     handle_q;
  logic    [ SPILL_ADDR_W-1:0] addr_q;
  logic    [IMAGE_WORDS_W-1:0] words_q;
  logic                        beat_q;
  logic    [       ADDR_W-1:0] beat_addr_q;
  logic    [       CODE_W-1:0] beat_code_q;
  logic                        beat;
  logic                        finish;

  assign busy = active_q;

  // beats come without backpressure and are written one cycle later
  assign beat = active_q && dma.data_valid && !dma.data_err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= 1'b0;
    end else begin
      beat_q <= beat;
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      beat_addr_q <= ADDR_W'(dma.data_ofs);
      beat_code_q <= dma.data[CODE_W-1:0];
    end
  end

  assign wr_valid = rst_n && beat_q;
  assign wr_slot  = slot_q;
  assign wr_addr  = beat_addr_q;
  assign wr_code  = beat_code_q;

  // the end waits for the last word to be in the bank
  assign finish   = ended_q && !beat_q && !beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      req_pending_q <= 1'b0;
      ended_q       <= 1'b0;
      err_q         <= 1'b0;
    end else if (start_valid && !active_q) begin
      active_q      <= 1'b1;
      req_pending_q <= 1'b1;
      ended_q       <= 1'b0;
      err_q         <= 1'b0;
    end else begin
      if (dma.req_valid && dma.req_ready) req_pending_q <= 1'b0;
      if (active_q && dma.done_valid) begin
        ended_q <= 1'b1;
        err_q   <= dma.done_err;
      end
      if (finish) begin
        active_q <= 1'b0;
        ended_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid && !active_q) begin
      slot_q   <= start_slot;
      handle_q <= start_handle;
      addr_q   <= start_addr;
      words_q  <= start_words;
    end
  end

  assign done_valid = finish;
  assign done_err = err_q;

  assign dma.req_valid = rst_n && req_pending_q;
  assign dma.req_addr = {addr_q, 4'b0};
  assign dma.req_beats = DMA_LEN_W'(words_q);
  assign dma.req_ofs = '0;
  assign dma.req_handle = handle_q;
  assign dma.req_tag = '0;

  logic unused_fields;
  assign unused_fields = ^{dma.data[AXI_DATA_W-1:CODE_W], dma.data_ofs, dma.data_handle, dma.data_tag,
                           dma.done_handle, dma.done_tag};

endmodule
