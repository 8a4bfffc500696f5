module hk_mutant26_formal
  import hk_pkg::*;
  import hk_jobq_pkg::*;
#(
    parameter  int SLOTS      = 2,
    parameter  int RINGS      = 2,
    localparam int SLOT_W     = $clog2(SLOTS),
    localparam int RING_SEL_W = $clog2(RINGS)
) (
    input logic clk,
    input logic alloc_valid,
    input logic [RING_SEL_W-1:0] alloc_ring,
    input logic final_valid,
    input logic [SLOT_W-1:0] final_handle,
    input outcome_e final_outcome,
    input proc_t final_proc,
    input logic bind_valid,
    input logic [SLOT_W-1:0] bind_handle,
    input logic dispatch_valid,
    input logic [SLOT_W-1:0] dispatch_handle,
    input logic enc_pop_valid,
    input logic [SLOT_W-1:0] enc_pop_handle,
    input logic post_pop_valid,
    input logic [SLOT_W-1:0] post_pop_handle,
    input logic [NUM_UNITS-1:0] evt_valid,
    input evt_kind_e evt_kind[NUM_UNITS],
    input logic [SLOT_W-1:0] evt_handle[NUM_UNITS],
    input logic [END_SOURCES-1:0] end_valid,
    input logic [SLOT_W-1:0] end_handle[END_SOURCES],
    input end_rec_t end_rec[END_SOURCES],
    input logic [RINGS-1:0] aborting,
    input logic [SLOTS-1:0] rd_pending,
    input logic [SLOTS-1:0] wr_pending,
    input logic [RINGS-1:0] cq_blocked,
    input logic [AXI_ADDR_W-1:0] cq_addr[RINGS],
    input logic [RINGS-1:0] cq_phase,
    input cpl_info_t info,
    input logic wr_req_ready,
    input logic wr_data_ready,
    input logic wr_done_valid,
    input logic [3:0] wr_done_tag,
    input logic wr_done_err
);

  // reset in the first cycle
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q;

  // validation ends a job only with an error status, as a_check_end_not_ok proves in hk_desc_check
  always_comb begin
    assume (!end_valid[END_CHECK] || end_rec[END_CHECK].status != ST_OK);
  end

  // a result with CRC_OK dropped where the status is not OK, where the two sides may differ
  function automatic end_rec_t seen_rec(input end_rec_t rec);
    seen_rec = rec;
    if (rec.status != ST_OK) begin
      seen_rec.crc_ok = 1'b0;
    end
  endfunction

  // Synthesis turns the staged CRC_OK of END_CHECK into a constant on each side, because its input
  // is one, so the two sides are compared without it from power-up.
  function automatic end_rec_t without_crc(input end_rec_t rec);
    without_crc = rec;
    without_crc.crc_ok = 1'b0;
  endfunction

  // the END_CHECK row of the end sources as the row's old and new text set it
  end_rec_t rec_gold  [END_SOURCES];
  end_rec_t rec_mutant[END_SOURCES];

  always_comb begin
    for (int i = 0; i < END_SOURCES; i++) begin
      rec_gold[i]   = end_rec[i];
      rec_mutant[i] = end_rec[i];
    end
    rec_gold[END_CHECK].crc_ok   = 1'b0;
    rec_mutant[END_CHECK].crc_ok = 1'b1;
  end

  // end order, job table and completion writer, once with each CRC_OK of a validation end
  logic     [      SLOTS-1:0] busy_gold;
  logic     [      SLOTS-1:0] ended_gold;
  logic     [      SLOTS-1:0] busy_mutant;
  logic     [      SLOTS-1:0] ended_mutant;
  logic     [END_SOURCES-1:0] effective_gold;
  logic     [END_SOURCES-1:0] effective_mutant;
  logic                       ordered_valid_gold;
  logic                       ordered_valid_mutant;
  logic     [     SLOT_W-1:0] ordered_handle_gold;
  logic     [     SLOT_W-1:0] ordered_handle_mutant;
  end_rec_t                   ordered_rec_gold;
  end_rec_t                   ordered_rec_mutant;
  logic     [         2047:0] seen_gold;
  logic     [         2047:0] seen_mutant;

  hk_job_end #(
      .SLOTS(SLOTS)
  ) u_end_gold (
      .clk(clk),
      .rst_n(rst_n),
      .src_valid(end_valid),
      .src_handle(end_handle),
      .src_rec(rec_gold),
      .busy(busy_gold),
      .ended(ended_gold),
      .effective(effective_gold),
      .ordered_valid(ordered_valid_gold),
      .ordered_handle(ordered_handle_gold),
      .ordered_rec(ordered_rec_gold)
  );

  hk_job_end #(
      .SLOTS(SLOTS)
  ) u_end_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .src_valid(end_valid),
      .src_handle(end_handle),
      .src_rec(rec_mutant),
      .busy(busy_mutant),
      .ended(ended_mutant),
      .effective(effective_mutant),
      .ordered_valid(ordered_valid_mutant),
      .ordered_handle(ordered_handle_mutant),
      .ordered_rec(ordered_rec_mutant)
  );

  hk_jobq_core #(
      .SLOTS(SLOTS),
      .RINGS(RINGS)
  ) u_gold (
      .*,
      .end_effective(effective_gold),
      .ordered_valid(ordered_valid_gold),
      .ordered_handle(ordered_handle_gold),
      .ordered_rec(ordered_rec_gold),
      .busy(busy_gold),
      .ended(ended_gold),
      .seen(seen_gold)
  );

  hk_jobq_core #(
      .SLOTS(SLOTS),
      .RINGS(RINGS)
  ) u_mutant (
      .*,
      .end_effective(effective_mutant),
      .ordered_valid(ordered_valid_mutant),
      .ordered_handle(ordered_handle_mutant),
      .ordered_rec(ordered_rec_mutant),
      .busy(busy_mutant),
      .ended(ended_mutant),
      .seen(seen_mutant)
  );

  localparam int BANKS = SLOTS < 8 ? SLOTS : 8;
  localparam int ROWS = SLOTS / BANKS;

  // both sides power up in the same state, then take the reset together
  always_comb begin
    if (first_q) begin
      assume (u_end_gold.entry_q == u_end_mutant.entry_q);
      assume (u_end_gold.head_q == u_end_mutant.head_q);
      assume (u_end_gold.tail_q == u_end_mutant.tail_q);
      assume (u_end_gold.count_q == u_end_mutant.count_q);
      assume (u_end_gold.ordered_valid_q == u_end_mutant.ordered_valid_q);
      assume (u_end_gold.ordered_q == u_end_mutant.ordered_q);
      assume (u_end_gold.staged_q == u_end_mutant.staged_q);
      assume (u_end_gold.staged_handle_q == u_end_mutant.staged_handle_q);
      for (int i = 0; i < END_SOURCES; i++) begin
        assume (without_crc(u_end_gold.staged_rec_q[i]) ==
                without_crc(u_end_mutant.staged_rec_q[i]));
      end
      assume (u_gold.u_job_table.busy_q == u_mutant.u_job_table.busy_q);
      assume (u_gold.u_job_table.ended_q == u_mutant.u_job_table.ended_q);
      assume (u_gold.u_job_table.kill_q == u_mutant.u_job_table.kill_q);
      assume (u_gold.u_job_table.cpl_done_q == u_mutant.u_job_table.cpl_done_q);
      assume (u_gold.u_job_table.enc_queued_q == u_mutant.u_job_table.enc_queued_q);
      assume (u_gold.u_job_table.post_queued_q == u_mutant.u_job_table.post_queued_q);
      assume (u_gold.u_job_table.proc_live_q == u_mutant.u_job_table.proc_live_q);
      assume (u_gold.u_job_table.phase_q == u_mutant.u_job_table.phase_q);
      assume (u_gold.u_job_table.hold_q == u_mutant.u_job_table.hold_q);
      assume (u_gold.u_job_table.ring_q == u_mutant.u_job_table.ring_q);
      assume (u_gold.u_job_table.proc_q == u_mutant.u_job_table.proc_q);
      assume (u_gold.u_job_table.rec_q == u_mutant.u_job_table.rec_q);
      assume (u_gold.u_job_table.ecc_q == u_mutant.u_job_table.ecc_q);
      assume (u_gold.u_job_table.ring_pending_q == u_mutant.u_job_table.ring_pending_q);
      assume (u_gold.u_job_table.reserved_counted_q == u_mutant.u_job_table.reserved_counted_q);
      assume (u_gold.u_job_table.ring_jobs_q == u_mutant.u_job_table.ring_jobs_q);
      assume (u_gold.u_job_table.ring_reserved_q == u_mutant.u_job_table.ring_reserved_q);
      assume (u_gold.u_job_table.ring_alloc_q == u_mutant.u_job_table.ring_alloc_q);
      assume (u_gold.u_job_table.ring_release_q == u_mutant.u_job_table.ring_release_q);
      assume (u_gold.u_job_table.error_valid_q == u_mutant.u_job_table.error_valid_q);
      assume (u_gold.u_job_table.error_handle_q == u_mutant.u_job_table.error_handle_q);
      assume (u_gold.u_job_table.ended_seen_q == u_mutant.u_job_table.ended_seen_q);
      assume (u_gold.u_job_table.corr_valid_q == u_mutant.u_job_table.corr_valid_q);
      assume (u_gold.u_job_table.corr_handle_q == u_mutant.u_job_table.corr_handle_q);
      assume (u_gold.u_job_table.ring_aborting_q == u_mutant.u_job_table.ring_aborting_q);
      assume (u_gold.u_cpl_writer.listed_q == u_mutant.u_cpl_writer.listed_q);
      assume (u_gold.u_cpl_writer.tail_q == u_mutant.u_cpl_writer.tail_q);
      assume (u_gold.u_cpl_writer.head_q == u_mutant.u_cpl_writer.head_q);
      assume (u_gold.u_cpl_writer.next_q == u_mutant.u_cpl_writer.next_q);
      assume (u_gold.u_cpl_writer.state_q == u_mutant.u_cpl_writer.state_q);
      assume (u_gold.u_cpl_writer.last_q == u_mutant.u_cpl_writer.last_q);
      assume (u_gold.u_cpl_writer.inflight_q == u_mutant.u_cpl_writer.inflight_q);
      assume (u_gold.u_cpl_writer.ring_q == u_mutant.u_cpl_writer.ring_q);
      assume (u_gold.u_cpl_writer.handle_q == u_mutant.u_cpl_writer.handle_q);
      assume (u_gold.u_cpl_writer.record_q == u_mutant.u_cpl_writer.record_q);
      assume (u_gold.u_cpl_writer.addr_q == u_mutant.u_cpl_writer.addr_q);
      assume (u_gold.u_cpl_writer.stat_q == u_mutant.u_cpl_writer.stat_q);
      assume (u_gold.u_cpl_writer.pass_q == u_mutant.u_cpl_writer.pass_q);
      assume (u_gold.u_cpl_writer.second_head_q == u_mutant.u_cpl_writer.second_head_q);
      assume (u_gold.u_cpl_writer.append_valid_q == u_mutant.u_cpl_writer.append_valid_q);
      assume (u_gold.u_cpl_writer.append_handle_q == u_mutant.u_cpl_writer.append_handle_q);
      assume (u_gold.u_cpl_writer.append_ring_q == u_mutant.u_cpl_writer.append_ring_q);
      assume (u_gold.u_cpl_writer.candidate_q == u_mutant.u_cpl_writer.candidate_q);
      assume (u_gold.u_cpl_writer.second_q == u_mutant.u_cpl_writer.second_q);
      assume (u_gold.u_cpl_writer.removed_q == u_mutant.u_cpl_writer.removed_q);
      assume (u_gold.u_cpl_writer.u_info_ram.g_flop.mem == u_mutant.u_cpl_writer.u_info_ram.g_flop.mem);
      assume (u_gold.u_cpl_writer.u_info_ram.g_flop.rdata_q == u_mutant.u_cpl_writer.u_info_ram.g_flop.rdata_q);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_same_busy : assert (busy_mutant == busy_gold);
      a_same_ended : assert (ended_mutant == ended_gold);
      a_same_outputs : assert (seen_mutant == seen_gold);
    end
  end

  // Induction strengthening, proved with the rest: the two sides differ only in the CRC_OK of a
  // result whose status is not OK, in the end queue and in the job table.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_same_end_head_q : assert (u_end_gold.head_q == u_end_mutant.head_q);
      a_same_end_tail_q : assert (u_end_gold.tail_q == u_end_mutant.tail_q);
      a_same_end_count_q : assert (u_end_gold.count_q == u_end_mutant.count_q);
      a_same_end_valid_q : assert (u_end_gold.ordered_valid_q == u_end_mutant.ordered_valid_q);
      a_same_end_staged_q : assert (u_end_gold.staged_q == u_end_mutant.staged_q);
      a_end_queue_shape :
      assert (SLOT_W'(u_end_gold.head_q + u_end_gold.count_q) == u_end_gold.tail_q);
      a_same_end_handle_q : assert (u_end_gold.ordered_q.handle == u_end_mutant.ordered_q.handle);
      a_same_end_rec_q :
      assert (!u_end_gold.ordered_valid_q
              || seen_rec(u_end_gold.ordered_q.rec) == seen_rec(u_end_mutant.ordered_q.rec));
      a_same_table_busy_q : assert (u_gold.u_job_table.busy_q == u_mutant.u_job_table.busy_q);
      a_same_table_ended_q : assert (u_gold.u_job_table.ended_q == u_mutant.u_job_table.ended_q);
      a_same_table_kill_q : assert (u_gold.u_job_table.kill_q == u_mutant.u_job_table.kill_q);
      a_same_table_cpl_done_q :
      assert (u_gold.u_job_table.cpl_done_q == u_mutant.u_job_table.cpl_done_q);
      a_same_table_enc_queued_q :
      assert (u_gold.u_job_table.enc_queued_q == u_mutant.u_job_table.enc_queued_q);
      a_same_table_post_queued_q :
      assert (u_gold.u_job_table.post_queued_q == u_mutant.u_job_table.post_queued_q);
      a_same_table_proc_live_q :
      assert (u_gold.u_job_table.proc_live_q == u_mutant.u_job_table.proc_live_q);
      a_same_table_phase_q : assert (u_gold.u_job_table.phase_q == u_mutant.u_job_table.phase_q);
      a_same_table_hold_q : assert (u_gold.u_job_table.hold_q == u_mutant.u_job_table.hold_q);
      a_same_table_ring_q : assert (u_gold.u_job_table.ring_q == u_mutant.u_job_table.ring_q);
      a_same_table_proc_q : assert (u_gold.u_job_table.proc_q == u_mutant.u_job_table.proc_q);
      a_same_table_ecc_q : assert (u_gold.u_job_table.ecc_q == u_mutant.u_job_table.ecc_q);
      a_same_table_ring_pending_q :
      assert (u_gold.u_job_table.ring_pending_q == u_mutant.u_job_table.ring_pending_q);
      a_same_table_reserved_counted_q :
      assert (u_gold.u_job_table.reserved_counted_q == u_mutant.u_job_table.reserved_counted_q);
      a_same_table_ring_jobs_q :
      assert (u_gold.u_job_table.ring_jobs_q == u_mutant.u_job_table.ring_jobs_q);
      a_same_table_ring_reserved_q :
      assert (u_gold.u_job_table.ring_reserved_q == u_mutant.u_job_table.ring_reserved_q);
      a_same_table_ring_alloc_q :
      assert (u_gold.u_job_table.ring_alloc_q == u_mutant.u_job_table.ring_alloc_q);
      a_same_table_ring_release_q :
      assert (u_gold.u_job_table.ring_release_q == u_mutant.u_job_table.ring_release_q);
      a_same_table_error_valid_q :
      assert (u_gold.u_job_table.error_valid_q == u_mutant.u_job_table.error_valid_q);
      a_same_table_error_handle_q :
      assert (u_gold.u_job_table.error_handle_q == u_mutant.u_job_table.error_handle_q);
      a_same_table_ended_seen_q :
      assert (u_gold.u_job_table.ended_seen_q == u_mutant.u_job_table.ended_seen_q);
      a_same_table_corr_valid_q :
      assert (u_gold.u_job_table.corr_valid_q == u_mutant.u_job_table.corr_valid_q);
      a_same_table_corr_handle_q :
      assert (u_gold.u_job_table.corr_handle_q == u_mutant.u_job_table.corr_handle_q);
      a_same_table_ring_aborting_q :
      assert (u_gold.u_job_table.ring_aborting_q == u_mutant.u_job_table.ring_aborting_q);
      a_same_writer_listed_q :
      assert (u_gold.u_cpl_writer.listed_q == u_mutant.u_cpl_writer.listed_q);
      a_same_writer_tail_q : assert (u_gold.u_cpl_writer.tail_q == u_mutant.u_cpl_writer.tail_q);
      a_same_writer_head_q : assert (u_gold.u_cpl_writer.head_q == u_mutant.u_cpl_writer.head_q);
      a_same_writer_next_q : assert (u_gold.u_cpl_writer.next_q == u_mutant.u_cpl_writer.next_q);
      a_same_writer_state_q : assert (u_gold.u_cpl_writer.state_q == u_mutant.u_cpl_writer.state_q);
      a_same_writer_last_q : assert (u_gold.u_cpl_writer.last_q == u_mutant.u_cpl_writer.last_q);
      a_same_writer_inflight_q :
      assert (u_gold.u_cpl_writer.inflight_q == u_mutant.u_cpl_writer.inflight_q);
      a_same_writer_ring_q : assert (u_gold.u_cpl_writer.ring_q == u_mutant.u_cpl_writer.ring_q);
      a_same_writer_handle_q :
      assert (u_gold.u_cpl_writer.handle_q == u_mutant.u_cpl_writer.handle_q);
      a_same_writer_record_q :
      assert (u_gold.u_cpl_writer.record_q == u_mutant.u_cpl_writer.record_q);
      a_same_writer_addr_q : assert (u_gold.u_cpl_writer.addr_q == u_mutant.u_cpl_writer.addr_q);
      a_same_writer_stat_q : assert (u_gold.u_cpl_writer.stat_q == u_mutant.u_cpl_writer.stat_q);
      a_same_writer_pass_q : assert (u_gold.u_cpl_writer.pass_q == u_mutant.u_cpl_writer.pass_q);
      a_same_writer_second_head_q :
      assert (u_gold.u_cpl_writer.second_head_q == u_mutant.u_cpl_writer.second_head_q);
      a_same_writer_append_valid_q :
      assert (u_gold.u_cpl_writer.append_valid_q == u_mutant.u_cpl_writer.append_valid_q);
      a_same_writer_append_handle_q :
      assert (u_gold.u_cpl_writer.append_handle_q == u_mutant.u_cpl_writer.append_handle_q);
      a_same_writer_append_ring_q :
      assert (u_gold.u_cpl_writer.append_ring_q == u_mutant.u_cpl_writer.append_ring_q);
      a_same_writer_candidate_q :
      assert (u_gold.u_cpl_writer.candidate_q == u_mutant.u_cpl_writer.candidate_q);
      a_same_writer_second_q :
      assert (u_gold.u_cpl_writer.second_q == u_mutant.u_cpl_writer.second_q);
      a_same_writer_removed_q :
      assert (u_gold.u_cpl_writer.removed_q == u_mutant.u_cpl_writer.removed_q);
      a_same_info :
      assert (u_gold.u_cpl_writer.u_info_ram.g_flop.mem == u_mutant.u_cpl_writer.u_info_ram.g_flop.mem);
      a_same_info_read :
      assert (u_gold.u_cpl_writer.u_info_ram.g_flop.rdata_q == u_mutant.u_cpl_writer.u_info_ram.g_flop.rdata_q);
    end
  end

  // the staged end of a source, which the two sides register from their own records
  for (genvar i = 0; i < END_SOURCES; i++) begin : g_source
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_staged_handle :
        assert (!u_end_gold.staged_q[i]
            || u_end_gold.staged_handle_q[i] == u_end_mutant.staged_handle_q[i]);
        a_staged_unseen :
        assert (!u_end_gold.staged_q[i] || seen_rec(
            u_end_gold.staged_rec_q[i]
        ) == seen_rec(
            u_end_mutant.staged_rec_q[i]
        ));
      end
    end
  end

  for (genvar h = 0; h < SLOTS; h++) begin : g_slot
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_result_unseen :
        assert (seen_rec(u_gold.u_job_table.rec_q[h]) == seen_rec(u_mutant.u_job_table.rec_q[h]));
      end
    end
  end

  // The records are compared in the entries that the queue holds. The power-up ends staged in
  // the reset cycle can write any entry, which the queue then no longer holds.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      localparam logic [SLOT_W-1:0] ENTRY = SLOT_W'(r * BANKS + b);

      logic held;
      assign held = int'(SLOT_W'(ENTRY - u_end_gold.head_q)) < int'(u_end_gold.count_q);

      always_ff @(posedge clk) begin
        if (rst_n) begin
          a_entry_handle :
          assert (u_end_gold.entry_q[b][r].handle == u_end_mutant.entry_q[b][r].handle);
          a_entry_unseen :
          assert (!held || seen_rec(
              u_end_gold.entry_q[b][r].rec
          ) == seen_rec(
              u_end_mutant.entry_q[b][r].rec
          ));
        end
      end
    end
  end

  // a validation end is written as a record
  logic check_ended_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_ended_q <= 1'b0;
    end else if (effective_gold[END_CHECK]) begin
      check_ended_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_check_record : cover (check_ended_q && u_gold.u_cpl_writer.wr_data_valid);
    end
  end

endmodule
