module hk_crc_out_chk #(
    parameter int BYTE_W = 10
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic             [ hk_pkg::JOB_SLOTS-1:0] kill,
    // lanes
    input logic                                      chk_valid,
    input logic                                      chk_ready,
    input logic                                      chk_rd_en,
    input logic             [            BYTE_W-1:0] chk_rd_addr,
    input logic                                      chk_done,
    input logic                                      out_valid,
    input logic                                      out_ready,
    input hk_pkg::handle_t                           out_handle,
    input logic                                      out_rd_en,
    input logic                                      out_release,
    // events
    input logic                                      evt_valid,
    input logic                                      evt_ready,
    input hk_pkg::job_evt_t                          evt,
    // context
    input logic                                      ctx_req_valid,
    input logic                                      ctx_req_ready,
    input hk_pkg::handle_t                           ctx_req_handle,
    input logic                                      ctx_rsp_valid,
    // dma writes
    input logic                                      req_valid,
    input logic                                      req_ready,
    input hk_pkg::handle_t                           req_handle,
    input logic             [ hk_pkg::DMA_LEN_W-1:0] req_beats,
    input logic             [hk_pkg::AXI_ADDR_W-1:0] req_addr,
    input logic                                      data_valid,
    input logic                                      data_ready,
    input logic             [hk_pkg::AXI_DATA_W-1:0] data,
    input logic             [hk_pkg::AXI_STRB_W-1:0] data_strb,
    input logic                                      data_last,
    // packer internals
    input logic                                      beat_push,
    input logic                                      beat_room
);

  import hk_pkg::*;

  localparam int RELEASE_BOUND = 200;

  logic                 check_busy_q;
  logic                 check_read_q;
  logic [   BYTE_W-1:0] check_addr_q;
  int                   unreleased_q;
  int                   ctx_open_q;
  logic [JOB_SLOTS-1:0] held_q;
  int                   kill_age_q   [JOB_SLOTS];
  logic                 writing_q;
  int                   beats_left_q;
  logic                 take;
  logic                 event_final;

  assign take = out_valid && out_ready;
  assign event_final = evt_valid && (evt.kind == EVT_DONE || evt.kind == EVT_RELEASED);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_busy_q <= 1'b0;
      check_read_q <= 1'b0;
      check_addr_q <= '0;
      unreleased_q <= 0;
      ctx_open_q <= 0;
      writing_q <= 1'b0;
      beats_left_q <= 0;
    end else begin
      if (chk_valid && chk_ready) begin
        check_busy_q <= 1'b1;
      end else if (chk_done) begin
        check_busy_q <= 1'b0;
      end
      if (chk_valid && chk_ready) begin
        check_read_q <= 1'b0;
      end else if (chk_rd_en) begin
        check_read_q <= 1'b1;
        check_addr_q <= chk_rd_addr;
      end
      unreleased_q <= unreleased_q + int'(take) - int'(out_release);
      ctx_open_q   <= ctx_open_q + int'(ctx_req_valid && ctx_req_ready) - int'(ctx_rsp_valid);
      if (req_valid && req_ready) begin
        writing_q <= 1'b1;
        beats_left_q <= int'(req_beats);
      end else if (data_valid && data_ready) begin
        beats_left_q <= beats_left_q - 1;
        if (data_last) begin
          writing_q <= 1'b0;
        end
      end
    end
  end

  // jobs held and the time since their kill
  for (genvar h = 0; h < JOB_SLOTS; h++) begin : g_handle
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_q[h] <= 1'b0;
        kill_age_q[h] <= 0;
      end else begin
        if (evt_valid && evt.kind == EVT_TAKE && evt.handle == handle_t'(h)) begin
          held_q[h] <= 1'b1;
        end else if (event_final && evt.handle == handle_t'(h)) begin
          held_q[h] <= 1'b0;
        end
        kill_age_q[h] <= held_q[h] && kill[h] ? kill_age_q[h] + 1 : 0;
      end
    end

    a_released_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) kill_age_q[h] <= RELEASE_BOUND);
  end

  // events
  a_event_ready :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> evt_ready);

  a_take_in_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && evt.kind == EVT_TAKE |-> take && evt.handle == out_handle);

  a_handshake_takes :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> evt_valid && evt.kind == EVT_TAKE);

  a_events_for_held_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && evt.kind != EVT_TAKE |-> held_q[evt.handle]);

  a_only_released_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && evt.kind != EVT_TAKE && evt.kind != EVT_RELEASED |-> !kill[evt.handle]);

  a_released_only_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && evt.kind == EVT_RELEASED |-> kill[evt.handle]);

  a_known_kinds :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid |-> evt.kind inside {EVT_TAKE, EVT_DONE, EVT_ERROR, EVT_RELEASED});

  // buffers
  a_one_check :
  assert property (@(posedge clk) disable iff (!rst_n) chk_done |-> check_busy_q);

  a_check_reads_in_check :
  assert property (@(posedge clk) disable iff (!rst_n) chk_rd_en |-> check_busy_q);

  a_check_reads_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_rd_en && check_read_q |-> chk_rd_addr == check_addr_q + 1'b1);

  a_one_release_per_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) unreleased_q >= 0 && unreleased_q <= 1);

  a_reads_before_release :
  assert property (@(posedge clk) disable iff (!rst_n) out_rd_en |-> unreleased_q == 1);

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !chk_ready && !out_ready);

  // context
  a_response_asked :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_rsp_valid |-> ctx_open_q > 0);

  a_context_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_req_valid && !ctx_req_ready |=> ctx_req_valid && $stable(
      ctx_req_handle
  ));

  // dma writes: a request, then exactly its beats
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_handle
  ) && $stable(
      req_addr
  ) && $stable(
      req_beats
  ) || kill[$past(
      req_handle
  )]);

  a_no_request_when_killed :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !kill[req_handle]);

  a_request_between_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !writing_q);

  a_request_size :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_beats != '0);

  a_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_addr[3:0] == '0);

  a_data_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> writing_q);

  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_valid && writing_q |-> data_last == (beats_left_q == 1));

  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_valid && !data_ready |=> data_valid && $stable(
      data
  ) && $stable(
      data_strb
  ));

  a_beat_fits :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_room);

  c_kill_while_writing :
  cover property (@(posedge clk) disable iff (!rst_n) writing_q && data_valid && kill[req_handle]);

