module hk_mutant28_formal
  import hk_pkg::*;
  import hk_iter_pkg::*;
#(
    parameter  int NUM_MAP   = 2,
    parameter  int L_MAX     = 16,
    parameter  int KMAX      = 32,
    parameter  int LLR_W     = 5,
    parameter  int HD_BUFS   = 2,
    localparam int OFS_W     = $clog2(L_MAX),
    localparam int BYTE_W    = $clog2(KMAX / 8),
    localparam int BUF_W     = buf_w(HD_BUFS),
    localparam int TAIL_LLRS = hk_iter_pkg::TAIL_LLRS
) (
    input logic                                               clk,
    input logic     [JOB_SLOTS-1:0]                           kill,
    input logic     [          1:0]                           set_ready,
    input logic                                               set_older,
    input handle_t  [          1:0]                           set_handle,
    input dec_cfg_t [          1:0]                           set_cfg,
    input logic     [          1:0][TAIL_LLRS-1:0][LLR_W-1:0] tails,
    input logic                                               qpp_setup_done,
    input logic                                               qpp_conflict,
    input logic                                               hi_done,
    input logic                                               other_busy,
    input logic     [  NUM_MAP-1:0]                           wr_valid,
    input logic     [  NUM_MAP-1:0][    OFS_W-1:0]            wr_ofs,
    input logic     [  NUM_MAP-1:0]                           wr_bit,
    input logic                                               ecc_double,
    input logic                                               ecc_pending,
    input logic                                               alloc_ok,
    input logic     [    BUF_W-1:0]                           alloc_buf,
    input logic                                               stop,
    input logic                                               error_grant,
    input logic                                               rel_grant,
    input logic     [    BUF_W-1:0]                           chk_buf,
    input logic                                               chk_rd_en,
    input logic     [   BYTE_W-1:0]                           chk_rd_addr,
    input logic     [    BUF_W-1:0]                           out_buf,
    input logic                                               out_rd_en,
    input logic     [   BYTE_W-1:0]                           out_rd_addr
);

  // reset in the first cycle
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q;

  logic [1023:0] seen_gold;
  logic [1023:0] seen_mutant;
  logic          cmp_en_gold;
  logic          cmp_en_mutant;

  // the scheduler and hard-decision store of hk_iter, once as written and once mutated
  hk_mutant28_side #(
      .NUM_MAP(NUM_MAP),
      .L_MAX  (L_MAX),
      .KMAX   (KMAX),
      .LLR_W  (LLR_W),
      .HD_BUFS(HD_BUFS)
  ) u_gold (
      .*,
      .seen  (seen_gold),
      .cmp_en(cmp_en_gold)
  );

  hk_mutant28_side_mutant #(
      .NUM_MAP(NUM_MAP),
      .L_MAX  (L_MAX),
      .KMAX   (KMAX),
      .LLR_W  (LLR_W),
      .HD_BUFS(HD_BUFS)
  ) u_mutant (
      .*,
      .seen  (seen_mutant),
      .cmp_en(cmp_en_mutant)
  );

  // both sides power up in the same state, then take the reset together
  always_comb begin
    if (first_q) begin
      assume (u_gold.u_sched.conflict_q == u_mutant.u_sched.conflict_q);
      assume (u_gold.u_sched.ecc_double_q == u_mutant.u_sched.ecc_double_q);
      assume (u_gold.u_sched.dstate_q == u_mutant.u_sched.dstate_q);
      assume (u_gold.u_sched.handle_q == u_mutant.u_sched.handle_q);
      assume (u_gold.u_sched.set_q == u_mutant.u_sched.set_q);
      assume (u_gold.u_sched.error_pend_q == u_mutant.u_sched.error_pend_q);
      assume (u_gold.u_sched.rel_pend_q == u_mutant.u_sched.rel_pend_q);
      assume (u_gold.u_sched.setup_seen_q == u_mutant.u_sched.setup_seen_q);
      assume (u_gold.u_sched.error_status == u_mutant.u_sched.error_status);
      assume (u_gold.u_sched.cfg_q == u_mutant.u_sched.cfg_q);
      assume (u_gold.u_sched.bound_index_q == u_mutant.u_sched.bound_index_q);
      assume (u_gold.u_sched.bound_acc_q == u_mutant.u_sched.bound_acc_q);
      assume (u_gold.u_sched.bounds_done_q == u_mutant.u_sched.bounds_done_q);
      assume (u_gold.u_sched.bound == u_mutant.u_sched.bound);
      assume (u_gold.u_sched.hstate_q == u_mutant.u_sched.hstate_q);
      assume (u_gold.u_sched.h_q == u_mutant.u_sched.h_q);
      assume (u_gold.u_sched.gap_q == u_mutant.u_sched.gap_q);
      assume (u_gold.u_sched.step_q == u_mutant.u_sched.step_q);
      assume (u_gold.u_sched.diff_q == u_mutant.u_sched.diff_q);
      assume (u_gold.u_sched.buf_q == u_mutant.u_sched.buf_q);
      assume (u_gold.u_sched.prev_buf_q == u_mutant.u_sched.prev_buf_q);
      assume (u_gold.u_sched.hi_active == u_mutant.u_sched.hi_active);
      assume (u_gold.u_sched.flush == u_mutant.u_sched.flush);
      assume (u_gold.u_sched.xchg == u_mutant.u_sched.xchg);
      assume (u_gold.u_sched.xchg_load == u_mutant.u_sched.xchg_load);
      assume (u_gold.u_sched.rd_adv == u_mutant.u_sched.rd_adv);
      assume (u_gold.u_sched.rd_first == u_mutant.u_sched.rd_first);
      assume (u_gold.u_sched.qpp_setup == u_mutant.u_sched.qpp_setup);
      assume (u_gold.u_sched.qpp_restart == u_mutant.u_sched.qpp_restart);
      assume (u_gold.u_sched.qpp_interleaved == u_mutant.u_sched.qpp_interleaved);
      assume (u_gold.u_sched.cfg_dec == u_mutant.u_sched.cfg_dec);
      assume (u_gold.u_sched.cfg_uniform == u_mutant.u_sched.cfg_uniform);
      assume (u_gold.u_sched.la_zero == u_mutant.u_sched.la_zero);
      assume (u_gold.u_sched.cmp_en == u_mutant.u_sched.cmp_en);
      assume (u_gold.u_sched.hi_end == u_mutant.u_sched.hi_end);
      assume (u_gold.u_sched.hi_stable == u_mutant.u_sched.hi_stable);
      assume (u_gold.u_sched.cfg_nu == u_mutant.u_sched.cfg_nu);
      assume (u_gold.u_sched.cfg_fb == u_mutant.u_sched.cfg_fb);
      assume (u_gold.u_sched.cfg_ff == u_mutant.u_sched.cfg_ff);
      assume (u_gold.u_sched.cfg_seg_len == u_mutant.u_sched.cfg_seg_len);
      assume (u_gold.u_sched.cfg_win == u_mutant.u_sched.cfg_win);
      assume (u_gold.u_sched.cfg_term == u_mutant.u_sched.cfg_term);
      assume (u_gold.u_sched.cfg_ext_scale == u_mutant.u_sched.cfg_ext_scale);
      assume (u_gold.u_sched.cfg_tail_ls == u_mutant.u_sched.cfg_tail_ls);
      assume (u_gold.u_sched.cfg_tail_lp == u_mutant.u_sched.cfg_tail_lp);
      assume (u_gold.u_sched.engine_active == u_mutant.u_sched.engine_active);
      assume (u_gold.u_hd.diff_q == u_mutant.u_hd.diff_q);
      assume (u_gold.u_hd.cmp_valid_q == u_mutant.u_hd.cmp_valid_q);
      assume (u_gold.u_hd.chk_rd_data == u_mutant.u_hd.chk_rd_data);
      assume (u_gold.u_hd.out_rd_data == u_mutant.u_hd.out_rd_data);
      for (int buffer = 0; buffer < HD_BUFS; buffer++) begin
        assume (u_gold.u_hd.bound_q[buffer] == u_mutant.u_hd.bound_q[buffer]);
        for (int bank = 0; bank < NUM_MAP; bank++) begin
          assume (u_gold.u_hd.hd_q[buffer][bank] == u_mutant.u_hd.hd_q[buffer][bank]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_same_outputs : assert (seen_gold == seen_mutant);
    end
  end

  // the compare is enabled in a later half-iteration, where the two sides agree again
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_stable_compare : cover (cmp_en_gold && cmp_en_mutant && u_gold.hi_end && u_gold.hi_stable);
    end
  end

endmodule
