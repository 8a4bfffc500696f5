module hk_job_issue
  import hk_pkg::*;
  import hk_jobq_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic     [JOB_SLOTS-1:0] posted,
    input  logic     [JOB_SLOTS-1:0] queued,
    // validated jobs
    input  logic                     final_valid,
    input  handle_t                  final_handle,
    input  outcome_e                 final_outcome,
    input  proc_t                    final_proc,
    input  logic                     final_new_data,
    // encode jobs to the encoder, in fetch order
    output logic                     job_valid,
    input  logic                     job_ready,
    output handle_t                  job_handle,
    output logic                     dispatch_valid,
    output logic                     enc_pop_valid,
    output handle_t                  enc_pop_handle,
    // posting notices to the soft buffer
    output logic                     post_valid,
    input  logic                     post_ready,
    output handle_t                  post_handle,
    output proc_t                    post_proc,
    output logic                     post_new_data,
    output logic                     post_pop_valid,
    output handle_t                  post_pop_handle
);

  typedef struct packed {
    handle_t handle;
    proc_t   proc;
    logic    new_data;
  } notice_t;

  localparam int COUNT_W = $clog2(JOB_SLOTS + 1);

  logic                  enc_head_valid;
  handle_t               enc_head;
  logic                  enc_pop;
  logic                  enc_presenting_q;
  logic                  notice_head_valid;
  notice_t               notice_head;
  notice_t               notice_push;
  logic                  notice_pop;
  logic                  notice_presenting_q;
  logic                  unused_enc_ready;
  logic                  unused_notice_ready;
  logic    [COUNT_W-1:0] unused_enc_count;
  logic    [COUNT_W-1:0] unused_notice_count;

  // a slot is queued at most once, so neither queue can overflow
  hk_fifo #(
      .WIDTH(HANDLE_W),
      .DEPTH(JOB_SLOTS)
  ) u_enc_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(final_valid && final_outcome == OUTCOME_QUEUE),
      .in_ready(unused_enc_ready),
      .in_data(final_handle),
      .out_valid(enc_head_valid),
      .out_ready(enc_pop),
      .out_data(enc_head),
      .count(unused_enc_count)
  );

  // a killed job is skipped unless it was already offered
  assign job_valid = enc_head_valid && (queued[enc_head] || enc_presenting_q);
  assign job_handle = enc_head;
  assign dispatch_valid = job_valid && job_ready;
  assign enc_pop = dispatch_valid || (enc_head_valid && !job_valid);
  assign enc_pop_valid = enc_pop;
  assign enc_pop_handle = enc_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enc_presenting_q <= 1'b0;
      notice_presenting_q <= 1'b0;
    end else begin
      enc_presenting_q <= job_valid && !job_ready;
      notice_presenting_q <= post_valid && !post_ready;
    end
  end

  assign notice_push.handle = final_handle;
  assign notice_push.proc = final_proc;
  assign notice_push.new_data = final_new_data;

  hk_fifo #(
      .WIDTH($bits(notice_t)),
      .DEPTH(JOB_SLOTS)
  ) u_notice_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(final_valid && final_outcome == OUTCOME_POST),
      .in_ready(unused_notice_ready),
      .in_data(notice_push),
      .out_valid(notice_head_valid),
      .out_ready(notice_pop),
      .out_data(notice_head),
      .count(unused_notice_count)
  );

  // a notice of a job that is no longer posted is dropped
  assign post_valid = notice_head_valid && (posted[notice_head.handle] || notice_presenting_q);
  assign post_handle = notice_head.handle;
  assign post_proc = notice_head.proc;
  assign post_new_data = notice_head.new_data;
  assign notice_pop = (post_valid && post_ready) || (notice_head_valid && !post_valid);
  assign post_pop_valid = notice_pop;
  assign post_pop_handle = notice_head.handle;

endmodule
