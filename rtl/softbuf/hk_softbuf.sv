module hk_softbuf
  import hk_pkg::*;
#(
    parameter  int LLR_W = 6,
    parameter  int KMAX  = 8192,
    localparam int WORDS = ncb_max(KMAX) / 8
) (
    input logic              clk,
    input logic              rst_n,
          hk_bind_if.softbuf binding,
          hk_post_if.softbuf post,
          hk_cmb_if.dst      cmb,
          hk_sbrd_if.dst     sbrd,
          hk_evt_if.unit     evt,
          hk_kill_if.unit    kill,
          hk_csr_if.softbuf  csr
);

  logic [ SB_SLOTS-1:0] slot_clear;
  logic                 cmb_discard;
  logic [ SB_SLOTS-1:0] slot_busy;
  logic                 hold;
  logic                 cmb_corr;
  logic                 cmb_uncorr;
  logic [SB_SLOT_W-1:0] cmb_ecc_slot;
  logic                 ld_corr;
  logic                 ld_uncorr;
  logic [SB_SLOT_W-1:0] ld_ecc_slot;
  logic                 inject_arm;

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
      .inject_arm(inject_arm),
      .inject_double(csr.ecc_inject_double),
      .injected(csr.sb_ecc_injected)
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
      .bind_ack_slot(binding.ack_slot),
      .bind_ack_err(binding.ack_err),
      .bind_ack_status(binding.ack_status),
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

endmodule
