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
    output logic                      quiet,
    output logic    [  JOB_SLOTS-1:0] job_pending,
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
  localparam int CTX = CLIENTS * CTX_DEPTH;
  localparam int CTX_W = $clog2(CTX);
  localparam int INFO_W = 4;
  localparam int COUNT_W = $clog2(SLOTS + 1);
  localparam int ENDS = 2;
  localparam int END_RESPONSE = 0;
  localparam int END_TIMEOUT = 1;

  // request registers, one per client
  logic                      active_q         [CLIENTS];
  logic    [BEAT_ADDR_W-1:0] addr_q           [CLIENTS];
  logic    [  DMA_LEN_W-1:0] remaining_q      [CLIENTS];
  logic    [  DMA_OFS_W-1:0] ofs_q            [CLIENTS];
  handle_t                   handle_q         [CLIENTS];
  logic    [            3:0] tag_q            [CLIENTS];
  logic    [      CTX_W-1:0] ctx_q            [CLIENTS];

  // per slot beat position
  logic    [  DMA_OFS_W-1:0] slot_ofs_q       [  SLOTS];
  logic    [     BEAT_W-1:0] slot_beat_q      [  SLOTS];
  logic    [            3:0] slot_tag_q       [  SLOTS];

  // context table
  logic                      alloc_ready      [CLIENTS];
  logic    [      CTX_W-1:0] alloc_index      [CLIENTS];
  logic                      alloc_valid      [CLIENTS];
  logic    [     INFO_W-1:0] alloc_info       [CLIENTS];
  logic                      create_valid     [CLIENTS];
  logic    [      CTX_W-1:0] create_index     [CLIENTS];
  logic                      close_valid      [CLIENTS];
  logic    [      CTX_W-1:0] close_index      [CLIENTS];
  logic                      close_err        [CLIENTS];
  logic                      end_valid        [   ENDS];
  logic    [      CTX_W-1:0] end_index        [   ENDS];
  logic                      end_err          [   ENDS];
  handle_t                   alloc_handle     [CLIENTS];
  logic                      alloc_job        [CLIENTS];
  logic    [        CTX-1:0] ctx_failed;
  logic                      ctx_empty;
  logic                      ids_free;

  // issue
  logic    [      LEN_W-1:0] cand_len         [CLIENTS];
  logic                      cand_final       [CLIENTS];
  logic                      cand_valid       [CLIENTS];
  logic                      cand_job         [CLIENTS];
  logic                      stop             [CLIENTS];
  logic                      grant            [CLIENTS];
  handle_t                   handle_next      [CLIENTS];
  logic    [   CLIENT_W-1:0] grant_client;
  logic                      issue;
  logic    [     SLOT_W-1:0] slot_pick;
  logic                      unused_ar_accept;

  // response
  logic    [ AXI_DATA_W-1:0] beat_data_q;
  logic                      beat_live;
  logic    [     SLOT_W-1:0] beat_slot;
  logic                      beat_err;
  logic    [   CLIENT_W-1:0] beat_client;
  handle_t                   beat_handle;
  logic                      out_valid_q      [CLIENTS];
  logic    [ AXI_DATA_W-1:0] out_data_q;
  logic    [  DMA_OFS_W-1:0] out_ofs_q;
  handle_t                   out_handle_q;
  logic    [            3:0] out_tag_q;
  logic                      out_err_q;

  // request intake
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client

    assign req_ready[c] = rst_n && !active_q[c] && alloc_ready[c];
    assign alloc_valid[c] = req_valid[c] && req_ready[c];
    assign alloc_handle[c] = req_handle[c];
    assign alloc_job[c] = 1'b1;
    assign alloc_info[c] = req_tag[c];

    assign cand_len[c] = burst_beats(addr_q[c][PAGE_BEATS_W-1:0], remaining_q[c]);
    assign cand_final[c] = remaining_q[c] == DMA_LEN_W'(cand_len[c]);

    // a killed job or a request with a failed burst issues nothing more
    assign stop[c] = active_q[c] && (kill[handle_q[c]] || ctx_failed[ctx_q[c]]);
    assign cand_valid[c] = active_q[c] && !stop[c];
    assign cand_job[c] = 1'b1;

    assign handle_next[c] = alloc_valid[c] ? req_handle[c] : handle_q[c];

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
      .job_pending(job_pending),
      .empty(ctx_empty),
      .done_valid(done_valid),
      .done_handle(done_handle),
      .done_info(done_tag),
      .done_err(done_err)
  );

  // one live read is kept for descriptor fetch
  hk_dma_slots #(
      .SLOTS   (SLOTS),
      .IDS     (AXI_RD_IDS),
      .CLIENTS (CLIENTS),
      .CTX_W   (CTX_W),
      .RESERVED(int'(DMA_RD_DESC)),
      .JOB_LIVE(JOB_RD_LIVE)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .limit(limit),
      .ids_exhausted(ids_exhausted),
      .ids_free(ids_free),
      .cand_valid(cand_valid),
      .cand_addr(addr_q),
      .cand_len(cand_len),
      .cand_ctx(ctx_q),
      .cand_handle(handle_q),
      .count_handle(handle_next),
      .cand_job(cand_job),
      .grant(grant),
      .issue(issue),
      .grant_client(grant_client),
      .slot_pick(slot_pick),
      .addr_id(m_axi_arid),
      .addr(m_axi_araddr),
      .addr_len(m_axi_arlen),
      .addr_valid(m_axi_arvalid),
      .addr_ready(m_axi_arready),
      .addr_accept(unused_ar_accept),
      .resp_valid(m_axi_rvalid),
      .resp_id(m_axi_rid),
      .resp_code(m_axi_rresp),
      .resp_last(m_axi_rlast),
      .beat_live(beat_live),
      .beat_slot(beat_slot),
      .beat_err(beat_err),
      .beat_client(beat_client),
      .beat_handle(beat_handle),
      .resp_end_valid(end_valid[END_RESPONSE]),
      .resp_end_index(end_index[END_RESPONSE]),
      .resp_end_err(end_err[END_RESPONSE]),
      .timeout_valid(end_valid[END_TIMEOUT]),
      .timeout_index(end_index[END_TIMEOUT])
  );

  assign end_err[END_TIMEOUT] = 1'b1;
  assign m_axi_rready = rst_n;

  // a timed-out read keeps its ID until its late last beat, so the IDs show it
  assign quiet = ctx_empty && ids_free;

  always_ff @(posedge clk) begin
    beat_data_q <= m_axi_rdata;
  end

  // beat offsets
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (issue && slot_pick == SLOT_W'(s)) begin
        slot_ofs_q[s]  <= ofs_q[grant_client];
        slot_beat_q[s] <= '0;
        slot_tag_q[s]  <= tag_q[grant_client];
      end else if (beat_live && beat_slot == SLOT_W'(s)) begin
        slot_beat_q[s] <= slot_beat_q[s] + 1'b1;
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
        out_valid_q[c] <= beat_live && beat_client == CLIENT_W'(c);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_live) begin
      out_data_q   <= beat_data_q;
      out_ofs_q    <= slot_ofs_q[beat_slot] + DMA_OFS_W'(slot_beat_q[beat_slot]);
      out_handle_q <= beat_handle;
      out_tag_q    <= slot_tag_q[beat_slot];
      out_err_q    <= beat_err;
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
