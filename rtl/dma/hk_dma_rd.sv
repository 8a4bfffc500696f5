module hk_dma_rd
  import hk_pkg::*;
  import hk_dma_pkg::*;
#(
    parameter int CTX_DEPTH = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic    [    TIMER_W-1:0] limit,
    input  logic    [  JOB_SLOTS-1:0] kill,
    output logic                      ids_exhausted,
    // clients
    input  logic                      req_valid    [DMA_RD_CLIENTS],
    output logic                      req_ready    [DMA_RD_CLIENTS],
    input  logic    [BEAT_ADDR_W-1:0] req_addr     [DMA_RD_CLIENTS],
    input  logic    [  DMA_LEN_W-1:0] req_beats    [DMA_RD_CLIENTS],
    input  logic    [  DMA_OFS_W-1:0] req_ofs      [DMA_RD_CLIENTS],
    input  handle_t                   req_handle   [DMA_RD_CLIENTS],
    input  logic    [            3:0] req_tag      [DMA_RD_CLIENTS],
    output logic                      data_valid   [DMA_RD_CLIENTS],
    output logic    [ AXI_DATA_W-1:0] data,
    output logic    [  DMA_OFS_W-1:0] data_ofs,
    output handle_t                   data_handle,
    output logic    [            3:0] data_tag,
    output logic                      data_err,
    output logic                      done_valid   [DMA_RD_CLIENTS],
    output handle_t                   done_handle  [DMA_RD_CLIENTS],
    output logic    [            3:0] done_tag     [DMA_RD_CLIENTS],
    output logic                      done_err     [DMA_RD_CLIENTS],
    // read address channel
    output logic    [   AXI_ID_W-1:0] m_axi_arid,
    output logic    [ AXI_ADDR_W-1:0] m_axi_araddr,
    output logic    [            7:0] m_axi_arlen,
    output logic                      m_axi_arvalid,
    input  logic                      m_axi_arready,
    // read data channel
    input  logic    [   AXI_ID_W-1:0] m_axi_rid,
    input  logic    [ AXI_DATA_W-1:0] m_axi_rdata,
    input  logic    [            1:0] m_axi_rresp,
    input  logic                      m_axi_rlast,
    input  logic                      m_axi_rvalid,
    output logic                      m_axi_rready
);

  localparam int CLIENTS = DMA_RD_CLIENTS;
  localparam int CLIENT_W = $clog2(CLIENTS);
  localparam int SLOTS = AXI_RD_LIVE;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int LIVE_W = $clog2(SLOTS + 1);
  localparam int ID_W = $clog2(AXI_RD_IDS);
  localparam int CTX = CLIENTS * CTX_DEPTH;
  localparam int CTX_W = $clog2(CTX);
  localparam int INFO_W = 4;
  localparam int COUNT_W = $clog2(SLOTS + 1);
  localparam int ENDS = 2;
  localparam int END_RESPONSE = 0;
  localparam int END_TIMEOUT = 1;

  // request registers, one per client
  logic                          active_q           [CLIENTS];
  logic        [BEAT_ADDR_W-1:0] addr_q             [CLIENTS];
  logic        [  DMA_LEN_W-1:0] remaining_q        [CLIENTS];
  logic        [  DMA_OFS_W-1:0] ofs_q              [CLIENTS];
  handle_t                       handle_q           [CLIENTS];
  logic        [            3:0] tag_q              [CLIENTS];
  logic        [      CTX_W-1:0] ctx_q              [CLIENTS];

  // transaction slots
  slot_state_e                   slot_state_q       [  SLOTS];
  logic        [       ID_W-1:0] slot_id_q          [  SLOTS];
  logic        [   CLIENT_W-1:0] slot_client_q      [  SLOTS];
  logic        [      CTX_W-1:0] slot_ctx_q         [  SLOTS];
  logic        [  DMA_OFS_W-1:0] slot_ofs_q         [  SLOTS];
  logic        [     BEAT_W-1:0] slot_beat_q        [  SLOTS];
  handle_t                       slot_handle_q      [  SLOTS];
  logic        [            3:0] slot_tag_q         [  SLOTS];
  logic                          slot_err_q         [  SLOTS];

  // context table
  logic                          alloc_ready        [CLIENTS];
  logic        [      CTX_W-1:0] alloc_index        [CLIENTS];
  logic                          alloc_valid        [CLIENTS];
  logic        [     INFO_W-1:0] alloc_info         [CLIENTS];
  logic                          create_valid       [CLIENTS];
  logic        [      CTX_W-1:0] create_index       [CLIENTS];
  logic                          close_valid        [CLIENTS];
  logic        [      CTX_W-1:0] close_index        [CLIENTS];
  logic                          close_err          [CLIENTS];
  logic                          end_valid          [   ENDS];
  logic        [      CTX_W-1:0] end_index          [   ENDS];
  logic                          end_err            [   ENDS];
  handle_t                       alloc_handle       [CLIENTS];
  logic                          alloc_job          [CLIENTS];
  logic        [        CTX-1:0] ctx_failed;
  logic        [  JOB_SLOTS-1:0] unused_job_pending;

  // issue
  logic        [      LEN_W-1:0] cand_len           [CLIENTS];
  logic                          cand_final         [CLIENTS];
  logic                          stop               [CLIENTS];
  logic                          eligible           [CLIENTS];
  logic                          grant              [CLIENTS];
  logic        [   CLIENT_W-1:0] grant_client;
  logic                          chosen;
  logic                          issue;
  logic        [   CLIENT_W-1:0] rr_q;
  int                            rotated;
  logic        [      SLOTS-1:0] slot_live;
  logic        [     LIVE_W-1:0] other_now;
  logic        [     LIVE_W-1:0] other_prev_q;
  logic        [     LIVE_W-1:0] other_count;
  logic                          issued_q;
  logic                          issued_other_q;
  handle_t                       issued_handle_q;
  handle_t                       handle_next        [CLIENTS];
  logic        [     LIVE_W-1:0] job_now            [CLIENTS];
  logic        [     LIVE_W-1:0] job_prev_q         [CLIENTS];
  logic        [     LIVE_W-1:0] job_count          [CLIENTS];
  logic                          slot_avail;
  logic        [     SLOT_W-1:0] slot_pick;
  logic                          id_avail;
  logic        [       ID_W-1:0] id_pick;
  logic                          ar_load;
  logic                          ar_valid_q;
  logic        [     SLOT_W-1:0] ar_slot_q;
  logic                          ar_accept;

  // response
  logic        [      SLOTS-1:0] hit;
  logic        [      SLOTS-1:0] expire;
  logic                          beat_valid_q;
  logic        [      SLOTS-1:0] beat_hit_q;
  logic        [       ID_W-1:0] beat_id_q;
  logic        [ AXI_DATA_W-1:0] beat_data_q;
  logic                          beat_err_q;
  logic                          beat_last_q;
  logic                          beat_live;
  logic        [     SLOT_W-1:0] beat_slot;
  logic                          beat_end;
  logic                          release_valid;
  logic                          timeout_valid;
  logic        [     SLOT_W-1:0] timeout_slot;
  logic                          out_valid_q        [CLIENTS];
  logic        [ AXI_DATA_W-1:0] out_data_q;
  logic        [  DMA_OFS_W-1:0] out_ofs_q;
  handle_t                       out_handle_q;
  logic        [            3:0] out_tag_q;
  logic                          out_err_q;

  // request intake
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client

    assign req_ready[c] = rst_n && !active_q[c] && alloc_ready[c];
    assign alloc_valid[c] = req_valid[c] && req_ready[c];
    assign alloc_handle[c] = req_handle[c];
    assign alloc_job[c] = 1'b0;
    assign alloc_info[c] = req_tag[c];

    assign cand_len[c] = burst_beats(addr_q[c][PAGE_BEATS_W-1:0], remaining_q[c]);
    assign cand_final[c] = remaining_q[c] == DMA_LEN_W'(cand_len[c]);

    // a killed job or a request with a failed burst issues nothing more
    assign stop[c] = active_q[c] && (kill[handle_q[c]] || ctx_failed[ctx_q[c]]);

    assign handle_next[c] = alloc_valid[c] ? req_handle[c] : handle_q[c];

    always_comb begin
      job_now[c] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        job_now[c] = job_now[c] + LIVE_W'(slot_live[s] && slot_handle_q[s] == handle_next[c]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        job_prev_q[c] <= '0;
      end else begin
        job_prev_q[c] <= job_now[c];
      end
    end

    assign job_count[c] = job_prev_q[c] + LIVE_W'(issued_q && issued_handle_q == handle_q[c]);

    // one live read is kept for descriptor fetch
    always_comb begin
      eligible[c] = active_q[c] && !stop[c] && slot_avail && id_avail;
      eligible[c] = eligible[c] && job_count[c] < LIVE_W'(JOB_RD_LIVE);
      if (c != int'(DMA_RD_DESC)) begin
        eligible[c] = eligible[c] && other_count < LIVE_W'(AXI_RD_LIVE - 1);
      end
    end

    assign create_valid[c] = grant[c];
    assign create_index[c] = ctx_q[c];
    assign close_valid[c] = stop[c] || (grant[c] && cand_final[c]);
    assign close_index[c] = ctx_q[c];
    assign close_err[c] = stop[c];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        active_q[c] <= 1'b0;
      end else if (alloc_valid[c]) begin
        active_q[c] <= 1'b1;
      end else if (close_valid[c]) begin
        active_q[c] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_valid[c]) begin
        addr_q[c]      <= req_addr[c];
        remaining_q[c] <= req_beats[c];
        ofs_q[c]       <= req_ofs[c];
        handle_q[c]    <= req_handle[c];
        tag_q[c]       <= req_tag[c];
        ctx_q[c]       <= alloc_index[c];
      end else if (grant[c]) begin
        addr_q[c]      <= next_burst(addr_q[c], cand_len[c]);
        remaining_q[c] <= remaining_q[c] - DMA_LEN_W'(cand_len[c]);
        ofs_q[c]       <= ofs_q[c] + DMA_OFS_W'(cand_len[c]);
      end
    end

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
      .job_pending(unused_job_pending),
      .done_valid(done_valid),
      .done_handle(done_handle),
      .done_info(done_tag),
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
      other_now = other_now + LIVE_W'(slot_live[s] && slot_client_q[s] != CLIENT_W'(DMA_RD_DESC));
    end
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_state_q[s] == SLOT_FREE) begin
        slot_avail = 1'b1;
        slot_pick  = SLOT_W'(s);
      end
    end
  end

  // limits use last cycle's counts plus last cycle's issue, which can only
  // overcount and costs one cycle after a slot frees
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      other_prev_q   <= '0;
      issued_q       <= 1'b0;
      issued_other_q <= 1'b0;
    end else begin
      other_prev_q   <= other_now;
      issued_q       <= issue;
      issued_other_q <= issue && grant_client != CLIENT_W'(DMA_RD_DESC);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      issued_handle_q <= handle_q[grant_client];
    end
  end

  assign other_count = other_prev_q + LIVE_W'(issued_other_q);

  // round-robin among eligible clients, with arready gating only the result to
  // keep it off the arbitration path
  always_comb begin
    chosen = 1'b0;
    rotated = 0;
    grant_client = rr_q;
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
    issue = chosen && ar_load;
    for (int c = 0; c < CLIENTS; c++) begin
      grant[c] = issue && grant_client == CLIENT_W'(c);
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
      .IDS(AXI_RD_IDS)
  ) u_ids (
      .clk(clk),
      .rst_n(rst_n),
      .avail(id_avail),
      .id(id_pick),
      .take(issue),
      .release_valid(release_valid),
      .release_id(beat_id_q),
      .exhausted(ids_exhausted)
  );

  // address channel
  assign ar_accept = ar_valid_q && m_axi_arready;
  assign ar_load   = !ar_valid_q || m_axi_arready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      m_axi_arid   <= AXI_ID_W'(id_pick);
      m_axi_araddr <= {addr_q[grant_client], BEAT_SHIFT'(0)};
      m_axi_arlen  <= 8'(cand_len[grant_client] - 1'b1);
      ar_slot_q    <= slot_pick;
    end
  end

  assign m_axi_arvalid = ar_valid_q && rst_n;
  assign m_axi_rready  = rst_n;

  // response match on the bus, so the timer stops in the cycle of the last beat
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      hit[s] = m_axi_rvalid && rst_n && slot_state_q[s] == SLOT_ACTIVE &&
          slot_id_q[s] == ID_W'(m_axi_rid);
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_timer
    hk_dma_timer u_timer (
        .clk(clk),
        .rst_n(rst_n),
        .start(ar_accept && ar_slot_q == SLOT_W'(s)),
        .stop(hit[s] && m_axi_rlast),
        .limit(limit),
        .expire(expire[s])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= m_axi_rvalid;
    end
  end

  always_ff @(posedge clk) begin
    beat_hit_q  <= hit;
    beat_id_q   <= ID_W'(m_axi_rid);
    beat_data_q <= m_axi_rdata;
    beat_err_q  <= m_axi_rresp == AXI_RESP_SLVERR || m_axi_rresp == AXI_RESP_DECERR;
    beat_last_q <= m_axi_rlast;
  end

  // beat routing by slot
  always_comb begin
    beat_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (beat_hit_q[s]) begin
        beat_slot = SLOT_W'(s);
      end
    end
    beat_live = beat_valid_q && |beat_hit_q &&
        (slot_state_q[beat_slot] == SLOT_ACTIVE || slot_state_q[beat_slot] == SLOT_LAST);
    beat_end = beat_live && beat_last_q;
    release_valid = beat_valid_q && beat_last_q;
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

  assign end_valid[END_RESPONSE] = beat_end;
  assign end_index[END_RESPONSE] = slot_ctx_q[beat_slot];
  assign end_err[END_RESPONSE]   = slot_err_q[beat_slot] || beat_err_q;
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
        end else if (ar_accept && ar_slot_q == SLOT_W'(s)) begin
          slot_state_q[s] <= SLOT_ACTIVE;
        end else if (hit[s] && m_axi_rlast) begin
          slot_state_q[s] <= SLOT_LAST;
        end else if (expire[s]) begin
          slot_state_q[s] <= SLOT_EXPIRED;
        end else if (beat_end && beat_slot == SLOT_W'(s)) begin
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
        slot_ctx_q[s]    <= ctx_q[grant_client];
        slot_ofs_q[s]    <= ofs_q[grant_client];
        slot_beat_q[s]   <= '0;
        slot_handle_q[s] <= handle_q[grant_client];
        slot_tag_q[s]    <= tag_q[grant_client];
        slot_err_q[s]    <= 1'b0;
      end else if (beat_live && beat_slot == SLOT_W'(s)) begin
        slot_beat_q[s] <= slot_beat_q[s] + 1'b1;
        slot_err_q[s]  <= slot_err_q[s] || beat_err_q;
      end
    end
  end

  // data to the owning client
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CLIENTS; c++) begin
        out_valid_q[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        out_valid_q[c] <= beat_live && slot_client_q[beat_slot] == CLIENT_W'(c);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_live) begin
      out_data_q   <= beat_data_q;
      out_ofs_q    <= slot_ofs_q[beat_slot] + DMA_OFS_W'(slot_beat_q[beat_slot]);
      out_handle_q <= slot_handle_q[beat_slot];
      out_tag_q    <= slot_tag_q[beat_slot];
      out_err_q    <= beat_err_q;
    end
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_out
    assign data_valid[c] = out_valid_q[c] && rst_n;
  end

  assign data        = out_data_q;
  assign data_ofs    = out_ofs_q;
  assign data_handle = out_handle_q;
  assign data_tag    = out_tag_q;
  assign data_err    = out_err_q;

endmodule