endmodule

bind hk_crc_out hk_crc_out_chk #(
    .BYTE_W(BYTE_W)
) u_hk_crc_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .kill(kill.kill),
    .chk_valid(hd.chk_valid),
    .chk_ready(hd.chk_ready),
    .chk_rd_en(hd.chk_rd_en),
    .chk_rd_addr(hd.chk_rd_addr),
    .chk_done(hd.chk_done),
    .out_valid(hd.out_valid),
    .out_ready(hd.out_ready),
    .out_handle(hd.out_handle),
    .out_rd_en(hd.out_rd_en),
    .out_release(hd.out_release),
    .evt_valid(evt.valid),
    .evt_ready(evt.ready),
    .evt(evt.evt),
    .ctx_req_valid(ctx.req_valid),
    .ctx_req_ready(ctx.req_ready),
    .ctx_req_handle(ctx.req_handle),
    .ctx_rsp_valid(ctx.rsp_valid),
    .req_valid(dma.req_valid),
    .req_ready(dma.req_ready),
    .req_handle(dma.req_handle),
    .req_beats(dma.req_beats),
    .req_addr(dma.req_addr),
    .data_valid(dma.data_valid),
    .data_ready(dma.data_ready),
    .data(dma.data),
    .data_strb(dma.data_strb),
    .data_last(dma.data_last),
    .beat_push(u_pack.beat_push),
    .beat_room(u_pack.fifo_in_ready)
);
