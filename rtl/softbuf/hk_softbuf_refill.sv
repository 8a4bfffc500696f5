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

    // no read is started for a killed job
    input logic [JOB_SLOTS-1:0] kill,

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

  localparam int PACK = spill_pack(CODE_W);
  localparam int BEAT_W = PACK * CODE_W;
  localparam int BEATS_W = IMAGE_WORDS_W;
  localparam int DEPTH = 64;
  localparam int CREDIT_W = $clog2(DEPTH + 1);
  localparam int OPEN_MAX = 8;
  localparam int OPEN_W = $clog2(OPEN_MAX + 1);

  logic                       active_q;
  logic                       req_pending_q;
  logic                       stop_q;
  logic                       err_q;
  logic    [      SLOT_W-1:0] slot_q;
  handle_t                    handle_q;
  logic    [SPILL_ADDR_W-1:0] addr_q;
  logic                       odd_q;
  logic    [     BEATS_W-1:0] beats_q;
  logic    [     BEATS_W-1:0] next_q;
  logic    [SPILL_ADDR_W-1:0] req_addr_q;
  logic    [   DMA_OFS_W-1:0] req_ofs_q;
  logic    [     BEATS_W-1:0] req_beats_q;
  logic    [      OPEN_W-1:0] open_q;
  logic    [     BEATS_W-1:0] left;
  logic    [     BEATS_W-1:0] chunk;
  logic                       credit;
  logic                       present;
  logic                       accept;
  logic                       beat;
  logic                       drop;
  logic                       buffer_ready;
  logic                       idle;
  logic                       finish;

  assign busy = active_q;

  // Reads go out in order of offset. Two words to a beat arrive faster than the bank takes
  // them, so a read is made only when the beat buffer has room for all of it.
  assign left = beats_q - next_q;
  assign chunk = PACK == 2 && left > BEATS_W'(BURST_MAX) ? BEATS_W'(BURST_MAX) : left;
  assign present = active_q && !req_pending_q && !stop_q && !kill[handle_q]
      && !(dma.done_valid && dma.done_err) && left != '0 && credit && open_q != OPEN_W'(OPEN_MAX);
  assign accept = dma.req_valid && dma.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      req_pending_q <= 1'b0;
      stop_q        <= 1'b0;
      err_q         <= 1'b0;
      open_q        <= '0;
    end else if (start_valid && !active_q) begin
      active_q      <= 1'b1;
      req_pending_q <= 1'b0;
      stop_q        <= 1'b0;
      err_q         <= 1'b0;
      open_q        <= '0;
    end else begin
      if (present) req_pending_q <= 1'b1;
      else if (accept) req_pending_q <= 1'b0;
      open_q <= open_q + OPEN_W'(accept) - OPEN_W'(active_q && dma.done_valid);
      if (active_q && (kill[handle_q] || (dma.done_valid && dma.done_err))) stop_q <= 1'b1;
      if (active_q && dma.done_valid && dma.done_err) err_q <= 1'b1;
      if (finish) active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid && !active_q) begin
      slot_q   <= start_slot;
      handle_q <= start_handle;
      addr_q   <= start_addr;
      odd_q    <= start_words[0];
      beats_q  <= image_beats(start_words, PACK);
      next_q   <= '0;
    end else if (present) begin
      next_q <= next_q + chunk;
    end
  end

  always_ff @(posedge clk) begin
    if (present) begin
      req_addr_q  <= addr_q + SPILL_ADDR_W'(next_q);
      req_ofs_q   <= DMA_OFS_W'(next_q);
      req_beats_q <= chunk;
    end
  end

  assign dma.req_valid = rst_n && req_pending_q;
  assign dma.req_addr = {req_addr_q, 4'b0};
  assign dma.req_beats = DMA_LEN_W'(req_beats_q);
  assign dma.req_ofs = req_ofs_q;
  assign dma.req_handle = handle_q;
  assign dma.req_tag = '0;

  // beats come without backpressure, and a failed beat is not written
  assign beat = active_q && dma.data_valid && !dma.data_err;
  assign drop = active_q && dma.data_valid && dma.data_err;

  if (PACK == 2) begin : g_pair

    localparam int OFS_W = ADDR_W - 1;
    localparam int ENTRY_W = OFS_W + BEAT_W;

    logic [CREDIT_W-1:0] reserved_q;
    logic [ BEATS_W-1:0] last_q;
    logic                high_q;
    logic                wr_valid_q;
    logic [  ADDR_W-1:0] wr_addr_q;
    logic [  CODE_W-1:0] wr_code_q;
    logic                fifo_in_ready;
    logic                head_valid;
    logic                head_pop;
    logic [ ENTRY_W-1:0] head;
    logic [CREDIT_W-1:0] fifo_count;
    logic [   OFS_W-1:0] head_ofs;
    logic                head_single;

    // beats asked for and not yet written or dropped
    assign credit = reserved_q + CREDIT_W'(BURST_MAX) <= CREDIT_W'(DEPTH);

    always_ff @(posedge clk) begin
      if (!rst_n || (start_valid && !active_q)) begin
        reserved_q <= '0;
      end else begin
        reserved_q <= reserved_q + (present ? CREDIT_W'(chunk) : '0) - CREDIT_W'(head_pop)
            - CREDIT_W'(drop);
      end
    end

    hk_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(DEPTH)
    ) u_beats (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(beat),
        .in_ready(fifo_in_ready),
        .in_data({OFS_W'(dma.data_ofs), dma.data[BEAT_W-1:0]}),
        .out_valid(head_valid),
        .out_ready(head_pop),
        .out_data(head),
        .count(fifo_count)
    );

    // even word first, and an odd image leaves the high half of its last beat unwritten
    assign head_ofs = head[ENTRY_W-1:BEAT_W];
    assign head_single = odd_q && BEATS_W'(head_ofs) == last_q;
    assign head_pop = head_valid && (high_q || head_single);

    always_ff @(posedge clk) begin
      if (start_valid && !active_q) begin
        last_q <= BEATS_W'((start_words - 1'b1) >> 1);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        high_q     <= 1'b0;
        wr_valid_q <= 1'b0;
      end else begin
        wr_valid_q <= head_valid;
        if (head_valid) high_q <= !head_pop;
      end
    end

    always_ff @(posedge clk) begin
      if (head_valid) begin
        wr_addr_q <= {head_ofs, high_q};
        wr_code_q <= high_q ? head[BEAT_W-1:CODE_W] : head[CODE_W-1:0];
      end
    end

    assign wr_valid     = rst_n && wr_valid_q;
    assign wr_addr      = wr_addr_q;
    assign wr_code      = wr_code_q;
    assign idle         = fifo_count == '0 && !wr_valid_q;
    assign buffer_ready = fifo_in_ready;

  end else begin : g_single

    logic              beat_q;
    logic [ADDR_W-1:0] beat_addr_q;
    logic [CODE_W-1:0] beat_code_q;

    // the bank takes a word every cycle, so one read of the whole image is made
    assign credit = 1'b1;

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

    assign wr_valid     = rst_n && beat_q;
    assign wr_addr      = beat_addr_q;
    assign wr_code      = beat_code_q;
    assign idle         = !beat_q;
    assign buffer_ready = 1'b1;

    logic unused_single;
    assign unused_single = ^{drop, odd_q};

  end

  assign wr_slot = slot_q;

  // the end waits for every status and for the last word to be in the bank
  assign finish = active_q && !req_pending_q && (left == '0 || stop_q) && open_q == '0 && !beat
      && idle;
  assign done_valid = finish;
  assign done_err = err_q || left != '0;

  // beats are counted against the buffer before they are asked for, so it never refuses one
  logic unused_fields;
  assign unused_fields = ^{buffer_ready, dma.data[AXI_DATA_W-1:BEAT_W], dma.data_ofs,
                           dma.data_handle, dma.data_tag, dma.done_handle, dma.done_tag};

endmodule
