module hk_rx_lint
  import hk_pkg::*;
#(
    parameter int LLR_W  = 6,
    parameter int KMAX   = 8192,
    parameter int BANK_W = 4,
    parameter int WORD_W = 10
) (
    input logic clk,
    input logic rst_n,

    // LLR stream
    input  logic                               llr_valid,
    output logic                               llr_ready,
    input  handle_t                            llr_handle,
    input  logic    [SB_SLOT_W-1:0]            llr_slot,
    input  logic    [          2:0]            llr_count,
    input  logic    [          3:0][LLR_W-1:0] llr_llr,
    input  logic                               llr_last,

    // slot binding
    input  logic                    bind_req_valid,
    output logic                    bind_req_ready,
    input  handle_t                 bind_req_handle,
    input  proc_t                   bind_req_proc,
    input  logic                    bind_req_new_data,
    output logic                    bind_ack_valid,
    output handle_t                 bind_ack_handle,
    output logic                    bind_ack_dropped,
    output logic    [SB_SLOT_W-1:0] bind_ack_slot,
    output logic                    bind_ack_err,
    output status_e                 bind_ack_status,

    // posted jobs
    input  logic    post_valid,
    output logic    post_ready,
    input  handle_t post_handle,
    input  proc_t   post_proc,
    input  logic    post_new_data,
    input  logic    release_valid,
    input  proc_t   release_proc,

    // decoder load
    output logic                            start_valid,
    input  logic                            start_ready,
    output handle_t                         start_handle,
    output logic                            word_valid,
    input  logic                            word_ready,
    output logic                            word_tail,
    output logic    [       1:0]            word_stream,
    output logic    [BANK_W-1:0]            word_bank,
    output logic    [WORD_W-1:0]            word_addr,
    output logic    [       7:0][LLR_W-1:0] word_llr,
    output logic                            word_last,
    output logic                            load_abort,

    // job control
    output logic                     ctx_req_valid,
    input  logic                     ctx_req_ready,
    output handle_t                  ctx_req_handle,
    input  logic                     ctx_rsp_valid,
    input  job_ctx_t                 ctx_rsp_ctx,
    output logic                     rm_evt_valid,
    output job_evt_t                 rm_evt,
    output logic                     sb_evt_valid,
    output job_evt_t                 sb_evt,
    input  logic     [JOB_SLOTS-1:0] kill,

    // ecc
    input  ecc_mem_e ecc_inject_mem,
    input  logic     ecc_inject_double,
    input  logic     ecc_inject_arm,
    input  logic     ecc_inject_write,
    output logic     sb_ecc_armed,
    output logic     sb_ecc_corr,
    output logic     sb_ecc_uncorr,

    // soft buffer context reads
    output logic     sb_ctx_req_valid,
    input  logic     sb_ctx_req_ready,
    output handle_t  sb_ctx_req_handle,
    input  logic     sb_ctx_rsp_valid,
    input  job_ctx_t sb_ctx_rsp_ctx,

    // refill reads
    output logic                     refill_req_valid,
    input  logic                     refill_req_ready,
    output logic    [AXI_ADDR_W-1:0] refill_req_addr,
    output logic    [ DMA_LEN_W-1:0] refill_req_beats,
    output logic    [ DMA_OFS_W-1:0] refill_req_ofs,
    output handle_t                  refill_req_handle,
    output logic    [           3:0] refill_req_tag,
    input  logic                     refill_data_valid,
    input  logic    [AXI_DATA_W-1:0] refill_data,
    input  logic    [ DMA_OFS_W-1:0] refill_data_ofs,
    input  handle_t                  refill_data_handle,
    input  logic    [           3:0] refill_data_tag,
    input  logic                     refill_data_err,
    input  logic                     refill_done_valid,
    input  handle_t                  refill_done_handle,
    input  logic    [           3:0] refill_done_tag,
    input  logic                     refill_done_err,

    // spill writes
    output logic                     spill_req_valid,
    input  logic                     spill_req_ready,
    output logic    [AXI_ADDR_W-1:0] spill_req_addr,
    output logic    [ DMA_LEN_W-1:0] spill_req_beats,
    output handle_t                  spill_req_handle,
    output logic                     spill_req_spill,
    output proc_t                    spill_req_proc,
    output logic    [           3:0] spill_req_tag,
    output logic                     spill_data_valid,
    input  logic                     spill_data_ready,
    output logic    [AXI_DATA_W-1:0] spill_data,
    output logic    [AXI_STRB_W-1:0] spill_data_strb,
    output logic                     spill_data_last,
    input  logic                     spill_done_valid,
    input  handle_t                  spill_done_handle,
    input  logic                     spill_done_spill,
    input  proc_t                    spill_done_proc,
    input  logic    [           3:0] spill_done_tag,
    input  logic                     spill_done_err
);

  localparam int ADDR_W = $clog2(ncb_max(KMAX) / 8);

  hk_llr_if #(.LLR_W(LLR_W)) llr_bus ();
  hk_cmb_if #(
      .LLR_W (LLR_W),
      .ADDR_W(ADDR_W)
  ) cmb_bus ();
  hk_sbrd_if #(
      .LLR_W (LLR_W),
      .ADDR_W(ADDR_W)
  ) sbrd_bus ();
  hk_load_if #(
      .LLR_W (LLR_W),
      .BANK_W(BANK_W),
      .WORD_W(WORD_W)
  ) load_bus ();
  hk_bind_if bind_bus ();
  hk_post_if post_bus ();
  hk_ctx_if ctx_bus ();
  hk_ctx_if sb_ctx_bus ();
  hk_dma_rd_if refill_bus ();
  hk_dma_wr_if spill_bus ();
  hk_evt_if rm_evt_bus ();
  hk_evt_if sb_evt_bus ();
  hk_kill_if kill_bus ();
  hk_csr_if csr_bus ();

  assign llr_bus.valid = llr_valid;
  assign llr_ready = llr_bus.ready;
  assign llr_bus.handle = llr_handle;
  assign llr_bus.slot = llr_slot;
  assign llr_bus.count = llr_count;
  assign llr_bus.llr = llr_llr;
  assign llr_bus.last = llr_last;

  assign bind_bus.req_valid = bind_req_valid;
  assign bind_req_ready = bind_bus.req_ready;
  assign bind_bus.req_handle = bind_req_handle;
  assign bind_bus.req_proc = bind_req_proc;
  assign bind_bus.req_new_data = bind_req_new_data;
  assign bind_ack_valid = bind_bus.ack_valid;
  assign bind_ack_handle = bind_bus.ack_handle;
  assign bind_ack_dropped = bind_bus.ack_dropped;
  assign bind_ack_slot = bind_bus.ack_slot;
  assign bind_ack_err = bind_bus.ack_err;
  assign bind_ack_status = bind_bus.ack_status;

  assign post_bus.valid = post_valid;
  assign post_ready = post_bus.ready;
  assign post_bus.handle = post_handle;
  assign post_bus.proc = post_proc;
  assign post_bus.new_data = post_new_data;
  assign post_bus.rel_valid = release_valid;
  assign post_bus.rel_proc = release_proc;

  assign start_valid = load_bus.start_valid;
  assign load_bus.start_ready = start_ready;
  assign start_handle = load_bus.start_handle;
  assign word_valid = load_bus.word_valid;
  assign load_bus.word_ready = word_ready;
  assign word_tail = load_bus.word_tail;
  assign word_stream = load_bus.word_stream;
  assign word_bank = load_bus.word_bank;
  assign word_addr = load_bus.word_addr;
  assign word_llr = load_bus.word_llr;
  assign word_last = load_bus.word_last;
  assign load_abort = load_bus.abort;

  assign ctx_req_valid = ctx_bus.req_valid;
  assign ctx_bus.req_ready = ctx_req_ready;
  assign ctx_req_handle = ctx_bus.req_handle;
  assign ctx_bus.rsp_valid = ctx_rsp_valid;
  assign ctx_bus.rsp_ctx = ctx_rsp_ctx;

  assign sb_ctx_req_valid = sb_ctx_bus.req_valid;
  assign sb_ctx_bus.req_ready = sb_ctx_req_ready;
  assign sb_ctx_req_handle = sb_ctx_bus.req_handle;
  assign sb_ctx_bus.rsp_valid = sb_ctx_rsp_valid;
  assign sb_ctx_bus.rsp_ctx = sb_ctx_rsp_ctx;

  assign refill_req_valid = refill_bus.req_valid;
  assign refill_bus.req_ready = refill_req_ready;
  assign refill_req_addr = refill_bus.req_addr;
  assign refill_req_beats = refill_bus.req_beats;
  assign refill_req_ofs = refill_bus.req_ofs;
  assign refill_req_handle = refill_bus.req_handle;
  assign refill_req_tag = refill_bus.req_tag;
  assign refill_bus.data_valid = refill_data_valid;
  assign refill_bus.data = refill_data;
  assign refill_bus.data_ofs = refill_data_ofs;
  assign refill_bus.data_handle = refill_data_handle;
  assign refill_bus.data_tag = refill_data_tag;
  assign refill_bus.data_err = refill_data_err;
  assign refill_bus.done_valid = refill_done_valid;
  assign refill_bus.done_handle = refill_done_handle;
  assign refill_bus.done_tag = refill_done_tag;
  assign refill_bus.done_err = refill_done_err;

  assign spill_req_valid = spill_bus.req_valid;
  assign spill_bus.req_ready = spill_req_ready;
  assign spill_req_addr = spill_bus.req_addr;
  assign spill_req_beats = spill_bus.req_beats;
  assign spill_req_handle = spill_bus.req_handle;
  assign spill_req_spill = spill_bus.req_spill;
  assign spill_req_proc = spill_bus.req_proc;
  assign spill_req_tag = spill_bus.req_tag;
  assign spill_data_valid = spill_bus.data_valid;
  assign spill_bus.data_ready = spill_data_ready;
  assign spill_data = spill_bus.data;
  assign spill_data_strb = spill_bus.data_strb;
  assign spill_data_last = spill_bus.data_last;
  assign spill_bus.done_valid = spill_done_valid;
  assign spill_bus.done_handle = spill_done_handle;
  assign spill_bus.done_spill = spill_done_spill;
  assign spill_bus.done_proc = spill_done_proc;
  assign spill_bus.done_tag = spill_done_tag;
  assign spill_bus.done_err = spill_done_err;

  // the job queue takes every event
  assign rm_evt_valid = rm_evt_bus.valid;
  assign rm_evt_bus.ready = 1'b1;
  assign rm_evt = rm_evt_bus.evt;
  assign sb_evt_valid = sb_evt_bus.valid;
  assign sb_evt_bus.ready = 1'b1;
  assign sb_evt = sb_evt_bus.evt;
  assign kill_bus.kill = kill;

  assign csr_bus.ecc_inject_mem = ecc_inject_mem;
  assign csr_bus.ecc_inject_double = ecc_inject_double;
  assign csr_bus.ecc_inject_arm = ecc_inject_arm;
  assign csr_bus.ecc_inject_write = ecc_inject_write;
  assign sb_ecc_armed = csr_bus.sb_ecc_armed;
  assign sb_ecc_corr = csr_bus.sb_ecc_corr;
  assign sb_ecc_uncorr = csr_bus.sb_ecc_uncorr;

  // fields of other units
  logic unused_fields;

  assign csr_bus.dma_timeout = '0;
  assign csr_bus.ext_ecc_armed = 1'b0;
  assign csr_bus.ext_ecc_corr = 1'b0;
  assign csr_bus.ext_ecc_uncorr = 1'b0;
  assign csr_bus.rd_ids_exhausted = 1'b0;
  assign csr_bus.wr_ids_exhausted = 1'b0;
  assign csr_bus.job_wr_pending = '0;
  assign csr_bus.job_rd_pending = '0;
  assign csr_bus.dma_idle = 1'b1;
  assign unused_fields = ^{csr_bus.dma_timeout, csr_bus.ext_ecc_armed,
                           csr_bus.ext_ecc_corr, csr_bus.ext_ecc_uncorr, csr_bus.rd_ids_exhausted,
                           csr_bus.wr_ids_exhausted, csr_bus.job_wr_pending, csr_bus.job_rd_pending,
                           csr_bus.dma_idle, rm_evt_bus.ready, sb_evt_bus.ready};

  hk_ratematch #(
      .LLR_W (LLR_W),
      .KMAX  (KMAX),
      .BANK_W(BANK_W),
      .WORD_W(WORD_W)
  ) u_ratematch (
      .clk  (clk),
      .rst_n(rst_n),
      .llr  (llr_bus),
      .cmb  (cmb_bus),
      .sbrd (sbrd_bus),
      .load (load_bus),
      .ctx  (ctx_bus),
      .evt  (rm_evt_bus),
      .kill (kill_bus)
  );

  hk_softbuf #(
      .LLR_W(LLR_W),
      .KMAX (KMAX)
  ) u_softbuf (
      .clk(clk),
      .rst_n(rst_n),
      .binding(bind_bus),
      .post(post_bus),
      .cmb(cmb_bus),
      .sbrd(sbrd_bus),
      .evt(sb_evt_bus),
      .kill(kill_bus),
      .csr(csr_bus),
      .ctx(sb_ctx_bus),
      .refill(refill_bus),
      .spill(spill_bus)
  );

endmodule
