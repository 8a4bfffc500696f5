package hk_dma_pkg;

  import hk_pkg::*;

  // addresses are kept in 16-byte beats from here on
  localparam int BEAT_SHIFT = 4;
  localparam int BEAT_ADDR_W = AXI_ADDR_W - BEAT_SHIFT;
  localparam int PAGE_BEATS_W = 8;
  localparam int LEN_W = 5;
  localparam int BEAT_W = 4;
  localparam int TIMER_W = 16;

  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // a transaction slot moves FREE, ISSUED, ACTIVE, then LAST or EXPIRED, then FREE
  typedef enum logic [2:0] {
    SLOT_FREE    = 3'd0,
    SLOT_ISSUED  = 3'd1,
    SLOT_ACTIVE  = 3'd2,
    SLOT_LAST    = 3'd3,
    SLOT_EXPIRED = 3'd4
  } slot_state_e;

  // write buffer entries
  typedef enum logic [1:0] {
    BUF_FREE    = 2'd0,
    BUF_FILLING = 2'd1,
    BUF_READY   = 2'd2,
    BUF_SENT    = 2'd3
  } buf_state_e;

  // beats of the next burst: at most BURST_MAX and never past a 4 KB page
  function automatic logic [LEN_W-1:0] burst_beats(input logic [PAGE_BEATS_W-1:0] page_beat,
                                                   input logic [DMA_LEN_W-1:0] remaining);
    logic [LEN_W-1:0] room;
    room = LEN_W'(BURST_MAX);
    if (page_beat[PAGE_BEATS_W-1:BEAT_W] == '1 && page_beat[BEAT_W-1:0] != '0) begin
      room = LEN_W'(BURST_MAX) - LEN_W'(page_beat[BEAT_W-1:0]);
    end
    if (remaining < DMA_LEN_W'(room)) begin
      return LEN_W'(remaining);
    end
    return room;
  endfunction

  // a burst never crosses a page, so only the offset in the page is added, and the
  // page number steps when the burst ends on the boundary
  function automatic logic [BEAT_ADDR_W-1:0] next_burst(input logic [BEAT_ADDR_W-1:0] addr,
                                                        input logic [LEN_W-1:0] beats);
    logic [PAGE_BEATS_W:0] offset;
    logic [BEAT_ADDR_W-PAGE_BEATS_W-1:0] page;
    offset = {1'b0, addr[PAGE_BEATS_W-1:0]} + (PAGE_BEATS_W + 1)'(beats);
    page   = addr[BEAT_ADDR_W-1:PAGE_BEATS_W];
    if (offset[PAGE_BEATS_W]) begin
      page = page + 1'b1;
    end
    return {page, offset[PAGE_BEATS_W-1:0]};
  endfunction

endpackage
