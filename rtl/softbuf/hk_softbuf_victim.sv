module hk_softbuf_victim
  import hk_pkg::*;
  import hk_softbuf_pkg::*;
#(
    localparam int SLOTS    = hk_pkg::SB_SLOTS,
    localparam int SLOT_W   = hk_pkg::SB_SLOT_W,
    localparam int RANK_W   = SLOT_W,
    localparam int PREP_MAX = SLOTS - 2
) (
    input logic clk,
    input logic rst_n,

    // recency
    input logic              used_valid,
    input logic [SLOT_W-1:0] used_slot,

    // slot records
    input slot_state_e [SLOTS-1:0] slot_state,
    input handle_t     [SLOTS-1:0] slot_handle,
    input logic        [SLOTS-1:0] slot_image,
    input logic        [SLOTS-1:0] slot_fill_bound,
    input handle_t                 bind_handle,
    input logic        [SLOTS-1:0] slot_kill,

    // slot classes
    output logic [SLOTS-1:0] is_image,
    output logic [SLOTS-1:0] is_prep,
    output logic [SLOTS-1:0] is_bound,
    output logic [SLOTS-1:0] is_close,
    output logic [SLOTS-1:0] is_fill,
    output logic [SLOTS-1:0] prep_hit,
    output logic [SLOTS-1:0] prep_killed,
    output logic             prep_room,

    // candidates
    output logic              free_any,
    output logic [SLOT_W-1:0] free_slot,
    output logic              take_any,
    output logic [SLOT_W-1:0] take_slot,
    output logic              old_any,
    output logic [SLOT_W-1:0] old_slot
);

  typedef logic [SLOT_W-1:0] slot_t;

  logic        [SLOTS-1:0][RANK_W-1:0] lru_rank_q;
  logic        [SLOTS-1:0]             is_free;
  int unsigned                         prep_count;

  // slot classes
  always_comb begin
    prep_count = 0;
    for (int s = 0; s < SLOTS; s++) begin
      is_free[s] = slot_state[s] == SLOT_FREE;
      is_image[s] = slot_state[s] == SLOT_IMAGE;
      is_prep[s] = slot_state[s] == SLOT_PREP;
      is_bound[s] = slot_state[s] == SLOT_BOUND;
      is_close[s] = slot_state[s] == SLOT_CLOSE;
      is_fill[s] = slot_state[s] == SLOT_FILL;
      prep_hit[s] = is_prep[s] && slot_handle[s] == bind_handle;
      prep_killed[s] = is_prep[s] && slot_kill[s];
      if ((is_prep[s] || is_fill[s]) && !slot_fill_bound[s]) prep_count++;
    end
  end

  assign prep_room = prep_count < PREP_MAX;

  // recency is updated when a burst binds a slot and when a slot closes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) lru_rank_q[s] <= RANK_W'(s);
    end else if (used_valid) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (used_slot == slot_t'(s)) begin
          lru_rank_q[s] <= '0;
        end else if (lru_rank_q[s] < lru_rank_q[used_slot]) begin
          lru_rank_q[s] <= lru_rank_q[s] + 1'b1;
        end
      end
    end
  end

  // a free slot first, then another job's prefetch that holds no image, then a spill of the
  // least recently used image
  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    old_any   = 1'b0;
    old_slot  = '0;
    take_any  = 1'b0;
    take_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (is_free[s]) begin
        free_any  = 1'b1;
        free_slot = slot_t'(s);
      end
      if (is_prep[s] && !slot_image[s]) begin
        take_any  = 1'b1;
        take_slot = slot_t'(s);
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (is_image[s] && (!old_any || lru_rank_q[s] > lru_rank_q[old_slot])) begin
        old_any  = 1'b1;
        old_slot = slot_t'(s);
      end
    end
  end

endmodule
