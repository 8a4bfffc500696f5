module hk_softbuf
  import hk_pkg::*;
  import hk_softbuf_pkg::*;
#(
    parameter  int LLR_W  = 6,
    parameter  int KMAX   = 8192,
    localparam int WORDS  = ncb_max(KMAX) / 8,
    localparam int ADDR_W = $clog2(WORDS),
    localparam int DATA_W = 8 * LLR_W,
    localparam int CODE_W = DATA_W + hk_secded_pkg::secded_check_w(DATA_W)
) (
    input logic               clk,
    input logic               rst_n,
          hk_bind_if.softbuf  binding,
          hk_post_if.softbuf  post,
          hk_cmb_if.dst       cmb,
          hk_sbrd_if.dst      sbrd,
          hk_evt_if.unit      evt,
          hk_kill_if.unit     kill,
          hk_csr_if.softbuf   csr,
          hk_ctx_if.unit      ctx,
          hk_dma_rd_if.client refill,
          hk_dma_wr_if.client spill
);

  logic    [     SB_SLOTS-1:0] slot_clear;
  logic                        cmb_discard;
  logic    [     SB_SLOTS-1:0] slot_busy;
  logic                        hold;
  logic                        cmb_corr;
  logic                        cmb_uncorr;
  logic    [    SB_SLOT_W-1:0] cmb_ecc_slot;
  logic                        ld_corr;
  logic                        ld_uncorr;
  logic    [    SB_SLOT_W-1:0] ld_ecc_slot;
  logic                        inject_arm;

  // spill and refill
  logic                        spill_start;
  logic    [    SB_SLOT_W-1:0] spill_slot;
  proc_t                       spill_proc;
  logic    [ SPILL_ADDR_W-1:0] spill_addr;
  logic    [IMAGE_WORDS_W-1:0] spill_words;
  logic                        spill_busy;
  logic                        spill_rd_valid;
  logic    [    SB_SLOT_W-1:0] spill_rd_slot;
  logic    [       ADDR_W-1:0] spill_rd_addr;
  logic    [       CODE_W-1:0] spill_rd_code;
  logic                        spill_drained;
  logic    [    SB_SLOT_W-1:0] spill_drained_slot;
  logic                        spill_done;
  proc_t                       spill_done_proc;
  logic                        spill_done_err;
  logic                        fill_start;
  logic    [    SB_SLOT_W-1:0] fill_slot;
  handle_t                     fill_handle;
  logic    [ SPILL_ADDR_W-1:0] fill_addr;
  logic    [IMAGE_WORDS_W-1:0] fill_words;
  logic                        fill_busy;
  logic                        fill_wr_valid;
  logic    [    SB_SLOT_W-1:0] fill_wr_slot;
  logic    [       ADDR_W-1:0] fill_wr_addr;
  logic    [       CODE_W-1:0] fill_wr_code;
  logic                        fill_done;
  logic                        fill_done_err;

  assign inject_arm = csr.ecc_inject_arm && csr.ecc_inject_mem == ECC_MEM_SOFTBUF;

  hk_softbuf_data #(
      .LLR_W(LLR_W),
      .WORDS(WORDS)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .cmb_valid(cmb.valid),
      .cmb_ready(cmb.ready),
      .cmb_slot(cmb.slot),
      .cmb_addr(cmb.addr),
      .cmb_mask(cmb.mask),
      .cmb_llr(cmb.llr),
      .rd_valid(sbrd.req_valid),
      .rd_ready(sbrd.req_ready),
      .rd_slot(sbrd.req_slot),
      .rd_addr(sbrd.req_addr),
      .rsp_valid(sbrd.rsp_valid),
      .rsp_llr(sbrd.rsp_llr),
      .rsp_err(sbrd.rsp_err),
      .slot_clear(slot_clear),
      .cmb_discard(cmb_discard),
      .hold(hold),
      .slot_busy(slot_busy),
      .cmb_corr(cmb_corr),
      .cmb_uncorr(cmb_uncorr),
      .cmb_ecc_slot(cmb_ecc_slot),
      .ld_corr(ld_corr),
      .ld_uncorr(ld_uncorr),
      .ld_ecc_slot(ld_ecc_slot),
      .inject_write(csr.ecc_inject_write),
      .inject_arm(inject_arm),
      .inject_double(csr.ecc_inject_double),
      .inject_armed(csr.sb_ecc_armed),
      .sp_valid(spill_rd_valid),
      .sp_slot(spill_rd_slot),
      .sp_addr(spill_rd_addr),
      .sp_code(spill_rd_code),
      .fill_valid(fill_wr_valid),
      .fill_slot(fill_wr_slot),
      .fill_addr(fill_wr_addr),
      .fill_code(fill_wr_code)
  );

  hk_softbuf_ctrl u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .bind_req_valid(binding.req_valid),
      .bind_req_ready(binding.req_ready),
      .bind_req_handle(binding.req_handle),
      .bind_req_proc(binding.req_proc),
      .bind_req_new_data(binding.req_new_data),
      .bind_ack_valid(binding.ack_valid),
      .bind_ack_handle(binding.ack_handle),
      .bind_ack_dropped(binding.ack_dropped),
      .bind_ack_slot(binding.ack_slot),
      .bind_ack_err(binding.ack_err),
      .bind_ack_status(binding.ack_status),
      .ctx_req_valid(ctx.req_valid),
      .ctx_req_ready(ctx.req_ready),
      .ctx_req_handle(ctx.req_handle),
      .ctx_rsp_valid(ctx.rsp_valid),
      .ctx_spill_addr(ctx.rsp_ctx.spill_addr[AXI_ADDR_W-1:4]),
      .ctx_words(ctx.rsp_ctx.ncb[K0_W-1:3]),
      .post_valid(post.valid),
      .post_ready(post.ready),
      .post_handle(post.handle),
      .post_proc(post.proc),
      .post_new_data(post.new_data),
      .release_valid(post.rel_valid),
      .release_proc(post.rel_proc),
      .end_valid(sbrd.end_valid),
      .end_handle(sbrd.end_handle),
      .end_slot(sbrd.end_slot),
      .cmb_slot(cmb.slot),
      .cmb_handle(cmb.handle),
      .kill(kill.kill),
      .spill_start(spill_start),
      .spill_slot(spill_slot),
      .spill_proc(spill_proc),
      .spill_addr(spill_addr),
      .spill_words(spill_words),
      .spill_busy(spill_busy),
      .spill_drained(spill_drained),
      .spill_drained_slot(spill_drained_slot),
      .spill_done(spill_done),
      .spill_done_proc(spill_done_proc),
      .spill_done_err(spill_done_err),
      .fill_start(fill_start),
      .fill_slot(fill_slot),
      .fill_handle(fill_handle),
      .fill_addr(fill_addr),
      .fill_words(fill_words),
      .fill_busy(fill_busy),
      .fill_done(fill_done),
      .fill_done_err(fill_done_err),
      .slot_clear(slot_clear),
      .cmb_discard(cmb_discard),
      .hold(hold),
      .slot_busy(slot_busy),
      .cmb_corr(cmb_corr),
      .cmb_uncorr(cmb_uncorr),
      .cmb_ecc_slot(cmb_ecc_slot),
      .ld_corr(ld_corr),
      .ld_uncorr(ld_uncorr),
      .ld_ecc_slot(ld_ecc_slot),
      .evt_valid(evt.valid),
      .evt(evt.evt),
      .ecc_corr_pulse(csr.sb_ecc_corr),
      .ecc_uncorr_pulse(csr.sb_ecc_uncorr)
  );

  hk_softbuf_spill #(
      .CODE_W(CODE_W),
      .ADDR_W(ADDR_W)
  ) u_spill (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(spill_start),
      .start_slot(spill_slot),
      .start_proc(spill_proc),
      .start_addr(spill_addr),
      .start_words(spill_words),
      .busy(spill_busy),
      .rd_valid(spill_rd_valid),
      .rd_slot(spill_rd_slot),
      .rd_addr(spill_rd_addr),
      .rd_code(spill_rd_code),
      .drained(spill_drained),
      .drained_slot(spill_drained_slot),
      .done_valid(spill_done),
      .done_proc(spill_done_proc),
      .done_err(spill_done_err),
      .dma(spill)
  );

  hk_softbuf_refill #(
      .CODE_W(CODE_W),
      .ADDR_W(ADDR_W)
  ) u_refill (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(fill_start),
      .start_slot(fill_slot),
      .start_handle(fill_handle),
      .start_addr(fill_addr),
      .start_words(fill_words),
      .busy(fill_busy),
      .kill(kill.kill),
      .wr_valid(fill_wr_valid),
      .wr_slot(fill_wr_slot),
      .wr_addr(fill_wr_addr),
      .wr_code(fill_wr_code),
      .done_valid(fill_done),
      .done_err(fill_done_err),
      .dma(refill)
  );

endmodule
