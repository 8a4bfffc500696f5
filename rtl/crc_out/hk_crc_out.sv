module hk_crc_out #(
    parameter  int NUM_MAP = 8,
    parameter  int RADIX   = 2,
    parameter  int BUF_W   = 2,
    parameter  int BYTE_W  = 10,
    localparam int CHK_W   = hk_pkg::check_w(NUM_MAP, RADIX)
) (
    input logic               clk,
    input logic               rst_n,
          hk_hd_if.crc        hd,
          hk_ctx_if.unit      ctx,
          hk_evt_if.unit      evt,
          hk_kill_if.unit     kill,
          hk_dma_wr_if.client dma,
          hk_stat_if.stats    stat
);

  import hk_pkg::*;

  localparam int OUT_JOBS = 4;
  localparam int SLOT_W = $clog2(OUT_JOBS);
  localparam int FIFO_DEPTH = 4;
  localparam int HELD_W = $clog2(FIFO_DEPTH + 1);

  typedef enum logic {
    CTX_CHECK  = 1'b0,
    CTX_OUTPUT = 1'b1
  } ctx_client_e;

  // context port shared by the two lanes
  logic                         chk_ctx_valid;
  logic                         chk_ctx_ready;
  handle_t                      chk_ctx_handle;
  logic                         out_ctx_valid;
  logic                         out_ctx_ready;
  handle_t                      out_ctx_handle;
  ctx_client_e                  grant;
  ctx_client_e                  last_grant_q;
  logic                         waiting_q;
  logic                         route_ready;
  logic                         route_valid;
  logic                         route_head_bit;
  ctx_client_e                  route_head;
  logic        [           1:0] route_count_unused;

  // output lane to packer
  logic                         req_push;
  logic        [AXI_ADDR_W-1:0] req_addr;
  logic        [ DMA_LEN_W-1:0] req_beats;
  handle_t                      req_handle;
  logic        [    SLOT_W-1:0] req_tag;
  logic                         req_space;
  logic        [       K_W-1:0] job_bytes;
  logic                         byte_valid;
  logic        [           7:0] byte_data;
  logic                         pad;
  logic                         pad_done;
  logic        [    HELD_W-1:0] beats_held;
  logic                         accepted;
  logic        [    SLOT_W-1:0] accepted_tag;
  logic                         finished;
  logic        [    SLOT_W-1:0] finished_tag;
  logic        [    SLOT_W-1:0] dma_req_tag;
  logic                         unused_ports;

  // the buffers must be read at the width of the check lane
  if (hd.CHK_W != CHK_W) begin : g_check_width
    $error("hk_crc_out: the check lane of hd is not CHK_W bits wide");
  end

  // check lane
  hk_crc_lane #(
      .BUF_W (BUF_W),
      .BYTE_W(BYTE_W),
      .CHK_W (CHK_W)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill.kill),
      .chk_valid(hd.chk_valid),
      .chk_ready(hd.chk_ready),
      .chk_buf(hd.chk_buf),
      .chk_handle(hd.chk_handle),
      .chk_rd_en(hd.chk_rd_en),
      .chk_rd_addr(hd.chk_rd_addr),
      .chk_rd_data(hd.chk_rd_data),
      .chk_done(hd.chk_done),
      .chk_done_buf(hd.chk_done_buf),
      .chk_pass(hd.chk_pass),
      .ctx_req_valid(chk_ctx_valid),
      .ctx_req_ready(chk_ctx_ready),
      .ctx_req_handle(chk_ctx_handle),
      .ctx_rsp_valid(ctx.rsp_valid && route_valid && route_head == CTX_CHECK),
      .ctx_k(ctx.rsp_ctx.k),
      .ctx_filler(ctx.rsp_ctx.filler),
      .ctx_crc_sel(ctx.rsp_ctx.crc_sel),
      .ctx_crc_poly(ctx.rsp_ctx.crc_poly)
  );

  // output lane
  hk_out_lane #(
      .BUF_W(BUF_W),
      .BYTE_W(BYTE_W),
      .JOBS(OUT_JOBS),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_output (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill.kill),
      .out_valid(hd.out_valid),
      .out_ready(hd.out_ready),
      .out_buf(hd.out_buf),
      .out_handle(hd.out_handle),
      .out_half_iters(hd.out_half_iters),
      .out_nonconv(hd.out_nonconv),
      .out_rd_en(hd.out_rd_en),
      .out_rd_addr(hd.out_rd_addr),
      .out_rd_data(hd.out_rd_data),
      .out_release(hd.out_release),
      .out_release_buf(hd.out_release_buf),
      .ctx_req_valid(out_ctx_valid),
      .ctx_req_ready(out_ctx_ready),
      .ctx_req_handle(out_ctx_handle),
      .ctx_rsp_valid(ctx.rsp_valid && route_valid && route_head == CTX_OUTPUT),
      .ctx_k(ctx.rsp_ctx.k),
      .ctx_filler(ctx.rsp_ctx.filler),
      .ctx_crc_sel(ctx.rsp_ctx.crc_sel),
      .ctx_crc_poly(ctx.rsp_ctx.crc_poly),
      .ctx_data_addr(ctx.rsp_ctx.data_addr),
      .req_push(req_push),
      .req_addr(req_addr),
      .req_beats(req_beats),
      .req_handle(req_handle),
      .req_tag(req_tag),
      .req_space(req_space),
      .job_bytes(job_bytes),
      .byte_valid(byte_valid),
      .byte_data(byte_data),
      .pad(pad),
      .pad_done(pad_done),
      .beats_held(beats_held),
      .accepted(accepted),
      .accepted_tag(accepted_tag),
      .finished(finished),
      .finished_tag(finished_tag),
      .done_valid(dma.done_valid),
      .done_tag(SLOT_W'(dma.done_tag)),
      .done_err(dma.done_err),
      .evt_valid(evt.valid),
      .evt(evt.evt)
  );

  hk_out_pack #(
      .SLOT_W(SLOT_W),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill.kill),
      .req_push(req_push),
      .req_addr(req_addr),
      .req_beats(req_beats),
      .req_handle(req_handle),
      .req_tag(req_tag),
      .req_space(req_space),
      .job_start(req_push),
      .job_bytes(job_bytes),
      .byte_valid(byte_valid),
      .byte_data(byte_data),
      .pad(pad),
      .pad_done(pad_done),
      .beats_held(beats_held),
      .accepted(accepted),
      .accepted_tag(accepted_tag),
      .finished(finished),
      .finished_tag(finished_tag),
      .dma_req_valid(dma.req_valid),
      .dma_req_ready(dma.req_ready),
      .dma_req_addr(dma.req_addr),
      .dma_req_beats(dma.req_beats),
      .dma_req_handle(dma.req_handle),
      .dma_req_tag(dma_req_tag),
      .dma_data_valid(dma.data_valid),
      .dma_data_ready(dma.data_ready),
      .dma_data(dma.data),
      .dma_data_strb(dma.data_strb),
      .dma_data_last(dma.data_last)
  );

  assign dma.req_tag   = 4'(dma_req_tag);
  assign dma.req_spill = 1'b0;
  assign dma.req_proc  = '0;

  // context requests, alternating when both lanes ask and held until taken; responses
  // come back in order
  always_comb begin
    grant = CTX_CHECK;
    if (waiting_q) begin
      grant = last_grant_q;
    end else if (out_ctx_valid && (!chk_ctx_valid || last_grant_q == CTX_CHECK)) begin
      grant = CTX_OUTPUT;
    end
  end

  assign ctx.req_valid  = (chk_ctx_valid || out_ctx_valid) && route_ready;
  assign ctx.req_handle = grant == CTX_OUTPUT ? out_ctx_handle : chk_ctx_handle;
  assign chk_ctx_ready  = ctx.req_ready && route_ready && grant == CTX_CHECK;
  assign out_ctx_ready  = ctx.req_ready && route_ready && grant == CTX_OUTPUT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_grant_q <= CTX_OUTPUT;
      waiting_q <= 1'b0;
    end else begin
      if (ctx.req_valid) begin
        last_grant_q <= grant;
      end
      waiting_q <= ctx.req_valid && !ctx.req_ready;
    end
  end

  hk_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_route (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ctx.req_valid && ctx.req_ready),
      .in_ready(route_ready),
      .in_data(grant),
      .out_valid(route_valid),
      .out_ready(ctx.rsp_valid),
      .out_data(route_head_bit),
      .count(route_count_unused)
  );

  assign route_head = ctx_client_e'(route_head_bit);

  // the lanes take a few context fields, the event port is always ready, and write
  // completions are matched by tag alone
  assign unused_ports = ^{ctx.rsp_ctx, evt.ready, dma.done_handle, dma.done_spill, dma.done_proc,
                          dma.done_tag};

  // statistics
  hk_stats u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .upd_valid(stat.upd_valid),
      .upd_ring(stat.upd_ring),
      .upd_ok(stat.upd_ok),
      .upd_decode(stat.upd_decode),
      .upd_crc_fail(stat.upd_crc_fail),
      .upd_nonconv(stat.upd_nonconv),
      .upd_half_iters(stat.upd_half_iters),
      .upd_bits(stat.upd_bits),
      .rd_en(stat.rd_en),
      .rd_ring(stat.rd_ring),
      .rd_index(stat.rd_index),
      .rd_data(stat.rd_data),
      .clear(stat.clear),
      .clear_ring(stat.clear_ring)
  );

endmodule
