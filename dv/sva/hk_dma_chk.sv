module hk_dma_chk
  import hk_pkg::*;
  import hk_dma_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic        [   TIMER_W-1:0] limit,
    // write address channel
    input logic        [  AXI_ID_W-1:0] awid,
    input logic        [AXI_ADDR_W-1:0] awaddr,
    input logic        [           7:0] awlen,
    input logic        [           2:0] awsize,
    input logic        [           1:0] awburst,
    input logic                         awlock,
    input logic        [           3:0] awcache,
    input logic        [           2:0] awprot,
    input logic        [           3:0] awqos,
    input logic                         awvalid,
    input logic                         awready,
    // write data channel
    input logic        [AXI_DATA_W-1:0] wdata,
    input logic        [AXI_STRB_W-1:0] wstrb,
    input logic                         wlast,
    input logic                         wvalid,
    input logic                         wready,
    // write response channel
    input logic        [  AXI_ID_W-1:0] bid,
    input logic        [           1:0] bresp,
    input logic                         bvalid,
    input logic                         bready,
    // read address channel
    input logic        [  AXI_ID_W-1:0] arid,
    input logic        [AXI_ADDR_W-1:0] araddr,
    input logic        [           7:0] arlen,
    input logic        [           2:0] arsize,
    input logic        [           1:0] arburst,
    input logic                         arlock,
    input logic        [           3:0] arcache,
    input logic        [           2:0] arprot,
    input logic        [           3:0] arqos,
    input logic                         arvalid,
    input logic                         arready,
    // read data channel
    input logic        [  AXI_ID_W-1:0] rid,
    input logic        [AXI_DATA_W-1:0] rdata,
    input logic        [           1:0] rresp,
    input logic                         rlast,
    input logic                         rvalid,
    input logic                         rready,
    // transaction slots
    input slot_state_e                  rd_state      [   AXI_RD_LIVE],
    input handle_t                      rd_handle     [   AXI_RD_LIVE],
    input logic        [           1:0] rd_client     [   AXI_RD_LIVE],
    input slot_state_e                  wr_state      [   AXI_WR_LIVE],
    input handle_t                      wr_handle     [   AXI_WR_LIVE],
    input logic                         wr_job        [   AXI_WR_LIVE],
    input logic        [           1:0] wr_client     [   AXI_WR_LIVE],
    // client handshakes
    input logic                         rd_req_valid  [DMA_RD_CLIENTS],
    input logic                         rd_req_ready  [DMA_RD_CLIENTS],
    input logic        [ DMA_LEN_W-1:0] rd_req_beats  [DMA_RD_CLIENTS],
    input handle_t                      rd_req_handle [DMA_RD_CLIENTS],
    input logic                         rd_data_valid [DMA_RD_CLIENTS],
    input handle_t                      rd_data_handle,
    input logic                         rd_done_valid [DMA_RD_CLIENTS],
    input handle_t                      rd_done_handle[DMA_RD_CLIENTS],
    input logic        [ JOB_SLOTS-1:0] rd_pending,
    input logic                         wr_req_valid  [DMA_WR_CLIENTS],
    input logic                         wr_req_ready  [DMA_WR_CLIENTS],
    input logic        [ DMA_LEN_W-1:0] wr_req_beats  [DMA_WR_CLIENTS],
    input logic                         wr_data_valid [DMA_WR_CLIENTS],
    input logic                         wr_data_ready [DMA_WR_CLIENTS],
    input logic                         wr_data_last  [DMA_WR_CLIENTS],
    input logic                         wr_done_valid [DMA_WR_CLIENTS],
    input logic                         dma_idle
);

  localparam int RD_IDS = 1 << AXI_ID_W;
  localparam int WR_QUEUE = 64;
  localparam int PAGE_BYTES = 4096;
  localparam int BEAT_BYTES = AXI_STRB_W;

  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic r_fire;
  logic b_fire;

  assign ar_fire = arvalid && arready;
  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign r_fire  = rvalid && rready;
  assign b_fire  = bvalid && bready;

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !arvalid && !awvalid && !wvalid && !rready && !bready);

  a_ready_high :
  assert property (@(posedge clk) rst_n |-> rready && bready);

  // valid and payload held until ready, on every channel
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ));

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ));

  // burst shape
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arlen < 8'(BURST_MAX) && arsize == 3'd4 && arburst == 2'b01 &&
      araddr[BEAT_SHIFT-1:0] == '0 && !arlock && arcache == 4'b0011 && arprot == '0 && arqos == '0);

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awlen < 8'(BURST_MAX) && awsize == 3'd4 && awburst == 2'b01 &&
      awaddr[BEAT_SHIFT-1:0] == '0 && !awlock && awcache == 4'b0011 && awprot == '0 && awqos == '0);

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> 13'(araddr[11:0]) + 13'(BEAT_BYTES) * (13'(arlen) + 13'd1) <= 13'(PAGE_BYTES));

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> 13'(awaddr[11:0]) + 13'(BEAT_BYTES) * (13'(awlen) + 13'd1) <= 13'(PAGE_BYTES));

  a_aw_id_range :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awid < AXI_ID_W'(AXI_WR_IDS));

  // outstanding IDs seen on the bus, with their age and failure for the live counts
  logic [RD_IDS-1:0] rd_open_q;
  logic [RD_IDS-1:0] wr_open_q;
  logic [RD_IDS-1:0] rd_late_q;
  logic [RD_IDS-1:0] wr_late_q;
  int                rd_age_q  [RD_IDS];
  int                wr_age_q  [RD_IDS];
  int                rd_live;
  int                wr_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_open_q <= '0;
      wr_open_q <= '0;
      rd_late_q <= '0;
      wr_late_q <= '0;
    end else begin
      for (int i = 0; i < RD_IDS; i++) begin
        if (ar_fire && arid == AXI_ID_W'(i)) begin
          rd_open_q[i] <= 1'b1;
          rd_late_q[i] <= 1'b0;
          rd_age_q[i]  <= 1;
        end else if (r_fire && rlast && rid == AXI_ID_W'(i)) begin
          rd_open_q[i] <= 1'b0;
        end else begin
          rd_age_q[i] <= rd_age_q[i] + 1;
          if (rd_open_q[i] && rd_age_q[i] >= int'(limit)) rd_late_q[i] <= 1'b1;
        end
        if (aw_fire && awid == AXI_ID_W'(i)) begin
          wr_open_q[i] <= 1'b1;
          wr_late_q[i] <= 1'b0;
          wr_age_q[i]  <= 1;
        end else if (b_fire && bid == AXI_ID_W'(i)) begin
          wr_open_q[i] <= 1'b0;
        end else begin
          wr_age_q[i] <= wr_age_q[i] + 1;
          if (wr_open_q[i] && wr_age_q[i] >= int'(limit)) wr_late_q[i] <= 1'b1;
        end
      end
    end
  end

  // A transaction fails at the end of the cycle in which its age reaches the limit without its
  // last response, as the block's timer does, and it stays failed when DMA_TIMEOUT is raised.
  always_comb begin
    rd_live = 0;
    wr_live = 0;
    for (int i = 0; i < RD_IDS; i++) begin
      if (rd_open_q[i] && !rd_late_q[i] && rd_age_q[i] <= int'(limit)) begin
        rd_live++;
      end
      if (wr_open_q[i] && !wr_late_q[i] && wr_age_q[i] <= int'(limit)) begin
        wr_live++;
      end
    end
  end

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !rd_open_q[arid]);

  a_aw_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !wr_open_q[awid]);

  a_r_id_open :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rd_open_q[rid]);

  a_b_id_open :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> wr_open_q[bid]);

  a_rd_live_bus :
  assert property (@(posedge clk) disable iff (!rst_n) rd_live <= AXI_RD_LIVE);

  a_wr_live_bus :
  assert property (@(posedge clk) disable iff (!rst_n) wr_live <= AXI_WR_LIVE);

  // idle never shows while the bus owes a response, timed out or not
  a_idle_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_open_q != '0 || wr_open_q != '0 || arvalid || awvalid |-> !dma_idle);

  logic requested;

  always_comb begin
    requested = 1'b0;
    for (int c = 0; c < DMA_RD_CLIENTS; c++) requested = requested || rd_req_valid[c];
    for (int c = 0; c < DMA_WR_CLIENTS; c++) requested = requested || wr_req_valid[c];
  end

  a_idle_request :
  assert property (@(posedge clk) disable iff (!rst_n) requested |=> !dma_idle);

  // write data follows its address: a queue of burst lengths in address order
  logic [LEN_W-1:0] aw_len_q    [WR_QUEUE];
  int               aw_head_q;
  int               aw_tail_q;
  int               w_beat_q;
  int               owed;
  logic [LEN_W-1:0] current_len;

  assign owed = aw_tail_q - aw_head_q + int'(aw_fire);
  assign current_len = aw_tail_q != aw_head_q ? aw_len_q[aw_head_q%WR_QUEUE] : LEN_W'(awlen) + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_head_q <= 0;
      aw_tail_q <= 0;
      w_beat_q  <= 0;
    end else begin
      if (aw_fire) begin
        aw_len_q[aw_tail_q%WR_QUEUE] <= LEN_W'(awlen) + 1'b1;
        aw_tail_q <= aw_tail_q + 1;
      end
      if (w_fire) begin
        if (wlast) begin
          aw_head_q <= aw_head_q + 1;
          w_beat_q  <= 0;
        end else begin
          w_beat_q <= w_beat_q + 1;
        end
      end
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> owed > 0);

  a_wlast_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && owed > 0 |-> wlast == (w_beat_q == int'(current_len) - 1));

  a_aw_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) aw_tail_q - aw_head_q < WR_QUEUE);

  // the data of a burst is held in the block, so a started burst never pauses
  a_w_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && !wlast |=> wvalid);

  // live counts, per job limits and reserved slots inside the block
  int rd_slots_live;
  int rd_slots_desc;
  int wr_slots_live;
  int wr_slots_cpl;
  int rd_job_live   [AXI_RD_LIVE];
  int wr_job_live   [AXI_WR_LIVE];

  function automatic bit live(slot_state_e state);
    return state == SLOT_ISSUED || state == SLOT_ACTIVE || state == SLOT_LAST;
  endfunction

  always_comb begin
    rd_slots_live = 0;
    rd_slots_desc = 0;
    for (int s = 0; s < AXI_RD_LIVE; s++) begin
      rd_job_live[s] = 0;
      if (live(rd_state[s])) begin
        rd_slots_live++;
        if (rd_client[s] == 2'(DMA_RD_DESC)) begin
          rd_slots_desc++;
        end
      end
      for (int t = 0; t < AXI_RD_LIVE; t++) begin
        if (live(rd_state[t]) && rd_handle[t] == rd_handle[s]) begin
          rd_job_live[s]++;
        end
      end
    end
    wr_slots_live = 0;
    wr_slots_cpl  = 0;
    for (int s = 0; s < AXI_WR_LIVE; s++) begin
      wr_job_live[s] = 0;
      if (live(wr_state[s])) begin
        wr_slots_live++;
        if (wr_client[s] == 2'(DMA_WR_CPL)) begin
          wr_slots_cpl++;
        end
      end
      for (int t = 0; t < AXI_WR_LIVE; t++) begin
        if (live(wr_state[t]) && wr_job[t] && wr_handle[t] == wr_handle[s]) begin
          wr_job_live[s]++;
        end
      end
    end
  end

  a_rd_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_slots_live <= AXI_RD_LIVE && rd_slots_live - rd_slots_desc <= AXI_RD_LIVE - 1);

  a_wr_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_slots_live <= AXI_WR_LIVE && wr_slots_live - wr_slots_cpl <= AXI_WR_LIVE - 1);

  // the bus view never counts more than the block's own slots
  a_rd_live_agree :
  assert property (@(posedge clk) disable iff (!rst_n) rd_live <= rd_slots_live);

  a_wr_live_agree :
  assert property (@(posedge clk) disable iff (!rst_n) wr_live <= wr_slots_live);

  for (genvar s = 0; s < AXI_RD_LIVE; s++) begin : g_rd_job
    a_rd_job :
    assert property (@(posedge clk) disable iff (!rst_n) live(
        rd_state[s]
    ) |-> rd_job_live[s] <= JOB_RD_LIVE);
  end

  for (genvar s = 0; s < AXI_WR_LIVE; s++) begin : g_wr_job
    a_wr_job :
    assert property (@(posedge clk) disable iff (!rst_n) live(
        wr_state[s]
    ) && wr_job[s] |-> wr_job_live[s] <= JOB_WR_LIVE);
  end

  // client side
  for (genvar c = 0; c < DMA_RD_CLIENTS; c++) begin : g_rd_client
    a_rd_reset :
    assert property (@(posedge clk) !rst_n |-> !rd_req_ready[c] && !rd_data_valid[c] &&
        !rd_done_valid[c]);

    a_rd_beats :
    assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid[c] |-> rd_req_beats[c] != '0);

    a_rd_beat_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_data_valid[c] |-> rd_pending[rd_data_handle]);
  end

  // Reads of each job from the request handshake to the done. The pending vector rises in the
  // cycle after the handshake and falls in the cycle of the done, so it must equal this count
  // less the dones of the cycle.
  int rd_job_open_q  [JOB_SLOTS];
  int rd_job_open_now[JOB_SLOTS];

  always_comb begin
    for (int h = 0; h < JOB_SLOTS; h++) begin
      rd_job_open_now[h] = rd_job_open_q[h];
      for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
        if (rd_done_valid[c] && rd_done_handle[c] == HANDLE_W'(h)) begin
          rd_job_open_now[h]--;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < JOB_SLOTS; h++) begin
      int accepted;
      accepted = 0;
      for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c] && rd_req_handle[c] == HANDLE_W'(h)) begin
          accepted++;
        end
      end
      rd_job_open_q[h] <= rst_n ? rd_job_open_now[h] + accepted : 0;
    end
  end

  for (genvar h = 0; h < JOB_SLOTS; h++) begin : g_rd_pending
    a_rd_pending :
    assert property (@(posedge clk) disable iff (!rst_n) rd_pending[h] == (rd_job_open_now[h] > 0));

    a_rd_open_count :
    assert property (@(posedge clk) disable iff (!rst_n) rd_job_open_now[h] >= 0);
  end

  for (genvar c = 0; c < DMA_WR_CLIENTS; c++) begin : g_wr_client
    int remaining_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        remaining_q <= 0;
      end else if (wr_req_valid[c] && wr_req_ready[c]) begin
        remaining_q <= int'(wr_req_beats[c]);
      end else if (wr_data_valid[c] && wr_data_ready[c]) begin
        remaining_q <= remaining_q - 1;
      end
    end

    a_wr_reset :
    assert property (@(posedge clk) !rst_n |-> !wr_req_ready[c] && !wr_data_ready[c] &&
        !wr_done_valid[c]);

    a_wr_beats :
    assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid[c] |-> wr_req_beats[c] != '0);

    // data is taken only for an accepted request, and the last beat is marked
    a_wr_data_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_data_valid[c] && wr_data_ready[c] |-> remaining_q > 0);

    a_wr_data_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_data_valid[c] && wr_data_ready[c] |-> wr_data_last[c] == (remaining_q == 1));

    a_wr_one_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_req_valid[c] && wr_req_ready[c] |-> remaining_q == 0);
  end

