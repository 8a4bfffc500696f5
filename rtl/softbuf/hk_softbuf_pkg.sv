package hk_softbuf_pkg;

  import hk_pkg::*;

  // spill addresses are kept in 16-byte beats, and an image is Ncb/8 words
  localparam int SPILL_ADDR_W = AXI_ADDR_W - 4;
  localparam int IMAGE_WORDS_W = K0_W - 3;

  // corrected words of one slot not yet reported
  localparam int CORR_COUNT_W = 4;

  // code words per spill beat, two where they fit
  function automatic int spill_pack(int code_w);
    return 2 * code_w <= AXI_DATA_W ? 2 : 1;
  endfunction

  // spill beats of an image, the last one half empty when the words are odd
  function automatic logic [IMAGE_WORDS_W-1:0] image_beats(logic [IMAGE_WORDS_W-1:0] words,
                                                           int pack);
    return pack == 2 ? (words >> 1) + IMAGE_WORDS_W'(words[0]) : words;
  endfunction

  // where the image of a combining process is
  typedef enum logic [2:0] {
    PROC_EMPTY    = 3'd0,
    PROC_RESIDENT = 3'd1,
    PROC_SPILLING = 3'd2,
    PROC_SPILLED  = 3'd3,
    PROC_LOST     = 3'd4,
    PROC_FILLING  = 3'd5
  } proc_state_e;

  // what a slot bank holds and who uses it
  typedef enum logic [2:0] {
    SLOT_FREE  = 3'd0,
    SLOT_IMAGE = 3'd1,
    SLOT_PREP  = 3'd2,
    SLOT_BOUND = 3'd3,
    SLOT_CLOSE = 3'd4,
    SLOT_SPILL = 3'd5,
    SLOT_FILL  = 3'd6
  } slot_state_e;

endpackage
