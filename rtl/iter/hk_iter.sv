module hk_iter #(
    parameter int NUM_MAP = 8,
    parameter int KMAX = 8192,
    parameter int LLR_W = 6,
    parameter int RADIX = 2
) (
    input logic clk,
    input logic rst_n,

    hk_load_if.dst    load,
    hk_engine_if.iter eng [NUM_MAP],
    hk_addr_if.iter   addr,
    hk_hd_if.iter     hd,
    hk_ctx_if.unit    ctx,
    hk_evt_if.unit    evt,
    hk_kill_if.unit   kill,
    hk_csr_if.iter    csr
);

  import hk_pkg::*;
  import hk_iter_pkg::*;

  localparam int EXT_W = hk_pkg::ext_w(LLR_W);
  localparam int MET_W = hk_pkg::met_w(LLR_W, RADIX);
  localparam int LANES = hk_pkg::radix_steps(RADIX);
  localparam int L_MAX = hk_iter_pkg::seg_max(KMAX, NUM_MAP);
  localparam int HD_BUFS = hk_pkg::hd_bufs(NUM_MAP);
  localparam int BANK_W = hk_iter_pkg::bank_w(NUM_MAP);
  localparam int OFS_W = $clog2(L_MAX);
  localparam int CHK_W = hk_pkg::check_w(NUM_MAP, RADIX);
  localparam int BYTE_W = $clog2(KMAX / 8);
  localparam int BUF_W = hk_iter_pkg::buf_w(HD_BUFS);
  localparam int LOAD_WORD_W = hk_iter_pkg::load_word_w(L_MAX);

  // at radix 4 every interleaved memory has an even and an odd half per bank, and the
  // crossbars connect engine lanes to these bank ports
  localparam int PORTS = NUM_MAP * LANES;
  localparam int PORT_OFS_W = OFS_W - LANES + 1;

  // load side
  logic                                  ld_valid;
  logic                                  ld_set;
  logic                                  ld_tail;
  logic     [            1:0]            ld_stream;
  logic     [     BANK_W-1:0]            ld_bank;
  logic     [LOAD_WORD_W-1:0]            ld_addr;
  logic     [            7:0][LLR_W-1:0] ld_llr;
  logic                                  tail_clear;
  logic                                  tail_clear_set;
  logic     [            1:0]            set_ready;
  logic                                  set_older;
  handle_t  [            1:0]            set_handle;
  dec_cfg_t [            1:0]            set_cfg;
  logic                                  dec_take;
  logic                                  dec_take_set;
  logic                                  dec_free;
  logic                                  dec_set;
  logic                                  take_valid;
  handle_t                               take_handle;
  logic     [            1:0]            set_rel_req;
  logic     [            1:0]            set_rel_grant;

  hk_iter_jobs #(
      .NUM_MAP(NUM_MAP),
      .L_MAX  (L_MAX),
      .LLR_W  (LLR_W)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .load(load),
      .ctx(ctx),
      .kill(kill.kill),
      .ld_valid(ld_valid),
      .ld_set(ld_set),
      .ld_tail(ld_tail),
      .ld_stream(ld_stream),
      .ld_bank(ld_bank),
      .ld_addr(ld_addr),
      .ld_llr(ld_llr),
      .tail_clear(tail_clear),
      .tail_clear_set(tail_clear_set),
      .set_ready(set_ready),
      .set_older(set_older),
      .set_handle(set_handle),
      .set_cfg(set_cfg),
      .dec_take(dec_take),
      .dec_take_set(dec_take_set),
      .dec_free(dec_free),
      .dec_free_set(dec_set),
      .take_valid(take_valid),
      .take_handle(take_handle),
      .rel_req(set_rel_req),
      .rel_grant(set_rel_grant)
  );

  // scheduler
  logic    [        1:0][TAIL_LLRS-1:0][LLR_W-1:0] tails;
  logic                                            hi_active;
  logic                                            flush;
  logic                                            xchg_load;
  logic                                            xchg;
  logic    [NUM_MAP-1:0]                           engine_active;
  logic    [        2:0]                           cfg_nu;
  logic    [        4:0]                           cfg_fb;
  logic    [        4:0]                           cfg_ff;
  logic    [    K_W-1:0]                           cfg_seg_len;
  logic    [  WIN_W-1:0]                           cfg_win;
  logic                                            cfg_dec;
  logic                                            cfg_uniform;
  logic                                            cfg_term;
  logic    [SCALE_W-1:0]                           cfg_ext_scale;
  logic    [ MAX_NU-1:0][    LLR_W-1:0]            cfg_tail_ls;
  logic    [ MAX_NU-1:0][    LLR_W-1:0]            cfg_tail_lp;
  logic                                            cfg_db;
  logic                                            cfg_swap;
  logic    [        4:0]                           cfg_fb2;
  logic    [        5:0]                           cfg_fy;
  logic    [        5:0]                           cfg_fw;
  logic                                            rd_adv;
  logic                                            rd_first;
  logic    [  OFS_W-1:0]                           rd_step;
  logic                                            la_zero;
  logic                                            wr_busy;
  logic                                            cmp_diff;
  logic    [  BUF_W-1:0]                           hd_buf;
  logic    [  BUF_W-1:0]                           cmp_buf;
  logic                                            cmp_en;
  logic                                            bound_load;
  logic    [NUM_MAP-1:0][     BYTE_W:0]            bound;
  logic                                            ecc_double_any;
  logic                                            ecc_pending;
  logic                                            ecc_clear;
  logic                                            job_begin;
  handle_t                                         job_handle;
  logic                                            job_stop_crc;
  logic                                            job_stop_stab;
  logic                                            job_crc_on;
  logic    [ ITER_W-1:0]                           job_max_half;
  logic                                            job_drop;
  logic                                            job_done;
  logic                                            job_end;
  logic                                            hi_begin;
  logic    [ ITER_W-1:0]                           hi_number;
  logic                                            hi_end;
  logic                                            hi_stable;
  logic                                            alloc_ok;
  logic    [  BUF_W-1:0]                           alloc_buf;
  logic                                            stop;
  logic                                            error_req;
  status_e                                         error_status;
  logic                                            error_grant;
  logic                                            dec_rel_req;
  logic                                            dec_rel_grant;
  logic                                            hi_done;

  assign hi_done = eng[0].hi_done;

  hk_iter_sched #(
      .NUM_MAP(NUM_MAP),
      .L_MAX(L_MAX),
      .KMAX(KMAX),
      .LLR_W(LLR_W),
      .HD_BUFS(HD_BUFS),
      .RADIX(RADIX)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill.kill),
      .set_ready(set_ready),
      .set_older(set_older),
      .set_handle(set_handle),
      .set_cfg(set_cfg),
      .tails(tails),
      .dec_take(dec_take),
      .dec_take_set(dec_take_set),
      .dec_free(dec_free),
      .dec_set(dec_set),
      .qpp_k(addr.cfg_k),
      .qpp_p(addr.cfg_p),
      .qpp_l(addr.cfg_l),
      .qpp_win(addr.cfg_win),
      .qpp_f1(addr.cfg_f1),
      .qpp_f2(addr.cfg_f2),
      .qpp_db(addr.cfg_db),
      .qpp_setup(addr.setup),
      .qpp_setup_done(addr.setup_done),
      .qpp_restart(addr.restart),
      .qpp_interleaved(addr.interleaved),
      .qpp_conflict(addr.conflict),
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
      .cfg_db(cfg_db),
      .cfg_swap(cfg_swap),
      .cfg_fb2(cfg_fb2),
      .cfg_fy(cfg_fy),
      .cfg_fw(cfg_fw),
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
      .ecc_double(ecc_double_any),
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
      .rel_req(dec_rel_req),
      .rel_grant(dec_rel_grant)
  );

  // step reads
  logic [  PORTS-1:0]                            bank_rd_valid;
  logic [  PORTS-1:0][PORT_OFS_W-1:0]            bank_rd_ofs;
  logic [  PORTS-1:0]                            ext_rd_valid;
  logic                                          rd_dec2;
  logic                                          par_rd_valid;
  logic [  OFS_W-1:0]                            par_rd_ofs;
  logic [  PORTS-1:0][     LLR_W-1:0]            sys_llr;
  logic [  PORTS-1:0][     EXT_W-1:0]            ext_rd_data;
  logic [NUM_MAP-1:0][     EXT_W-1:0]            ext_rd_third;
  logic [NUM_MAP-1:0][     LANES-1:0][LLR_W-1:0] par_llr;
  logic                                          step_start;
  logic                                          step_valid;
  logic [  PORTS-1:0][     LLR_W-1:0]            step_ls;
  logic [  PORTS-1:0][     EXT_W-1:0]            step_la;
  logic [NUM_MAP-1:0][     EXT_W-1:0]            step_la_third;
  logic [NUM_MAP-1:0][     LANES-1:0][LLR_W-1:0] step_lp;

  assign addr.rd_adv = rd_adv;

  hk_iter_read #(
      .NUM_MAP(NUM_MAP),
      .L_MAX  (L_MAX),
      .LLR_W  (LLR_W),
      .RADIX  (RADIX)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .engine_active(engine_active),
      .rd_adv(rd_adv),
      .rd_first(rd_first),
      .rd_step(rd_step),
      .la_zero(la_zero),
      .dec2(cfg_dec),
      .swap(cfg_swap),
      .rd_bank(addr.rd_bank),
      .rd_ofs(addr.rd_ofs),
      .bank_valid(bank_rd_valid),
      .bank_ofs(bank_rd_ofs),
      .ext_valid(ext_rd_valid),
      .mem_dec2(rd_dec2),
      .par_valid(par_rd_valid),
      .par_ofs(par_rd_ofs),
      .sys_llr(sys_llr),
      .ext_data(ext_rd_data),
      .ext_third(ext_rd_third),
      .par_llr(par_llr),
      .step_start(step_start),
      .step_valid(step_valid),
      .step_ls(step_ls),
      .step_la(step_la),
      .step_la_third(step_la_third),
      .step_lp(step_lp)
  );

  hk_iter_chan #(
      .NUM_MAP(NUM_MAP),
      .L_MAX  (L_MAX),
      .LLR_W  (LLR_W),
      .RADIX  (RADIX)
  ) u_chan (
      .clk(clk),
      .rst_n(rst_n),
      .ld_valid(ld_valid),
      .ld_set(ld_set),
      .ld_tail(ld_tail),
      .ld_stream(ld_stream),
      .ld_bank(ld_bank),
      .ld_addr(ld_addr),
      .ld_llr(ld_llr),
      .tail_clear(tail_clear),
      .tail_clear_set(tail_clear_set),
      .tails(tails),
      .rd_set(dec_set),
      .sys_valid(bank_rd_valid),
      .sys_ofs(bank_rd_ofs),
      .par_valid(par_rd_valid),
      .par_dec2(rd_dec2),
      .par_ofs(par_rd_ofs),
      .sys_llr(sys_llr),
      .par_llr(par_llr)
  );

  // extrinsic memories, decoder 1 reads A and writes B, one memory per bank port and at radix 4
  // a third one per bank for X(11) of double-binary jobs
  localparam int EXT_MEMS = NUM_MAP * (LANES + LANES / 2);

  logic [EXT_MEMS-1:0]                 ext_single;
  logic [EXT_MEMS-1:0]                 ext_double;
  logic [   PORTS-1:0]                 bank_wr_valid;
  logic [   PORTS-1:0][PORT_OFS_W-1:0] bank_wr_ofs;
  logic [   PORTS-1:0][     EXT_W-1:0] bank_wr_le;
  logic [   PORTS-1:0]                 bank_wr_hd;
  logic [ NUM_MAP-1:0]                 third_wr_valid;
  logic [ NUM_MAP-1:0][     EXT_W-1:0] third_wr_le;
  logic                                ext_wr_busy;

  hk_iter_ext #(
      .NUM_MAP(NUM_MAP),
      .L_MAX  (L_MAX / LANES),
      .EXT_W  (EXT_W),
      .LANES  (LANES)
  ) u_ext (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .rd_mem_b(rd_dec2),
      .rd_third(cfg_db),
      .rd_valid(ext_rd_valid),
      .rd_ofs(bank_rd_ofs),
      .rd_data(ext_rd_data),
      .rd_third_data(ext_rd_third),
      .rd_single(ext_single),
      .rd_double(ext_double),
      .wr_mem_b(!cfg_dec),
      .wr_valid(bank_wr_valid),
      .wr_ofs(bank_wr_ofs),
      .wr_data(bank_wr_le),
      .wr_third_valid(third_wr_valid),
      .wr_third_data(third_wr_le),
      .wr_busy(ext_wr_busy),
      .inject_write(csr.ecc_inject_write),
      .inject_arm(csr.ecc_inject_arm),
      .inject_mem(csr.ecc_inject_mem),
      .inject_double(csr.ecc_inject_double),
      .inject_armed(csr.ext_ecc_armed)
  );

  assign ecc_double_any = |ext_double;

  // write pipeline
  logic [NUM_MAP-1:0][LANES-1:0][EXT_W-1:0] out_le;
  logic [NUM_MAP-1:0][LANES-1:0]            out_hd;
  logic [NUM_MAP-1:0][EXT_W-1:0]            out_le_third;
  logic                                     wr_adv;
  logic                                     wr_swap;
  logic                                     write_busy;

  assign wr_adv = eng[0].out_valid && hi_active;
  assign addr.wr_adv = wr_adv;

  // out_step counts bits, so bit 1 is the parity of the couple step
  assign wr_swap = cfg_swap && cfg_dec && eng[0].out_step[1];

  hk_iter_write #(
      .NUM_MAP(NUM_MAP),
      .L_MAX  (L_MAX),
      .EXT_W  (EXT_W),
      .RADIX  (RADIX)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .engine_active(engine_active),
      .wr_adv(wr_adv),
      .db(cfg_db),
      .swap(wr_swap),
      .wr_bank(addr.wr_bank),
      .wr_ofs(addr.wr_ofs),
      .le(out_le),
      .hd(out_hd),
      .le_third(out_le_third),
      .bank_valid(bank_wr_valid),
      .bank_ofs(bank_wr_ofs),
      .bank_le(bank_wr_le),
      .bank_hd(bank_wr_hd),
      .third_valid(third_wr_valid),
      .third_le(third_wr_le),
      .busy(write_busy)
  );

  // hard decision buffers
  logic             cmp_busy;
  logic [BUF_W-1:0] chk_buf;
  logic [BUF_W-1:0] lane_buf;

  hk_iter_hd #(
      .NUM_MAP(NUM_MAP),
      .L_MAX(L_MAX),
      .KMAX(KMAX),
      .HD_BUFS(HD_BUFS),
      .RADIX(RADIX),
      .CHK_W(CHK_W)
  ) u_hd (
      .clk(clk),
      .rst_n(rst_n),
      .wr_buf(hd_buf),
      .wr_valid(bank_wr_valid),
      .wr_ofs(bank_wr_ofs),
      .wr_bit(bank_wr_hd),
      .cmp_en(cmp_en),
      .cmp_buf(cmp_buf),
      .cmp_busy(cmp_busy),
      .cmp_diff(cmp_diff),
      .bound_load(bound_load),
      .bound_buf(alloc_buf),
      .bound(bound),
      .chk_buf(chk_buf),
      .chk_rd_en(hd.chk_rd_en),
      .chk_rd_addr(BYTE_W'(hd.chk_rd_addr)),
      .chk_rd_data(hd.chk_rd_data),
      .out_buf(lane_buf),
      .out_rd_en(hd.out_rd_en),
      .out_rd_addr(BYTE_W'(hd.out_rd_addr)),
      .out_rd_data(hd.out_rd_data)
  );

  assign wr_busy = write_busy || ext_wr_busy || cmp_busy;

  // stop rules and lanes
  logic                pass_req;
  handle_t             pass_handle;
  logic                pass_grant;
  logic                out_rel_req;
  handle_t             out_rel_handle;
  logic                out_rel_grant;
  logic    [BUF_W-1:0] hd_out_buf;

  hk_iter_stop #(
      .HD_BUFS(HD_BUFS)
  ) u_stop (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill.kill),
      .job_begin(job_begin),
      .job_handle(job_handle),
      .stop_crc(job_stop_crc),
      .stop_stab(job_stop_stab),
      .crc_on(job_crc_on),
      .max_half(job_max_half),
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
      .chk_valid(hd.chk_valid),
      .chk_buf(chk_buf),
      .chk_handle(hd.chk_handle),
      .chk_ready(hd.chk_ready),
      .chk_done(hd.chk_done),
      .chk_done_buf(BUF_W'(hd.chk_done_buf)),
      .chk_pass(hd.chk_pass),
      .out_valid(hd.out_valid),
      .out_buf(hd_out_buf),
      .out_handle(hd.out_handle),
      .out_half_iters(hd.out_half_iters),
      .out_nonconv(hd.out_nonconv),
      .out_ready(hd.out_ready),
      .out_release(hd.out_release),
      .out_release_buf(BUF_W'(hd.out_release_buf)),
      .lane_buf(lane_buf),
      .pass_req(pass_req),
      .pass_handle(pass_handle),
      .pass_grant(pass_grant),
      .rel_req(out_rel_req),
      .rel_handle(out_rel_handle),
      .rel_grant(out_rel_grant)
  );

  assign hd.chk_buf = chk_buf;
  assign hd.out_buf = hd_out_buf;

  // events and ecc counts
  hk_iter_evt #(
      .NUM_MAP(EXT_MEMS)
  ) u_evt (
      .clk(clk),
      .rst_n(rst_n),
      .evt(evt),
      .flush(flush),
      .take_valid(take_valid),
      .take_handle(take_handle),
      .pass_req(pass_req),
      .pass_handle(pass_handle),
      .pass_grant(pass_grant),
      .dec_rel_req(dec_rel_req),
      .dec_handle(job_handle),
      .dec_rel_grant(dec_rel_grant),
      .out_rel_req(out_rel_req),
      .out_rel_handle(out_rel_handle),
      .out_rel_grant(out_rel_grant),
      .set_rel_req(set_rel_req),
      .set_handle(set_handle),
      .set_rel_grant(set_rel_grant),
      .error_req(error_req),
      .error_status(error_status),
      .error_grant(error_grant),
      .ecc_single(ext_single),
      .ecc_double(ext_double),
      .ecc_clear(ecc_clear),
      .ecc_pending(ecc_pending),
      .csr_corr(csr.ext_ecc_corr),
      .csr_uncorr(csr.ext_ecc_uncorr)
  );

  // segment boundary metrics
  logic [NUM_MAP-1:0][MAX_STATES-1:0][MET_W-1:0] alpha_in_q;
  logic [NUM_MAP-1:0][MAX_STATES-1:0][MET_W-1:0] beta_in_q;

  if (NUM_MAP == 1) begin : g_single
    logic unused_exchange;

    assign unused_exchange = ^{xchg_load, eng[0].alpha_out, eng[0].beta_out};
  end

  for (genvar engine = 0; engine < NUM_MAP; engine++) begin : g_neighbour
    if (engine == 0) begin : g_first
      assign alpha_in_q[engine] = '0;
    end else begin : g_alpha
      always_ff @(posedge clk) begin
        if (xchg_load) begin
          alpha_in_q[engine] <= eng[engine-1].alpha_out;
        end
      end
    end
    if (engine == NUM_MAP - 1) begin : g_last
      assign beta_in_q[engine] = '0;
    end else begin : g_beta
      always_ff @(posedge clk) begin
        if (xchg_load) begin
          beta_in_q[engine] <= eng[engine+1].beta_out;
        end
      end
    end
  end

  // engine ports
  for (genvar engine = 0; engine < NUM_MAP; engine++) begin : g_engine
    logic last;
    logic unused_out;

    // outputs are placed by the replayed write addresses, and engine 0 paces all
    assign unused_out = ^{eng[engine].out_step, eng[engine].out_valid, eng[engine].hi_done};

    if (engine == NUM_MAP - 1) begin : g_top
      assign last = engine_active[engine];
    end else begin : g_mid
      assign last = engine_active[engine] && !engine_active[engine+1];
    end

    assign eng[engine].cfg_nu = cfg_nu;
    assign eng[engine].cfg_fb = cfg_fb;
    assign eng[engine].cfg_ff = cfg_ff;
    assign eng[engine].cfg_seg_len = cfg_seg_len;
    assign eng[engine].cfg_win = cfg_win;
    assign eng[engine].cfg_dec = cfg_dec;
    assign eng[engine].cfg_uniform = cfg_uniform;
    assign eng[engine].cfg_first = engine == 0;
    assign eng[engine].cfg_last = last;
    assign eng[engine].cfg_term = cfg_term;
    assign eng[engine].cfg_ext_scale = cfg_ext_scale;
    assign eng[engine].cfg_tail_ls = cfg_tail_ls;
    assign eng[engine].cfg_tail_lp = cfg_tail_lp;
    assign eng[engine].hi_start = step_start && hi_active && engine_active[engine];
    assign eng[engine].en = hi_active && engine_active[engine];
    assign eng[engine].flush = flush;
    assign eng[engine].xchg = xchg && engine_active[engine];
    assign eng[engine].step_valid = step_valid && hi_active && engine_active[engine];
    assign eng[engine].step_ls = step_ls[LANES*engine+:LANES];
    assign eng[engine].step_la = step_la[LANES*engine+:LANES];
    assign eng[engine].step_lp = step_lp[engine];
    assign eng[engine].alpha_in = alpha_in_q[engine];
    assign eng[engine].beta_in = beta_in_q[engine];

    assign eng[engine].cfg_db = cfg_db;
    assign eng[engine].cfg_fb2 = cfg_fb2;
    assign eng[engine].cfg_fy = cfg_fy;
    assign eng[engine].cfg_fw = cfg_fw;
    assign eng[engine].step_la_third = step_la_third[engine];

    assign out_le[engine] = eng[engine].out_le;
    assign out_hd[engine] = eng[engine].out_hd;
    assign out_le_third[engine] = eng[engine].out_le_third;
  end

endmodule
