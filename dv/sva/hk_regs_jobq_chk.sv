module hk_regs_jobq_chk
  import hk_pkg::*;
  import hk_jobq_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    // apb
    input logic                       psel,
    input logic                       penable,
    input logic                       pwrite,
    input logic      [APB_ADDR_W-1:0] paddr,
    input logic      [APB_DATA_W-1:0] pwdata,
    input logic      [           3:0] pstrb,
    input logic                       pready,
    input logic                       pslverr,
    input logic      [APB_DATA_W-1:0] prdata,
    input logic      [ NUM_RINGS-1:0] irq,
    input logic                       live,
    // units
    input logic      [ NUM_UNITS-1:0] evt_valid,
    input evt_kind_e                  evt_kind       [NUM_UNITS],
    input handle_t                    evt_handle     [NUM_UNITS],
    input logic      [ NUM_UNITS-1:0] ctx_req_valid,
    input logic      [ NUM_UNITS-1:0] ctx_req_ready,
    input handle_t                    ctx_req_handle [NUM_UNITS],
    input logic      [ NUM_UNITS-1:0] ctx_rsp_valid,
    input logic                       lookup_valid,
    input logic                       lookup_ready,
    input tag_t                       lookup_tag,
    input logic                       rsp_valid,
    input logic                       rsp_hit,
    input handle_t                    rsp_handle,
    input logic      [ JOB_SLOTS-1:0] bind_match,
    input logic                       bind_valid,
    input handle_t                    bind_handle,
    input tag_t                       dup_tag,
    input logic                       dup_hit,
    input logic                       job_valid,
    input logic                       job_ready,
    input handle_t                    job_handle,
    input logic                       post_valid,
    input logic                       post_ready,
    input handle_t                    post_handle,
    input proc_t                      post_proc,
    input logic                       post_new_data,
    input logic                       rel_valid,
    input proc_t                      rel_proc,
    // dma clients
    input logic                       rd_req_valid,
    input logic                       rd_req_ready,
    input logic      [AXI_ADDR_W-1:0] rd_req_addr,
    input logic      [ DMA_LEN_W-1:0] rd_req_beats,
    input handle_t                    rd_req_handle,
    input logic                       wr_req_valid,
    input logic                       wr_req_ready,
    input logic      [AXI_ADDR_W-1:0] wr_req_addr,
    input handle_t                    wr_req_handle,
    input logic                       wr_data_valid,
    input logic                       wr_data_ready,
    input logic      [AXI_DATA_W-1:0] wr_data,
    input logic      [ JOB_SLOTS-1:0] wr_pending,
    input logic      [ JOB_SLOTS-1:0] rd_pending,
    // job table
    input logic      [ JOB_SLOTS-1:0] busy,
    input logic      [ JOB_SLOTS-1:0] ended,
    input logic      [ JOB_SLOTS-1:0] killed,
    input phase_e                     phase          [JOB_SLOTS],
    input logic      [ NUM_UNITS-1:0] hold           [JOB_SLOTS],
    input logic                       alloc_valid,
    input handle_t                    alloc_handle,
    input ring_t                      alloc_ring,
    input logic                       issue_valid,
    input ring_t                      issue_ring,
    input logic                       fetch_pending,
    input ring_t                      fetch_ring,
    input logic                       cpl_done_valid,
    input handle_t                    cpl_done_handle,
    input logic      [ NUM_RINGS-1:0] cpl_done_rings,
    input logic      [    JOBS_W-1:0] end_queue_count,
    // posting limit
    input logic      [          15:0] post_timeout,
    input logic                       final_valid,
    input outcome_e                   final_outcome,
    input handle_t                    final_handle,
    input tag_t                       final_tag,
    input proc_t                      final_proc,
    input logic      [ JOB_SLOTS-1:0] posted,
    input logic                       sweep_valid,
    input handle_t                    sweep_handle,
    input status_e                    sweep_status,
    input logic      [ NUM_RINGS-1:0] aborting,
    input ring_t                      ring_of        [JOB_SLOTS],
    input logic      [ JOB_SLOTS-1:0] slot_aborting,
    // descriptor check
    input logic                       check_parsed,
    input logic                       check_capture,
    input logic                       check_pop,
    // ring counts
    input logic      [    JOBS_W-1:0] ring_jobs      [NUM_RINGS],
    input logic      [    JOBS_W-1:0] ring_reserved  [NUM_RINGS],
    input logic      [ NUM_RINGS-1:0] ring_settled,
    input logic      [ JOB_SLOTS-1:0] reserved,
    input logic      [ JOB_SLOTS-1:0] completable
);

  // a posted job expires 1 to 64 cycles after its limit, and a new limit reaches every posted
  // job within 64 cycles
  localparam int EXPIRY_SPAN = 64;
  localparam int POST_AGE_W = 28;

  // shadow state, built from the ports alone
  logic    [NUM_UNITS-1:0] shadow_hold  [JOB_SLOTS];
  logic    [          1:0] cpl_requests [JOB_SLOTS];
  logic    [JOB_SLOTS-1:0] cpl_finished;
  logic    [JOB_SLOTS-1:0] wr_in_flight;
  int                      fetch_allocs [NUM_RINGS];
  int                      fetch_issues [NUM_RINGS];
  logic                    apb_setup_q;
  logic                    apb_access_q;
  logic                    lookup_q;
  logic                    lookup_q2;
  logic                    cpl_done_q;
  logic    [JOB_SLOTS-1:0] busy_q;
  logic    [JOB_SLOTS-1:0] killed_q;
  logic    [JOB_SLOTS-1:0] wr_pending_q;
  logic    [JOB_SLOTS-1:0] rd_pending_q;
  logic    [NUM_UNITS-1:0] shadow_hold_q[JOB_SLOTS];
  logic    [NUM_UNITS-1:0] ctx_grant_q;
  handle_t                 ctx_handle_q [NUM_UNITS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int h = 0; h < JOB_SLOTS; h++) begin
        shadow_hold[h]  <= '0;
        cpl_requests[h] <= '0;
      end
      cpl_finished <= '0;
      wr_in_flight <= '0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        fetch_allocs[r] <= 0;
        fetch_issues[r] <= 0;
      end
    end else begin
      for (int h = 0; h < JOB_SLOTS; h++) begin
        for (int u = 0; u < NUM_UNITS; u++) begin
          if (evt_valid[u] && evt_handle[u] == HANDLE_W'(h)) begin
            if (evt_kind[u] == EVT_TAKE) begin
              shadow_hold[h][u] <= 1'b1;
            end else if (evt_kind[u] == EVT_PASS || evt_kind[u] == EVT_DONE
                || evt_kind[u] == EVT_RELEASED) begin
              shadow_hold[h][u] <= 1'b0;
            end
          end
        end
        if (bind_valid && bind_handle == HANDLE_W'(h)) begin
          shadow_hold[h][UNIT_DEMAP] <= 1'b1;
        end
        if (job_valid && job_ready && job_handle == HANDLE_W'(h)) begin
          shadow_hold[h][UNIT_ENC] <= 1'b1;
        end
      end
      if (alloc_valid) begin
        cpl_requests[alloc_handle] <= '0;
        cpl_finished[alloc_handle] <= 1'b0;
        fetch_allocs[alloc_ring]   <= fetch_allocs[alloc_ring] + 1;
      end
      if (issue_valid) begin
        fetch_issues[issue_ring] <= fetch_issues[issue_ring] + 1;
      end
      if (wr_req_valid && wr_req_ready) begin
        cpl_requests[wr_req_handle] <= cpl_requests[wr_req_handle] + 1'b1;
        wr_in_flight[wr_req_handle] <= 1'b1;
      end
      if (cpl_done_valid) begin
        cpl_finished[cpl_done_handle] <= 1'b1;
        wr_in_flight[cpl_done_handle] <= 1'b0;
      end
    end
  end

  // previous cycle, kept by hand because $past is not kept apart per generate instance
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_access_q <= 1'b0;
      lookup_q <= 1'b0;
      lookup_q2 <= 1'b0;
      cpl_done_q <= 1'b0;
      busy_q <= '0;
      killed_q <= '0;
      wr_pending_q <= '0;
      rd_pending_q <= '0;
      ctx_grant_q <= '0;
    end else begin
      apb_access_q <= psel && penable;
      lookup_q <= lookup_valid && lookup_ready;
      lookup_q2 <= lookup_q;
      cpl_done_q <= cpl_done_valid;
      busy_q <= busy;
      killed_q <= killed;
      wr_pending_q <= wr_pending;
      rd_pending_q <= rd_pending;
      ctx_grant_q <= ctx_req_valid & ctx_req_ready;
    end
    shadow_hold_q <= shadow_hold;

    // The unit leaves reset a cycle after the port, so the setup phase of an access may fall in
    // its last reset cycle.
    apb_setup_q   <= psel && !penable;
    ctx_handle_q  <= ctx_req_handle;
  end

  // posting limit
  logic [POST_AGE_W-1:0] post_age       [JOB_SLOTS];
  logic [POST_AGE_W-1:0] post_limit;
  logic [          15:0] post_timeout_q;
  logic [           7:0] limit_age_q;
  logic [           7:0] limit_age;

  // cycles since posting, and since the limit last changed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int h = 0; h < JOB_SLOTS; h++) begin
        post_age[h] <= '1;
      end
      post_timeout_q <= post_timeout;
      limit_age_q <= '0;
    end else begin
      for (int h = 0; h < JOB_SLOTS; h++) begin
        if (final_valid && final_outcome == OUTCOME_POST && final_handle == HANDLE_W'(h)) begin
          post_age[h] <= POST_AGE_W'(1);
        end else if (post_age[h] != '1) begin
          post_age[h] <= post_age[h] + 1'b1;
        end
      end
      post_timeout_q <= post_timeout;
      limit_age_q <= limit_age == '1 ? limit_age : limit_age + 1'b1;
    end
  end

  assign limit_age  = post_timeout != post_timeout_q ? '0 : limit_age_q;
  assign post_limit = POST_AGE_W'(post_timeout) << 10;

  // apb protocol

  a_apb_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_apb_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !apb_access_q
      |-> apb_setup_q);

  // the address decode, the strobes and the value checks of a write are registered in the setup
  // phase
  a_apb_stable_into_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || $stable(
      pwdata
  ) && $stable(
      pstrb
  )));

  a_apb_hold_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready
      |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_apb_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);

  a_apb_read_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !(psel && penable && !pwrite)
      |-> prdata == '0);

  a_irq_reset :
  assert property (@(posedge clk) !rst_n |=> irq == '0);

  // event ports take every event
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    a_evt_ready :
    assert property (@(posedge clk) disable iff (!rst_n) evt_valid[u] |-> live);

    a_evt_for_live_job :
    assert property (@(posedge clk) disable iff (!rst_n) evt_valid[u] |-> busy[evt_handle[u]]);

    a_take_has_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        evt_valid[u] && evt_kind[u] == EVT_TAKE
        |-> phase[evt_handle[u]] != PHASE_NONE || hold[evt_handle[u]] != '0);

    a_no_unit_take_at_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_req_valid && evt_valid[u] |-> !(evt_kind[u] == EVT_TAKE && evt_handle[u] == wr_req_handle));

    a_released_only_when_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        evt_valid[u] && evt_kind[u] == EVT_RELEASED |-> shadow_hold[evt_handle[u]][u]);

    a_ctx_request_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_req_valid[u] && !ctx_req_ready[u] |=> ctx_req_valid[u]);

    a_ctx_request_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_req_valid[u] && !ctx_req_ready[u] |=> ctx_req_handle[u] == ctx_handle_q[u]);

    a_ctx_response :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_req_valid[u] && ctx_req_ready[u] |=> ctx_rsp_valid[u]);

    a_ctx_no_stray_response :
    assert property (@(posedge clk) disable iff (!rst_n) ctx_rsp_valid[u] |-> ctx_grant_q[u]);
  end

  a_ctx_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctx_req_ready));

  // tag lookup
  a_lookup_response :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid == lookup_q2);

  a_lookup_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bind_match));

  a_lookup_hit_posted :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_hit |-> shadow_hold[rsp_handle][UNIT_DEMAP]);

  // posting limit
  a_expiry_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_valid && sweep_status == ST_NO_BURST |-> post_timeout != '0
      && post_age[sweep_handle] > post_limit);

  for (genvar h = 0; h < JOB_SLOTS; h++) begin : g_expiry
    a_expiry_not_late :
    assert property (@(posedge clk) disable iff (!rst_n)
        posted[h] && post_timeout != '0 && limit_age >= 8'(EXPIRY_SPAN) && !aborting[ring_of[h]]
        |-> post_age[h] <= post_limit + POST_AGE_W'(EXPIRY_SPAN));
  end

  // abort against the tag lookup
  logic [NUM_RINGS-1:0] abort_write;
  logic [JOB_SLOTS-1:0] abort_seen;
  tag_t                 job_tag         [JOB_SLOTS];
  tag_t                 lookup_tag_q;
  logic [JOB_SLOTS-1:0] lookup_expected;
  logic                 dup_expected;

  // abort writes as seen on the register port
  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      abort_write[r] = psel && penable && pready && pwrite && !pslverr && pwdata[1]
          && paddr == RING_REGS_BASE + APB_ADDR_W'(r * RING_REGS_STRIDE) + RING_CTRL;
    end
  end

  // jobs that a ring holds at its abort write, a slot allocated in that cycle included
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_seen <= '0;
    end else begin
      for (int h = 0; h < JOB_SLOTS; h++) begin
        if (alloc_valid && alloc_handle == HANDLE_W'(h)) begin
          abort_seen[h] <= abort_write[alloc_ring];
        end else if (busy[h] && abort_write[ring_of[h]]) begin
          abort_seen[h] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid && lookup_ready) begin
      lookup_tag_q <= lookup_tag;
    end
    for (int h = 0; h < JOB_SLOTS; h++) begin
      if (final_valid && final_outcome == OUTCOME_POST && final_handle == HANDLE_W'(h)) begin
        job_tag[h] <= final_tag;
      end
    end
  end

  // a posted job matches its tag up to the cycle of its ring's abort write and never after
  always_comb begin
    dup_expected = 1'b0;
    for (int h = 0; h < JOB_SLOTS; h++) begin
      lookup_expected[h] = lookup_q && posted[h] && !abort_seen[h] && job_tag[h] == lookup_tag_q;
      dup_expected = dup_expected || (posted[h] && !abort_seen[h] && job_tag[h] == dup_tag);
    end
  end

  a_abort_leaves_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) (bind_match & abort_seen) == '0);

  a_lookup_until_abort :
  assert property (@(posedge clk) disable iff (!rst_n) bind_match == lookup_expected);

  a_dup_until_abort :
  assert property (@(posedge clk) disable iff (!rst_n) dup_hit == dup_expected);

  // abort against the recorded status
  logic    [JOB_SLOTS-1:0] ended_q;
  logic    [JOB_SLOTS-1:0] abort_seen_q;
  logic    [JOB_SLOTS-1:0] ended_after_abort;
  handle_t                 record_handle_q;
  cpl_t                    record;

  // the end flag rises a cycle after the end, so it is compared with the abort flag of that cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended_q <= '0;
      abort_seen_q <= '0;
      ended_after_abort <= '0;
    end else begin
      ended_q <= ended;
      abort_seen_q <= abort_seen;
      for (int h = 0; h < JOB_SLOTS; h++) begin
        if (ended[h] && !ended_q[h]) begin
          ended_after_abort[h] <= abort_seen_q[h];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_req_valid && wr_req_ready) begin
      record_handle_q <= wr_req_handle;
    end
  end

  assign record = cpl_t'(wr_data);

  a_abort_records_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data_valid && wr_data_ready && ended_after_abort[record_handle_q]
      |-> record.status == ST_ABORTED);

  a_aborted_only_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data_valid && wr_data_ready && record.status == ST_ABORTED
      |-> ended_after_abort[record_handle_q]);

  // the second stage parses the same staging words and entry as the first
  a_check_words_held :
  assert property (@(posedge clk) disable iff (!rst_n) check_parsed |-> !check_capture && !check_pop);

  // hand-over streams, whose offers hold until taken unless the job is killed
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> (job_valid && $stable(
      job_handle
  )) || killed[$past(
      job_handle
  )]);

  a_post_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      post_valid && !post_ready |=> (post_valid && $stable(
      post_handle
  ) && $stable(
      post_proc
  ) && $stable(
      post_new_data
  )) || killed[$past(
      post_handle
  )]);

  a_job_offer_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> phase[job_handle] == PHASE_QUEUED && !killed[job_handle]);

  a_post_offer_live :
  assert property (@(posedge clk) disable iff (!rst_n) post_valid |-> !killed[post_handle]);

  // Every take finds the job posted, queued or held, which a job whose record may be written
  // never is, so no unit takes a job in or after the cycle in which its record is picked.
  a_bind_posted :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_valid |-> phase[bind_handle] == PHASE_POSTED);

  a_job_offer_not_completable :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !completable[job_handle]);

  a_no_take_at_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid |-> !(job_valid && job_handle == wr_req_handle)
      && !(bind_valid && bind_handle == wr_req_handle));

  // a process image is released only after a record ended
  a_release_after_record :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> cpl_done_q);

  // release against the record
  logic    [JOB_SLOTS-1:0] record_pass;
  proc_t                   job_proc        [JOB_SLOTS];
  handle_t                 cpl_done_handle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_pass <= '0;
    end else begin
      if (alloc_valid) begin
        record_pass[alloc_handle] <= 1'b0;
      end
      if (wr_data_valid && wr_data_ready) begin
        record_pass[record_handle_q] <= record.status == ST_OK && record.crc_ok && !record.encode;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (final_valid && final_outcome == OUTCOME_POST) begin
      job_proc[final_handle] <= final_proc;
    end
    cpl_done_handle_q <= cpl_done_handle;
  end

  // An ABORTED or other failed record keeps the image and an OK record with CRC_OK set frees it,
  // whatever the order of the kill and the crc result.
  a_release_on_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid == (cpl_done_q && record_pass[cpl_done_handle_q]));

  a_release_proc :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid |-> rel_proc == job_proc[cpl_done_handle_q]);

  // dma requests
  a_rd_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_addr
  ) && $stable(
      rd_req_handle
  ));

  a_rd_req_whole_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> rd_req_beats == DMA_LEN_W'(DESC_BEATS) && rd_req_addr[6:0] == '0);

  a_wr_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req_addr
  ) && $stable(
      wr_req_handle
  ));

  a_wr_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data_valid && !wr_data_ready |=> wr_data_valid && $stable(
      wr_data
  ));

  a_wr_data_after_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && wr_req_ready |=> wr_data_valid);

  a_wr_not_both :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_req_valid && wr_data_valid));

  // every allocated slot has its descriptor read issued
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    a_fetch_issue_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        fetch_allocs[r] == fetch_issues[r] + int'(fetch_pending && fetch_ring == RING_W'(r)));
  end

  // exactly one completion per accepted descriptor, handles reused only when released
  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> !busy[alloc_handle] && shadow_hold[alloc_handle] == '0 && !wr_in_flight[alloc_handle]
      && !rd_pending[alloc_handle] && !wr_pending[alloc_handle]);

  a_cpl_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && wr_req_ready |-> busy[wr_req_handle] && cpl_requests[wr_req_handle] == '0);

  a_cpl_when_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid |-> shadow_hold[wr_req_handle] == '0 && ended[wr_req_handle]);

  a_cpl_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      wr_req_valid
  ) |-> !wr_pending[wr_req_handle] && !rd_pending[wr_req_handle]);

  a_cpl_done_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_done_valid |-> wr_in_flight[cpl_done_handle]);

  // the pending counts take the ring of an ended record write from the completion writer
  a_cpl_done_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_done_rings == (cpl_done_valid ? NUM_RINGS'(1) << ring_of[cpl_done_handle] : '0));

  for (genvar h = 0; h < JOB_SLOTS; h++) begin : g_slot
    a_free_after_one_cpl :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy_q[h] && !busy[h] |-> cpl_requests[h] == 2'd1 && cpl_finished[h]
        && shadow_hold_q[h] == '0 && !wr_pending_q[h] && !rd_pending_q[h]);

    a_kill_until_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        killed_q[h] && !killed[h] |-> busy_q[h] && !busy[h]);

    a_live_job_has_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy[h] && !ended[h] |-> phase[h] != PHASE_NONE || hold[h] != '0);

    a_holders_match :
    assert property (@(posedge clk) disable iff (!rst_n) busy[h] |-> hold[h] == shadow_hold[h]);

    a_free_slot_unheld :
    assert property (@(posedge clk) disable iff (!rst_n) !busy[h] |-> shadow_hold[h] == '0);

    // a posted job is held only by the soft buffer, while its prefetch refill runs
    a_phase_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        phase[h] == PHASE_POSTED || phase[h] == PHASE_QUEUED
        |-> (hold[h] & ~(phase[h] == PHASE_POSTED ? NUM_UNITS'(1) << UNIT_SOFTBUF : '0)) == '0);
  end

  // the abort flag kept per slot is the delayed flag of the slot's present ring
  logic [NUM_RINGS-1:0] aborting_q;

  always_ff @(posedge clk) begin
    aborting_q <= rst_n ? aborting : '0;
  end

  for (genvar h = 0; h < JOB_SLOTS; h++) begin : g_slot_abort
    a_slot_abort_flag :
    assert property (@(posedge clk) disable iff (!rst_n) slot_aborting[h] == aborting_q[ring_of[h]]);
  end

  a_end_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) end_queue_count <= JOBS_W'(JOB_SLOTS));

  // Corrected words are counted from the memory units only. The job table counts them a cycle
  // after the event, so the job must not be completable in that cycle.
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_ecc_unit
    if (!ECC_UNITS[u]) begin : g_other
      a_ecc_from_memory_units :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(evt_valid[u] && evt_kind[u] == EVT_ECC_CORR));
    end else begin : g_memory
      logic    corr_q;
      handle_t corr_handle_q;

      always_ff @(posedge clk) begin
        corr_q <= rst_n && evt_valid[u] && evt_kind[u] == EVT_ECC_CORR;
        corr_handle_q <= evt_handle[u];
      end

      a_ecc_counted_before_record :
      assert property (@(posedge clk) disable iff (!rst_n) corr_q |-> !completable[corr_handle_q]);
    end
  end

  // ring counts against a count of the slots, wherever the counts claim to be up to date
  int jobs_of_ring    [NUM_RINGS];
  int jobs_of_ring_q  [NUM_RINGS];
  int reserved_of_ring[NUM_RINGS];

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      jobs_of_ring[r] = 0;
      reserved_of_ring[r] = 0;
    end
    for (int h = 0; h < JOB_SLOTS; h++) begin
      if (busy[h]) begin
        jobs_of_ring[ring_of[h]] += 1;
      end
      if (reserved[h]) begin
        reserved_of_ring[ring_of[h]] += 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_of_ring_q <= '{default: 0};
    end else begin
      jobs_of_ring_q <= jobs_of_ring;
    end
  end

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring_count
    a_reserved_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      ring_settled[r] |-> int'(ring_reserved[r]) == reserved_of_ring[r]);
    // the job count steps a cycle after the slot changes
    a_jobs_count :
    assert property (@(posedge clk) disable iff (!rst_n) int'(ring_jobs[r]) == jobs_of_ring_q[r]);
    a_reserved_settles :
    assert property (@(posedge clk) disable iff (!rst_n)
      !ring_settled[r] |-> ##[1:JOB_SLOTS] ring_settled[r]);
  end

endmodule

bind hk_regs_jobq hk_regs_jobq_chk u_hk_regs_jobq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .prdata(prdata),
    .irq(irq),
    .live(live),
    .evt_valid(evt_valid),
    .evt_kind(evt_kind),
    .evt_handle(evt_handle),
    .ctx_req_valid(ctx_req_valid),
    .ctx_req_ready(ctx_req_ready),
    .ctx_req_handle(ctx_req_handle),
    .ctx_rsp_valid(ctx_rsp_valid),
    .lookup_valid(tag.lookup_valid),
    .lookup_ready(tag.lookup_ready),
    .lookup_tag(tag.lookup_tag),
    .rsp_valid(tag.rsp_valid),
    .rsp_hit(tag.rsp_hit),
    .rsp_handle(tag.rsp_handle),
    .bind_match(bind_match),
    .bind_valid(bind_valid),
    .bind_handle(bind_handle),
    .dup_tag(dup_tag),
    .dup_hit(dup_hit),
    .job_valid(enc_job.valid),
    .job_ready(enc_job.ready),
    .job_handle(enc_job.handle),
    .post_valid(post.valid),
    .post_ready(post.ready),
    .post_handle(post.handle),
    .post_proc(post.proc),
    .post_new_data(post.new_data),
    .rel_valid(post.rel_valid),
    .rel_proc(post.rel_proc),
    .rd_req_valid(desc_rd.req_valid),
    .rd_req_ready(desc_rd.req_ready),
    .rd_req_addr(desc_rd.req_addr),
    .rd_req_beats(desc_rd.req_beats),
    .rd_req_handle(desc_rd.req_handle),
    .wr_req_valid(cpl_wr.req_valid),
    .wr_req_ready(cpl_wr.req_ready),
    .wr_req_addr(cpl_wr.req_addr),
    .wr_req_handle(cpl_wr.req_handle),
    .wr_data_valid(cpl_wr.data_valid),
    .wr_data_ready(cpl_wr.data_ready),
    .wr_data(cpl_wr.data),
    .wr_pending(csr.job_wr_pending),
    .rd_pending(csr.job_rd_pending),
    .busy(busy),
    .ended(ended),
    .killed(killed),
    .phase(u_job_table.phase_q),
    .hold(u_job_table.hold_q),
    .alloc_valid(alloc_valid),
    .alloc_handle(alloc_handle),
    .alloc_ring(alloc_ring),
    .issue_valid(issue_valid),
    .issue_ring(issue_ring),
    .fetch_pending(desc_rd.req_valid),
    .fetch_ring(u_desc_fetch.req_ring_q),
    .cpl_done_valid(cpl_done_valid),
    .cpl_done_handle(cpl_done_handle),
    .cpl_done_rings(ring_cpl_ok | ring_cpl_err),
    .end_queue_count(u_job_end.count_q),
    .post_timeout(post_timeout),
    .final_valid(final_valid),
    .final_outcome(final_outcome),
    .final_handle(final_handle),
    .final_tag(final_tag),
    .final_proc(final_proc),
    .posted(posted),
    .sweep_valid(sweep_valid),
    .sweep_handle(sweep_handle),
    .sweep_status(sweep_status),
    .aborting(ring_aborting),
    .ring_of(ring_of),
    .slot_aborting(u_job_table.ring_aborting_q),
    .check_parsed(u_desc_check.a_valid_q),
    .check_capture(u_desc_check.capture_q),
    .check_pop(u_desc_check.pop),
    .ring_jobs(ring_jobs),
    .ring_reserved(ring_reserved),
    .ring_settled(ring_settled),
    .reserved(u_job_table.reserved),
    .completable(completable)
);
