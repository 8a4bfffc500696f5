module hk_demap_chk
  import hk_pkg::*;
#(
    parameter int LLR_W = 6,
    parameter int QUEUE_DEPTH = 16,
    parameter int DELTA_W = 27,
    localparam int OCC_W = $clog2(QUEUE_DEPTH + 1),
    localparam int STAGES = 14
) (
    input logic clk,
    input logic rst_n,

    // ports
    input logic                                s_axis_tvalid,
    input logic                                s_axis_tready,
    input logic                                s_axis_tuser,
    input logic                                lookup_valid,
    input logic                                lookup_ready,
    input tag_t                                lookup_tag,
    input logic                                lookup_rsp_valid,
    input logic                                lookup_rsp_hit,
    input logic                                dropped,
    input logic                                ctx_req_valid,
    input logic                                ctx_req_ready,
    input handle_t                             ctx_req_handle,
    input logic                                ctx_rsp_valid,
    input logic                                bind_req_valid,
    input logic                                bind_req_ready,
    input handle_t                             bind_req_handle,
    input logic                                bind_ack_valid,
    input handle_t                             bind_ack_handle,
    input logic                                bind_ack_dropped,
    input logic                                llr_valid,
    input logic                                llr_ready,
    input handle_t                             llr_handle,
    input logic     [SB_SLOT_W-1:0]            llr_slot,
    input logic     [          2:0]            llr_count,
    input logic     [          3:0][LLR_W-1:0] llr_llr,
    input logic                                llr_last,
    input logic                                evt_valid,
    input logic                                evt_ready,
    input job_evt_t                            evt,
    input logic     [JOB_SLOTS-1:0]            kill,

    // internal state
    input logic    [        2:0] burst_q,
    input logic    [        2:0] hold_q,
    input handle_t               handle_q,
    input logic                  bind_owed_q,
    input logic    [  OCC_W-1:0] occupancy_q,
    input logic    [  OCC_W-1:0] queue_count_q,
    input logic    [ STAGES-1:0] valid_q,
    input logic    [DELTA_W-1:0] delta_0,
    input logic    [DELTA_W-1:0] delta_1,
    input logic    [DELTA_W-1:0] delta_2,
    input logic    [DELTA_W-1:0] delta_3
);

  // states, in the order of hk_demap
  localparam logic [2:0] BURST_IDLE = 3'd0;
  localparam logic [2:0] BURST_RESPONSE = 3'd2;
  localparam logic [2:0] BURST_RUN = 3'd6;
  localparam logic [2:0] BURST_DRAIN = 3'd7;
  localparam logic [2:0] HOLD_FREE = 3'd0;
  localparam logic [2:0] HOLD_ACTIVE = 3'd1;

  // a kill of the held job is released within this many cycles once no slot request is owed
  localparam int RELEASE_LIMIT = 2;

  localparam logic [LLR_W-1:0] LLR_MOST_NEGATIVE = {1'b1, {(LLR_W - 1) {1'b0}}};

  logic lookup_pending_q;
  logic ctx_pending_q;
  logic request_owed_q;
  logic request_open_q;
  handle_t request_handle_q;
  int kill_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_pending_q <= 1'b0;
      ctx_pending_q <= 1'b0;
      request_owed_q <= 1'b0;
      request_open_q <= 1'b0;
      kill_age_q <= 0;
    end else begin
      if (bind_req_valid && bind_req_ready) request_handle_q <= bind_req_handle;
      if (lookup_valid && lookup_ready) begin
        lookup_pending_q <= 1'b1;
      end else if (lookup_rsp_valid) begin
        lookup_pending_q <= 1'b0;
      end
      if (ctx_req_valid && ctx_req_ready) begin
        ctx_pending_q <= 1'b1;
      end else if (ctx_rsp_valid) begin
        ctx_pending_q <= 1'b0;
      end
      if (burst_q == BURST_RESPONSE && lookup_rsp_valid && lookup_rsp_hit) begin
        request_owed_q <= 1'b1;
      end else if (bind_req_valid && bind_req_ready) begin
        request_owed_q <= 1'b0;
      end
      if (bind_req_valid && bind_req_ready) begin
        request_open_q <= 1'b1;
      end else if (bind_ack_valid) begin
        request_open_q <= 1'b0;
      end
      if (hold_q != HOLD_FREE && kill[handle_q] && !bind_owed_q && !(evt_valid && evt_ready)) begin
        kill_age_q <= kill_age_q + 1;
      end else begin
        kill_age_q <= 0;
      end
    end
  end

  // nothing is offered or taken in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready && !lookup_valid && !ctx_req_valid
      && !bind_req_valid && !llr_valid && !evt_valid);

  // symbol stream
  a_accept_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tready |-> burst_q inside {BURST_IDLE, BURST_RUN, BURST_DRAIN});

  a_header_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && s_axis_tready && burst_q == BURST_IDLE |-> hold_q == HOLD_FREE);

  // a drop follows a first beat without tuser or a lookup miss
  a_dropped_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_q == BURST_IDLE && s_axis_tvalid && s_axis_tready && !s_axis_tuser
      || burst_q == BURST_RESPONSE && lookup_rsp_valid && !lookup_rsp_hit |=> dropped);

  a_dropped_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(burst_q == BURST_IDLE && s_axis_tvalid && s_axis_tready && !s_axis_tuser)
      && !(burst_q == BURST_RESPONSE && lookup_rsp_valid && !lookup_rsp_hit) |=> !dropped);

  // tag lookup, one at a time
  a_lookup_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && !lookup_ready |=> lookup_valid && $stable(
      lookup_tag
  ));

  a_lookup_single :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_pending_q |-> !lookup_valid);

  a_lookup_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp_valid |-> lookup_pending_q);

  // context reads
  a_ctx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_req_valid && !ctx_req_ready |=> ctx_req_valid && $stable(
      ctx_req_handle
  ));

  a_ctx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_req_valid |-> ctx_req_handle == handle_q && hold_q != HOLD_FREE);

  a_ctx_single :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_pending_q |-> !ctx_req_valid);

  a_ctx_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_rsp_valid |-> ctx_pending_q);

  // slot requests
  a_bind_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_req_valid && !bind_req_ready |=> bind_req_valid && $stable(
      bind_req_handle
  ));

  a_bind_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_req_valid |-> bind_req_handle == handle_q && hold_q != HOLD_FREE && request_owed_q);

  // every request taken gets exactly one answer, with its handle, before the next is taken
  a_answer_before_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_req_valid && bind_req_ready |-> !request_open_q);

  a_answer_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_ack_valid |-> request_open_q && bind_ack_handle == request_handle_q);

  // a dropped request never leads to the symbol run
  a_drop_no_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_ack_valid && bind_ack_dropped |=> burst_q != BURST_RUN);

  // a job bound at the lookup is let go only after its slot request has been taken and answered
  a_request_before_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_q != HOLD_FREE |=> hold_q != HOLD_FREE || !request_owed_q && !request_open_q);

  a_request_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_owed_q || request_open_q |-> bind_owed_q);

  // LLR stream
  a_llr_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_valid |-> !kill[llr_handle] && llr_handle == handle_q && hold_q != HOLD_FREE);

  a_llr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_valid && !llr_ready |=> (llr_valid && $stable(
      llr_handle
  ) && $stable(
      llr_slot
  ) && $stable(
      llr_count
  ) && $stable(
      llr_llr
  ) && $stable(
      llr_last
  )) || kill[$past(
      llr_handle
  )]);

  a_llr_count :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid |-> llr_count inside {3'd2, 3'd3, 3'd4});

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    a_llr_symmetric :
    assert property (@(posedge clk) disable iff (!rst_n)
        llr_valid && 3'(lane) < llr_count |-> llr_llr[lane] != LLR_MOST_NEGATIVE);

    a_llr_unused_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        llr_valid && 3'(lane) >= llr_count |-> llr_llr[lane] == '0);
  end

  // job events
  a_evt_ready :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> evt_ready);

  a_evt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && !evt_ready |=> evt_valid && ($stable(
      evt
  ) || kill[evt.handle]));

  a_evt_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid |-> evt.kind inside {EVT_PASS, EVT_ERROR, EVT_RELEASED});

  a_evt_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && evt.kind == EVT_ERROR |-> evt.status == ST_BURST_LEN);

  a_evt_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && kill[evt.handle] |-> evt.kind == EVT_RELEASED);

  a_evt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid |-> hold_q != HOLD_FREE && evt.handle == handle_q);

  a_release_bound :
  assert property (@(posedge clk) disable iff (!rst_n) kill_age_q <= RELEASE_LIMIT);

  // credits cover the pipeline and the queue
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(occupancy_q) <= QUEUE_DEPTH);

  a_queue_counted :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count_q) + 32'($countones(
      valid_q
  )) <= 32'(occupancy_q));

  a_pipeline_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q != '0 || queue_count_q != '0 |-> hold_q != HOLD_FREE);

  // the squared-distance bound keeps every delta below 2^(DELTA_W - 1)
  a_delta_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[8] |-> !delta_0[DELTA_W-1] && !delta_1[DELTA_W-1] && !delta_2[DELTA_W-1]
      && !delta_3[DELTA_W-1]);

