module hk_enc_chk
  import hk_pkg::*;
#(
    parameter  int KMAX        = 8192,
    localparam int BANK_WORDS  = hk_enc_pkg::bank_words(KMAX),
    localparam int CODE_ADDR_W = $clog2(2 * BANK_WORDS),
    localparam int PAY_WORDS   = KMAX / AXI_DATA_W
) (
    input logic clk,
    input logic rst_n,

    // label stream
    input logic                   m_axis_tvalid,
    input logic                   m_axis_tready,
    input logic [LBL_TDATA_W-1:0] m_axis_tdata,
    input logic                   m_axis_tuser,
    input logic                   m_axis_tlast,

    // job side
    input logic                      job_valid,
    input logic                      job_ready,
    input handle_t                   job_handle,
    input logic                      ctx_req_valid,
    input logic                      ctx_req_ready,
    input handle_t                   ctx_req_handle,
    input logic                      ctx_rsp_valid,
    input logic                      evt_valid,
    input logic                      evt_ready,
    input job_evt_t                  evt,
    input logic     [ JOB_SLOTS-1:0] kill,
    input logic                      req_valid,
    input logic                      req_ready,
    input logic     [AXI_ADDR_W-1:0] req_addr,
    input logic     [ DMA_LEN_W-1:0] req_beats,
    input handle_t                   req_handle,
    input logic     [           3:0] req_tag,
    input logic                      fill,
    input logic     [ DMA_OFS_W-1:0] fill_ofs,
    input handle_t                   fill_handle,
    input logic     [           3:0] fill_tag,
    input logic                      done_valid,
    input handle_t                   done_handle,
    input logic     [           3:0] done_tag,

    // internal state
    input logic    [            3:0] front_state,
    input handle_t                   front_handle,
    input logic    [            1:0] back_state,
    input handle_t                   back_handle,
    input logic    [        E_W-1:0] back_e,
    input logic    [            2:0] back_qm,
    input logic                      code_we,
    input logic    [CODE_ADDR_W-1:0] code_waddr,
    input logic                      code_re,
    input logic    [CODE_ADDR_W-1:0] code_raddr,
    input logic    [            2:0] bit_credit,
    input logic    [            3:0] chunk_credit,

    // encoding
    input logic           encode_start,
    input logic           encode_flush,
    input logic [K_W-1:0] stream_len,
    input logic           pi_issue,
    input logic [K_W-1:0] pi,
    input logic [K_W-1:0] pi_modulus,
    input logic           step,
    input logic           step_db,
    input logic           pos_valid,
    input logic           pos_last
);

  // states, in the order of hk_enc
  localparam logic [3:0] FRONT_IDLE = 4'd0;
  localparam logic [3:0] FRONT_CTX_WAIT = 4'd2;
  localparam logic [3:0] FRONT_FETCH_REQ = 4'd3;
  localparam logic [3:0] FRONT_FETCH = 4'd4;
  localparam logic [1:0] BACK_IDLE = 2'd0;

  // a kill is answered within this many cycles, well inside the 200 the job rules allow, not
  // counting cycles spent waiting for an owed context answer
  localparam int RELEASE_LIMIT = 2;

  logic                    prev_valid_q;
  logic                    prev_taken_q;
  logic                    new_beat;
  logic                    taken;
  logic                    label_beat;
  logic                    owned_q;
  logic                    presented_q;
  logic                    owed_q;
  logic                    back_release;
  logic                    front_release;
  logic                    back_done;
  logic                    done_q;
  handle_t                 done_handle_q;
  logic                    done_killed;
  logic                    owned_now;
  logic    [      E_W-1:0] taken_bits_q;
  logic                    last_taken_q;
  logic    [DMA_LEN_W-1:0] fetch_beats_q;
  handle_t                 read_handle_q;
  logic    [          3:0] read_tag_q;
  logic                    read_open_q;
  logic                    read_end;
  handle_t                 left_handle_q;
  logic    [          3:0] left_tag_q;
  logic                    left_open_q;
  logic                    left_end;
  logic                    back_killed_q;
  int                      front_kill_age_q;
  int                      back_kill_age_q;
  logic    [      K_W-1:0] positions_q;

  assign taken = m_axis_tvalid && m_axis_tready;
  assign new_beat = m_axis_tvalid && (!prev_valid_q || prev_taken_q);
  assign label_beat = new_beat && !m_axis_tuser;
  assign back_release = evt_valid && evt.kind == EVT_RELEASED && back_state != BACK_IDLE
      && evt.handle == back_handle;
  assign back_done = evt_valid && evt.kind == EVT_DONE;
  assign front_release = evt_valid && evt.kind == EVT_RELEASED && front_state != FRONT_IDLE
      && evt.handle == front_handle;
  assign owned_now = (new_beat ? !m_axis_tuser : owned_q) && !back_release;

  // a kill in the cycle after the done event says that the job was recorded ABORTED
  assign done_killed = done_q && kill[done_handle_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= back_done && evt_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (back_done) done_handle_q <= evt.handle;
  end

  // beat ownership, kept from what the stream shows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      prev_taken_q <= 1'b0;
      owned_q <= 1'b0;
      presented_q <= 1'b0;
      owed_q <= 1'b0;
      taken_bits_q <= '0;
      last_taken_q <= 1'b0;
    end else begin
      prev_valid_q <= m_axis_tvalid;
      prev_taken_q <= taken;
      owned_q <= owned_now;
      if (back_release || back_done) begin
        presented_q  <= 1'b0;
        taken_bits_q <= '0;
        last_taken_q <= 1'b0;
      end else begin
        if (label_beat) presented_q <= 1'b1;
        if (taken && owned_now) begin
          taken_bits_q <= taken_bits_q + E_W'(back_qm);
          last_taken_q <= m_axis_tlast;
        end
      end
      if ((back_release && (presented_q || label_beat)) || done_killed) begin
        owed_q <= 1'b1;
      end else if (taken && m_axis_tuser) begin
        owed_q <= 1'b0;
      end
    end
  end

  // payload read of the front job, from its request to its done or to the release of the job
  assign read_end = read_open_q && done_valid && done_handle == read_handle_q
      && done_tag == read_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open_q <= 1'b0;
    end else if (req_valid && req_ready) begin
      read_open_q <= 1'b1;
    end else if (read_end || front_release) begin
      read_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      read_handle_q <= req_handle;
      read_tag_q <= req_tag;
    end
  end

  // latest read left running by a released job
  assign left_end = left_open_q && done_valid && done_handle == left_handle_q
      && done_tag == left_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_open_q <= 1'b0;
    end else if (front_release && read_open_q && !read_end) begin
      left_open_q <= 1'b1;
    end else if (left_end) begin
      left_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (front_release && read_open_q) begin
      left_handle_q <= read_handle_q;
      left_tag_q <= read_tag_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_kill_age_q <= 0;
      back_kill_age_q  <= 0;
    end else begin
      if (front_state != FRONT_IDLE && kill[front_handle] && !front_release) begin
        front_kill_age_q <= front_kill_age_q + int'(front_state != FRONT_CTX_WAIT);
      end else begin
        front_kill_age_q <= 0;
      end
      if (back_state != BACK_IDLE && kill[back_handle] && !back_release) begin
        back_kill_age_q <= back_kill_age_q + 1;
      end else begin
        back_kill_age_q <= 0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || encode_start) begin
      positions_q <= '0;
    end else if (pos_valid) begin
      positions_q <= positions_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) fetch_beats_q <= req_beats;
    back_killed_q <= kill[back_handle];
  end

  // nothing is offered or taken in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid && !job_ready && !ctx_req_valid
      && !req_valid && !evt_valid);

  // label stream
  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ));

  a_stream_label_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tdata[LBL_TDATA_W-1:4] == '0);

  a_closing_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tuser |-> m_axis_tdata == '0 && m_axis_tlast);

  a_closing_owed :
  assert property (@(posedge clk) disable iff (!rst_n) new_beat && m_axis_tuser |-> owed_q);

  a_closing_next :
  assert property (@(posedge clk) disable iff (!rst_n) new_beat && owed_q |-> m_axis_tuser);

  a_label_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      label_beat |-> back_state != BACK_IDLE && !back_killed_q);

  // one tlast per block, on the label that completes E bits
  a_tlast_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken && owned_now |-> m_axis_tlast == (taken_bits_q + E_W'(back_qm) == back_e));

  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) back_done |-> last_taken_q);

  // job events
  a_evt_ready :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> evt_ready);

  a_evt_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid |-> evt.kind inside {EVT_DONE, EVT_ERROR, EVT_RELEASED});

  a_evt_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid |-> evt.status == (evt.kind == EVT_ERROR ? ST_AXI_ERR : ST_OK));

  // an encode job reports no decoder results
  a_evt_results :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid |-> !evt.crc_ok && !evt.nonconv && evt.half_iters == '0);

  a_evt_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && kill[evt.handle] |-> evt.kind == EVT_RELEASED);

  a_evt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid |-> (back_state != BACK_IDLE && evt.handle == back_handle)
      || (front_state != FRONT_IDLE && evt.handle == front_handle));

  a_done_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_done |-> back_state != BACK_IDLE && evt.handle == back_handle);

  // the job of an open payload read is the front job
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_open_q |-> front_state != FRONT_IDLE && front_handle == read_handle_q);

  a_front_release_bound :
  assert property (@(posedge clk) disable iff (!rst_n) front_kill_age_q <= RELEASE_LIMIT);

  a_back_release_bound :
  assert property (@(posedge clk) disable iff (!rst_n) back_kill_age_q <= RELEASE_LIMIT);

  a_two_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_state != FRONT_IDLE && back_state != BACK_IDLE |-> front_handle != back_handle);

  // job intake and context reads
  a_job_take :
  assert property (@(posedge clk) disable iff (!rst_n) job_ready |-> front_state == FRONT_IDLE);

  a_ctx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_req_valid && !ctx_req_ready |=> (ctx_req_valid && $stable(
      ctx_req_handle
  )) || kill[$past(
      ctx_req_handle
  )]);

  a_ctx_live :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_req_valid |-> !kill[ctx_req_handle]);

  a_ctx_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_rsp_valid |-> front_state == FRONT_CTX_WAIT);

  // payload reads
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> (req_valid && $stable(
      req_addr
  ) && $stable(
      req_beats
  ) && $stable(
      req_handle
  ) && $stable(
      req_tag
  )) || kill[$past(
      req_handle
  )]);

  a_req_live :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !kill[req_handle]);

  a_req_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req_beats != '0 && 32'(req_beats) <= PAY_WORDS && req_addr[3:0] == '0);

  a_req_single :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> front_state == FRONT_FETCH_REQ);

  a_fill_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill |-> front_state == FRONT_FETCH && read_open_q && 32'(fill_ofs) < 32'(fetch_beats_q));

  // a beat fills only for the read of the front job, never for one left by a released job
  a_fill_own_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill |-> fill_handle == read_handle_q && fill_tag == read_tag_q);

  a_left_handle :
  assert property (@(posedge clk) disable iff (!rst_n)
      left_open_q && read_open_q |-> read_handle_q != left_handle_q);

  // the two banks of the coded buffer are never shared
  a_bank_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_we && code_re |-> (32'(code_waddr) < BANK_WORDS) != (32'(code_raddr) < BANK_WORDS));

  // credits never exceed their queues
  a_bit_credit :
  assert property (@(posedge clk) disable iff (!rst_n) bit_credit <= 3'd4);

  a_chunk_credit :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_credit <= 4'd8);

  // encoding
  a_pi_range :
  assert property (@(posedge clk) disable iff (!rst_n) pi_issue |-> pi < pi_modulus);

  // a DB couple gives two stream positions in two cycles
  a_couple_pace :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && step_db && !encode_flush |=> !step && pos_valid);

  a_position_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      pos_valid && pos_last |-> positions_q + 1'b1 == stream_len);

  // cover points
  c_closing :
  cover property (@(posedge clk) disable iff (!rst_n) taken && m_axis_tuser);

  c_closing_after_done :
  cover property (@(posedge clk) disable iff (!rst_n) done_killed);

  c_closing_after_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready && back_release);

  c_couple :
  cover property (@(posedge clk) disable iff (!rst_n) step && step_db);

  c_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) code_we && code_re);

  c_release_during_read :
  cover property (@(posedge clk) disable iff (!rst_n) front_release && read_open_q && !read_end);

  c_take_during_left_read :
  cover property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready && left_open_q);

  c_fill_during_left_read :
  cover property (@(posedge clk) disable iff (!rst_n) fill && left_open_q);

  logic unused_inputs;
  assign unused_inputs = ^job_handle;

