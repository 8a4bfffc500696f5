module hk_softbuf_chk
  import hk_pkg::*;
  import hk_softbuf_pkg::*;
#(
    parameter  int ADDR_W = 12,
    parameter  int DATA_W = 48,
    localparam int CODE_W = DATA_W + hk_secded_pkg::secded_check_w(DATA_W),
    localparam int SLOTS  = SB_SLOTS,
    localparam int SLOT_W = SB_SLOT_W
) (
    input logic clk,
    input logic rst_n,

    // interfaces
    input logic                     bind_req_valid,
    input logic                     bind_req_ready,
    input handle_t                  bind_req_handle,
    input logic                     bind_req_new_data,
    input logic                     bind_ack_valid,
    input handle_t                  bind_ack_handle,
    input logic                     bind_ack_dropped,
    input logic     [   SLOT_W-1:0] bind_ack_slot,
    input logic                     bind_ack_err,
    input logic                     post_valid,
    input logic                     post_ready,
    input handle_t                  post_handle,
    input logic                     cmb_valid,
    input logic                     cmb_ready,
    input handle_t                  cmb_handle,
    input logic     [   SLOT_W-1:0] cmb_slot,
    input logic                     rd_valid,
    input logic                     rd_ready,
    input logic     [   SLOT_W-1:0] rd_slot,
    input logic     [   ADDR_W-1:0] rd_addr,
    input logic                     end_valid,
    input handle_t                  end_handle,
    input logic     [   SLOT_W-1:0] end_slot,
    input logic                     evt_valid,
    input logic                     evt_ready,
    input job_evt_t                 evt,
    input logic     [JOB_SLOTS-1:0] kill,
    input logic                     inject_write,
    input logic                     inject_arm,
    input logic                     inject_double,
    input logic                     inject_armed,

    // ecc findings of the datapath
    input logic              cmb_corr,
    input logic [SLOT_W-1:0] cmb_ecc_slot,
    input logic              ld_corr,
    input logic [SLOT_W-1:0] ld_ecc_slot,

    // internal state
    input slot_state_e [   SLOTS-1:0]                    slot_state_q,
    input proc_t       [   SLOTS-1:0]                    slot_proc_q,
    input handle_t     [   SLOTS-1:0]                    slot_handle_q,
    input logic        [   SLOTS-1:0]                    slot_image_q,
    input logic        [   SLOTS-1:0]                    slot_killed_q,
    input logic        [   SLOTS-1:0]                    slot_err_q,
    input logic        [   SLOTS-1:0][       SLOT_W-1:0] lru_rank_q,
    input logic        [   SLOTS-1:0]                    slot_busy,
    input logic        [   SLOTS-1:0]                    slot_clear,
    input logic                                          c4_valid_q,
    input logic        [  SLOT_W-1:0]                    c4_slot_q,
    input logic                                          l4_valid_q,
    input logic        [  SLOT_W-1:0]                    l4_slot_q,
    input logic                                          cmb_fire,
    input logic                                          rd_fire,
    input logic        [   SLOTS-1:0]                    cmb_inflight,
    input logic        [   SLOTS-1:0]                    ld_inflight,
    input proc_state_e [NUM_PROC-1:0]                    table_state_q,
    input logic        [NUM_PROC-1:0][       SLOT_W-1:0] table_slot_q,
    input logic                                          bind_busy_q,
    input proc_t                                         bind_proc_q,
    input proc_t                                         post_proc_q,
    input logic                                          post_go,
    input proc_state_e [         1:0]                    ahead_state_q,
    input logic        [         1:0][       SLOT_W-1:0] ahead_slot_q,
    input logic        [NUM_PROC-1:0][ SPILL_ADDR_W-1:0] loc_addr_q,
    input logic        [NUM_PROC-1:0][IMAGE_WORDS_W-1:0] loc_words_q,
    input logic        [         1:0][ SPILL_ADDR_W-1:0] ahead_addr_q,
    input logic        [         1:0][IMAGE_WORDS_W-1:0] ahead_words_q,
    input logic        [   SLOTS-1:0]                    slot_kill_q,
    input logic                                          fill_kill_q,
    input handle_t                                       fill_handle_q,

    // spill and refill
    input logic                        spill_start,
    input logic    [       SLOT_W-1:0] spill_slot,
    input proc_t                       spill_proc,
    input logic                        spill_busy,
    input logic                        spill_end_q,
    input logic                        spill_drained,
    input logic    [       SLOT_W-1:0] spill_drained_slot,
    input logic                        fill_start,
    input logic    [       SLOT_W-1:0] fill_slot,
    input handle_t                     fill_handle,
    input logic                        fill_bound_order,
    input logic    [ SPILL_ADDR_W-1:0] fill_addr,
    input logic    [IMAGE_WORDS_W-1:0] fill_words,
    input logic                        fill_end_q,
    input handle_t                     refill_req_handle,
    input logic                        fill_busy,
    input logic                        sp_valid,
    input logic    [       CODE_W-1:0] fill_code,
    input logic    [       SLOT_W-1:0] sp_slot,
    input logic                        fill_valid,
    input logic    [       SLOT_W-1:0] fill_wr_slot,
    input logic    [        SLOTS-1:0] ram_en,

    // bank read data and its consumers
    input logic [ SLOTS-1:0]             ram_we,
    input logic [ SLOTS-1:0][ADDR_W-1:0] ram_addr,
    input logic [ SLOTS-1:0][CODE_W-1:0] ram_wdata,
    input logic                          c1_valid_q,
    input logic [SLOT_W-1:0]             c1_slot_q,
    input logic [ADDR_W-1:0]             c1_addr_q,
    input logic                          l1_valid_q,
    input logic [SLOT_W-1:0]             l1_slot_q,
    input logic [ADDR_W-1:0]             l1_addr_q,
    input logic                          sp_read_q,
    input logic [ADDR_W-1:0]             sp_addr
);

  // accesses per slot port this cycle
  function automatic int accesses(input int s);
    int count;
    count = 0;
    if (c4_valid_q && c4_slot_q == SLOT_W'(s)) count++;
    if (l4_valid_q && l4_slot_q == SLOT_W'(s)) count++;
    if (cmb_fire && cmb_slot == SLOT_W'(s)) count++;
    if (rd_fire && rd_slot == SLOT_W'(s)) count++;
    if (sp_valid && sp_slot == SLOT_W'(s)) count++;
    if (fill_valid && fill_wr_slot == SLOT_W'(s)) count++;
    return count;
  endfunction

  // kills as the soft buffer sees them, one cycle late
  logic [JOB_SLOTS-1:0] kill_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_seen <= '0;
    end else begin
      kill_seen <= kill;
    end
  end

  // jobs held through the event port
  logic [JOB_SLOTS-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else if (evt_valid && evt.kind == EVT_TAKE) begin
      held[evt.handle] <= 1'b1;
    end else if (evt_valid && evt.kind inside {EVT_PASS, EVT_RELEASED}) begin
      held[evt.handle] <= 1'b0;
    end
  end

  // handshakes hold until taken, except that a killed job's request may leave
  a_bind_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_req_valid && !bind_req_ready |=> bind_req_valid && $stable(
      bind_req_handle
  ));

  a_post_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      post_valid && !post_ready |=> (post_valid && $stable(
      post_handle
  )) || kill[$past(
      post_handle
  )]);

  a_cmb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmb_valid && !cmb_ready |=> (cmb_valid && $stable(
      cmb_handle
  )) || kill[$past(
      cmb_handle
  )]);

  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> (rd_valid && $stable(
      rd_slot
  ) && $stable(
      rd_addr
  )) || kill_seen[slot_handle_q[$past(
      rd_slot
  )]]);

  a_evt_ready :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> evt_ready);

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !bind_req_ready && !post_ready && !evt_valid);

  // no spill starts in reset, which the ahead location reads rely on
  a_no_spill_in_reset :
  assert property (@(posedge clk) !rst_n |-> !spill_start);

  // the slot request being answered, and whether its job's kill has been seen since it was taken
  logic    answer_owed_q;
  handle_t answer_handle_q;
  logic    answer_new_q;
  logic    answer_killed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_owed_q   <= 1'b0;
      answer_killed_q <= 1'b0;
    end else if (bind_req_valid && bind_req_ready) begin
      answer_owed_q   <= 1'b1;
      answer_killed_q <= 1'b0;
    end else begin
      if (bind_ack_valid) answer_owed_q <= 1'b0;
      if (answer_owed_q && kill_seen[answer_handle_q]) answer_killed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (bind_req_valid && bind_req_ready) begin
      answer_handle_q <= bind_req_handle;
      answer_new_q <= bind_req_new_data;
    end
  end

  // every request taken gets exactly one answer, with its handle, before the next is taken
  a_answer_before_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_req_valid && bind_req_ready |-> !answer_owed_q);

  a_answer_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_ack_valid |-> answer_owed_q && bind_busy_q && bind_ack_handle == answer_handle_q);

  // a slot is given only to a job whose kill has not been seen
  a_ack_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_ack_valid && !bind_ack_dropped |-> !kill_seen[bind_ack_handle]);

  // A request is dropped only once its job's kill has been seen. The drop takes no job, binds no
  // slot, and leaves the lost mark of a retransmission's process.
  a_drop_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_ack_valid && bind_ack_dropped |-> (kill_seen[bind_ack_handle] || answer_killed_q)
      && !bind_ack_err);

  a_drop_no_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_ack_valid && bind_ack_dropped |-> !(evt_valid && evt.handle == bind_ack_handle
      && evt.kind inside {EVT_TAKE, EVT_ERROR}));

  a_drop_keeps_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_ack_valid && bind_ack_dropped && !answer_new_q && table_state_q[bind_proc_q] == PROC_LOST
      |=> table_state_q[$past(
      bind_proc_q
  )] == PROC_LOST);

  a_ack_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_ack_valid && !bind_ack_dropped |-> evt_valid && evt.handle == bind_ack_handle
      && evt.kind == (bind_ack_err ? EVT_ERROR : EVT_TAKE));

  a_ack_slot_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_ack_valid && !bind_ack_dropped && !bind_ack_err |=> slot_state_q[$past(
      bind_ack_slot
  )] == SLOT_BOUND && slot_handle_q[$past(
      bind_ack_slot
  )] == $past(
      bind_ack_handle
  ));

  // no event for a killed job but its corrected words and its release
  a_evt_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && kill_seen[evt.handle] |-> evt.kind inside {EVT_RELEASED, EVT_ECC_CORR});

  // Corrected words found in each slot and not yet reported for its job. Every one is reported
  // while the job is held, and before the slot closes.
  logic [SLOTS-1:0][15:0] corr_owed_q;

  function automatic logic corr_event_for(input int s);
    return evt_valid && evt.kind == EVT_ECC_CORR && evt.handle == slot_handle_q[s]
        && slot_state_q[s] inside {SLOT_BOUND, SLOT_CLOSE};
  endfunction

  function automatic logic corr_owner_owed();
    for (int s = 0; s < SLOTS; s++) begin
      if (corr_event_for(s) && corr_owed_q[s] != '0) return 1'b1;
    end
    return 1'b0;
  endfunction

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      logic [15:0] owed;
      owed = corr_owed_q[s];
      if (cmb_corr && cmb_ecc_slot == SLOT_W'(s)) owed += 1;
      if (ld_corr && ld_ecc_slot == SLOT_W'(s)) owed += 1;
      if (corr_event_for(s)) owed -= 1;
      corr_owed_q[s] <= rst_n ? owed : '0;
    end
  end

  a_cmb_corr_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmb_corr |-> slot_state_q[cmb_ecc_slot] inside {SLOT_BOUND, SLOT_CLOSE});

  a_ld_corr_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_corr |-> slot_state_q[ld_ecc_slot] inside {SLOT_BOUND, SLOT_CLOSE});

  a_corr_event_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && evt.kind == EVT_ECC_CORR |-> corr_owner_owed() && held[evt.handle]);

  // a refill takes its job in the cycle of the order, and a prefetch is ordered only for a job
  // whose kill is low in that cycle
  a_refill_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_start |-> evt_valid && evt.kind == EVT_TAKE && evt.handle == fill_handle);

  a_refill_live_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_start && !fill_bound_order |-> !kill[fill_handle]);

  // a job with an open refill read is held, and is never let go while the read is open
  a_refill_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_busy || fill_end_q |-> held[refill_req_handle]);

  a_refill_not_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && evt.kind inside {EVT_PASS, EVT_RELEASED} && evt.handle == refill_req_handle
      |-> !fill_busy);

  // requests only for the job that holds the slot
  a_cmb_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmb_valid |-> slot_state_q[cmb_slot] == SLOT_BOUND && slot_handle_q[cmb_slot] == cmb_handle);

  a_rd_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> slot_state_q[rd_slot] == SLOT_BOUND);

  a_end_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> slot_state_q[end_slot] == SLOT_BOUND && slot_handle_q[end_slot] == end_handle);

  // A combine read flags a double-bit error in the slot three cycles later, and the ECC_ERR event
  // can go out one cycle after that, but only while the slot is bound. A read in the cycle of the
  // slot's end or in the three before it would close the slot without the event, so the load
  // pass must keep its end clear of them.
  localparam int CMB_EVENT_LAG = 4;

  logic [SLOTS-1:0][CMB_EVENT_LAG-2:0] cmb_read_history_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmb_read_history_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        cmb_read_history_q[s] <= {
          cmb_read_history_q[s][CMB_EVENT_LAG-3:0], cmb_fire && cmb_slot == SLOT_W'(s)
        };
      end
    end
  end

  a_end_after_combine :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> !(cmb_fire && cmb_slot == end_slot) && cmb_read_history_q[end_slot] == '0);

  // an ECC_ERR already flagged must go out by the cycle of the end, which other events can delay
  a_end_after_ecc_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && slot_err_q[end_slot] && !slot_kill_q[end_slot] |-> evt_valid
      && evt.kind == EVT_ERROR && evt.status == ST_ECC_ERR && evt.handle == end_handle);

  // one access per slot port and cycle, one client per slot at a time
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) accesses(s) <= 1);

    a_bank_enable :
    assert property (@(posedge clk) disable iff (!rst_n) ram_en[s] == (accesses(s) == 1));

    a_one_client :
    assert property (@(posedge clk) disable iff (!rst_n) !(cmb_inflight[s] && ld_inflight[s]));

    a_slot_kill :
    assert property (@(posedge clk) disable iff (!rst_n) slot_kill_q[s] == kill_seen[slot_handle_q[s]]);

    a_drop_no_bind :
    assert property (@(posedge clk) disable iff (!rst_n)
        bind_ack_valid && bind_ack_dropped && slot_state_q[s] != SLOT_BOUND |=>
        slot_state_q[s] != SLOT_BOUND);

    a_clear_idle :
    assert property (@(posedge clk) disable iff (!rst_n) slot_clear[s] |-> !slot_busy[s] && !ram_en[s]);

    a_busy_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_busy[s] |-> slot_state_q[s] inside {SLOT_BOUND, SLOT_CLOSE});

    // the slot state machine
    a_state_step :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $changed(
        slot_state_q[s]
    ) |-> ($past(
        slot_state_q[s]
    ) == SLOT_FREE && slot_state_q[s] inside {SLOT_PREP, SLOT_BOUND, SLOT_FILL}) || ($past(
        slot_state_q[s]
    ) == SLOT_IMAGE && slot_state_q[s] inside {SLOT_FREE, SLOT_PREP, SLOT_BOUND, SLOT_SPILL}) ||
        ($past(
        slot_state_q[s]
    ) == SLOT_PREP && slot_state_q[s] inside {SLOT_FREE, SLOT_IMAGE, SLOT_BOUND, SLOT_FILL}) ||
        ($past(
        slot_state_q[s]
    ) == SLOT_BOUND && slot_state_q[s] == SLOT_CLOSE) || ($past(
        slot_state_q[s]
    ) == SLOT_CLOSE && slot_state_q[s] inside {SLOT_FREE, SLOT_IMAGE}) || ($past(
        slot_state_q[s]
    ) == SLOT_SPILL && slot_state_q[s] == SLOT_FREE) || ($past(
        slot_state_q[s]
    ) == SLOT_FILL && slot_state_q[s] inside {SLOT_FREE, SLOT_PREP}));

    // a spilled slot is let go only once its last word has been read out
    a_spill_free :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $past(
        slot_state_q[s]
    ) == SLOT_SPILL && slot_state_q[s] != SLOT_SPILL |-> $past(
        spill_drained
    ) && $past(
        spill_drained_slot
    ) == SLOT_W'(s));

    // spill reads and refill writes stay on their own slot
    a_spill_read_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        sp_valid && sp_slot == SLOT_W'(s) |-> slot_state_q[s] == SLOT_SPILL);

    a_fill_write_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_valid && fill_wr_slot == SLOT_W'(s) |-> slot_state_q[s] == SLOT_FILL);

    a_bound_handle_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_state_q[s] inside {SLOT_BOUND, SLOT_CLOSE} && $past(
        slot_state_q[s]
    ) inside {SLOT_BOUND, SLOT_CLOSE} && $past(
        rst_n
    ) |-> $stable(
        slot_handle_q[s]
    ));

    a_close_event :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        slot_state_q[s]
    ) == SLOT_CLOSE && slot_state_q[s] != SLOT_CLOSE && $past(
        rst_n
    ) |-> $past(
        evt_valid
    ) && $past(
        evt.handle
    ) == $past(
        slot_handle_q[s]
    ) && $past(
        evt.kind
    ) == ($past(
        slot_killed_q[s]
    ) ? EVT_RELEASED : EVT_PASS));

    a_close_reported :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        slot_state_q[s]
    ) == SLOT_CLOSE && slot_state_q[s] != SLOT_CLOSE && $past(
        rst_n
    ) |-> $past(
        corr_owed_q[s]
    ) == '0);

    a_image_resident :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_image_q[s] && slot_state_q[s] != SLOT_FREE |->
        table_state_q[slot_proc_q[s]] == PROC_RESIDENT && table_slot_q[slot_proc_q[s]] == SLOT_W'(s));

    a_free_empty :
    assert property (@(posedge clk) disable iff (!rst_n) slot_state_q[s] == SLOT_FREE |-> !slot_image_q[s]);

    a_image_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_state_q[s] inside {SLOT_IMAGE, SLOT_BOUND} |-> slot_image_q[s]);

    for (genvar t = s + 1; t < SLOTS; t++) begin : g_pair
      a_rank_distinct :
      assert property (@(posedge clk) disable iff (!rst_n) lru_rank_q[s] != lru_rank_q[t]);

      a_one_image_per_proc :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(slot_image_q[s] && slot_image_q[t] && slot_proc_q[s] == slot_proc_q[t]));
    end
  end

  // a resident process names a slot holding its image
  for (genvar p = 0; p < NUM_PROC; p++) begin : g_proc
    a_resident_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_state_q[p] == PROC_RESIDENT |->
        slot_image_q[table_slot_q[p]] && slot_proc_q[table_slot_q[p]] == PROC_W'(p));

    // a refilling process names the slot being refilled
    a_filling_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_state_q[p] == PROC_FILLING |->
        slot_state_q[table_slot_q[p]] == SLOT_FILL && slot_proc_q[table_slot_q[p]] == PROC_W'(p));

    // one spill at a time, held until its last write response
    a_spilling_engine :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_state_q[p] == PROC_SPILLING |-> spill_busy || spill_end_q);
  end

  // registered reads of the process table and of the kills match the originals
  a_bind_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      ahead_state_q[0] == table_state_q[bind_proc_q] && ahead_slot_q[0] == table_slot_q[bind_proc_q]);

  // The post read is addressed with post_proc_q, so it names a new request from the second cycle
  // after its handshake, and the post decision is taken only from then on.
  logic post_taken_q;

  always_ff @(posedge clk) begin
    post_taken_q <= rst_n && post_valid && post_ready;
  end

  a_post_read :
  assert property (@(posedge clk) disable iff (!rst_n) !post_taken_q |->
      ahead_state_q[1] == table_state_q[post_proc_q] && ahead_slot_q[1] == table_slot_q[post_proc_q]);

  a_post_decision_read :
  assert property (@(posedge clk) disable iff (!rst_n) post_go |-> !post_taken_q);

  // A process in these states has had its location written by a spill since reset. Its
  // registered copies are checked from the cycle after the spill start, ahead of any refill.
  function automatic logic located(input proc_state_e state);
    return state inside {PROC_SPILLING, PROC_SPILLED, PROC_LOST, PROC_FILLING};
  endfunction

  a_bind_location :
  assert property (@(posedge clk) disable iff (!rst_n) located(
      table_state_q[bind_proc_q]
  ) |-> ahead_addr_q[0] == loc_addr_q[bind_proc_q] && ahead_words_q[0] == loc_words_q[bind_proc_q]);

  a_post_location :
  assert property (@(posedge clk) disable iff (!rst_n) located(
      table_state_q[post_proc_q]
  ) && !post_taken_q |-> ahead_addr_q[1] == loc_addr_q[post_proc_q] &&
      ahead_words_q[1] == loc_words_q[post_proc_q]);

  a_fill_kill :
  assert property (@(posedge clk) disable iff (!rst_n) fill_kill_q == kill_seen[fill_handle_q]);

  // the process of a refill order
  proc_t fill_proc;

  assign fill_proc = fill_bound_order ? bind_proc_q : post_proc_q;

  // a refill reads only an image whose spill has had its last response, from where it went
  a_refill_spilled :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_start |-> table_state_q[fill_proc] == PROC_SPILLED);

  a_refill_location :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_start |-> fill_addr == loc_addr_q[fill_proc] && fill_words == loc_words_q[fill_proc]);

  a_fill_one :
  assert property (@(posedge clk) disable iff (!rst_n) fill_start |-> !fill_busy);

  a_spill_one :
  assert property (@(posedge clk) disable iff (!rst_n) spill_start |-> !spill_busy);

  // A bank selects its written flag by the address of its last read, so its read data hold only
  // in the cycle after that read. Every consumer samples them in that cycle.
  logic [ SLOTS-1:0]             bank_read_q;
  logic [ SLOTS-1:0][ADDR_W-1:0] bank_read_addr_q;
  logic [SLOT_W-1:0]             sp_slot_q;
  logic [ADDR_W-1:0]             sp_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_read_q <= '0;
    end else begin
      bank_read_q <= ram_en & ~ram_we;
    end
  end

  always_ff @(posedge clk) begin
    bank_read_addr_q <= ram_addr;
    sp_slot_q <= sp_slot;
    sp_addr_q <= sp_addr;
  end

  a_cmb_rdata :
  assert property (@(posedge clk) disable iff (!rst_n)
      c1_valid_q |-> bank_read_q[c1_slot_q] && bank_read_addr_q[c1_slot_q] == c1_addr_q);

  a_ld_rdata :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_valid_q |-> bank_read_q[l1_slot_q] && bank_read_addr_q[l1_slot_q] == l1_addr_q);

  a_spill_rdata :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_read_q |-> bank_read_q[sp_slot_q] && bank_read_addr_q[sp_slot_q] == sp_addr_q
      && sp_slot == sp_slot_q);

  // Recency as the ports show it. A slot is used when a burst is answered with it and when the
  // close event of that job is sent. A slot not used since reset is older than any used one.
  longint                             cycle_q;
  longint                             last_use_q      [SLOTS];
  logic   [JOB_SLOTS-1:0]             answered_q;
  logic   [JOB_SLOTS-1:0][SLOT_W-1:0] answered_slot_q;
  logic                               close_seen;

  assign close_seen = evt_valid && evt.kind inside {EVT_PASS, EVT_RELEASED} && answered_q[evt.handle];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q    <= 0;
      last_use_q <= '{default: -1};
      answered_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (close_seen) begin
        last_use_q[answered_slot_q[evt.handle]] <= cycle_q;
        answered_q[evt.handle] <= 1'b0;
      end
      if (bind_ack_valid && !bind_ack_dropped && !bind_ack_err) begin
        last_use_q[bind_ack_slot] <= cycle_q;
        answered_q[bind_ack_handle] <= 1'b1;
        answered_slot_q[bind_ack_handle] <= bind_ack_slot;
      end
    end
  end

  function automatic logic least_recent(input logic [SLOT_W-1:0] victim);
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_state_q[s] == SLOT_IMAGE && last_use_q[s] < last_use_q[victim]) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_spill_lru :
  assert property (@(posedge clk) disable iff (!rst_n)
      spill_start |-> slot_state_q[spill_slot] == SLOT_IMAGE && least_recent(
      spill_slot
  ));

  // Jobs posted whose burst has not yet asked for a slot. At most SB_SLOTS - 2 slots are
  // prefetched or refilled for them, and a refill made for a bound burst is not a prefetch.
  logic [JOB_SLOTS-1:0] posted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      posted_q <= '0;
    end else begin
      if (post_valid && post_ready) posted_q[post_handle] <= 1'b1;
      if (bind_req_valid && bind_req_ready) posted_q[bind_req_handle] <= 1'b0;
    end
  end

  function automatic int prefetched();
    int count;
    count = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_state_q[s] inside {SLOT_PREP, SLOT_FILL} && posted_q[slot_handle_q[s]]) count++;
    end
    return count;
  endfunction

  a_prep_limit :
  assert property (@(posedge clk) disable iff (!rst_n) prefetched() <= SLOTS - 2);

  // each ECC_INJECT write sets or clears the arming for the next cycle, and the arming corrupts
  // the first word written from then on, combine, scrub or refill
  logic word_written;

  assign word_written = c4_valid_q || l4_valid_q || fill_valid;

  a_arm_request :
  assert property (@(posedge clk) disable iff (!rst_n) inject_write |=> inject_armed == $past(
      inject_arm
  ));

  a_arm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_armed && !word_written && !inject_write |=> inject_armed);

  a_arm_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !inject_write && (word_written || !inject_armed) |=> !inject_armed);

  // arming kept from the requests and the bank writes
  logic armed_q;
  logic armed_double_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (inject_write) begin
      armed_q <= inject_arm;
      armed_double_q <= inject_double;
    end else if (word_written) begin
      armed_q <= 1'b0;
    end
  end

  // the word that takes the error, combine before scrub before refill
  logic cmb_corrupt;
  logic ld_corrupt;
  logic fill_corrupt;

  assign cmb_corrupt  = armed_q && c4_valid_q;
  assign ld_corrupt   = armed_q && !c4_valid_q && l4_valid_q;
  assign fill_corrupt = armed_q && !c4_valid_q && !l4_valid_q && fill_valid;

  // combine and scrub words are encoded afresh, so a decode shows exactly the injected bits
  logic [DATA_W-1:0] unused_cmb_data;
  logic [DATA_W-1:0] unused_ld_data;
  logic              cmb_single;
  logic              cmb_double;
  logic              ld_single;
  logic              ld_double;

  hk_secded_dec #(
      .DATA_W(DATA_W)
  ) u_cmb_probe (
      .code(ram_wdata[c4_slot_q]),
      .data(unused_cmb_data),
      .single_err(cmb_single),
      .double_err(cmb_double)
  );

  hk_secded_dec #(
      .DATA_W(DATA_W)
  ) u_ld_probe (
      .code(ram_wdata[l4_slot_q]),
      .data(unused_ld_data),
      .single_err(ld_single),
      .double_err(ld_double)
  );

  a_inject_cmb :
  assert property (@(posedge clk) disable iff (!rst_n)
      c4_valid_q |-> cmb_single == (cmb_corrupt && !armed_double_q)
      && cmb_double == (cmb_corrupt && armed_double_q));

  a_inject_ld :
  assert property (@(posedge clk) disable iff (!rst_n)
      l4_valid_q |-> ld_single == (ld_corrupt && !armed_double_q)
      && ld_double == (ld_corrupt && armed_double_q));

  // a refill word is stored as it came, or with data bit 0, or bits 1:0, inverted
  a_inject_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> (ram_wdata[fill_wr_slot] ^ fill_code) == (!fill_corrupt ? CODE_W'(0) :
      armed_double_q ? CODE_W'(2'b11) : CODE_W'(1'b1)));

