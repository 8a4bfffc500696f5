package hk_softbuf_pkg;

  // where the image of a combining process is
  typedef enum logic [2:0] {
    PROC_EMPTY    = 3'd0,
    PROC_RESIDENT = 3'd1,
    PROC_SPILLING = 3'd2,
    PROC_SPILLED  = 3'd3,
    PROC_LOST     = 3'd4
  } proc_state_e;

  // what a slot bank holds and who uses it
  typedef enum logic [2:0] {
    SLOT_FREE  = 3'd0,
    SLOT_IMAGE = 3'd1,
    SLOT_PREP  = 3'd2,
    SLOT_BOUND = 3'd3,
    SLOT_CLOSE = 3'd4,
    SLOT_SPILL = 3'd5
  } slot_state_e;

endpackage