endmodule

bind hk_enc hk_enc_chk #(
    .KMAX(KMAX)
) u_hk_enc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tuser(m_axis_tuser),
    .m_axis_tlast(m_axis_tlast),
    .job_valid(job.valid),
    .job_ready(job.ready),
    .job_handle(job.handle),
    .ctx_req_valid(ctx.req_valid),
    .ctx_req_ready(ctx.req_ready),
    .ctx_req_handle(ctx.req_handle),
    .ctx_rsp_valid(ctx.rsp_valid),
    .evt_valid(evt.valid),
    .evt_ready(evt.ready),
    .evt(evt.evt),
    .kill(kill.kill),
    .req_valid(payload.req_valid),
    .req_ready(payload.req_ready),
    .req_addr(payload.req_addr),
    .req_beats(payload.req_beats),
    .req_handle(payload.req_handle),
    .req_tag(payload.req_tag),
    .fill(fill),
    .fill_ofs(payload.data_ofs),
    .fill_handle(payload.data_handle),
    .fill_tag(payload.data_tag),
    .done_valid(payload.done_valid),
    .done_handle(payload.done_handle),
    .done_tag(payload.done_tag),
    .front_state(front_q),
    .front_handle(front_handle_q),
    .back_state(back_q),
    .back_handle(back_handle_q),
    .back_e(out_e_q),
    .back_qm(out_qm_q),
    .code_we(code_we),
    .code_waddr(code_waddr),
    .code_re(code_re),
    .code_raddr(code_raddr),
    .bit_credit(u_payload.credit_q),
    .chunk_credit(u_walk.credit_q),
    .encode_start(encode_start_q),
    .encode_flush(front_flush),
    .stream_len(stream_len_q),
    .pi_issue(u_payload.pi_issue),
    .pi(u_payload.pi),
    .pi_modulus(u_payload.u_lane.k_q),
    .step(u_rsc.step),
    .step_db(u_rsc.db_q),
    .pos_valid(pos_valid),
    .pos_last(pos_last)
);