endmodule

bind hk_softbuf hk_softbuf_chk #(
    .ADDR_W(ADDR_W),
    .DATA_W(DATA_W)
) u_hk_softbuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bind_req_valid(binding.req_valid),
    .bind_req_ready(binding.req_ready),
    .bind_req_handle(binding.req_handle),
    .bind_req_new_data(binding.req_new_data),
    .bind_ack_valid(binding.ack_valid),
    .bind_ack_handle(binding.ack_handle),
    .bind_ack_dropped(binding.ack_dropped),
    .bind_ack_slot(binding.ack_slot),
    .bind_ack_err(binding.ack_err),
    .post_valid(post.valid),
    .post_ready(post.ready),
    .post_handle(post.handle),
    .cmb_valid(cmb.valid),
    .cmb_ready(cmb.ready),
    .cmb_handle(cmb.handle),
    .cmb_slot(cmb.slot),
    .rd_valid(sbrd.req_valid),
    .rd_ready(sbrd.req_ready),
    .rd_slot(sbrd.req_slot),
    .rd_addr(sbrd.req_addr),
    .end_valid(sbrd.end_valid),
    .end_handle(sbrd.end_handle),
    .end_slot(sbrd.end_slot),
    .evt_valid(evt.valid),
    .evt_ready(evt.ready),
    .evt(evt.evt),
    .kill(kill.kill),
    .inject_write(csr.ecc_inject_write),
    .inject_arm(inject_arm),
    .inject_double(csr.ecc_inject_double),
    .inject_armed(csr.sb_ecc_armed),
    .cmb_corr(cmb_corr),
    .cmb_ecc_slot(cmb_ecc_slot),
    .ld_corr(ld_corr),
    .ld_ecc_slot(ld_ecc_slot),
    .slot_state_q(u_ctrl.slot_state_q),
    .slot_proc_q(u_ctrl.slot_proc_q),
    .slot_handle_q(u_ctrl.slot_handle_q),
    .slot_image_q(u_ctrl.slot_image_q),
    .slot_killed_q(u_ctrl.slot_killed_q),
    .slot_err_q(u_ctrl.slot_err_q),
    .lru_rank_q(u_ctrl.u_victim.lru_rank_q),
    .slot_busy(slot_busy),
    .slot_clear(slot_clear),
    .c4_valid_q(u_data.c4_valid_q),
    .c4_slot_q(u_data.c4_slot_q),
    .l4_valid_q(u_data.l4_valid_q),
    .l4_slot_q(u_data.l4_slot_q),
    .cmb_fire(u_data.cmb_fire),
    .rd_fire(u_data.rd_fire),
    .cmb_inflight(u_data.cmb_inflight),
    .ld_inflight(u_data.ld_inflight),
    .table_state_q(u_ctrl.u_table.state_q),
    .table_slot_q(u_ctrl.u_table.slot_q),
    .bind_busy_q(u_ctrl.bind_busy_q),
    .bind_proc_q(u_ctrl.bind_proc_q),
    .post_proc_q(u_ctrl.post_proc_q),
    .post_go(u_ctrl.post_go),
    .ahead_state_q(u_ctrl.u_table.ahead_state_q),
    .ahead_slot_q(u_ctrl.u_table.ahead_slot_q),
    .loc_addr_q(u_ctrl.u_table.loc_addr_q),
    .loc_words_q(u_ctrl.u_table.loc_words_q),
    .ahead_addr_q(u_ctrl.u_table.ahead_addr_q),
    .ahead_words_q(u_ctrl.u_table.ahead_words_q),
    .slot_kill_q(u_ctrl.slot_kill_q),
    .fill_kill_q(u_ctrl.fill_kill_q),
    .fill_handle_q(u_ctrl.fill_handle_q),
    .spill_start(spill_start),
    .spill_slot(spill_slot),
    .spill_proc(spill_proc),
    .spill_busy(spill_busy),
    .spill_end_q(u_ctrl.spill_end_q),
    .spill_drained(spill_drained),
    .spill_drained_slot(spill_drained_slot),
    .fill_start(fill_start),
    .fill_slot(fill_slot),
    .fill_handle(fill_handle),
    .fill_bound_order(u_ctrl.op_bind_fill),
    .fill_addr(fill_addr),
    .fill_words(fill_words),
    .fill_end_q(u_ctrl.fill_end_q),
    .refill_req_handle(refill.req_handle),
    .fill_busy(fill_busy),
    .sp_valid(spill_rd_valid),
    .fill_code(fill_wr_code),
    .sp_slot(spill_rd_slot),
    .fill_valid(fill_wr_valid),
    .fill_wr_slot(fill_wr_slot),
    .ram_en(u_data.ram_en),
    .ram_we(u_data.ram_we),
    .ram_addr(u_data.ram_addr),
    .ram_wdata(u_data.ram_wdata),
    .c1_valid_q(u_data.c1_valid_q),
    .c1_slot_q(u_data.c1_slot_q),
    .c1_addr_q(u_data.c1_addr_q),
    .l1_valid_q(u_data.l1_valid_q),
    .l1_slot_q(u_data.l1_slot_q),
    .l1_addr_q(u_data.l1_addr_q),
    .sp_read_q(u_spill.read_q),
    .sp_addr(spill_rd_addr)
);
