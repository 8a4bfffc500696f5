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
    input  status_e                     end_status       [SOURCES],
    input  logic      [   DETAIL_W-1:0] end_detail       [SOURCES],
    input  logic                        end_crc_ok       [SOURCES],
    input  logic                        end_nonconv      [SOURCES],
    input  logic      [     ITER_W-1:0] end_half_iters   [SOURCES],
    input  logic                        abort_kill_valid,
    input  logic      [     SLOT_W-1:0] abort_kill_handle,
    // completion written
    input  logic                        cpl_done_valid,
    input  logic      [     SLOT_W-1:0] cpl_done_handle,
    output proc_t                       cpl_done_proc,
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
  localparam int ECC_STEP_W = $clog2(UNITS + 1);

  logic    [      SLOTS-1:0] busy_q;
  phase_e                    phase_q        [SLOTS];
  logic    [ RING_SEL_W-1:0] ring_q         [SLOTS];
  logic    [      UNITS-1:0] hold_q         [SLOTS];
  logic    [      SLOTS-1:0] ended_q;
  logic    [      SLOTS-1:0] kill_q;
  logic    [      SLOTS-1:0] cpl_done_q;
  logic    [      SLOTS-1:0] enc_queued_q;
  logic    [      SLOTS-1:0] post_queued_q;
  logic    [      SLOTS-1:0] proc_live_q;
  proc_t                     proc_q         [SLOTS];
  status_e                   status_q       [SLOTS];
  logic    [   DETAIL_W-1:0] detail_q       [SLOTS];
  logic    [      SLOTS-1:0] crc_ok_q;
  logic    [      SLOTS-1:0] nonconv_q;
  logic    [     ITER_W-1:0] half_iters_q   [SLOTS];
  logic    [ECC_COUNT_W-1:0] ecc_q          [SLOTS];
  logic    [      SLOTS-1:0] release_slot;
  logic    [      SLOTS-1:0] reserved;
  logic    [      SLOTS-1:0] held;
  logic    [    COUNT_W-1:0] ring_jobs_q    [RINGS];
  logic    [    COUNT_W-1:0] ring_reserved_q[RINGS];

  // slot state
  always_comb begin
    for (int h = 0; h < SLOTS; h++) begin
      held[h] = hold_q[h] != '0;
      release_slot[h] = busy_q[h] && cpl_done_q[h] && phase_q[h] == PHASE_NONE && !held[h]
          && !wr_pending[h] && !enc_queued_q[h] && !post_queued_q[h];
      reserved[h] = busy_q[h] && (phase_q[h] != PHASE_NONE || (ended_q[h] && !cpl_done_q[h]));
      completable[h] = busy_q[h] && ended_q[h] && !cpl_done_q[h] && phase_q[h] == PHASE_NONE
          && !held[h] && !wr_pending[h];
      posted[h] = phase_q[h] == PHASE_POSTED && !kill_q[h] && !ended_q[h];
      queued[h] = phase_q[h] == PHASE_QUEUED && !kill_q[h];
    end
  end

  // lowest free slot
  always_comb begin
    free_valid  = 1'b0;
    free_handle = '0;
    for (int h = SLOTS - 1; h >= 0; h--) begin
      if (!busy_q[h]) begin
        free_valid  = 1'b1;
        free_handle = SLOT_W'(h);
      end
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
        if (alloc_valid && alloc_handle == SLOT_W'(h)) begin
          busy_q[h] <= 1'b1;
          ended_q[h] <= 1'b0;
          kill_q[h] <= 1'b0;
          cpl_done_q[h] <= 1'b0;
        end else if (release_slot[h]) begin
          busy_q[h] <= 1'b0;
          kill_q[h] <= 1'b0;
        end

        // internal phase
        if (alloc_valid && alloc_handle == SLOT_W'(h)) begin
          phase_q[h] <= PHASE_FETCH;
        end else if (final_valid && final_handle == SLOT_W'(h)) begin
          case (final_outcome)
            OUTCOME_POST: phase_q[h] <= PHASE_POSTED;
            OUTCOME_QUEUE: phase_q[h] <= PHASE_QUEUED;
            default: phase_q[h] <= PHASE_NONE;
          endcase
        end else if (phase_q[h] == PHASE_POSTED
            && ((bind_valid && bind_handle == SLOT_W'(h)) || ended_q[h] || kill_q[h])) begin
          phase_q[h] <= PHASE_NONE;
        end else if (phase_q[h] == PHASE_QUEUED
            && ((dispatch_valid && dispatch_handle == SLOT_W'(h)) || kill_q[h])) begin
          phase_q[h] <= PHASE_NONE;
        end

        // stale queue entries hold the handle until they leave
        if (final_valid && final_handle == SLOT_W'(h) && final_outcome == OUTCOME_QUEUE) begin
          enc_queued_q[h] <= 1'b1;
        end else if (enc_pop_valid && enc_pop_handle == SLOT_W'(h)) begin
          enc_queued_q[h] <= 1'b0;
        end
        if (final_valid && final_handle == SLOT_W'(h) && final_outcome == OUTCOME_POST) begin
          post_queued_q[h] <= 1'b1;
        end else if (post_pop_valid && post_pop_handle == SLOT_W'(h)) begin
          post_queued_q[h] <= 1'b0;
        end

        // process held until the record is written
        if (final_valid && final_handle == SLOT_W'(h) && final_outcome == OUTCOME_POST) begin
          proc_live_q[h] <= 1'b1;
        end else if (cpl_done_valid && cpl_done_handle == SLOT_W'(h)) begin
          proc_live_q[h] <= 1'b0;
        end

        // stage holders
        for (int u = 0; u < UNITS; u++) begin
          take[u] = evt_valid[u] && evt_handle[u] == SLOT_W'(h) && evt_kind[u] == EVT_TAKE;
          drop[u] = evt_valid[u] && evt_handle[u] == SLOT_W'(h)
              && (evt_kind[u] == EVT_PASS || evt_kind[u] == EVT_DONE
              || evt_kind[u] == EVT_RELEASED);
        end
        if (bind_valid && bind_handle == SLOT_W'(h)) begin
          take[UNIT_DEMAP] = 1'b1;
        end
        if (dispatch_valid && dispatch_handle == SLOT_W'(h)) begin
          take[UNIT_ENC] = 1'b1;
        end
        if (alloc_valid && alloc_handle == SLOT_W'(h)) begin
          hold_q[h] <= '0;
        end else if (busy_q[h]) begin
          hold_q[h] <= (hold_q[h] & ~drop) | take;
        end

        // end, first one wins
        for (int i = 0; i < SOURCES; i++) begin
          if (end_effective[i] && end_handle[i] == SLOT_W'(h)) begin
            ended_q[h] <= 1'b1;
          end
        end

        // kill on abort or on a unit error
        if (busy_q[h] && !release_slot[h]) begin
          if (abort_kill_valid && abort_kill_handle == SLOT_W'(h)) begin
            kill_q[h] <= 1'b1;
          end

          // a posted job that expires is killed too, so that a refill prefetched for it is
          // dropped and holds the job until its read ends
          for (int i = 0; i < SOURCES; i++) begin
            if (end_effective[i] && end_handle[i] == SLOT_W'(h) && phase_q[h] == PHASE_POSTED) begin
              kill_q[h] <= 1'b1;
            end
          end
          for (int u = 0; u < UNITS; u++) begin
            if (evt_valid[u] && evt_handle[u] == SLOT_W'(h) && evt_kind[u] == EVT_ERROR) begin
              kill_q[h] <= 1'b1;
            end
          end
        end

        if (cpl_done_valid && cpl_done_handle == SLOT_W'(h)) begin
          cpl_done_q[h] <= 1'b1;
        end
      end
    end
  end

  // slot data
  always_ff @(posedge clk) begin
    for (int h = 0; h < SLOTS; h++) begin
      if (alloc_valid && alloc_handle == SLOT_W'(h)) begin
        ring_q[h] <= alloc_ring;
      end
      if (final_valid && final_handle == SLOT_W'(h) && final_outcome == OUTCOME_POST) begin
        proc_q[h] <= final_proc;
      end
      for (int i = 0; i < SOURCES; i++) begin
        if (end_effective[i] && end_handle[i] == SLOT_W'(h)) begin
          status_q[h] <= end_status[i];
          detail_q[h] <= end_detail[i];
          crc_ok_q[h] <= end_crc_ok[i];
          nonconv_q[h] <= end_nonconv[i];
          half_iters_q[h] <= end_half_iters[i];
        end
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
        step = step + ECC_STEP_W'(evt_valid[u] && evt_handle[u] == SLOT_W'(h)
            && evt_kind[u] == EVT_ECC_CORR);
      end
      sum = {1'b0, ecc_q[h]} + (ECC_COUNT_W + 1)'(step);
      if (alloc_valid && alloc_handle == SLOT_W'(h)) begin
        ecc_q[h] <= '0;
      end else if (step != '0) begin
        ecc_q[h] <= sum[ECC_COUNT_W] ? ECC_LIMIT : sum[ECC_COUNT_W-1:0];
      end
    end
  end

  // per ring counts
  for (genvar r = 0; r < RINGS; r++) begin : g_ring_count
    logic [  SLOTS-1:0] of_ring;
    logic [COUNT_W-1:0] jobs;
    logic [COUNT_W-1:0] held_back;

    always_comb begin
      for (int h = 0; h < SLOTS; h++) begin
        of_ring[h] = ring_q[h] == RING_SEL_W'(r);
      end
    end

    assign ring_active[r]  = |(busy_q & of_ring);
    assign ring_pending[r] = |(busy_q & ~cpl_done_q & of_ring);

    hk_popcount #(
        .WIDTH(SLOTS)
    ) u_jobs (
        .bits (busy_q & of_ring),
        .count(jobs)
    );

    hk_popcount #(
        .WIDTH(SLOTS)
    ) u_reserved (
        .bits (reserved & of_ring),
        .count(held_back)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ring_jobs_q[r] <= '0;
        ring_reserved_q[r] <= '0;
      end else begin
        ring_jobs_q[r] <= jobs;
        ring_reserved_q[r] <= held_back;
      end
    end
  end

  assign busy = busy_q;
  assign ended = ended_q;
  assign kill = kill_q;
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
  assign result_status = status_q[result_handle];
  assign result_detail = detail_q[result_handle];
  assign result_crc_ok = crc_ok_q[result_handle];
  assign result_nonconv = nonconv_q[result_handle];
  assign result_half_iters = half_iters_q[result_handle];
  assign result_ecc = ecc_q[result_handle];

endmodule
