module hk_regs_jobq_lint
  import hk_pkg::*;
#(
    parameter int NUM_MAP = 8,
    parameter int KMAX = 8192,
    parameter int LLR_W = 6,
    parameter int RADIX = 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic     [APB_ADDR_W-1:0] paddr,
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic     [APB_DATA_W-1:0] pwdata,
    input  logic     [           3:0] pstrb,
    input  logic     [           2:0] pprot,
    output logic                      pready,
    output logic     [APB_DATA_W-1:0] prdata,
    output logic                      pslverr,
    output logic     [ NUM_RINGS-1:0] irq,
    // context reads
    input  logic     [ NUM_UNITS-1:0] ctx_req_valid,
    input  handle_t                   ctx_req_handle   [NUM_UNITS],
    output logic     [ NUM_UNITS-1:0] ctx_req_ready,
    output logic     [ NUM_UNITS-1:0] ctx_rsp_valid,
    output job_ctx_t                  ctx_rsp_ctx      [NUM_UNITS],
    // events and kill
    input  logic     [ NUM_UNITS-1:0] evt_valid,
    input  job_evt_t                  evt_evt          [NUM_UNITS],
    output logic     [ NUM_UNITS-1:0] evt_ready,
    output logic     [ JOB_SLOTS-1:0] kill,
    // tag lookup
    input  logic                      lookup_valid,
    output logic                      lookup_ready,
    input  tag_t                      lookup_tag,
    output logic                      lookup_rsp_valid,
    output logic                      lookup_rsp_hit,
    output handle_t                   lookup_rsp_handle,
    input  logic                      dropped,
    // posting notices and encode jobs
    output logic                      post_valid,
    input  logic                      post_ready,
    output handle_t                   post_handle,
    output proc_t                     post_proc,
    output logic                      post_new_data,
    output logic                      post_rel_valid,
    output proc_t                     post_rel_proc,
    output logic                      job_valid,
    input  logic                      job_ready,
    output handle_t                   job_handle,
    // descriptor reads
    output logic                      rd_req_valid,
    input  logic                      rd_req_ready,
    output logic     [AXI_ADDR_W-1:0] rd_req_addr,
    output logic     [ DMA_LEN_W-1:0] rd_req_beats,
    output logic     [ DMA_OFS_W-1:0] rd_req_ofs,
    output handle_t                   rd_req_handle,
    output logic     [           3:0] rd_req_tag,
    input  logic                      rd_data_valid,
    input  logic     [AXI_DATA_W-1:0] rd_data,
    input  logic     [ DMA_OFS_W-1:0] rd_data_ofs,
    input  handle_t                   rd_data_handle,
    input  logic     [           3:0] rd_data_tag,
    input  logic                      rd_data_err,
    input  logic                      rd_done_valid,
    input  handle_t                   rd_done_handle,
    input  logic     [           3:0] rd_done_tag,
    input  logic                      rd_done_err,
    // completion writes
    output logic                      wr_req_valid,
    input  logic                      wr_req_ready,
    output logic     [AXI_ADDR_W-1:0] wr_req_addr,
    output logic     [ DMA_LEN_W-1:0] wr_req_beats,
    output handle_t                   wr_req_handle,
    output logic                      wr_req_spill,
    output proc_t                     wr_req_proc,
    output logic     [           3:0] wr_req_tag,
    output logic                      wr_data_valid,
    input  logic                      wr_data_ready,
    output logic     [AXI_DATA_W-1:0] wr_data,
    output logic     [AXI_STRB_W-1:0] wr_data_strb,
    output logic                      wr_data_last,
    input  logic                      wr_done_valid,
    input  handle_t                   wr_done_handle,
    input  logic                      wr_done_spill,
    input  proc_t                     wr_done_proc,
    input  logic     [           3:0] wr_done_tag,
    input  logic                      wr_done_err,
    // settings and status
    output logic     [          15:0] dma_timeout,
    output ecc_mem_e                  ecc_inject_mem,
    output logic                      ecc_inject_double,
    output logic                      ecc_inject_arm,
    output logic                      ecc_inject_write,
    input  logic                      sb_ecc_armed,
    input  logic                      ext_ecc_armed,
    input  logic                      dma_idle,
    input  logic                      sb_ecc_corr,
    input  logic                      sb_ecc_uncorr,
    input  logic                      ext_ecc_corr,
    input  logic                      ext_ecc_uncorr,
    input  logic                      rd_ids_exhausted,
    input  logic                      wr_ids_exhausted,
    input  logic     [ JOB_SLOTS-1:0] job_rd_pending,
    input  logic     [ JOB_SLOTS-1:0] job_wr_pending,
    // statistics
    output logic                      upd_valid,
    output ring_t                     upd_ring,
    output logic                      upd_ok,
    output logic                      upd_decode,
    output logic                      upd_crc_fail,
    output logic                      upd_nonconv,
    output logic     [    ITER_W-1:0] upd_half_iters,
    output logic     [       K_W-1:0] upd_bits,
    output logic                      stat_rd_en,
    output ring_t                     stat_rd_ring,
    output logic     [           2:0] stat_rd_index,
    input  logic     [          31:0] stat_rd_data,
    output logic                      stat_clear,
    output ring_t                     stat_clear_ring
);

  hk_ctx_if ctx[NUM_UNITS] ();
  hk_evt_if events[NUM_UNITS] ();
  hk_kill_if kill_if ();
  hk_tag_if tag_if ();
  hk_post_if post_if ();
  hk_job_if job_if ();
  hk_dma_rd_if rd_if ();
  hk_dma_wr_if wr_if ();
  hk_csr_if csr_if ();
  hk_stat_if stat_if ();

  hk_regs_jobq #(
      .NUM_MAP(NUM_MAP),
      .KMAX(KMAX),
      .LLR_W(LLR_W),
      .RADIX(RADIX)
  ) u_regs_jobq (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .ctx(ctx),
      .events(events),
      .kill(kill_if),
      .tag(tag_if),
      .post(post_if),
      .enc_job(job_if),
      .desc_rd(rd_if),
      .cpl_wr(wr_if),
      .csr(csr_if),
      .stat(stat_if)
  );

  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    assign ctx[u].req_valid = ctx_req_valid[u];
    assign ctx[u].req_handle = ctx_req_handle[u];
    assign ctx_req_ready[u] = ctx[u].req_ready;
    assign ctx_rsp_valid[u] = ctx[u].rsp_valid;
    assign ctx_rsp_ctx[u] = ctx[u].rsp_ctx;
    assign events[u].valid = evt_valid[u];
    assign events[u].evt = evt_evt[u];
    assign evt_ready[u] = events[u].ready;
  end

  assign kill = kill_if.kill;

  assign tag_if.lookup_valid = lookup_valid;
  assign tag_if.lookup_tag = lookup_tag;
  assign tag_if.dropped = dropped;
  assign lookup_ready = tag_if.lookup_ready;
  assign lookup_rsp_valid = tag_if.rsp_valid;
  assign lookup_rsp_hit = tag_if.rsp_hit;
  assign lookup_rsp_handle = tag_if.rsp_handle;

  assign post_valid = post_if.valid;
  assign post_handle = post_if.handle;
  assign post_proc = post_if.proc;
  assign post_new_data = post_if.new_data;
  assign post_rel_valid = post_if.rel_valid;
  assign post_rel_proc = post_if.rel_proc;
  assign post_if.ready = post_ready;
  assign job_valid = job_if.valid;
  assign job_handle = job_if.handle;
  assign job_if.ready = job_ready;

  assign rd_req_valid = rd_if.req_valid;
  assign rd_req_addr = rd_if.req_addr;
  assign rd_req_beats = rd_if.req_beats;
  assign rd_req_ofs = rd_if.req_ofs;
  assign rd_req_handle = rd_if.req_handle;
  assign rd_req_tag = rd_if.req_tag;
  assign rd_if.req_ready = rd_req_ready;
  assign rd_if.data_valid = rd_data_valid;
  assign rd_if.data = rd_data;
  assign rd_if.data_ofs = rd_data_ofs;
  assign rd_if.data_handle = rd_data_handle;
  assign rd_if.data_tag = rd_data_tag;
  assign rd_if.data_err = rd_data_err;
  assign rd_if.done_valid = rd_done_valid;
  assign rd_if.done_handle = rd_done_handle;
  assign rd_if.done_tag = rd_done_tag;
  assign rd_if.done_err = rd_done_err;

  assign wr_req_valid = wr_if.req_valid;
  assign wr_req_addr = wr_if.req_addr;
  assign wr_req_beats = wr_if.req_beats;
  assign wr_req_handle = wr_if.req_handle;
  assign wr_req_spill = wr_if.req_spill;
  assign wr_req_proc = wr_if.req_proc;
  assign wr_req_tag = wr_if.req_tag;
  assign wr_data_valid = wr_if.data_valid;
  assign wr_data = wr_if.data;
  assign wr_data_strb = wr_if.data_strb;
  assign wr_data_last = wr_if.data_last;
  assign wr_if.req_ready = wr_req_ready;
  assign wr_if.data_ready = wr_data_ready;
  assign wr_if.done_valid = wr_done_valid;
  assign wr_if.done_handle = wr_done_handle;
  assign wr_if.done_spill = wr_done_spill;
  assign wr_if.done_proc = wr_done_proc;
  assign wr_if.done_tag = wr_done_tag;
  assign wr_if.done_err = wr_done_err;

  assign dma_timeout = csr_if.dma_timeout;
  assign ecc_inject_mem = csr_if.ecc_inject_mem;
  assign ecc_inject_double = csr_if.ecc_inject_double;
  assign ecc_inject_arm = csr_if.ecc_inject_arm;
  assign ecc_inject_write = csr_if.ecc_inject_write;
  assign csr_if.sb_ecc_armed = sb_ecc_armed;
  assign csr_if.ext_ecc_armed = ext_ecc_armed;
  assign csr_if.dma_idle = dma_idle;
  assign csr_if.sb_ecc_corr = sb_ecc_corr;
  assign csr_if.sb_ecc_uncorr = sb_ecc_uncorr;
  assign csr_if.ext_ecc_corr = ext_ecc_corr;
  assign csr_if.ext_ecc_uncorr = ext_ecc_uncorr;
  assign csr_if.rd_ids_exhausted = rd_ids_exhausted;
  assign csr_if.wr_ids_exhausted = wr_ids_exhausted;
  assign csr_if.job_rd_pending = job_rd_pending;
  assign csr_if.job_wr_pending = job_wr_pending;

  assign upd_valid = stat_if.upd_valid;
  assign upd_ring = stat_if.upd_ring;
  assign upd_ok = stat_if.upd_ok;
  assign upd_decode = stat_if.upd_decode;
  assign upd_crc_fail = stat_if.upd_crc_fail;
  assign upd_nonconv = stat_if.upd_nonconv;
  assign upd_half_iters = stat_if.upd_half_iters;
  assign upd_bits = stat_if.upd_bits;
  assign stat_rd_en = stat_if.rd_en;
  assign stat_rd_ring = stat_if.rd_ring;
  assign stat_rd_index = stat_if.rd_index;
  assign stat_if.rd_data = stat_rd_data;
  assign stat_clear = stat_if.clear;
  assign stat_clear_ring = stat_if.clear_ring;

endmodule
