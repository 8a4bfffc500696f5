module hk_job_table
  import hk_pkg::*;
  import hk_jobq_pkg::*;
#(
    parameter int SLOTS = JOB_SLOTS,
    parameter int RINGS = NUM_RINGS,
    parameter int UNITS = NUM_UNITS,
    parameter int SOURCES = END_SOURCES,
    localparam int SLOT_W = $clog2(SLOTS),
    localparam int RING_SEL_W = $clog2(RINGS),
    localparam int COUNT_W = $clog2(SLOTS + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // allocation by descriptor fetch
    output logic                        free_valid,
    output logic      [     SLOT_W-1:0] free_handle,
    input  logic                        alloc_valid,
    input  logic      [     SLOT_W-1:0] alloc_handle,
    input  logic      [ RING_SEL_W-1:0] alloc_ring,
    // validation outcome
    input  logic                        final_valid,
    input  logic      [     SLOT_W-1:0] final_handle,
    input  outcome_e                    final_outcome,
    input  proc_t                       final_proc,
    input  proc_t                       check_proc,
    output logic                        proc_hit,
    // hand-over to the first unit
    input  logic                        bind_valid,
    input  logic      [     SLOT_W-1:0] bind_handle,
    input  logic                        dispatch_valid,
    input  logic      [     SLOT_W-1:0] dispatch_handle,
    input  logic                        enc_pop_valid,
    input  logic      [     SLOT_W-1:0] enc_pop_handle,
    input  logic                        post_pop_valid,
    input  logic      [     SLOT_W-1:0] post_pop_handle,
    // unit events
    input  logic      [      UNITS-1:0] evt_valid,
    input  evt_kind_e                   evt_kind         [  UNITS],
    input  logic      [     SLOT_W-1:0] evt_handle       [  UNITS],
    // job ends
    input  logic      [    SOURCES-1:0] end_effective,
    input  logic      [     SLOT_W-1:0] end_handle       [SOURCES],
    input  logic                        ordered_valid,
    input  logic      [     SLOT_W-1:0] ordered_handle,
    input  end_rec_t                    ordered_rec,
    // rings under abort
    input  logic      [      RINGS-1:0] aborting,
    // completion written
    input  logic                        cpl_done_valid,
    input  logic      [     SLOT_W-1:0] cpl_done_handle,
    input  logic      [      RINGS-1:0] cpl_done_rings,
    output proc_t                       cpl_done_proc,
    input  logic      [      SLOTS-1:0] rd_pending,
    input  logic      [      SLOTS-1:0] wr_pending,
    // state seen by the other blocks
    output logic      [      SLOTS-1:0] busy,
    output logic      [      SLOTS-1:0] ended,
    output logic      [      SLOTS-1:0] kill,
    output logic      [      SLOTS-1:0] posted,
    output logic      [      SLOTS-1:0] queued,
    output logic      [      SLOTS-1:0] completable,
    output logic      [ RING_SEL_W-1:0] ring_of          [  SLOTS],
    output logic      [      RINGS-1:0] ring_active,
    output logic      [      RINGS-1:0] ring_pending,
    output logic      [    COUNT_W-1:0] ring_jobs        [  RINGS],
    output logic      [    COUNT_W-1:0] ring_reserved    [  RINGS],
    output logic      [      RINGS-1:0] ring_settled,
    output logic                        idle,
    // result of one job for its record
    input  logic      [     SLOT_W-1:0] result_handle,
    output status_e                     result_status,
    output logic      [   DETAIL_W-1:0] result_detail,
    output logic                        result_crc_ok,
    output logic                        result_nonconv,
    output logic      [     ITER_W-1:0] result_half_iters,
    output logic      [ECC_COUNT_W-1:0] result_ecc
);

  localparam logic [ECC_COUNT_W-1:0] ECC_LIMIT = '1;
  localparam int ECC_STEP_W = $clog2($countones(ECC_UNITS) + 1);

  typedef logic [SLOTS-1:0] slots_t;

  function automatic slots_t decode(input logic valid, input logic [SLOT_W-1:0] handle);
    decode = '0;
    decode[handle] = valid;
  endfunction

  slots_t                     busy_q;
  phase_e                     phase_q            [SLOTS];
  logic     [ RING_SEL_W-1:0] ring_q             [SLOTS];
  logic     [      UNITS-1:0] hold_q             [SLOTS];
  slots_t                     ended_q;
  slots_t                     kill_q;
  slots_t                     cpl_done_q;
  slots_t                     enc_queued_q;
  slots_t                     post_queued_q;
  slots_t                     proc_live_q;
  proc_t                      proc_q             [SLOTS];
  end_rec_t                   rec_q              [SLOTS];
  logic     [ECC_COUNT_W-1:0] ecc_q              [SLOTS];
  slots_t                     release_slot;
  slots_t                     release_pick;
  slots_t                     reserved;
  slots_t                     held;
  slots_t                     free_slot;
  slots_t                     free_pick;
  slots_t                     killed;
  slots_t                     posted_end;
  slots_t                     abort_end;
  slots_t                     ended_seen_q;
  slots_t                     ring_aborting_q;
  logic     [      UNITS-1:0] error_valid_q;
  logic     [     SLOT_W-1:0] error_handle_q     [UNITS];
  logic     [      UNITS-1:0] corr_valid_q;
  logic     [     SLOT_W-1:0] corr_handle_q      [UNITS];

  // requests decoded to slots
  slots_t                     alloc_hit;
  slots_t                     final_hit;
  slots_t                     bind_hit;
  slots_t                     dispatch_hit;
  slots_t                     enc_pop_hit;
  slots_t                     post_pop_hit;
  slots_t                     cpl_done_hit;
  slots_t                     ordered_hit;
  slots_t                     end_hit;
  slots_t                     take_hit           [UNITS];
  slots_t                     drop_hit           [UNITS];
  slots_t                     error_hit;
  slots_t                     ecc_hit            [UNITS];

  // ring counts
  logic     [ RING_SEL_W-1:0] release_ring;
  slots_t                     reserved_counted_q;
  slots_t                     reserved_due;
  slots_t                     of_ring            [RINGS];
  slots_t                     reserved_pick;
  logic     [ RING_SEL_W-1:0] reserved_ring;
  logic                       reserved_rise;
  logic     [      RINGS-1:0] ring_alloc_q;
  logic     [      RINGS-1:0] ring_release_q;
  logic     [    COUNT_W-1:0] ring_jobs_q        [RINGS];
  logic     [    COUNT_W-1:0] ring_pending_q     [RINGS];
  logic     [    COUNT_W-1:0] ring_reserved_q    [RINGS];

  always_comb begin
    alloc_hit = decode(alloc_valid, alloc_handle);
    final_hit = decode(final_valid, final_handle);
    bind_hit = decode(bind_valid, bind_handle);
    dispatch_hit = decode(dispatch_valid, dispatch_handle);
    enc_pop_hit = decode(enc_pop_valid, enc_pop_handle);
    post_pop_hit = decode(post_pop_valid, post_pop_handle);
    cpl_done_hit = decode(cpl_done_valid, cpl_done_handle);
    ordered_hit = decode(ordered_valid, ordered_handle);
    end_hit = '0;
    for (int i = 0; i < SOURCES; i++) begin
      end_hit = end_hit | decode(end_effective[i], end_handle[i]);
    end
    error_hit = '0;
    for (int u = 0; u < UNITS; u++) begin
      slots_t unit_hit;
      unit_hit = decode(evt_valid[u], evt_handle[u]);
      take_hit[u] = evt_kind[u] == EVT_TAKE ? unit_hit : '0;
      drop_hit[u] = evt_kind[u] == EVT_PASS || evt_kind[u] == EVT_DONE
          || evt_kind[u] == EVT_RELEASED ? unit_hit : '0;
      ecc_hit[u] = decode(corr_valid_q[u], corr_handle_q[u]);
      error_hit = error_hit | decode(error_valid_q[u], error_handle_q[u]);
    end
  end

  // Error events are registered before they set a kill, so that the event logic of the units
  // ends here. The kill of an error rises two cycles after the event.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_valid_q <= '0;
    end else begin
      for (int u = 0; u < UNITS; u++) begin
        error_valid_q[u] <= evt_valid[u] && evt_kind[u] == EVT_ERROR;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int u = 0; u < UNITS; u++) begin
      if (evt_valid[u] && evt_kind[u] == EVT_ERROR) begin
        error_handle_q[u] <= evt_handle[u];
      end
    end
  end

  // Corrected-word events are registered too, so that they count a cycle late. A unit reports
  // them only while it holds the job and drops the job in a later event, so the job becomes
  // completable two cycles after the event at the earliest and its count is then in ecc_q.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_valid_q <= '0;
    end else begin
      for (int u = 0; u < UNITS; u++) begin
        corr_valid_q[u] <= ECC_UNITS[u] && evt_valid[u] && evt_kind[u] == EVT_ECC_CORR;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int u = 0; u < UNITS; u++) begin
      if (evt_valid[u] && evt_kind[u] == EVT_ECC_CORR) begin
        corr_handle_q[u] <= evt_handle[u];
      end
    end
  end

  // A take needs the posted or queued phase or a holder in its own cycle, and a completable job
  // has neither, so it can never be taken again while its record is written. A read or write that
  // hk_dma has accepted for the job and not ended keeps both the record and the slot, so a unit
  // can let a killed job go at once and no later job gets the handle while beats of the read come.
  always_comb begin
    for (int h = 0; h < SLOTS; h++) begin
      held[h] = hold_q[h] != '0;
      release_slot[h] = busy_q[h] && cpl_done_q[h] && phase_q[h] == PHASE_NONE && !held[h]
          && !rd_pending[h] && !wr_pending[h] && !enc_queued_q[h] && !post_queued_q[h];
      reserved[h] = busy_q[h] && (phase_q[h] != PHASE_NONE || (ended_q[h] && !cpl_done_q[h]));
      completable[h] = busy_q[h] && ended_q[h] && !cpl_done_q[h] && phase_q[h] == PHASE_NONE
          && !held[h] && !rd_pending[h] && !wr_pending[h];
      posted[h] = phase_q[h] == PHASE_POSTED && !(kill_q[h] && busy_q[h]) && !ended_q[h];
      queued[h] = phase_q[h] == PHASE_QUEUED && !killed[h];
    end
  end

  // Every kill is set from registers. A job that ends while posted, or while its ring is
  // aborting, reads killed from the cycle after its end, as its end flag rises, and kill_q follows
  // a cycle later. The abort walk ends its jobs that way, and so does the encoder's end of a job in
  // the cycle after its tlast handshake, so that the encoder closes the block it has sent. kill_q
  // is cleared a cycle after the release, so busy_q masks it in between. The posting test leaves
  // out ended jobs, and every other kill needs the end flag, so it masks with kill_q alone.
  always_comb begin
    for (int h = 0; h < SLOTS; h++) begin
      posted_end[h] = ended_q[h] && phase_q[h] == PHASE_POSTED;
      abort_end[h] = ended_q[h] && !ended_seen_q[h] && ring_aborting_q[h];
      killed[h] = (kill_q[h] && busy_q[h]) || posted_end[h] || abort_end[h];
    end
  end

  // end flags as they were a cycle earlier
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended_seen_q <= '0;
    end else begin
      ended_seen_q <= ended_q;
    end
  end

  // The abort flag of each slot's ring, a cycle late, is kept per slot so that the kills leave
  // through one gate. It is loaded from the ring that ring_q holds after the same edge, the
  // allocated one on an allocation, so it equals the flag of the slot's ring in every cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_aborting_q <= '0;
    end else begin
      for (int h = 0; h < SLOTS; h++) begin
        logic [RING_SEL_W-1:0] ring;
        ring = alloc_hit[h] ? alloc_ring : ring_q[h];
        ring_aborting_q[h] <= aborting[ring];
      end
    end
  end

  // one release per cycle, so that the job counts step by one
  hk_lowest_set #(
      .WIDTH(SLOTS)
  ) u_release_pick (
      .bits  (release_slot),
      .lowest(release_pick)
  );

  // lowest free slot whose last job has left the reserved counts
  assign free_slot = ~busy_q & ~reserved_counted_q;

  hk_lowest_set #(
      .WIDTH(SLOTS)
  ) u_free_pick (
      .bits  (free_slot),
      .lowest(free_pick)
  );

  always_comb begin
    free_valid  = free_slot != '0;
    free_handle = '0;
    for (int h = 0; h < SLOTS; h++) begin
      free_handle = free_handle | (free_pick[h] ? SLOT_W'(h) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
      ended_q <= '0;
      kill_q <= '0;
      cpl_done_q <= '0;
      enc_queued_q <= '0;
      post_queued_q <= '0;
      proc_live_q <= '0;
      for (int h = 0; h < SLOTS; h++) begin
        phase_q[h] <= PHASE_NONE;
        hold_q[h]  <= '0;
      end
    end else begin
      for (int h = 0; h < SLOTS; h++) begin
        logic [UNITS-1:0] take;
        logic [UNITS-1:0] drop;

        // allocation and release
        if (alloc_hit[h]) begin
          busy_q[h] <= 1'b1;
          ended_q[h] <= 1'b0;
          cpl_done_q[h] <= 1'b0;
        end else if (release_pick[h]) begin
          busy_q[h] <= 1'b0;
        end

        // internal phase
        if (alloc_hit[h]) begin
          phase_q[h] <= PHASE_FETCH;
        end else if (final_hit[h]) begin
          case (final_outcome)
            OUTCOME_POST: phase_q[h] <= PHASE_POSTED;
            OUTCOME_QUEUE: phase_q[h] <= PHASE_QUEUED;
            default: phase_q[h] <= PHASE_NONE;
          endcase
        end else if (phase_q[h] == PHASE_POSTED && (bind_hit[h] || ended_q[h] || killed[h])) begin
          phase_q[h] <= PHASE_NONE;
        end else if (phase_q[h] == PHASE_QUEUED && (dispatch_hit[h] || killed[h])) begin
          phase_q[h] <= PHASE_NONE;
        end

        // hand-over list members hold the handle until they leave
        if (final_hit[h] && final_outcome == OUTCOME_QUEUE) begin
          enc_queued_q[h] <= 1'b1;
        end else if (enc_pop_hit[h]) begin
          enc_queued_q[h] <= 1'b0;
        end
        if (final_hit[h] && final_outcome == OUTCOME_POST) begin
          post_queued_q[h] <= 1'b1;
        end else if (post_pop_hit[h]) begin
          post_queued_q[h] <= 1'b0;
        end

        // process held until the record is written
        if (final_hit[h] && final_outcome == OUTCOME_POST) begin
          proc_live_q[h] <= 1'b1;
        end else if (cpl_done_hit[h]) begin
          proc_live_q[h] <= 1'b0;
        end

        // stage holders
        for (int u = 0; u < UNITS; u++) begin
          take[u] = take_hit[u][h];
          drop[u] = drop_hit[u][h];
        end
        take[UNIT_DEMAP] = take[UNIT_DEMAP] || bind_hit[h];
        take[UNIT_ENC]   = take[UNIT_ENC] || dispatch_hit[h];
        if (alloc_hit[h]) begin
          hold_q[h] <= '0;
        end else if (busy_q[h]) begin
          hold_q[h] <= (hold_q[h] & ~drop) | take;
        end

        // end, first one wins
        if (end_hit[h]) begin
          ended_q[h] <= 1'b1;
        end

        // Kill on abort or on a unit error. A posted job that expires is killed too, so that a
        // refill prefetched for it is dropped and holds the job until its read ends.
        kill_q[h] <= busy_q[h] && (kill_q[h] || abort_end[h] || error_hit[h] || posted_end[h]);

        if (cpl_done_hit[h]) begin
          cpl_done_q[h] <= 1'b1;
        end
      end
    end
  end

  // slot data, the result written once per job in end order
  always_ff @(posedge clk) begin
    for (int h = 0; h < SLOTS; h++) begin
      if (alloc_hit[h]) begin
        ring_q[h] <= alloc_ring;
      end
      if (final_hit[h] && final_outcome == OUTCOME_POST) begin
        proc_q[h] <= final_proc;
      end
      if (ordered_hit[h]) begin
        rec_q[h] <= ordered_rec;
      end
    end
  end

  // corrected words per job, saturating
  always_ff @(posedge clk) begin
    for (int h = 0; h < SLOTS; h++) begin
      logic [ECC_STEP_W-1:0] step;
      logic [ ECC_COUNT_W:0] sum;
      step = '0;
      for (int u = 0; u < UNITS; u++) begin
        step = step + ECC_STEP_W'(ecc_hit[u][h]);
      end
      sum = {1'b0, ecc_q[h]} + (ECC_COUNT_W + 1)'(step);
      if (alloc_hit[h]) begin
        ecc_q[h] <= '0;
      end else if (step != '0) begin
        ecc_q[h] <= sum[ECC_COUNT_W] ? ECC_LIMIT : sum[ECC_COUNT_W-1:0];
      end
    end
  end

  // Job and pending counts step on allocation, release and record. Allocations and releases are
  // registered per ring before they step a count, to keep the fetch pick off the adders, and the
  // active and pending flags take a registered allocation in at once. The reserved counts follow
  // the slots one change per cycle, and a ring does not fetch while a change of its own is
  // uncounted.
  assign reserved_due = reserved ^ reserved_counted_q;

  hk_lowest_set #(
      .WIDTH(SLOTS)
  ) u_reserved_pick (
      .bits  (reserved_due),
      .lowest(reserved_pick)
  );

  always_comb begin
    release_ring  = '0;
    reserved_ring = '0;
    for (int h = 0; h < SLOTS; h++) begin
      release_ring  = release_ring | (release_pick[h] ? ring_q[h] : '0);
      reserved_ring = reserved_ring | (reserved_pick[h] ? ring_q[h] : '0);
    end
    reserved_rise = (reserved_pick & reserved) != '0;
    for (int r = 0; r < RINGS; r++) begin
      for (int h = 0; h < SLOTS; h++) begin
        of_ring[r][h] = ring_q[h] == RING_SEL_W'(r);
      end
      ring_settled[r] = (reserved_due & of_ring[r]) == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_counted_q <= '0;
      ring_alloc_q <= '0;
      ring_release_q <= '0;
      for (int r = 0; r < RINGS; r++) begin
        ring_jobs_q[r] <= '0;
        ring_pending_q[r] <= '0;
        ring_reserved_q[r] <= '0;
      end
    end else begin
      reserved_counted_q <= reserved_counted_q ^ reserved_pick;
      for (int r = 0; r < RINGS; r++) begin
        ring_alloc_q[r] <= alloc_valid && alloc_ring == RING_SEL_W'(r);
        ring_release_q[r] <= release_pick != '0 && release_ring == RING_SEL_W'(r);
        ring_jobs_q[r] <= ring_jobs_q[r] + COUNT_W'(ring_alloc_q[r]) - COUNT_W'(ring_release_q[r]);
        ring_pending_q[r] <= ring_pending_q[r] + COUNT_W'(ring_alloc_q[r])
            - COUNT_W'(cpl_done_rings[r]);
        if (reserved_due != '0 && reserved_ring == RING_SEL_W'(r)) begin
          ring_reserved_q[r] <= reserved_rise ? ring_reserved_q[r] + 1'b1 : ring_reserved_q[r] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      ring_active[r]  = ring_jobs_q[r] != '0 || ring_alloc_q[r];
      ring_pending[r] = ring_pending_q[r] != '0 || ring_alloc_q[r];
    end
  end

  assign busy = busy_q;
  assign ended = ended_q;
  assign kill = killed;
  assign ring_of = ring_q;
  assign ring_jobs = ring_jobs_q;
  assign ring_reserved = ring_reserved_q;
  assign idle = busy_q == '0;

  assign cpl_done_proc = proc_q[cpl_done_handle];

  // process check
  always_comb begin
    proc_hit = 1'b0;
    for (int h = 0; h < SLOTS; h++) begin
      proc_hit = proc_hit | (proc_live_q[h] && proc_q[h] == check_proc);
    end
  end

  // result read
  assign result_status = rec_q[result_handle].status;
  assign result_detail = rec_q[result_handle].detail;
  assign result_crc_ok = rec_q[result_handle].crc_ok;
  assign result_nonconv = rec_q[result_handle].nonconv;
  assign result_half_iters = rec_q[result_handle].half_iters;
  assign result_ecc = ecc_q[result_handle];

endmodule
