module hk_softbuf_post
  import hk_pkg::*;
  import hk_softbuf_pkg::*;
#(
    localparam int SLOTS  = hk_pkg::SB_SLOTS,
    localparam int SLOT_W = hk_pkg::SB_SLOT_W
) (
    input logic clk,
    input logic rst_n,

    // posted jobs
    input  logic    post_valid,
    output logic    post_ready,
    input  handle_t post_handle,
    input  proc_t   post_proc,
    input  logic    post_new_data,

    // request being served
    output handle_t post_handle_q,
    output proc_t   post_proc_q,

    // process of the job and slot state
    input proc_state_e                 proc_state,
    input logic        [   SLOT_W-1:0] proc_slot,
    input logic        [    SLOTS-1:0] is_image,
    input logic        [    SLOTS-1:0] is_prep,
    input logic                        prep_room,
    input logic                        free_any,
    input logic        [   SLOT_W-1:0] free_slot,
    input logic                        old_any,
    input logic                        fill_idle,
    input logic                        spill_idle,
    input logic        [JOB_SLOTS-1:0] kill,

    // decision
    output logic              post_found,
    output logic [SLOT_W-1:0] post_slot,
    output logic              post_refill,
    output logic              post_spill,
    output logic              post_go,
    input  logic              op_post
);

  logic post_busy_q;
  logic post_wait_q;
  logic post_new_q;

  // a post prefetches a slot while fewer than SB_SLOTS - 2 are prefetched, and starts a spill
  // when every slot is taken
  always_comb begin
    post_found  = 1'b0;
    post_slot   = free_slot;
    post_refill = 1'b0;
    post_spill  = 1'b0;
    if (prep_room) begin
      if (proc_state == PROC_RESIDENT) begin
        post_slot  = proc_slot;
        post_found = is_image[post_slot] || is_prep[post_slot];
      end else if (!post_new_q && proc_state == PROC_SPILLED) begin
        post_refill = free_any && fill_idle;
        post_spill  = !free_any && old_any && spill_idle;
      end else if (post_new_q ? proc_state != PROC_FILLING : proc_state == PROC_EMPTY) begin
        post_found = free_any;
        post_spill = !free_any && old_any && spill_idle;
      end
    end
    post_go = post_busy_q && !post_wait_q && !kill[post_handle_q];
  end

  assign post_ready = rst_n && !post_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_busy_q <= 1'b0;
    end else if (post_valid && post_ready) begin
      post_busy_q <= 1'b1;
    end else if (post_busy_q && (op_post || kill[post_handle_q])) begin
      post_busy_q <= 1'b0;
    end
  end

  // The process table is read ahead with the process of the request register, so its state
  // names the new request from the second cycle after the handshake, and the decision waits.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_wait_q <= 1'b0;
    end else begin
      post_wait_q <= post_valid && post_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (post_valid && post_ready) begin
      post_handle_q <= post_handle;
      post_proc_q   <= post_proc;
      post_new_q    <= post_new_data;
    end
  end

endmodule
