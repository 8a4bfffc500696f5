module hk_softbuf_spill
  import hk_pkg::*;
  import hk_softbuf_pkg::*;
#(
    parameter  int CODE_W = 55,
    parameter  int ADDR_W = 12,
    localparam int SLOT_W = SB_SLOT_W
) (
    input logic clk,
    input logic rst_n,

    // spill order from the slot control
    input  logic                      start_valid,
    input  logic  [       SLOT_W-1:0] start_slot,
    input  proc_t                     start_proc,
    input  logic  [ SPILL_ADDR_W-1:0] start_addr,
    input  logic  [IMAGE_WORDS_W-1:0] start_words,
    output logic                      busy,

    // bank reads, data two cycles later
    output logic              rd_valid,
    output logic [SLOT_W-1:0] rd_slot,
    output logic [ADDR_W-1:0] rd_addr,
    input  logic [CODE_W-1:0] rd_code,

    // the last word has left the bank, then the last write response is in
    output logic               drained,
    output logic  [SLOT_W-1:0] drained_slot,
    output logic               done_valid,
    output proc_t              done_proc,
    output logic               done_err,

    hk_dma_wr_if.client dma
);

  localparam int PACK = spill_pack(CODE_W);
  localparam int BEAT_W = PACK * CODE_W;
  localparam int DEPTH = 4 / PACK;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int ENTRY_W = BEAT_W + 1;
  localparam int HELD_W = $clog2(PACK * DEPTH + 1);

  logic                      active_q;
  logic                      req_pending_q;
  logic                      reading_q;
  logic  [       SLOT_W-1:0] slot_q;
  proc_t                     proc_q;
  logic  [ SPILL_ADDR_W-1:0] addr_q;
  logic  [IMAGE_WORDS_W-1:0] words_q;
  logic  [IMAGE_WORDS_W-1:0] beats_q;
  logic  [IMAGE_WORDS_W-1:0] next_q;
  logic                      read_q;
  logic                      read_last_q;
  logic                      word_q;
  logic                      word_last_q;
  logic                      low_held_q;
  logic                      read_last;
  logic                      push;
  logic  [       BEAT_W-1:0] push_beat;
  logic                      fifo_in_ready;
  logic                      fifo_out_valid;
  logic  [      ENTRY_W-1:0] fifo_out_data;
  logic  [      COUNT_W-1:0] fifo_count;
  logic  [       HELD_W-1:0] held;
  logic                      room;
  logic                      response;

  assign busy = active_q;

  // Words are counted against the buffer from their read on, so the buffer never refuses a beat.
  // A beat with one word left over counts as full. An even word other than the last waits in the
  // pair register and fills no beat of its own. It is read whatever the count, which keeps one
  // word per cycle with a buffer of four.
  assign held = HELD_W'(PACK) * HELD_W'(fifo_count) + HELD_W'(low_held_q) + HELD_W'(read_q)
      + HELD_W'(word_q);
  assign room = held < HELD_W'(PACK * DEPTH) || (PACK == 2 && !next_q[0] && !read_last);
  assign rd_valid = rst_n && reading_q && room;
  assign rd_slot = slot_q;
  assign rd_addr = ADDR_W'(next_q);
  assign read_last = next_q == words_q - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      req_pending_q <= 1'b0;
      reading_q     <= 1'b0;
      read_q        <= 1'b0;
      read_last_q   <= 1'b0;
      word_q        <= 1'b0;
      word_last_q   <= 1'b0;
      low_held_q    <= 1'b0;
    end else begin
      read_q      <= rd_valid;
      read_last_q <= rd_valid && read_last;
      word_q      <= read_q;
      word_last_q <= read_last_q;
      if (word_q) low_held_q <= !push;
      if (start_valid && !active_q) begin
        active_q      <= 1'b1;
        req_pending_q <= 1'b1;
        reading_q     <= 1'b1;
      end else begin
        if (dma.req_valid && dma.req_ready) req_pending_q <= 1'b0;
        if (rd_valid && read_last) reading_q <= 1'b0;
        if (response) active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid && !active_q) begin
      slot_q  <= start_slot;
      proc_q  <= start_proc;
      addr_q  <= start_addr;
      words_q <= start_words;
      beats_q <= image_beats(start_words, PACK);
      next_q  <= '0;
    end else if (rd_valid) begin
      next_q <= next_q + 1'b1;
    end
  end

  // The slot is let go once its last read has left the bank. hk_softbuf_data registers that word
  // at the end of the same cycle, before any clear of the slot has acted.
  assign drained = read_last_q;
  assign drained_slot = slot_q;

  // beat assembly, even word in the low bits
  if (PACK == 2) begin : g_pair

    logic              read_high_q;
    logic              word_high_q;
    logic [CODE_W-1:0] low_q;

    always_ff @(posedge clk) begin
      if (rd_valid) read_high_q <= next_q[0];
      word_high_q <= read_high_q;
      if (word_q && !push) low_q <= rd_code;
    end

    assign push = word_q && (word_high_q || word_last_q);
    assign push_beat = word_high_q ? {rd_code, low_q} : BEAT_W'(rd_code);

  end else begin : g_single

    assign push = word_q;
    assign push_beat = rd_code;

  end

  hk_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push),
      .in_ready(fifo_in_ready),
      .in_data({word_last_q, push_beat}),
      .out_valid(fifo_out_valid),
      .out_ready(dma.data_ready),
      .out_data(fifo_out_data),
      .count(fifo_count)
  );

  // write request, by process and not by job
  assign dma.req_valid = rst_n && req_pending_q;
  assign dma.req_addr = {addr_q, 4'b0};
  assign dma.req_beats = DMA_LEN_W'(beats_q);
  assign dma.req_handle = '0;
  assign dma.req_spill = 1'b1;
  assign dma.req_proc = proc_q;
  assign dma.req_tag = '0;

  assign dma.data_valid = rst_n && fifo_out_valid;
  assign dma.data = AXI_DATA_W'(fifo_out_data[BEAT_W-1:0]);
  assign dma.data_strb = '1;
  assign dma.data_last = fifo_out_data[BEAT_W];

  // the response can only follow the last beat, which follows the drain
  assign response = active_q && dma.done_valid && dma.done_spill;
  assign done_valid = response;
  assign done_proc = proc_q;
  assign done_err = dma.done_err;

  logic unused_fields;
  assign unused_fields = ^{fifo_in_ready, dma.done_handle, dma.done_proc, dma.done_tag};

endmodule
