module hk_softbuf_slots
  import hk_pkg::*;
  import hk_softbuf_pkg::*;
#(
    localparam int SLOTS  = hk_pkg::SB_SLOTS,
    localparam int SLOT_W = hk_pkg::SB_SLOT_W
) (
    input logic clk,
    input logic rst_n,

    input logic [JOB_SLOTS-1:0] kill,

    // slot classes
    input logic [SLOTS-1:0] is_image,
    input logic [SLOTS-1:0] is_prep,
    input logic [SLOTS-1:0] is_bound,
    input logic [SLOTS-1:0] is_close,
    input logic [SLOTS-1:0] is_fill,
    input logic [SLOTS-1:0] prep_hit,
    input logic [SLOTS-1:0] prep_killed,

    // release, drop and close
    input logic              op_release,
    input logic              release_resident,
    input logic [SLOT_W-1:0] release_slot,
    input logic              op_drop,
    input logic              bind_resident,
    input logic [SLOT_W-1:0] drop_slot,
    input logic              op_close,
    input logic [SLOT_W-1:0] close_slot,

    // bind
    input logic                        op_bind,
    input logic                        bind_lost,
    input logic                        bind_keep,
    input logic                        bind_busy_q,
    input logic    [       SLOT_W-1:0] bind_slot,
    input proc_t                       bind_proc_q,
    input handle_t                     bind_handle_q,
    input logic                        bind_kill_next,
    input logic    [ SPILL_ADDR_W-1:0] bind_addr_q,
    input logic    [IMAGE_WORDS_W-1:0] bind_words_q,

    // post
    input logic                 op_post,
    input logic                 post_found,
    input logic    [SLOT_W-1:0] post_slot,
    input proc_t                post_proc_q,
    input handle_t              post_handle_q,
    input logic                 post_kill_next,

    // spill and refill
    input logic                        spill_start,
    input logic    [       SLOT_W-1:0] old_slot,
    input logic                        spill_drained,
    input logic    [       SLOT_W-1:0] spill_drained_slot,
    input logic                        fill_start,
    input logic    [       SLOT_W-1:0] fill_slot,
    input logic                        op_bind_fill,
    input handle_t                     fill_handle,
    input logic                        fill_kill_next,
    input logic    [ SPILL_ADDR_W-1:0] fill_addr,
    input logic    [IMAGE_WORDS_W-1:0] fill_words,
    input logic                        op_fill_end,
    input logic    [       SLOT_W-1:0] fill_slot_q,
    input logic                        fill_ok,

    // end of a load pass
    input logic                 end_valid,
    input handle_t              end_handle,
    input logic    [SLOT_W-1:0] end_slot,

    // ecc findings and their events
    input logic              cmb_corr,
    input logic              cmb_uncorr,
    input logic [SLOT_W-1:0] cmb_ecc_slot,
    input logic              ld_corr,
    input logic              ld_uncorr,
    input logic [SLOT_W-1:0] ld_ecc_slot,
    input logic              op_err,
    input logic [SLOT_W-1:0] err_slot,
    input logic              op_corr,
    input logic [SLOT_W-1:0] corr_slot,

    // combine requests
    input  logic    [SLOT_W-1:0] cmb_slot,
    input  handle_t              cmb_handle,
    output logic                 cmb_discard,

    // slot records
    output slot_state_e [SLOTS-1:0]                    slot_state_q,
    output proc_t       [SLOTS-1:0]                    slot_proc_q,
    output handle_t     [SLOTS-1:0]                    slot_handle_q,
    output logic        [SLOTS-1:0]                    slot_kill_q,
    output logic        [SLOTS-1:0]                    slot_image_q,
    output logic        [SLOTS-1:0]                    slot_killed_q,
    output logic        [SLOTS-1:0]                    slot_err_q,
    output logic        [SLOTS-1:0][ CORR_COUNT_W-1:0] slot_corr_q,
    output logic        [SLOTS-1:0][ SPILL_ADDR_W-1:0] slot_addr_q,
    output logic        [SLOTS-1:0][IMAGE_WORDS_W-1:0] slot_words_q,
    output logic        [SLOTS-1:0]                    slot_fill_bound_q,
    output logic        [SLOTS-1:0]                    slot_fill_killed_q,
    output logic        [SLOTS-1:0]                    close_drops,
    output logic        [SLOTS-1:0]                    slot_clear
);

  typedef logic [SLOT_W-1:0] slot_t;

  logic [SLOTS-1:0] slot_failed_q;
  logic [SLOTS-1:0] slot_ended_q;
  logic [SLOTS-1:0] slot_clear_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_state_q[s]  <= SLOT_FREE;
        slot_proc_q[s]   <= '0;
        slot_handle_q[s] <= '0;
        slot_corr_q[s]   <= '0;
      end
      slot_kill_q        <= '0;
      slot_image_q       <= '0;
      slot_failed_q      <= '0;
      slot_ended_q       <= '0;
      slot_killed_q      <= '0;
      slot_err_q         <= '0;
      slot_fill_bound_q  <= '0;
      slot_fill_killed_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        logic touched;
        logic [CORR_COUNT_W-1:0] corr_add;
        touched = 1'b0;
        slot_kill_q[s] <= kill[slot_handle_q[s]];

        // table operations
        if (op_release && release_resident && release_slot == slot_t'(s) && !is_bound[s]) begin
          slot_image_q[s] <= 1'b0;
          if (is_image[s]) slot_state_q[s] <= SLOT_FREE;
          touched = 1'b1;
        end
        if (op_drop && bind_resident && drop_slot == slot_t'(s) && (is_image[s] || is_prep[s])) begin
          slot_image_q[s] <= 1'b0;
          if (is_image[s]) slot_state_q[s] <= SLOT_FREE;
          touched = 1'b1;
        end
        if (op_close && close_slot == slot_t'(s)) begin
          slot_state_q[s] <= slot_image_q[s] && !close_drops[s] ? SLOT_IMAGE : SLOT_FREE;
          slot_image_q[s] <= slot_image_q[s] && !close_drops[s];
          touched = 1'b1;
        end
        if (op_bind && !bind_lost) begin
          if (bind_slot == slot_t'(s)) begin
            slot_state_q[s]  <= SLOT_BOUND;
            slot_proc_q[s]   <= bind_proc_q;
            slot_handle_q[s] <= bind_handle_q;
            slot_kill_q[s]   <= bind_kill_next;
            slot_image_q[s]  <= 1'b1;
            slot_failed_q[s] <= 1'b0;
            slot_ended_q[s]  <= 1'b0;
            slot_killed_q[s] <= 1'b0;
            slot_err_q[s]    <= 1'b0;
            slot_addr_q[s]   <= bind_addr_q;
            slot_words_q[s]  <= bind_words_q;
            slot_fill_bound_q[s] <= 1'b0;
            touched = 1'b1;
          end else if (prep_hit[s]) begin
            // a prefetch made for this job that the bind did not use
            slot_state_q[s] <= slot_image_q[s] ? SLOT_IMAGE : SLOT_FREE;
            touched = 1'b1;
          end
        end
        if (op_post && post_found && post_slot == slot_t'(s)) begin
          slot_state_q[s] <= SLOT_PREP;
          slot_proc_q[s] <= post_proc_q;
          slot_handle_q[s] <= post_handle_q;
          slot_kill_q[s] <= post_kill_next;
          slot_fill_bound_q[s] <= 1'b0;
          touched = 1'b1;
        end

        // spill and refill
        if (spill_start && old_slot == slot_t'(s)) begin
          slot_state_q[s] <= SLOT_SPILL;
          slot_image_q[s] <= 1'b0;
        end
        if (spill_drained && spill_drained_slot == slot_t'(s)) begin
          slot_state_q[s] <= SLOT_FREE;
        end
        if (fill_start && fill_slot == slot_t'(s)) begin
          slot_state_q[s]       <= SLOT_FILL;
          slot_proc_q[s]        <= op_bind_fill ? bind_proc_q : post_proc_q;
          slot_handle_q[s]      <= fill_handle;
          slot_kill_q[s]        <= fill_kill_next;
          slot_image_q[s]       <= 1'b0;
          slot_addr_q[s]        <= fill_addr;
          slot_words_q[s]       <= fill_words;
          slot_fill_bound_q[s]  <= op_bind_fill;
          slot_fill_killed_q[s] <= 1'b0;
          touched = 1'b1;
        end else if (is_fill[s]) begin
          if (slot_kill_q[s]) slot_fill_killed_q[s] <= 1'b1;
          if (bind_busy_q && bind_handle_q == slot_handle_q[s] && bind_proc_q == slot_proc_q[s]
              && !slot_fill_killed_q[s]) begin
            slot_fill_bound_q[s] <= 1'b1;
          end
        end
        if (op_fill_end && fill_slot_q == slot_t'(s)) begin
          slot_state_q[s] <= fill_ok ? SLOT_PREP : SLOT_FREE;
          slot_image_q[s] <= fill_ok;
          touched = 1'b1;
        end

        // a prefetch of a killed job is dropped
        if (!touched && prep_killed[s]) begin
          slot_state_q[s] <= slot_image_q[s] ? SLOT_IMAGE : SLOT_FREE;
        end

        // end of the load pass, or kill, closes a bound slot
        if (is_bound[s] && end_valid && end_slot == slot_t'(s) && end_handle == slot_handle_q[s]) begin
          slot_state_q[s] <= SLOT_CLOSE;
          slot_ended_q[s] <= 1'b1;
        end
        if (is_bound[s] && slot_kill_q[s]) begin
          slot_state_q[s]  <= SLOT_CLOSE;
          slot_killed_q[s] <= 1'b1;
          slot_err_q[s]    <= 1'b0;
        end
        if (is_close[s] && slot_kill_q[s]) begin
          slot_killed_q[s] <= 1'b1;
        end

        // ecc findings of the slot's reads
        if ((is_bound[s] || is_close[s])
            && ((cmb_uncorr && cmb_ecc_slot == slot_t'(s)) || (ld_uncorr && ld_ecc_slot == slot_t'(s)))) begin
          slot_failed_q[s] <= 1'b1;
          if (!slot_failed_q[s] && is_bound[s] && !slot_kill_q[s]) slot_err_q[s] <= 1'b1;
        end
        if (op_err && err_slot == slot_t'(s)) begin
          slot_err_q[s] <= 1'b0;
        end

        corr_add = CORR_COUNT_W'(cmb_corr && cmb_ecc_slot == slot_t'(s))
            + CORR_COUNT_W'(ld_corr && ld_ecc_slot == slot_t'(s));
        if (!(is_bound[s] || is_close[s])) begin
          slot_corr_q[s] <= '0;
        end else begin
          slot_corr_q[s] <= slot_corr_q[s] + corr_add - CORR_COUNT_W'(op_corr && corr_slot == slot_t'(s));
        end
      end
    end
  end

  // a job that fails, or is killed before its load pass ends, leaves no image
  assign close_drops = slot_failed_q | (slot_killed_q & ~slot_ended_q);

  // the clear reaches every written flag of the bank, so it is registered, and requests to the
  // slot wait for it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_clear_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_clear_q[s] <= (op_bind && !bind_lost && !bind_keep && bind_slot == slot_t'(s))
            || (fill_start && fill_slot == slot_t'(s));
      end
    end
  end

  assign slot_clear = slot_clear_q;

  // requests of a job that does not hold the slot, or of a failed one, are dropped
  assign cmb_discard = !is_bound[cmb_slot] || slot_failed_q[cmb_slot]
      || slot_handle_q[cmb_slot] != cmb_handle;

endmodule
