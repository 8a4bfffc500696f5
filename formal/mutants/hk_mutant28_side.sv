module hk_mutant28_side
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
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic     [JOB_SLOTS-1:0]                           kill,
    input  logic     [          1:0]                           set_ready,
    input  logic                                               set_older,
    input  handle_t  [          1:0]                           set_handle,
    input  dec_cfg_t [          1:0]                           set_cfg,
    input  logic     [          1:0][TAIL_LLRS-1:0][LLR_W-1:0] tails,
    input  logic                                               qpp_setup_done,
    input  logic                                               qpp_conflict,
    input  logic                                               hi_done,
    input  logic                                               other_busy,
    input  logic     [  NUM_MAP-1:0]                           wr_valid,
    input  logic     [  NUM_MAP-1:0][    OFS_W-1:0]            wr_ofs,
    input  logic     [  NUM_MAP-1:0]                           wr_bit,
    input  logic                                               ecc_double,
    input  logic                                               ecc_pending,
    input  logic                                               alloc_ok,
    input  logic     [    BUF_W-1:0]                           alloc_buf,
    input  logic                                               stop,
    input  logic                                               error_grant,
    input  logic                                               rel_grant,
    input  logic     [    BUF_W-1:0]                           chk_buf,
    input  logic                                               chk_rd_en,
    input  logic     [   BYTE_W-1:0]                           chk_rd_addr,
    input  logic     [    BUF_W-1:0]                           out_buf,
    input  logic                                               out_rd_en,
    input  logic     [   BYTE_W-1:0]                           out_rd_addr,
    output logic     [       1023:0]                           seen,
    output logic                                               cmp_en
);

  logic                             dec_take;
  logic                             dec_take_set;
  logic                             dec_free;
  logic                             dec_set;
  logic    [    K_W-1:0]            qpp_k;
  logic    [    P_W-1:0]            qpp_p;
  logic    [    K_W-1:0]            qpp_l;
  logic    [  WIN_W-1:0]            qpp_win;
  logic    [    K_W-2:0]            qpp_f1;
  logic    [    K_W-2:0]            qpp_f2;
  logic                             qpp_setup;
  logic                             qpp_restart;
  logic                             qpp_interleaved;
  logic                             hi_active;
  logic                             flush;
  logic                             xchg_load;
  logic                             xchg;
  logic    [NUM_MAP-1:0]            engine_active;
  logic    [        2:0]            cfg_nu;
  logic    [        4:0]            cfg_fb;
  logic    [        4:0]            cfg_ff;
  logic    [    K_W-1:0]            cfg_seg_len;
  logic    [  WIN_W-1:0]            cfg_win;
  logic                             cfg_dec;
  logic                             cfg_uniform;
  logic                             cfg_term;
  logic    [SCALE_W-1:0]            cfg_ext_scale;
  logic    [ MAX_NU-1:0][LLR_W-1:0] cfg_tail_ls;
  logic    [ MAX_NU-1:0][LLR_W-1:0] cfg_tail_lp;
  logic                             rd_adv;
  logic                             rd_first;
  logic    [  OFS_W-1:0]            rd_step;
  logic                             la_zero;
  logic                             wr_busy;
  logic                             cmp_diff;
  logic                             cmp_busy;
  logic    [  BUF_W-1:0]            hd_buf;
  logic    [  BUF_W-1:0]            cmp_buf;
  logic                             bound_load;
  logic    [NUM_MAP-1:0][ BYTE_W:0] bound;
  logic                             ecc_clear;
  logic                             job_begin;
  handle_t                          job_handle;
  logic                             job_stop_crc;
  logic                             job_stop_stab;
  logic                             job_crc_on;
  logic    [ ITER_W-1:0]            job_max_half;
  logic                             job_drop;
  logic                             job_done;
  logic                             job_end;
  logic                             hi_begin;
  logic    [ ITER_W-1:0]            hi_number;
  logic                             hi_end;
  logic                             hi_stable;
  logic                             error_req;
  status_e                          error_status;
  logic                             rel_req;
  logic    [        7:0]            chk_rd_data;
  logic    [        7:0]            out_rd_data;

  // the write-busy term of hk_iter: the other writers, the hard decisions and their compare
  assign wr_busy = other_busy || |wr_valid || cmp_busy;

  hk_iter_sched #(
      .NUM_MAP(NUM_MAP),
      .L_MAX  (L_MAX),
      .KMAX   (KMAX),
      .LLR_W  (LLR_W),
      .HD_BUFS(HD_BUFS)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill),
      .set_ready(set_ready),
      .set_older(set_older),
      .set_handle(set_handle),
      .set_cfg(set_cfg),
      .tails(tails),
      .dec_take(dec_take),
      .dec_take_set(dec_take_set),
      .dec_free(dec_free),
      .dec_set(dec_set),
      .qpp_k(qpp_k),
      .qpp_p(qpp_p),
      .qpp_l(qpp_l),
      .qpp_win(qpp_win),
      .qpp_f1(qpp_f1),
      .qpp_f2(qpp_f2),
      .qpp_setup(qpp_setup),
      .qpp_setup_done(qpp_setup_done),
      .qpp_restart(qpp_restart),
      .qpp_interleaved(qpp_interleaved),
      .qpp_conflict(qpp_conflict),
      .hi_active(hi_active),
      .flush(flush),
      .xchg_load(xchg_load),
      .xchg(xchg),
      .engine_active(engine_active),
      .cfg_nu(cfg_nu),
      .cfg_fb(cfg_fb),
      .cfg_ff(cfg_ff),
      .cfg_seg_len(cfg_seg_len),
      .cfg_win(cfg_win),
      .cfg_dec(cfg_dec),
      .cfg_uniform(cfg_uniform),
      .cfg_term(cfg_term),
      .cfg_ext_scale(cfg_ext_scale),
      .cfg_tail_ls(cfg_tail_ls),
      .cfg_tail_lp(cfg_tail_lp),
      .hi_done(hi_done),
      .rd_adv(rd_adv),
      .rd_first(rd_first),
      .rd_step(rd_step),
      .la_zero(la_zero),
      .wr_busy(wr_busy),
      .cmp_diff(cmp_diff),
      .hd_buf(hd_buf),
      .cmp_buf(cmp_buf),
      .cmp_en(cmp_en),
      .bound_load(bound_load),
      .bound(bound),
      .ecc_double(ecc_double),
      .ecc_pending(ecc_pending),
      .ecc_clear(ecc_clear),
      .job_begin(job_begin),
      .job_handle(job_handle),
      .job_stop_crc(job_stop_crc),
      .job_stop_stab(job_stop_stab),
      .job_crc_on(job_crc_on),
      .job_max_half(job_max_half),
      .job_drop(job_drop),
      .job_done(job_done),
      .job_end(job_end),
      .hi_begin(hi_begin),
      .hi_number(hi_number),
      .hi_end(hi_end),
      .hi_stable(hi_stable),
      .alloc_ok(alloc_ok),
      .alloc_buf(alloc_buf),
      .stop(stop),
      .error_req(error_req),
      .error_status(error_status),
      .error_grant(error_grant),
      .rel_req(rel_req),
      .rel_grant(rel_grant)
  );

  hk_iter_hd #(
      .NUM_MAP(NUM_MAP),
      .L_MAX  (L_MAX),
      .KMAX   (KMAX),
      .HD_BUFS(HD_BUFS)
  ) u_hd (
      .clk(clk),
      .rst_n(rst_n),
      .wr_buf(hd_buf),
      .wr_valid(wr_valid),
      .wr_ofs(wr_ofs),
      .wr_bit(wr_bit),
      .cmp_en(cmp_en),
      .cmp_buf(cmp_buf),
      .cmp_busy(cmp_busy),
      .cmp_diff(cmp_diff),
      .bound_load(bound_load),
      .bound_buf(alloc_buf),
      .bound(bound),
      .chk_buf(chk_buf),
      .chk_rd_en(chk_rd_en),
      .chk_rd_addr(chk_rd_addr),
      .chk_rd_data(chk_rd_data),
      .out_buf(out_buf),
      .out_rd_en(out_rd_en),
      .out_rd_addr(out_rd_addr),
      .out_rd_data(out_rd_data)
  );

  // every output of the pair except cmp_en, which the mutant changes, and cmp_diff, which
  // only the scheduler sees
  assign seen = 1024'({
    dec_take,
    dec_take_set,
    dec_free,
    dec_set,
    qpp_k,
    qpp_p,
    qpp_l,
    qpp_win,
    qpp_f1,
    qpp_f2,
    qpp_setup,
    qpp_restart,
    qpp_interleaved,
    hi_active,
    flush,
    xchg_load,
    xchg,
    engine_active,
    cfg_nu,
    cfg_fb,
    cfg_ff,
    cfg_seg_len,
    cfg_win,
    cfg_dec,
    cfg_uniform,
    cfg_term,
    cfg_ext_scale,
    cfg_tail_ls,
    cfg_tail_lp,
    rd_adv,
    rd_first,
    rd_step,
    la_zero,
    hd_buf,
    cmp_buf,
    bound_load,
    bound,
    ecc_clear,
    job_begin,
    job_handle,
    job_stop_crc,
    job_stop_stab,
    job_crc_on,
    job_max_half,
    job_drop,
    job_done,
    job_end,
    hi_begin,
    hi_number,
    hi_end,
    hi_stable,
    error_req,
    error_status,
    rel_req,
    cmp_busy,
    chk_rd_data,
    out_rd_data
  });

endmodule
