module hk_dma_wr
  import hk_pkg::*;
  import hk_dma_pkg::*;
#(
    parameter int CTX_DEPTH = 8,
    parameter int BUFS      = 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic    [    TIMER_W-1:0] limit,
    input  logic    [  JOB_SLOTS-1:0] kill,
    output logic                      ids_exhausted,
    output logic    [  JOB_SLOTS-1:0] job_pending,
    // clients
    input  logic                      req_valid    [DMA_WR_CLIENTS],
    output logic                      req_ready    [DMA_WR_CLIENTS],
    input  logic    [BEAT_ADDR_W-1:0] req_addr     [DMA_WR_CLIENTS],
    input  logic    [  DMA_LEN_W-1:0] req_beats    [DMA_WR_CLIENTS],
    input  handle_t                   req_handle   [DMA_WR_CLIENTS],
    input  logic                      req_spill    [DMA_WR_CLIENTS],
    input  proc_t                     req_proc     [DMA_WR_CLIENTS],
    input  logic    [            3:0] req_tag      [DMA_WR_CLIENTS],
    input  logic                      data_valid   [DMA_WR_CLIENTS],
    output logic                      data_ready   [DMA_WR_CLIENTS],
    input  logic    [ AXI_DATA_W-1:0] data         [DMA_WR_CLIENTS],
    input  logic    [ AXI_STRB_W-1:0] data_strb    [DMA_WR_CLIENTS],
    output logic                      done_valid   [DMA_WR_CLIENTS],
    output handle_t                   done_handle  [DMA_WR_CLIENTS],
    output logic                      done_spill   [DMA_WR_CLIENTS],
    output proc_t                     done_proc    [DMA_WR_CLIENTS],
    output logic    [            3:0] done_tag     [DMA_WR_CLIENTS],
    output logic                      done_err     [DMA_WR_CLIENTS],
    // write address channel
    output logic    [   AXI_ID_W-1:0] m_axi_awid,
    output logic    [ AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic    [            7:0] m_axi_awlen,
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,
    // write data channel
    output logic    [ AXI_DATA_W-1:0] m_axi_wdata,
    output logic    [ AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    // write response channel
    input  logic    [   AXI_ID_W-1:0] m_axi_bid,
    input  logic    [            1:0] m_axi_bresp,
    input  logic                      m_axi_bvalid,
    output logic                      m_axi_bready
);

  localparam int CLIENTS = DMA_WR_CLIENTS;
  localparam int CLIENT_W = $clog2(CLIENTS);
  localparam int SLOTS = AXI_WR_LIVE;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int LIVE_W = $clog2(SLOTS + 1);
  localparam int ID_W = $clog2(AXI_WR_IDS);
  localparam int CTX = CLIENTS * CTX_DEPTH;
  localparam int CTX_W = $clog2(CTX);
  localparam int BUF_W = BUFS > 1 ? $clog2(BUFS) : 1;
  localparam int WORD_W = AXI_DATA_W + AXI_STRB_W;
  localparam int INFO_W = 1 + PROC_W + 4;
  localparam int COUNT_W = $clog2(SLOTS + BUFS + 1);
  localparam int ENDS = 2 * CLIENTS + 2;
  localparam int END_RESPONSE = 2 * CLIENTS;
  localparam int END_TIMEOUT = 2 * CLIENTS + 1;
  localparam int ORDER_DEPTH = CLIENTS * BUFS;
  localparam int ORDER_W = $clog2(ORDER_DEPTH);
  localparam int ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic       spill;
    proc_t      proc;
    logic [3:0] tag;
  } info_t;

  // context table
  logic                            alloc_ready        [    CLIENTS];
  logic        [        CTX_W-1:0] alloc_index        [    CLIENTS];
  logic                            alloc_valid        [    CLIENTS];
  handle_t                         alloc_handle       [    CLIENTS];
  logic                            alloc_job          [    CLIENTS];
  logic        [       INFO_W-1:0] alloc_info         [    CLIENTS];
  logic                            create_valid       [    CLIENTS];
  logic        [        CTX_W-1:0] create_index       [    CLIENTS];
  logic                            close_valid        [    CLIENTS];
  logic        [        CTX_W-1:0] close_index        [    CLIENTS];
  logic                            close_err          [    CLIENTS];
  logic                            end_valid          [       ENDS];
  logic        [        CTX_W-1:0] end_index          [       ENDS];
  logic                            end_err            [       ENDS];
  logic        [          CTX-1:0] ctx_failed;
  logic        [       INFO_W-1:0] done_info          [    CLIENTS];

  // complete bursts offered by the intakes
  logic                            cand_valid         [    CLIENTS];
  logic        [  BEAT_ADDR_W-1:0] cand_addr          [    CLIENTS];
  logic        [        LEN_W-1:0] cand_len           [    CLIENTS];
  logic        [        BUF_W-1:0] cand_buf           [    CLIENTS];
  logic        [        CTX_W-1:0] cand_ctx           [    CLIENTS];
  handle_t                         cand_handle        [    CLIENTS];
  logic                            cand_job           [    CLIENTS];
  logic                            cand_take          [    CLIENTS];
  logic                            read_valid         [    CLIENTS];
  logic                            read_final         [    CLIENTS];
  logic        [       WORD_W-1:0] read_data          [    CLIENTS];

  // transaction slots
  slot_state_e                     slot_state_q       [      SLOTS];
  logic        [         ID_W-1:0] slot_id_q          [      SLOTS];
  logic        [     CLIENT_W-1:0] slot_client_q      [      SLOTS];
  logic        [        CTX_W-1:0] slot_ctx_q         [      SLOTS];
  handle_t                         slot_handle_q      [      SLOTS];
  logic                            slot_job_q         [      SLOTS];

  // issue
  logic                            eligible           [    CLIENTS];
  logic        [       LIVE_W-1:0] job_count          [    CLIENTS];
  logic        [        SLOTS-1:0] slot_live;
  logic        [       LIVE_W-1:0] other_count;
  logic        [       LIVE_W-1:0] other_now;
  logic        [       LIVE_W-1:0] other_prev_q;
  logic                            issued_other_q;
  logic                            slot_avail;
  logic        [       SLOT_W-1:0] slot_pick;
  logic                            id_avail;
  logic        [         ID_W-1:0] id_pick;
  logic                            chosen;
  logic                            issue;
  logic        [     CLIENT_W-1:0] grant_client;
  logic        [     CLIENT_W-1:0] rr_q;
  int                              rotated;
  logic                            aw_load;
  logic                            aw_accept;
  logic                            aw_valid_q;
  logic        [       SLOT_W-1:0] aw_slot_q;
  logic        [     CLIENT_W-1:0] aw_client_q;
  logic        [        BUF_W-1:0] aw_buf_q;
  logic        [        LEN_W-1:0] aw_len_q;

  // write data
  logic        [     CLIENT_W-1:0] order_client_q     [ORDER_DEPTH];
  logic        [        BUF_W-1:0] order_buf_q        [ORDER_DEPTH];
  logic        [        LEN_W-1:0] order_len_q        [ORDER_DEPTH];
  logic        [      ORDER_W-1:0] order_head_q;
  logic        [      ORDER_W-1:0] order_tail_q;
  logic        [ORDER_COUNT_W-1:0] order_count_q;
  logic                            order_pop;
  logic                            wdata_room;
  logic        [  OUT_COUNT_W-1:0] wdata_count;
  logic                            unused_wdata_ready;
  logic                            engine_active_q;
  logic        [     CLIENT_W-1:0] engine_client_q;
  logic        [        BUF_W-1:0] engine_buf_q;
  logic        [        LEN_W-1:0] engine_len_q;
  logic        [       BEAT_W-1:0] engine_beat_q;
  logic                            engine_read;
  logic                            engine_final;
  logic                            fetched_q;
  logic        [     CLIENT_W-1:0] fetched_client_q;
  logic                            fetched_last_q;
  logic        [       WORD_W-1:0] fetched_word;

  // response
  logic        [        SLOTS-1:0] hit;
  logic        [        SLOTS-1:0] expire;
  logic                            resp_valid_q;
  logic        [        SLOTS-1:0] resp_hit_q;
  logic        [         ID_W-1:0] resp_id_q;
  logic                            resp_err_q;
  logic        [       SLOT_W-1:0] resp_slot;
  logic                            resp_end;
  logic                            timeout_valid;
  logic        [       SLOT_W-1:0] timeout_slot;
  logic                            resp_ours_q;

  // intakes
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client

    info_t request_info;
    info_t retire_info;

    assign request_info = '{spill: req_spill[c], proc: req_proc[c], tag: req_tag[c]};
    assign alloc_info[c] = request_info;
    assign alloc_handle[c] = req_handle[c];
    assign alloc_job[c] = c != int'(DMA_WR_CPL) && !req_spill[c];

    assign retire_info = done_info[c];
    assign done_spill[c] = retire_info.spill;
    assign done_proc[c] = retire_info.proc;
    assign done_tag[c] = retire_info.tag;

    hk_dma_wr_intake #(
        .BUFS      (BUFS),
        .CTX       (CTX),
        .JOB_WRITES(c != int'(DMA_WR_CPL))
    ) u_intake (
        .clk(clk),
        .rst_n(rst_n),
        .kill(kill),
        .req_valid(req_valid[c]),
        .req_ready(req_ready[c]),
        .req_addr(req_addr[c]),
        .req_beats(req_beats[c]),
        .req_handle(req_handle[c]),
        .req_spill(req_spill[c]),
        .data_valid(data_valid[c]),
        .data_ready(data_ready[c]),
        .data(data[c]),
        .data_strb(data_strb[c]),
        .alloc_ready(alloc_ready[c]),
        .alloc_index(alloc_index[c]),
        .alloc_valid(alloc_valid[c]),
        .create_valid(create_valid[c]),
        .create_index(create_index[c]),
        .close_valid(close_valid[c]),
        .close_index(close_index[c]),
        .close_err(close_err[c]),
        .fill_drop_valid(end_valid[2*c]),
        .fill_drop_index(end_index[2*c]),
        .head_drop_valid(end_valid[2*c+1]),
        .head_drop_index(end_index[2*c+1]),
        .ctx_failed(ctx_failed),
        .cand_valid(cand_valid[c]),
        .cand_addr(cand_addr[c]),
        .cand_len(cand_len[c]),
        .cand_buf(cand_buf[c]),
        .cand_ctx(cand_ctx[c]),
        .cand_handle(cand_handle[c]),
        .cand_job(cand_job[c]),
        .cand_take(cand_take[c]),
        .read_valid(read_valid[c]),
        .read_buf(engine_buf_q),
        .read_beat(engine_beat_q),
        .read_final(read_final[c]),
        .read_data(read_data[c])
    );

    assign end_err[2*c]   = 1'b1;
    assign end_err[2*c+1] = 1'b1;

    always_comb begin
      job_count[c] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        job_count[c] = job_count[c] +
            LIVE_W'(slot_live[s] && slot_job_q[s] && slot_handle_q[s] == cand_handle[c]);
      end
    end

    // one live write is kept for completion records
    always_comb begin
      eligible[c] = cand_valid[c] && slot_avail && id_avail;
      eligible[c] = eligible[c] && (!cand_job[c] || job_count[c] < LIVE_W'(JOB_WR_LIVE));
      if (c != int'(DMA_WR_CPL)) begin
        eligible[c] = eligible[c] && other_count < LIVE_W'(AXI_WR_LIVE - 1);
      end
    end

    assign read_valid[c] = engine_read && engine_client_q == CLIENT_W'(c);
    assign read_final[c] = engine_final;

  end

  hk_dma_ctx #(
      .CLIENTS(CLIENTS),
      .DEPTH  (CTX_DEPTH),
      .INFO_W (INFO_W),
      .COUNT_W(COUNT_W),
      .ENDS   (ENDS)
  ) u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_ready(alloc_ready),
      .alloc_index(alloc_index),
      .alloc_valid(alloc_valid),
      .alloc_handle(alloc_handle),
      .alloc_job(alloc_job),
      .alloc_info(alloc_info),
      .create_valid(create_valid),
      .create_index(create_index),
      .close_valid(close_valid),
      .close_index(close_index),
      .close_err(close_err),
      .end_valid(end_valid),
      .end_index(end_index),
      .end_err(end_err),
      .failed(ctx_failed),
      .job_pending(job_pending),
      .done_valid(done_valid),
      .done_handle(done_handle),
      .done_info(done_info),
      .done_err(done_err)
  );

  // the slot table holds the live limit, as an expired transaction gives up its
  // slot, and only the kept slot needs a count
  always_comb begin
    other_now  = '0;
    slot_avail = 1'b0;
    slot_pick  = '0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_live[s] = slot_state_q[s] == SLOT_ISSUED || slot_state_q[s] == SLOT_ACTIVE ||
          slot_state_q[s] == SLOT_LAST;
      other_now = other_now + LIVE_W'(slot_live[s] && slot_client_q[s] != CLIENT_W'(DMA_WR_CPL));
    end
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_state_q[s] == SLOT_FREE) begin
        slot_avail = 1'b1;
        slot_pick  = SLOT_W'(s);
      end
    end
  end

  // limits use last cycle's counts plus last cycle's issue, as for reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      other_prev_q   <= '0;
      issued_other_q <= 1'b0;
    end else begin
      other_prev_q   <= other_now;
      issued_other_q <= issue && grant_client != CLIENT_W'(DMA_WR_CPL);
    end
  end

  assign other_count = other_prev_q + LIVE_W'(issued_other_q);

  // completion records first, then round-robin, with awready gating only the
  // result to keep it off the arbitration path
  always_comb begin
    chosen = 1'b0;
    rotated = 0;
    grant_client = CLIENT_W'(DMA_WR_CPL);
    if (eligible[int'(DMA_WR_CPL)]) begin
      chosen = 1'b1;
    end else begin
      for (int step = 0; step < CLIENTS; step++) begin
        rotated = int'(rr_q) + step;
        if (rotated >= CLIENTS) begin
          rotated = rotated - CLIENTS;
        end
        if (!chosen && eligible[rotated]) begin
          chosen = 1'b1;
          grant_client = CLIENT_W'(rotated);
        end
      end
    end
    issue = chosen && aw_load;
    for (int c = 0; c < CLIENTS; c++) begin
      cand_take[c] = issue && grant_client == CLIENT_W'(c);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_q <= '0;
    end else if (issue) begin
      rr_q <= grant_client == CLIENT_W'(CLIENTS - 1) ? '0 : grant_client + 1'b1;
    end
  end

  hk_dma_ids #(
      .IDS(AXI_WR_IDS)
  ) u_ids (
      .clk(clk),
      .rst_n(rst_n),
      .avail(id_avail),
      .id(id_pick),
      .take(issue),
      .release_valid(resp_valid_q && resp_ours_q),
      .release_id(resp_id_q),
      .exhausted(ids_exhausted)
  );

  // address channel
  assign aw_accept = aw_valid_q && m_axi_awready;
  assign aw_load   = !aw_valid_q || m_axi_awready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      m_axi_awid   <= AXI_ID_W'(id_pick);
      m_axi_awaddr <= {cand_addr[grant_client], BEAT_SHIFT'(0)};
      m_axi_awlen  <= 8'(cand_len[grant_client] - 1'b1);
      aw_slot_q    <= slot_pick;
      aw_client_q  <= grant_client;
      aw_buf_q     <= cand_buf[grant_client];
      aw_len_q     <= cand_len[grant_client];
    end
  end

  assign m_axi_awvalid = aw_valid_q && rst_n;

  // bursts in address order for the data channel, at most one per write buffer
  assign order_pop = order_count_q != '0 && (!engine_active_q || engine_final);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (aw_accept) begin
        order_tail_q <= order_tail_q == ORDER_W'(ORDER_DEPTH - 1) ? '0 : order_tail_q + 1'b1;
      end
      if (order_pop) begin
        order_head_q <= order_head_q == ORDER_W'(ORDER_DEPTH - 1) ? '0 : order_head_q + 1'b1;
      end
      order_count_q <= order_count_q + ORDER_COUNT_W'(aw_accept) - ORDER_COUNT_W'(order_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_accept) begin
      order_client_q[order_tail_q] <= aw_client_q;
      order_buf_q[order_tail_q]    <= aw_buf_q;
      order_len_q[order_tail_q]    <= aw_len_q;
    end
  end

  // buffer read-out, paced by the space left in the output queue
  assign wdata_room   = wdata_count + OUT_COUNT_W'(fetched_q) < OUT_COUNT_W'(OUT_DEPTH);
  assign engine_read  = engine_active_q && wdata_room;
  assign engine_final = engine_read && engine_beat_q == BEAT_W'(engine_len_q - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_active_q <= 1'b0;
      fetched_q <= 1'b0;
    end else begin
      if (order_pop) begin
        engine_active_q <= 1'b1;
      end else if (engine_final) begin
        engine_active_q <= 1'b0;
      end
      fetched_q <= engine_read;
    end
  end

  always_ff @(posedge clk) begin
    if (order_pop) begin
      engine_client_q <= order_client_q[order_head_q];
      engine_buf_q    <= order_buf_q[order_head_q];
      engine_len_q    <= order_len_q[order_head_q];
      engine_beat_q   <= '0;
    end else if (engine_read) begin
      engine_beat_q <= engine_beat_q + 1'b1;
    end
    fetched_client_q <= engine_client_q;
    fetched_last_q   <= engine_final;
  end

  assign fetched_word = read_data[fetched_client_q];

  hk_fifo #(
      .WIDTH(WORD_W + 1),
      .DEPTH(OUT_DEPTH)
  ) u_wdata (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fetched_q),
      .in_ready(unused_wdata_ready),
      .in_data({fetched_last_q, fetched_word}),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data({m_axi_wlast, m_axi_wstrb, m_axi_wdata}),
      .count(wdata_count)
  );

  // response match on the bus, so the timer stops in the cycle of the response
  assign m_axi_bready = rst_n;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      hit[s] = m_axi_bvalid && rst_n && slot_state_q[s] == SLOT_ACTIVE &&
          slot_id_q[s] == ID_W'(m_axi_bid);
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_timer
    hk_dma_timer u_timer (
        .clk(clk),
        .rst_n(rst_n),
        .start(aw_accept && aw_slot_q == SLOT_W'(s)),
        .stop(hit[s]),
        .limit(limit),
        .expire(expire[s])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= m_axi_bvalid;
    end
  end

  always_ff @(posedge clk) begin
    resp_hit_q  <= hit;
    resp_id_q   <= ID_W'(m_axi_bid);
    resp_ours_q <= m_axi_bid < AXI_ID_W'(AXI_WR_IDS);
    resp_err_q  <= m_axi_bresp == AXI_RESP_SLVERR || m_axi_bresp == AXI_RESP_DECERR;
  end

  always_comb begin
    resp_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (resp_hit_q[s]) begin
        resp_slot = SLOT_W'(s);
      end
    end
    resp_end = resp_valid_q && |resp_hit_q;
  end

  // one expired slot is retired per cycle
  always_comb begin
    timeout_valid = 1'b0;
    timeout_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_state_q[s] == SLOT_EXPIRED) begin
        timeout_valid = 1'b1;
        timeout_slot  = SLOT_W'(s);
      end
    end
  end

  assign end_valid[END_RESPONSE] = resp_end;
  assign end_index[END_RESPONSE] = slot_ctx_q[resp_slot];
  assign end_err[END_RESPONSE]   = resp_err_q;
  assign end_valid[END_TIMEOUT]  = timeout_valid;
  assign end_index[END_TIMEOUT]  = slot_ctx_q[timeout_slot];
  assign end_err[END_TIMEOUT]    = 1'b1;

  // slot table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_state_q[s] <= SLOT_FREE;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (issue && slot_pick == SLOT_W'(s)) begin
          slot_state_q[s] <= SLOT_ISSUED;
        end else if (aw_accept && aw_slot_q == SLOT_W'(s)) begin
          slot_state_q[s] <= SLOT_ACTIVE;
        end else if (hit[s]) begin
          slot_state_q[s] <= SLOT_LAST;
        end else if (expire[s]) begin
          slot_state_q[s] <= SLOT_EXPIRED;
        end else if (resp_end && resp_slot == SLOT_W'(s)) begin
          slot_state_q[s] <= SLOT_FREE;
        end else if (timeout_valid && timeout_slot == SLOT_W'(s)) begin
          slot_state_q[s] <= SLOT_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (issue && slot_pick == SLOT_W'(s)) begin
        slot_id_q[s]     <= id_pick;
        slot_client_q[s] <= grant_client;
        slot_ctx_q[s]    <= cand_ctx[grant_client];
        slot_handle_q[s] <= cand_handle[grant_client];
        slot_job_q[s]    <= cand_job[grant_client];
      end
    end
  end

endmodule
