module hk_softbuf_bind
  import hk_pkg::*;
  import hk_softbuf_pkg::*;
#(
    localparam int SLOTS  = hk_pkg::SB_SLOTS,
    localparam int SLOT_W = hk_pkg::SB_SLOT_W
) (
    input logic clk,
    input logic rst_n,

    // slot requests of bound bursts
    input  logic                 bind_req_valid,
    output logic                 bind_req_ready,
    input  handle_t              bind_req_handle,
    input  proc_t                bind_req_proc,
    input  logic                 bind_req_new_data,
    output logic                 bind_ack_valid,
    output handle_t              bind_ack_handle,
    output logic                 bind_ack_dropped,
    output logic    [SLOT_W-1:0] bind_ack_slot,
    output logic                 bind_ack_err,
    output status_e              bind_ack_status,

    // spill address and image size of the job
    output logic                        ctx_req_valid,
    input  logic                        ctx_req_ready,
    output handle_t                     ctx_req_handle,
    input  logic                        ctx_rsp_valid,
    input  logic    [ SPILL_ADDR_W-1:0] ctx_spill_addr,
    input  logic    [IMAGE_WORDS_W-1:0] ctx_words,

    // request being served
    output logic                        bind_busy_q,
    output handle_t                     bind_handle_q,
    output proc_t                       bind_proc_q,
    output logic    [ SPILL_ADDR_W-1:0] bind_addr_q,
    output logic    [IMAGE_WORDS_W-1:0] bind_words_q,

    // process of the job and slot state
    input proc_state_e                 proc_state,
    input logic        [   SLOT_W-1:0] proc_slot,
    input logic        [    SLOTS-1:0] is_image,
    input logic        [    SLOTS-1:0] is_prep,
    input logic        [    SLOTS-1:0] prep_hit,
    input logic                        free_any,
    input logic        [   SLOT_W-1:0] free_slot,
    input logic                        take_any,
    input logic        [   SLOT_W-1:0] take_slot,
    input logic                        old_any,
    input logic                        fill_idle,
    input logic                        spill_idle,
    input logic        [JOB_SLOTS-1:0] kill,

    // decision
    output logic              bind_retx_lost,
    output logic              bind_lost,
    output logic              bind_resident,
    output logic [SLOT_W-1:0] bind_slot,
    output logic              bind_keep,
    output logic              bind_go,
    output logic              bind_fill_go,
    output logic              bind_spill_go,
    output logic              bind_drop_ready,

    // outcome
    input logic op_bind,
    input logic op_drop,
    input logic bind_fill_failed
);

  typedef logic [SLOT_W-1:0] slot_t;

  logic bind_ctx_sent_q;
  logic bind_ctx_have_q;
  logic bind_fill_err_q;
  logic bind_killed_q;
  logic bind_new_q;
  logic bind_spilled;
  logic bind_hold;
  logic bind_found;
  logic bind_kill;
  logic bind_wait;
  logic bind_ready;

  // a retransmission waits while its image is being spilled or refilled
  always_comb begin
    bind_retx_lost = !bind_new_q && proc_state == PROC_LOST;
    bind_lost = bind_fill_err_q || bind_retx_lost;
    bind_resident = proc_state == PROC_RESIDENT;
    bind_spilled = !bind_new_q && proc_state == PROC_SPILLED;
    bind_hold = proc_state == PROC_FILLING || (!bind_new_q && proc_state == PROC_SPILLING);
    bind_wait = 1'b0;
    bind_found = 1'b0;
    bind_slot = '0;
    bind_keep = 1'b0;
    if (bind_resident) begin
      bind_slot  = proc_slot;
      bind_found = is_image[bind_slot] || is_prep[bind_slot];
      bind_wait  = !bind_found;
      bind_keep  = !bind_new_q;
    end else if (bind_hold) begin
      bind_wait = 1'b1;
    end else begin
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (prep_hit[s]) begin
          bind_found = 1'b1;
          bind_slot  = slot_t'(s);
        end
      end
      if (!bind_found) begin
        bind_found = 1'b1;
        if (free_any) begin
          bind_slot = free_slot;
        end else if (take_any) begin
          bind_slot = take_slot;
        end else begin
          bind_found = 1'b0;
        end
      end
      bind_wait = bind_spilled;
    end
    bind_kill = bind_killed_q || kill[bind_handle_q];
    bind_ready = bind_busy_q && bind_ctx_have_q && !bind_kill;
    bind_go = bind_ready && (bind_lost || (bind_found && !bind_wait));
    bind_fill_go = bind_ready && !bind_lost && bind_spilled && bind_found && fill_idle;
    bind_spill_go = bind_ready && !bind_lost && !bind_resident && !bind_hold && !bind_found && old_any && spill_idle;
  end

  // a kill while the context read is out waits for its answer
  assign bind_drop_ready = bind_busy_q && bind_kill && !(bind_ctx_sent_q && !bind_ctx_have_q);

  // no request is taken while in reset
  assign bind_req_ready  = rst_n && !bind_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bind_busy_q     <= 1'b0;
      bind_ctx_sent_q <= 1'b0;
      bind_ctx_have_q <= 1'b0;
      bind_fill_err_q <= 1'b0;
      bind_killed_q   <= 1'b0;
    end else if (bind_req_valid && bind_req_ready) begin
      bind_busy_q     <= 1'b1;
      bind_ctx_sent_q <= 1'b0;
      bind_ctx_have_q <= 1'b0;
      bind_fill_err_q <= 1'b0;
      bind_killed_q   <= 1'b0;
    end else if (op_bind || op_drop) begin
      bind_busy_q <= 1'b0;
    end else begin
      // the kill can be lifted while the context read is out, because the job was never taken
      if (bind_busy_q && kill[bind_handle_q]) bind_killed_q <= 1'b1;
      if (ctx_req_valid && ctx_req_ready) bind_ctx_sent_q <= 1'b1;
      if (ctx_rsp_valid) bind_ctx_have_q <= 1'b1;
      if (bind_fill_failed) bind_fill_err_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (bind_req_valid && bind_req_ready) begin
      bind_handle_q <= bind_req_handle;
      bind_proc_q <= bind_req_proc;
      bind_new_q <= bind_req_new_data;
    end
    if (ctx_rsp_valid) begin
      bind_addr_q  <= ctx_spill_addr;
      bind_words_q <= ctx_words;
    end
  end

  // a killed job asks for no context, so no answer can reach the next bind
  assign ctx_req_valid = rst_n && bind_busy_q && !bind_ctx_sent_q && !bind_kill;
  assign ctx_req_handle = bind_handle_q;

  // a dropped request is answered too, so that its requester can let the job go
  assign bind_ack_valid = op_bind || op_drop;
  assign bind_ack_handle = bind_handle_q;
  assign bind_ack_dropped = op_drop;
  assign bind_ack_slot = bind_slot;
  assign bind_ack_err = bind_lost && !bind_kill;
  assign bind_ack_status = bind_fill_err_q ? ST_AXI_ERR : bind_lost ? ST_BUF_LOST : ST_OK;

endmodule
