module hk_iter_lint
  import hk_pkg::*;
#(
    parameter int NUM_MAP = 8,
    parameter int KMAX = 8192,
    parameter int LLR_W = 6,
    parameter int RADIX = 2,
    localparam int STEPS = radix_steps(RADIX),
    localparam int EXT_W = LLR_W + 1,
    localparam int MET_W = met_w(LLR_W, RADIX),
    localparam int L_MAX = hk_iter_pkg::seg_max(KMAX, NUM_MAP),
    localparam int BANK_W = hk_iter_pkg::bank_w(NUM_MAP),
    localparam int OFS_W = $clog2(L_MAX),
    localparam int WORD_W = hk_iter_pkg::load_word_w(L_MAX),
    localparam int BUF_W = hk_iter_pkg::buf_w(hd_bufs(NUM_MAP)),
    localparam int BYTE_W = $clog2(KMAX / 8),
    localparam int CHK_W = check_w(NUM_MAP, RADIX)
) (
    input logic clk,
    input logic rst_n,

    // load
    input  logic                            start_valid,
    output logic                            start_ready,
    input  handle_t                         start_handle,
    input  logic                            word_valid,
    output logic                            word_ready,
    input  logic                            word_tail,
    input  logic    [       1:0]            word_stream,
    input  logic    [BANK_W-1:0]            word_bank,
    input  logic    [WORD_W-1:0]            word_addr,
    input  logic    [       7:0][LLR_W-1:0] word_llr,
    input  logic                            word_last,
    input  logic                            load_abort,

    // engines
    output logic [NUM_MAP-1:0][           2:0]            cfg_nu,
    output logic [NUM_MAP-1:0][           4:0]            cfg_fb,
    output logic [NUM_MAP-1:0][           4:0]            cfg_ff,
    output logic [NUM_MAP-1:0][       K_W-1:0]            cfg_seg_len,
    output logic [NUM_MAP-1:0][     WIN_W-1:0]            cfg_win,
    output logic [NUM_MAP-1:0]                            cfg_dec,
    output logic [NUM_MAP-1:0]                            cfg_uniform,
    output logic [NUM_MAP-1:0]                            cfg_first,
    output logic [NUM_MAP-1:0]                            cfg_last,
    output logic [NUM_MAP-1:0]                            cfg_term,
    output logic [NUM_MAP-1:0][   SCALE_W-1:0]            cfg_ext_scale,
    output logic [NUM_MAP-1:0][    MAX_NU-1:0][LLR_W-1:0] cfg_tail_ls,
    output logic [NUM_MAP-1:0][    MAX_NU-1:0][LLR_W-1:0] cfg_tail_lp,
    output logic [NUM_MAP-1:0]                            cfg_db,
    output logic [NUM_MAP-1:0][           4:0]            cfg_fb2,
    output logic [NUM_MAP-1:0][           5:0]            cfg_fy,
    output logic [NUM_MAP-1:0][           5:0]            cfg_fw,
    output logic [NUM_MAP-1:0]                            hi_start,
    output logic [NUM_MAP-1:0]                            en,
    output logic [NUM_MAP-1:0]                            flush,
    output logic [NUM_MAP-1:0]                            xchg,
    output logic [NUM_MAP-1:0]                            step_valid,
    output logic [NUM_MAP-1:0][     STEPS-1:0][LLR_W-1:0] step_ls,
    output logic [NUM_MAP-1:0][     STEPS-1:0][EXT_W-1:0] step_la,
    output logic [NUM_MAP-1:0][     STEPS-1:0][LLR_W-1:0] step_lp,
    output logic [NUM_MAP-1:0][     EXT_W-1:0]            step_la_third,
    input  logic [NUM_MAP-1:0]                            out_valid,
    input  logic [NUM_MAP-1:0][       K_W-1:0]            out_step,
    input  logic [NUM_MAP-1:0][     STEPS-1:0][EXT_W-1:0] out_le,
    input  logic [NUM_MAP-1:0][     STEPS-1:0]            out_hd,
    input  logic [NUM_MAP-1:0][     EXT_W-1:0]            out_le_third,
    input  logic [NUM_MAP-1:0]                            hi_done,
    input  logic [NUM_MAP-1:0][MAX_STATES-1:0][MET_W-1:0] alpha_out,
    input  logic [NUM_MAP-1:0][MAX_STATES-1:0][MET_W-1:0] beta_out,
    output logic [NUM_MAP-1:0][MAX_STATES-1:0][MET_W-1:0] alpha_in,
    output logic [NUM_MAP-1:0][MAX_STATES-1:0][MET_W-1:0] beta_in,

    // interleaver
    output logic [    K_W-1:0]                        qpp_cfg_k,
    output logic [    P_W-1:0]                        qpp_cfg_p,
    output logic [    K_W-1:0]                        qpp_cfg_l,
    output logic [  WIN_W-1:0]                        qpp_cfg_win,
    output logic [    K_W-2:0]                        qpp_cfg_f1,
    output logic [    K_W-2:0]                        qpp_cfg_f2,
    output logic                                      qpp_cfg_db,
    output logic                                      qpp_setup,
    input  logic                                      qpp_setup_done,
    output logic                                      qpp_restart,
    output logic                                      qpp_interleaved,
    output logic                                      qpp_rd_adv,
    input  logic [NUM_MAP-1:0][STEPS-1:0][BANK_W-1:0] qpp_rd_bank,
    input  logic [NUM_MAP-1:0][STEPS-1:0][ OFS_W-1:0] qpp_rd_ofs,
    output logic                                      qpp_wr_adv,
    input  logic [NUM_MAP-1:0][STEPS-1:0][BANK_W-1:0] qpp_wr_bank,
    input  logic [NUM_MAP-1:0][STEPS-1:0][ OFS_W-1:0] qpp_wr_ofs,
    input  logic                                      qpp_conflict,

    // hard decision lanes
    output logic                 chk_valid,
    input  logic                 chk_ready,
    output logic    [ BUF_W-1:0] chk_buf,
    output handle_t              chk_handle,
    input  logic                 chk_rd_en,
    input  logic    [BYTE_W-1:0] chk_rd_addr,
    output logic    [ CHK_W-1:0] chk_rd_data,
    input  logic                 chk_done,
    input  logic    [ BUF_W-1:0] chk_done_buf,
    input  logic                 chk_pass,
    output logic                 out_valid_hd,
    input  logic                 out_ready,
    output logic    [ BUF_W-1:0] out_buf,
    output handle_t              out_handle,
    output logic    [ITER_W-1:0] out_half_iters,
    output logic                 out_nonconv,
    input  logic                 out_rd_en,
    input  logic    [BYTE_W-1:0] out_rd_addr,
    output logic    [       7:0] out_rd_data,
    input  logic                 out_release,
    input  logic    [ BUF_W-1:0] out_release_buf,

    // context, events, kill and registers
    output logic                     ctx_req_valid,
    input  logic                     ctx_req_ready,
    output handle_t                  ctx_req_handle,
    input  logic                     ctx_rsp_valid,
    input  job_ctx_t                 ctx_rsp_ctx,
    output logic                     evt_valid,
    input  logic                     evt_ready,
    output job_evt_t                 evt_evt,
    input  logic     [JOB_SLOTS-1:0] kill_vector,
    input  ecc_mem_e                 ecc_inject_mem,
    input  logic                     ecc_inject_double,
    input  logic                     ecc_inject_arm,
    input  logic                     ecc_inject_write,
    output logic                     ext_ecc_armed,
    output logic                     ext_ecc_corr,
    output logic                     ext_ecc_uncorr
);

  hk_load_if #(
      .LLR_W (LLR_W),
      .BANK_W(BANK_W),
      .WORD_W(WORD_W)
  ) load ();
  hk_engine_if #(
      .LLR_W(LLR_W),
      .RADIX(RADIX)
  ) eng[NUM_MAP] ();
  hk_addr_if #(
      .NUM_MAP(NUM_MAP),
      .BANK_W (BANK_W),
      .OFS_W  (OFS_W),
      .RADIX  (RADIX)
  ) addr ();
  hk_hd_if #(
      .BUF_W (BUF_W),
      .BYTE_W(BYTE_W),
      .CHK_W (CHK_W)
  ) hd ();
  hk_ctx_if ctx ();
  hk_evt_if evt_port ();
  hk_kill_if kill_port ();
  hk_csr_if csr ();

  assign load.start_valid = start_valid;
  assign start_ready = load.start_ready;
  assign load.start_handle = start_handle;
  assign load.word_valid = word_valid;
  assign word_ready = load.word_ready;
  assign load.word_tail = word_tail;
  assign load.word_stream = word_stream;
  assign load.word_bank = word_bank;
  assign load.word_addr = word_addr;
  assign load.word_llr = word_llr;
  assign load.word_last = word_last;
  assign load.abort = load_abort;

  for (genvar engine = 0; engine < NUM_MAP; engine++) begin : g_engine
    assign cfg_nu[engine] = eng[engine].cfg_nu;
    assign cfg_fb[engine] = eng[engine].cfg_fb;
    assign cfg_ff[engine] = eng[engine].cfg_ff;
    assign cfg_seg_len[engine] = eng[engine].cfg_seg_len;
    assign cfg_win[engine] = eng[engine].cfg_win;
    assign cfg_dec[engine] = eng[engine].cfg_dec;
    assign cfg_uniform[engine] = eng[engine].cfg_uniform;
    assign cfg_first[engine] = eng[engine].cfg_first;
    assign cfg_last[engine] = eng[engine].cfg_last;
    assign cfg_term[engine] = eng[engine].cfg_term;
    assign cfg_ext_scale[engine] = eng[engine].cfg_ext_scale;
    assign cfg_tail_ls[engine] = eng[engine].cfg_tail_ls;
    assign cfg_tail_lp[engine] = eng[engine].cfg_tail_lp;
    assign hi_start[engine] = eng[engine].hi_start;
    assign en[engine] = eng[engine].en;
    assign flush[engine] = eng[engine].flush;
    assign xchg[engine] = eng[engine].xchg;
    assign step_valid[engine] = eng[engine].step_valid;
    assign step_ls[engine] = eng[engine].step_ls;
    assign step_la[engine] = eng[engine].step_la;
    assign step_lp[engine] = eng[engine].step_lp;
    assign eng[engine].out_valid = out_valid[engine];
    assign eng[engine].out_step = out_step[engine];
    assign eng[engine].out_le = out_le[engine];
    assign eng[engine].out_hd = out_hd[engine];
    assign eng[engine].hi_done = hi_done[engine];
    assign eng[engine].alpha_out = alpha_out[engine];
    assign eng[engine].beta_out = beta_out[engine];
    assign alpha_in[engine] = eng[engine].alpha_in;
    assign beta_in[engine] = eng[engine].beta_in;
    assign cfg_db[engine] = eng[engine].cfg_db;
    assign cfg_fb2[engine] = eng[engine].cfg_fb2;
    assign cfg_fy[engine] = eng[engine].cfg_fy;
    assign cfg_fw[engine] = eng[engine].cfg_fw;
    assign step_la_third[engine] = eng[engine].step_la_third;
    assign eng[engine].out_le_third = out_le_third[engine];
  end

  assign qpp_cfg_k = addr.cfg_k;
  assign qpp_cfg_p = addr.cfg_p;
  assign qpp_cfg_l = addr.cfg_l;
  assign qpp_cfg_win = addr.cfg_win;
  assign qpp_cfg_f1 = addr.cfg_f1;
  assign qpp_cfg_f2 = addr.cfg_f2;
  assign qpp_cfg_db = addr.cfg_db;
  assign qpp_setup = addr.setup;
  assign addr.setup_done = qpp_setup_done;
  assign qpp_restart = addr.restart;
  assign qpp_interleaved = addr.interleaved;
  assign qpp_rd_adv = addr.rd_adv;
  assign addr.rd_bank = qpp_rd_bank;
  assign addr.rd_ofs = qpp_rd_ofs;
  assign qpp_wr_adv = addr.wr_adv;
  assign addr.wr_bank = qpp_wr_bank;
  assign addr.wr_ofs = qpp_wr_ofs;
  assign addr.conflict = qpp_conflict;

  assign chk_valid = hd.chk_valid;
  assign hd.chk_ready = chk_ready;
  assign chk_buf = hd.chk_buf;
  assign chk_handle = hd.chk_handle;
  assign hd.chk_rd_en = chk_rd_en;
  assign hd.chk_rd_addr = chk_rd_addr;
  assign chk_rd_data = hd.chk_rd_data;
  assign hd.chk_done = chk_done;
  assign hd.chk_done_buf = chk_done_buf;
  assign hd.chk_pass = chk_pass;
  assign out_valid_hd = hd.out_valid;
  assign hd.out_ready = out_ready;
  assign out_buf = hd.out_buf;
  assign out_handle = hd.out_handle;
  assign out_half_iters = hd.out_half_iters;
  assign out_nonconv = hd.out_nonconv;
  assign hd.out_rd_en = out_rd_en;
  assign hd.out_rd_addr = out_rd_addr;
  assign out_rd_data = hd.out_rd_data;
  assign hd.out_release = out_release;
  assign hd.out_release_buf = out_release_buf;

  assign ctx_req_valid = ctx.req_valid;
  assign ctx.req_ready = ctx_req_ready;
  assign ctx_req_handle = ctx.req_handle;
  assign ctx.rsp_valid = ctx_rsp_valid;
  assign ctx.rsp_ctx = ctx_rsp_ctx;
  assign evt_valid = evt_port.valid;
  assign evt_port.ready = evt_ready;
  assign evt_evt = evt_port.evt;
  assign kill_port.kill = kill_vector;
  assign csr.ecc_inject_mem = ecc_inject_mem;
  assign csr.ecc_inject_double = ecc_inject_double;
  assign csr.ecc_inject_arm = ecc_inject_arm;
  assign csr.ecc_inject_write = ecc_inject_write;
  assign ext_ecc_armed = csr.ext_ecc_armed;
  assign ext_ecc_corr = csr.ext_ecc_corr;
  assign ext_ecc_uncorr = csr.ext_ecc_uncorr;

  // register port members that belong to other units
  logic unused_csr;

  assign csr.dma_timeout = '0;
  assign csr.sb_ecc_armed = 1'b0;
  assign csr.sb_ecc_corr = 1'b0;
  assign csr.sb_ecc_uncorr = 1'b0;
  assign csr.rd_ids_exhausted = 1'b0;
  assign csr.wr_ids_exhausted = 1'b0;
  assign csr.job_wr_pending = '0;
  assign csr.job_rd_pending = '0;
  assign csr.dma_idle = 1'b1;
  assign unused_csr = ^{csr.dma_timeout, csr.sb_ecc_armed, csr.sb_ecc_corr,
                        csr.sb_ecc_uncorr, csr.rd_ids_exhausted, csr.wr_ids_exhausted,
                        csr.job_wr_pending, csr.job_rd_pending, csr.dma_idle};

  hk_iter #(
      .NUM_MAP(NUM_MAP),
      .KMAX(KMAX),
      .LLR_W(LLR_W),
      .RADIX(RADIX)
  ) u_iter (
      .clk(clk),
      .rst_n(rst_n),
      .load(load),
      .eng(eng),
      .addr(addr),
      .hd(hd),
      .ctx(ctx),
      .evt(evt_port),
      .kill(kill_port),
      .csr(csr)
  );

endmodule
