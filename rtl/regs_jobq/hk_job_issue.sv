module hk_job_issue
  import hk_pkg::*;
  import hk_jobq_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic     [JOB_SLOTS-1:0] posted,
    input  logic     [JOB_SLOTS-1:0] queued,
    input  logic     [JOB_SLOTS-1:0] kill,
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
    proc_t proc;
    logic  new_data;
  } notice_t;

  notice_t notice_q[JOB_SLOTS];
  notice_t notice;

  // A killed job leaves either list wherever it stands, so it never waits for a busy unit to
  // take the job ahead of it. An offer of a killed job ends in the first cycle of the kill.
  hk_job_list #(
      .SLOTS(JOB_SLOTS)
  ) u_enc_list (
      .clk(clk),
      .rst_n(rst_n),
      .live(queued),
      .kill(kill),
      .push_valid(final_valid && final_outcome == OUTCOME_QUEUE),
      .push_handle(final_handle),
      .head_valid(job_valid),
      .head_ready(job_ready),
      .head_handle(job_handle),
      .leave_valid(enc_pop_valid),
      .leave_handle(enc_pop_handle)
  );

  assign dispatch_valid = job_valid && job_ready;

  // A notice of a job that bound before the soft buffer took it stays offered, and one that
  // bound before it was offered is dropped.
  hk_job_list #(
      .SLOTS(JOB_SLOTS)
  ) u_post_list (
      .clk(clk),
      .rst_n(rst_n),
      .live(posted),
      .kill(kill),
      .push_valid(final_valid && final_outcome == OUTCOME_POST),
      .push_handle(final_handle),
      .head_valid(post_valid),
      .head_ready(post_ready),
      .head_handle(post_handle),
      .leave_valid(post_pop_valid),
      .leave_handle(post_pop_handle)
  );

  // notice fields by slot, since a slot is listed at most once
  always_ff @(posedge clk) begin
    for (int h = 0; h < JOB_SLOTS; h++) begin
      if (final_valid && final_outcome == OUTCOME_POST && final_handle == HANDLE_W'(h)) begin
        notice_q[h].proc <= final_proc;
        notice_q[h].new_data <= final_new_data;
      end
    end
  end

  assign notice = notice_q[post_handle];
  assign post_proc = notice.proc;
  assign post_new_data = notice.new_data;

endmodule
