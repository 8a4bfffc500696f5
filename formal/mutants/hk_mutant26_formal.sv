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
    input status_e end_status[END_SOURCES],
    input logic [DETAIL_W-1:0] end_detail[END_SOURCES],
    input logic end_crc_ok[END_SOURCES],
    input logic end_nonconv[END_SOURCES],
    input logic [ITER_W-1:0] end_half_iters[END_SOURCES],
    input logic abort_kill_valid,
    input logic [SLOT_W-1:0] abort_kill_handle,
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
    assume (!end_valid[END_CHECK] || end_status[END_CHECK] != ST_OK);
  end

  // end order, shared by both sides while their slot states agree
  logic [      SLOTS-1:0] busy_gold;
  logic [      SLOTS-1:0] ended_gold;
  logic [      SLOTS-1:0] busy_mutant;
  logic [      SLOTS-1:0] ended_mutant;
  logic [END_SOURCES-1:0] end_effective;
  logic                   ordered_valid;
  logic [     SLOT_W-1:0] ordered_handle;
  logic [         2047:0] seen_gold;
  logic [         2047:0] seen_mutant;

  hk_job_end #(
      .SLOTS(SLOTS)
  ) u_job_end (
      .clk(clk),
      .rst_n(rst_n),
      .src_valid(end_valid),
      .src_handle(end_handle),
      .busy(busy_gold),
      .ended(ended_gold),
      .effective(end_effective),
      .ordered_valid(ordered_valid),
      .ordered_handle(ordered_handle)
  );

  // the END_CHECK row of the end sources as the row's old and new text set it
  logic crc_ok_gold  [END_SOURCES];
  logic crc_ok_mutant[END_SOURCES];

  always_comb begin
    for (int i = 0; i < END_SOURCES; i++) begin
      crc_ok_gold[i]   = i == END_CHECK ? 1'b0 : end_crc_ok[i];
      crc_ok_mutant[i] = i == END_CHECK ? 1'b1 : end_crc_ok[i];
    end
  end

  // job table and completion writer, once with each CRC_OK of a validation end
  hk_jobq_core #(
      .SLOTS(SLOTS),
      .RINGS(RINGS)
  ) u_gold (
      .*,
      .end_crc_ok(crc_ok_gold),
      .busy(busy_gold),
      .ended(ended_gold),
      .seen(seen_gold)
  );

  hk_jobq_core #(
      .SLOTS(SLOTS),
      .RINGS(RINGS)
  ) u_mutant (
      .*,
      .end_crc_ok(crc_ok_mutant),
      .busy(busy_mutant),
      .ended(ended_mutant),
      .seen(seen_mutant)
  );

  // both sides power up in the same state, then take the reset together
  always_comb begin
    if (first_q) begin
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
      assume (u_gold.u_job_table.status_q == u_mutant.u_job_table.status_q);
      assume (u_gold.u_job_table.detail_q == u_mutant.u_job_table.detail_q);
      assume (u_gold.u_job_table.crc_ok_q == u_mutant.u_job_table.crc_ok_q);
      assume (u_gold.u_job_table.nonconv_q == u_mutant.u_job_table.nonconv_q);
      assume (u_gold.u_job_table.half_iters_q == u_mutant.u_job_table.half_iters_q);
      assume (u_gold.u_job_table.ecc_q == u_mutant.u_job_table.ecc_q);
      assume (u_gold.u_job_table.ring_jobs_q == u_mutant.u_job_table.ring_jobs_q);
      assume (u_gold.u_job_table.ring_reserved_q == u_mutant.u_job_table.ring_reserved_q);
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

  // Induction strengthening, proved with the rest: the two sides differ only in the stored
  // CRC_OK of a slot whose status is not OK.
  always_ff @(posedge clk) begin
    if (rst_n) begin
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
      a_same_table_status_q : assert (u_gold.u_job_table.status_q == u_mutant.u_job_table.status_q);
      a_same_table_detail_q : assert (u_gold.u_job_table.detail_q == u_mutant.u_job_table.detail_q);
      a_same_table_nonconv_q :
      assert (u_gold.u_job_table.nonconv_q == u_mutant.u_job_table.nonconv_q);
      a_same_table_half_iters_q :
      assert (u_gold.u_job_table.half_iters_q == u_mutant.u_job_table.half_iters_q);
      a_same_table_ecc_q : assert (u_gold.u_job_table.ecc_q == u_mutant.u_job_table.ecc_q);
      a_same_table_ring_jobs_q :
      assert (u_gold.u_job_table.ring_jobs_q == u_mutant.u_job_table.ring_jobs_q);
      a_same_table_ring_reserved_q :
      assert (u_gold.u_job_table.ring_reserved_q == u_mutant.u_job_table.ring_reserved_q);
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
      a_same_info :
      assert (u_gold.u_cpl_writer.u_info_ram.g_flop.mem == u_mutant.u_cpl_writer.u_info_ram.g_flop.mem);
      a_same_info_read :
      assert (u_gold.u_cpl_writer.u_info_ram.g_flop.rdata_q == u_mutant.u_cpl_writer.u_info_ram.g_flop.rdata_q);
    end
  end

  for (genvar h = 0; h < SLOTS; h++) begin : g_slot
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_crc_ok_unseen :
        assert (u_gold.u_job_table.crc_ok_q[h] == u_mutant.u_job_table.crc_ok_q[h]
            || u_gold.u_job_table.status_q[h] != ST_OK);
      end
    end
  end

  // a validation end is written as a record
  logic check_ended_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_ended_q <= 1'b0;
    end else if (end_effective[END_CHECK]) begin
      check_ended_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_check_record : cover (check_ended_q && u_gold.u_cpl_writer.wr_data_valid);
    end
  end

endmodule