endmodule

bind hk_demap hk_demap_chk #(
    .LLR_W(LLR_W),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_hk_demap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tuser(s_axis_tuser),
    .lookup_valid(tag.lookup_valid),
    .lookup_ready(tag.lookup_ready),
    .lookup_tag(tag.lookup_tag),
    .lookup_rsp_valid(tag.rsp_valid),
    .lookup_rsp_hit(tag.rsp_hit),
    .dropped(tag.dropped),
    .ctx_req_valid(ctx.req_valid),
    .ctx_req_ready(ctx.req_ready),
    .ctx_req_handle(ctx.req_handle),
    .ctx_rsp_valid(ctx.rsp_valid),
    .bind_req_valid(binding.req_valid),
    .bind_req_ready(binding.req_ready),
    .bind_req_handle(binding.req_handle),
    .bind_ack_valid(binding.ack_valid),
    .bind_ack_handle(binding.ack_handle),
    .bind_ack_dropped(binding.ack_dropped),
    .llr_valid(llr.valid),
    .llr_ready(llr.ready),
    .llr_handle(llr.handle),
    .llr_slot(llr.slot),
    .llr_count(llr.count),
    .llr_llr(llr.llr),
    .llr_last(llr.last),
    .evt_valid(evt.valid),
    .evt_ready(evt.ready),
    .evt(evt.evt),
    .kill(kill.kill),
    .burst_q(burst_q),
    .hold_q(hold_q),
    .handle_q(handle_q),
    .bind_owed_q(bind_owed_q),
    .occupancy_q(u_llr.occupancy_q),
    .queue_count_q(u_llr.u_queue.count_q),
    .valid_q(u_llr.valid_q),
    .delta_0(u_llr.delta_q[0]),
    .delta_1(u_llr.delta_q[1]),
    .delta_2(u_llr.delta_q[2]),
    .delta_3(u_llr.delta_q[3])
);
