module hk_mutant26_check_formal
  import hk_pkg::*;
  import hk_jobq_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         done_valid,
    input fetch_done_t                  done_entry,
    input logic        [AXI_DATA_W-1:0] stage_data,
    input logic        [ JOB_SLOTS-1:0] ended,
    input logic                         dup_hit,
    input logic                         proc_hit
);

  logic                               done_ready;
  logic                               stage_read;
  logic      [FETCH_BUF_W+BEAT_W-1:0] stage_addr;
  logic                               buffer_release;
  logic      [       FETCH_BUF_W-1:0] buffer_released;
  logic                               ctx_write_valid;
  handle_t                            ctx_write_handle;
  job_ctx_t                           ctx_write;
  tag_t                               dup_tag;
  proc_t                              check_proc;
  logic                               final_valid;
  handle_t                            final_handle;
  outcome_e                           final_outcome;
  tag_t                               final_tag;
  proc_t                              final_proc;
  logic                               final_new_data;
  logic                               end_valid;
  status_e                            end_status;
  logic      [          DETAIL_W-1:0] end_detail;
  logic                               info_valid;
  cpl_info_t                          info;

  hk_desc_check u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_entry(done_entry),
      .stage_read(stage_read),
      .stage_addr(stage_addr),
      .stage_data(stage_data),
      .buffer_release(buffer_release),
      .buffer_released(buffer_released),
      .ctx_write_valid(ctx_write_valid),
      .ctx_write_handle(ctx_write_handle),
      .ctx_write(ctx_write),
      .ended(ended),
      .dup_tag(dup_tag),
      .dup_hit(dup_hit),
      .check_proc(check_proc),
      .proc_hit(proc_hit),
      .final_valid(final_valid),
      .final_handle(final_handle),
      .final_outcome(final_outcome),
      .final_tag(final_tag),
      .final_proc(final_proc),
      .final_new_data(final_new_data),
      .end_valid(end_valid),
      .end_status(end_status),
      .end_detail(end_detail),
      .info_valid(info_valid),
      .info(info)
  );

  // a job that validation ends never ends with status OK, from any state
  always_comb begin
    a_check_end_not_ok : assert (!end_valid || end_status != ST_OK);
  end

  always_ff @(posedge clk) begin
    c_check_end : cover (end_valid);
  end

endmodule
