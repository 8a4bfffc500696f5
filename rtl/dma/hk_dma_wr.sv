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
    output logic                      quiet,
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
  logic                        alloc_ready        [    CLIENTS];
  logic    [        CTX_W-1:0] alloc_index        [    CLIENTS];
  logic                        alloc_valid        [    CLIENTS];
  handle_t                     alloc_handle       [    CLIENTS];
  logic                        alloc_job          [    CLIENTS];
  logic    [       INFO_W-1:0] alloc_info         [    CLIENTS];
  logic                        create_valid       [    CLIENTS];
  logic    [        CTX_W-1:0] create_index       [    CLIENTS];
  logic                        close_valid        [    CLIENTS];
  logic    [        CTX_W-1:0] close_index        [    CLIENTS];
  logic                        close_err          [    CLIENTS];
  logic                        end_valid          [       ENDS];
  logic    [        CTX_W-1:0] end_index          [       ENDS];
  logic                        end_err            [       ENDS];
  logic    [          CTX-1:0] ctx_failed;
  logic    [       INFO_W-1:0] done_info          [    CLIENTS];
  logic                        ctx_empty;
  logic                        ids_free;

  // complete bursts offered by the intakes
  logic                        cand_valid         [    CLIENTS];
  logic    [  BEAT_ADDR_W-1:0] cand_addr          [    CLIENTS];
  logic    [        LEN_W-1:0] cand_len           [    CLIENTS];
  logic    [        BUF_W-1:0] cand_buf           [    CLIENTS];
  logic    [        CTX_W-1:0] cand_ctx           [    CLIENTS];
  handle_t                     cand_handle        [    CLIENTS];
  logic                        cand_job           [    CLIENTS];
  logic                        cand_take          [    CLIENTS];
  logic                        read_valid         [    CLIENTS];
  logic                        read_final         [    CLIENTS];
  logic    [       WORD_W-1:0] read_data          [    CLIENTS];

  // issue
  logic                        issue;
  logic    [     CLIENT_W-1:0] grant_client;
  logic    [       SLOT_W-1:0] unused_slot_pick;
  logic                        aw_accept;
  logic    [     CLIENT_W-1:0] aw_client_q;
  logic    [        BUF_W-1:0] aw_buf_q;
  logic    [        LEN_W-1:0] aw_len_q;

  // write data
  logic    [     CLIENT_W-1:0] order_client_q     [ORDER_DEPTH];
  logic    [        BUF_W-1:0] order_buf_q        [ORDER_DEPTH];
  logic    [        LEN_W-1:0] order_len_q        [ORDER_DEPTH];
  logic    [      ORDER_W-1:0] order_head_q;
  logic    [      ORDER_W-1:0] order_tail_q;
  logic    [ORDER_COUNT_W-1:0] order_count_q;
  logic                        order_pop;
  logic                        wdata_room;
  logic    [  OUT_COUNT_W-1:0] wdata_count;
  logic                        unused_wdata_ready;
  logic                        engine_active_q;
  logic    [     CLIENT_W-1:0] engine_client_q;
  logic    [        BUF_W-1:0] engine_buf_q;
  logic    [        LEN_W-1:0] engine_len_q;
  logic    [       BEAT_W-1:0] engine_beat_q;
  logic                        engine_read;
  logic                        engine_final;
  logic                        fetched_q;
  logic    [     CLIENT_W-1:0] fetched_client_q;
  logic                        fetched_last_q;
  logic    [       WORD_W-1:0] fetched_word;

  // response
  logic                        unused_beat_live;
  logic    [       SLOT_W-1:0] unused_beat_slot;
  logic                        unused_beat_err;
  logic    [     CLIENT_W-1:0] unused_beat_client;
  handle_t                     unused_beat_handle;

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

    assign read_valid[c]  = engine_read && engine_client_q == CLIENT_W'(c);
    assign read_final[c]  = engine_final;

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
      .done_info(done_info),
      .done_err(done_err)
  );

  // completion records go first and keep one live write
  hk_dma_slots #(
      .SLOTS         (SLOTS),
      .IDS           (AXI_WR_IDS),
      .CLIENTS       (CLIENTS),
      .CTX_W         (CTX_W),
      .RESERVED      (int'(DMA_WR_CPL)),
      .RESERVED_FIRST(1'b1),
      .JOB_LIVE      (JOB_WR_LIVE)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .limit(limit),
      .ids_exhausted(ids_exhausted),
      .ids_free(ids_free),
      .cand_valid(cand_valid),
      .cand_addr(cand_addr),
      .cand_len(cand_len),
      .cand_ctx(cand_ctx),
      .cand_handle(cand_handle),
      .count_handle(cand_handle),
      .cand_job(cand_job),
      .grant(cand_take),
      .issue(issue),
      .grant_client(grant_client),
      .slot_pick(unused_slot_pick),
      .addr_id(m_axi_awid),
      .addr(m_axi_awaddr),
      .addr_len(m_axi_awlen),
      .addr_valid(m_axi_awvalid),
      .addr_ready(m_axi_awready),
      .addr_accept(aw_accept),
      .resp_valid(m_axi_bvalid),
      .resp_id(m_axi_bid),
      .resp_code(m_axi_bresp),
      .resp_last(1'b1),
      .beat_live(unused_beat_live),
      .beat_slot(unused_beat_slot),
      .beat_err(unused_beat_err),
      .beat_client(unused_beat_client),
      .beat_handle(unused_beat_handle),
      .resp_end_valid(end_valid[END_RESPONSE]),
      .resp_end_index(end_index[END_RESPONSE]),
      .resp_end_err(end_err[END_RESPONSE]),
      .timeout_valid(end_valid[END_TIMEOUT]),
      .timeout_index(end_index[END_TIMEOUT])
  );

  assign end_err[END_TIMEOUT] = 1'b1;
  assign m_axi_bready = rst_n;

  // a timed-out write keeps its ID until its late response, so the IDs show it
  assign quiet = ctx_empty && ids_free;

  always_ff @(posedge clk) begin
    if (issue) begin
      aw_client_q <= grant_client;
      aw_buf_q    <= cand_buf[grant_client];
      aw_len_q    <= cand_len[grant_client];
    end
  end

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

endmodule