endmodule

bind hk_dma hk_dma_chk u_hk_dma_chk (
    .clk(clk),
    .rst_n(rst_n),
    .limit(limit_q),
    .awid(m_axi_awid),
    .awaddr(m_axi_awaddr),
    .awlen(m_axi_awlen),
    .awsize(m_axi_awsize),
    .awburst(m_axi_awburst),
    .awlock(m_axi_awlock),
    .awcache(m_axi_awcache),
    .awprot(m_axi_awprot),
    .awqos(m_axi_awqos),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata(m_axi_wdata),
    .wstrb(m_axi_wstrb),
    .wlast(m_axi_wlast),
    .wvalid(m_axi_wvalid),
    .wready(m_axi_wready),
    .bid(m_axi_bid),
    .bresp(m_axi_bresp),
    .bvalid(m_axi_bvalid),
    .bready(m_axi_bready),
    .arid(m_axi_arid),
    .araddr(m_axi_araddr),
    .arlen(m_axi_arlen),
    .arsize(m_axi_arsize),
    .arburst(m_axi_arburst),
    .arlock(m_axi_arlock),
    .arcache(m_axi_arcache),
    .arprot(m_axi_arprot),
    .arqos(m_axi_arqos),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rid(m_axi_rid),
    .rdata(m_axi_rdata),
    .rresp(m_axi_rresp),
    .rlast(m_axi_rlast),
    .rvalid(m_axi_rvalid),
    .rready(m_axi_rready),
    .rd_state(u_rd.u_slots.slot_state_q),
    .rd_handle(u_rd.u_slots.slot_handle_q),
    .rd_client(u_rd.u_slots.slot_client_q),
    .wr_state(u_wr.u_slots.slot_state_q),
    .wr_handle(u_wr.u_slots.slot_handle_q),
    .wr_job(u_wr.u_slots.slot_job_q),
    .wr_client(u_wr.u_slots.slot_client_q),
    .rd_req_valid(rd_req_valid),
    .rd_req_ready(rd_req_ready),
    .rd_req_beats(rd_req_beats),
    .rd_req_handle(rd_req_handle),
    .rd_data_valid(rd_data_valid),
    .rd_data_handle(rd_data_handle),
    .rd_done_valid(rd_done_valid),
    .rd_done_handle(rd_done_handle),
    .rd_pending(csr.job_rd_pending),
    .wr_req_valid(wr_req_valid),
    .wr_req_ready(wr_req_ready),
    .wr_req_beats(wr_req_beats),
    .wr_data_valid(wr_data_valid),
    .wr_data_ready(wr_data_ready),
    .wr_data_last('{wr[0].data_last, wr[1].data_last, wr[2].data_last}),
    .wr_done_valid(wr_done_valid),
    .dma_idle(csr.dma_idle)
);
