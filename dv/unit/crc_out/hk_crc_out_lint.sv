module hk_crc_out_lint
  import hk_pkg::*;
#(
    parameter  int NUM_MAP = 8,
    parameter  int RADIX   = 2,
    parameter  int BUF_W   = 2,
    parameter  int BYTE_W  = 10,
    localparam int CHK_W   = check_w(NUM_MAP, RADIX)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic     [ JOB_SLOTS-1:0] kill,
    // hard-decision buffers
    input  logic                      chk_valid,
    output logic                      chk_ready,
    input  logic     [     BUF_W-1:0] chk_buf,
    input  handle_t                   chk_handle,
    output logic                      chk_rd_en,
    output logic     [    BYTE_W-1:0] chk_rd_addr,
    input  logic     [     CHK_W-1:0] chk_rd_data,
    output logic                      chk_done,
    output logic     [     BUF_W-1:0] chk_done_buf,
    output logic                      chk_pass,
    input  logic                      out_valid,
    output logic                      out_ready,
    input  logic     [     BUF_W-1:0] out_buf,
    input  handle_t                   out_handle,
    input  logic     [    ITER_W-1:0] out_half_iters,
    input  logic                      out_nonconv,
    output logic                      out_rd_en,
    output logic     [    BYTE_W-1:0] out_rd_addr,
    input  logic     [           7:0] out_rd_data,
    output logic                      out_release,
    output logic     [     BUF_W-1:0] out_release_buf,
    // job context and events
    output logic                      ctx_req_valid,
    input  logic                      ctx_req_ready,
    output handle_t                   ctx_req_handle,
    input  logic                      ctx_rsp_valid,
    input  job_ctx_t                  ctx_rsp_ctx,
    output logic                      evt_valid,
    input  logic                      evt_ready,
    output job_evt_t                  evt,
    // dma writes
    output logic                      dma_req_valid,
    input  logic                      dma_req_ready,
    output logic     [AXI_ADDR_W-1:0] dma_req_addr,
    output logic     [ DMA_LEN_W-1:0] dma_req_beats,
    output handle_t                   dma_req_handle,
    output logic                      dma_req_spill,
    output proc_t                     dma_req_proc,
    output logic     [           3:0] dma_req_tag,
    output logic                      dma_data_valid,
    input  logic                      dma_data_ready,
    output logic     [AXI_DATA_W-1:0] dma_data,
    output logic     [AXI_STRB_W-1:0] dma_data_strb,
    output logic                      dma_data_last,
    input  logic                      dma_done_valid,
    input  handle_t                   dma_done_handle,
    input  logic                      dma_done_spill,
    input  proc_t                     dma_done_proc,
    input  logic     [           3:0] dma_done_tag,
    input  logic                      dma_done_err,
    // statistics
    input  logic                      upd_valid,
    input  ring_t                     upd_ring,
    input  logic                      upd_ok,
    input  logic                      upd_decode,
    input  logic                      upd_crc_fail,
    input  logic                      upd_nonconv,
    input  logic     [    ITER_W-1:0] upd_half_iters,
    input  logic     [       K_W-1:0] upd_bits,
    input  logic                      stat_rd_en,
    input  ring_t                     stat_rd_ring,
    input  logic     [           2:0] stat_rd_index,
    output logic     [          31:0] stat_rd_data,
    input  logic                      stat_clear,
    input  ring_t                     stat_clear_ring
);

  hk_hd_if #(
      .BUF_W (BUF_W),
      .BYTE_W(BYTE_W),
      .CHK_W (CHK_W)
  ) hd ();
  hk_ctx_if ctx ();
  hk_evt_if evt_port ();
  hk_kill_if kill_port ();
  hk_dma_wr_if dma ();
  hk_stat_if stat ();

  assign kill_port.kill = kill;

  assign hd.chk_valid = chk_valid;
  assign chk_ready = hd.chk_ready;
  assign hd.chk_buf = chk_buf;
  assign hd.chk_handle = chk_handle;
  assign chk_rd_en = hd.chk_rd_en;
  assign chk_rd_addr = hd.chk_rd_addr;
  assign hd.chk_rd_data = chk_rd_data;
  assign chk_done = hd.chk_done;
  assign chk_done_buf = hd.chk_done_buf;
  assign chk_pass = hd.chk_pass;
  assign hd.out_valid = out_valid;
  assign out_ready = hd.out_ready;
  assign hd.out_buf = out_buf;
  assign hd.out_handle = out_handle;
  assign hd.out_half_iters = out_half_iters;
  assign hd.out_nonconv = out_nonconv;
  assign out_rd_en = hd.out_rd_en;
  assign out_rd_addr = hd.out_rd_addr;
  assign hd.out_rd_data = out_rd_data;
  assign out_release = hd.out_release;
  assign out_release_buf = hd.out_release_buf;

  assign ctx_req_valid = ctx.req_valid;
  assign ctx.req_ready = ctx_req_ready;
  assign ctx_req_handle = ctx.req_handle;
  assign ctx.rsp_valid = ctx_rsp_valid;
  assign ctx.rsp_ctx = ctx_rsp_ctx;
  assign evt_valid = evt_port.valid;
  assign evt_port.ready = evt_ready;
  assign evt = evt_port.evt;

  assign dma_req_valid = dma.req_valid;
  assign dma.req_ready = dma_req_ready;
  assign dma_req_addr = dma.req_addr;
  assign dma_req_beats = dma.req_beats;
  assign dma_req_handle = dma.req_handle;
  assign dma_req_spill = dma.req_spill;
  assign dma_req_proc = dma.req_proc;
  assign dma_req_tag = dma.req_tag;
  assign dma_data_valid = dma.data_valid;
  assign dma.data_ready = dma_data_ready;
  assign dma_data = dma.data;
  assign dma_data_strb = dma.data_strb;
  assign dma_data_last = dma.data_last;
  assign dma.done_valid = dma_done_valid;
  assign dma.done_handle = dma_done_handle;
  assign dma.done_spill = dma_done_spill;
  assign dma.done_proc = dma_done_proc;
  assign dma.done_tag = dma_done_tag;
  assign dma.done_err = dma_done_err;

  assign stat.upd_valid = upd_valid;
  assign stat.upd_ring = upd_ring;
  assign stat.upd_ok = upd_ok;
  assign stat.upd_decode = upd_decode;
  assign stat.upd_crc_fail = upd_crc_fail;
  assign stat.upd_nonconv = upd_nonconv;
  assign stat.upd_half_iters = upd_half_iters;
  assign stat.upd_bits = upd_bits;
  assign stat.rd_en = stat_rd_en;
  assign stat.rd_ring = stat_rd_ring;
  assign stat.rd_index = stat_rd_index;
  assign stat_rd_data = stat.rd_data;
  assign stat.clear = stat_clear;
  assign stat.clear_ring = stat_clear_ring;

  hk_crc_out #(
      .NUM_MAP(NUM_MAP),
      .RADIX  (RADIX),
      .BUF_W  (BUF_W),
      .BYTE_W (BYTE_W)
  ) u_crc_out (
      .clk(clk),
      .rst_n(rst_n),
      .hd(hd.crc),
      .ctx(ctx.unit),
      .evt(evt_port.unit),
      .kill(kill_port.unit),
      .dma(dma.client),
      .stat(stat.stats)
  );

endmodule
