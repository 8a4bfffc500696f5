module hk_dec_tb
  import hk_pkg::*;
#(
    parameter int NUM_MAP = 8,
    parameter int KMAX = 8192,
    parameter int LLR_W = 6,
    parameter int RADIX = 2,
    // the real output unit, or behavioural check and output lanes in its place
    parameter bit REAL_OUT = 1'b1
);

  localparam int EXT_W = LLR_W + 1;
  localparam int L_MAX = hk_iter_pkg::seg_max(KMAX, NUM_MAP);
  localparam int BANK_W = hk_iter_pkg::bank_w(NUM_MAP);
  localparam int OFS_W = $clog2(L_MAX);
  localparam int WORD_W = hk_iter_pkg::load_word_w(L_MAX);
  localparam int HD_BUFS = hd_bufs(NUM_MAP);
  localparam int BUF_W = hk_iter_pkg::buf_w(HD_BUFS);
  localparam int BYTE_W = $clog2(KMAX / 8);
  localparam int STEPS = radix_steps(RADIX);
  localparam int PORTS = NUM_MAP * STEPS;
  localparam int CHK_W = check_w(NUM_MAP, RADIX);
  localparam int LLR_MAX = (1 << (LLR_W - 1)) - 1;
  localparam int RELEASE_LIMIT = 200;

  typedef hk_model_pkg::hk_job_cfg cfg_t;

  logic clk;
  logic rst_n;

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
  hk_ctx_if ctx_port ();
  hk_evt_if evt_port ();
  hk_ctx_if ctx_out ();
  hk_evt_if evt_out ();
  hk_dma_wr_if dma ();
  hk_stat_if stat ();
  hk_kill_if kill_port ();
  hk_csr_if csr ();

  hk_iter #(
      .NUM_MAP(NUM_MAP),
      .KMAX(KMAX),
      .LLR_W(LLR_W),
      .RADIX(RADIX)
  ) u_iter (
      .clk  (clk),
      .rst_n(rst_n),
      .load (load),
      .eng  (eng),
      .addr (addr),
      .hd   (hd),
      .ctx  (ctx_port),
      .evt  (evt_port),
      .kill (kill_port),
      .csr  (csr)
  );

  for (genvar engine = 0; engine < NUM_MAP; engine++) begin : g_map
    hk_map #(
        .LLR_W(LLR_W),
        .L_MAX(L_MAX),
        .RADIX(RADIX)
    ) u_map (
        .clk  (clk),
        .rst_n(rst_n),
        .eng  (eng[engine])
    );
  end

  hk_qpp #(
      .NUM_MAP(NUM_MAP),
      .BANK_W (BANK_W),
      .OFS_W  (OFS_W),
      .RADIX  (RADIX)
  ) u_qpp (
      .clk  (clk),
      .rst_n(rst_n),
      .addr (addr)
  );

  if (REAL_OUT) begin : g_crc_out
    hk_crc_out #(
        .NUM_MAP(NUM_MAP),
        .RADIX  (RADIX),
        .BUF_W  (BUF_W),
        .BYTE_W (BYTE_W)
    ) u_crc_out (
        .clk  (clk),
        .rst_n(rst_n),
        .hd   (hd),
        .ctx  (ctx_out),
        .evt  (evt_out),
        .kill (kill_port),
        .dma  (dma),
        .stat (stat)
    );
  end

  initial clk = 1'b0;
  always #5 clk = !clk;

  longint cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // inputs change just after a rising edge and outputs are sampled at the falling edge
  task automatic drive_point();
    @(posedge clk);
    #1;
  endtask

  // test bookkeeping
  class dec_job;
    int id;
    int handle;
    cfg_t cfg;
    int ls[$];
    int lp1[$];
    int lp2[$];
    int lt[$];
    bit blk[$];
    hk_model_pkg::hk_turbo_model model;
    bit conflict;
    int kill_delay;
    bit abort_load;
    int inject;
    int inject_mem;
    bit expect_error;
    int expect_status;
    bit taken;
    bit held;
    bit passed;
    bit killed;
    bit released;
    bit errored;
    int status;
    bit out_taken;
    bit out_done;
    bit out_released;
    longint data_addr;
    bit ended;
    int ecc_corr;
    longint kill_cycle;
    int phase_at_kill;
    bit out_at_kill;
    longint out_cycle;
    int trace_le[int];
    int trace_hd[int];
    int trace_le11[int];
    int trace_halves;
  endclass

  hk_model_pkg::hk_rng rng;
  string               mode;
  int                  errors;
  int                  error_limit = 1;
  int                  checks;
  int                  jobs_done;
  int                  jobs_killed;
  int                  jobs_errored;

  // cycle watchdog: some job must end within every stretch of STALL_LIMIT cycles,
  // so a bench task blocked on a handshake cannot wait for ever
  localparam longint STALL_LIMIT = 2_000_000;
  longint progress_cycle;
  int     progress_count;

  always @(posedge clk) begin
    if (!rst_n || jobs_done + jobs_killed + jobs_errored != progress_count) begin
      progress_count <= jobs_done + jobs_killed + jobs_errored;
      progress_cycle <= cycle;
    end else if (cycle - progress_cycle > STALL_LIMIT) begin
      $fatal(1, "FAIL hk_dec_tb: no job ended in %0d cycles", STALL_LIMIT);
    end
  end
  int                     half_total;
  int                     nonconv_total;
  int                     crc_stops;
  int                     ecc_events;
  int                     csr_corr;
  int                     csr_uncorr;
  int                     csr_injected;
  dec_job                 by_handle         [JOB_SLOTS];
  bit                     handle_busy       [JOB_SLOTS];
  dec_job                 load_queue        [        $];
  dec_job                 all_jobs          [        $];
  logic   [JOB_SLOTS-1:0] kill_q;
  int                     out_hold_percent;
  int                     out_hold_max;
  int                     noise_sigma;
  int                     load_idle_percent;
  int                     noise_amp;
  int                     chk_delay_min;
  int                     chk_delay_max;

  function automatic void fail(string message);
    errors++;
    $display("ERROR %0d: %s", cycle, message);
    if (errors >= error_limit) $fatal(1, "FAIL hk_dec_tb: stopping after %0d errors", errors);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(rng.below(high - low));
  endfunction

  function automatic bit chance(int percent);
    return int'(rng.below(99)) < percent;
  endfunction

  function automatic int clip(int value, int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // channel value of one coded bit, or the load rule for null positions
  function automatic int channel(int value, bit filler);
    real sample;
    if (filler) return LLR_MAX;
    if (value < 0) return 0;
    sample = real'(value != 0 ? -noise_amp : noise_amp) + real'(noise_sigma) * rng.gauss() / 4.0;
    return clip(int'($floor(sample + 0.5)), LLR_MAX);
  endfunction

  // payload, encoder and channel
  function automatic dec_job make_job(cfg_t cfg);
    dec_job job;
    hk_model_pkg::hk_code_model coder;
    bit payload[$];
    int d0[$];
    int d1[$];
    int d2[$];
    job = new();
    job.id = all_jobs.size();
    job.cfg = cfg;
    job.data_addr = longint'(job.id + 1) << 16;
    job.kill_delay = -1;
    coder = new();
    for (int i = 0; i < cfg.k - cfg.filler - cfg.crc_len(); i++)
    payload.push_back(rng.below(1) != 0);
    coder.encode(cfg, payload, d0, d1, d2);
    job.blk = coder.block(cfg);
    for (int n = 0; n < cfg.k; n++) begin
      job.ls.push_back(channel(d0[n], n < cfg.filler));
      job.lp1.push_back(channel(d1[n], 1'b0));
      job.lp2.push_back(channel(d2[n], 1'b0));
    end
    if (cfg.term != 0) begin
      for (int m = 0; m < cfg.tail_bits(); m++) begin
        int s;
        int n;
        s = m % 3;
        n = cfg.k + m / 3;
        job.lt.push_back(channel(s == 0 ? d0[n] : (s == 1 ? d1[n] : d2[n]), 1'b0));
      end
    end
    job.conflict = has_conflict(cfg);
    job.model = new(LLR_W);
    if (!job.conflict) job.model.decode(cfg, job.ls, job.lp1, job.lp2, job.lt);
    all_jobs.push_back(job);
    return job;
  endfunction

  // an interleaver that names one bank port twice in some cycle; at radix 4 a cycle holds
  // the steps of a pair, and the port is the bank and the parity of the offset, while a
  // double-binary couple takes both halves of its bank
  function automatic bit has_conflict(cfg_t cfg);
    return conflict_cycle(cfg) >= 0;
  endfunction

  // first such cycle, a couple step for a double-binary job, or -1
  function automatic int conflict_cycle(cfg_t cfg);
    if (cfg.db != 0) return db_conflict_step(cfg);
    for (int x = 0; x < cfg.l; x += STEPS) begin
      bit seen[2*16];
      foreach (seen[b]) seen[b] = 1'b0;
      for (int j = 0; j < cfg.p; j++) begin
        for (int lane = 0; lane < STEPS; lane++) begin
          int position;
          int port;
          position = cfg.pi(j * cfg.l + x + lane);
          port = STEPS * (position / cfg.l) + (STEPS == 2 ? (position % cfg.l) % 2 : 0);
          if (seen[port]) return x / STEPS;
          seen[port] = 1'b1;
        end
      end
    end
    return -1;
  endfunction

  // first couple step in which two segments of a double-binary job name one bank, or -1
  function automatic int db_conflict_step(cfg_t cfg);
    for (int x = 0; x < cfg.l / 2; x++) begin
      bit seen[16];
      foreach (seen[b]) seen[b] = 1'b0;
      for (int j = 0; j < cfg.p; j++) begin
        int bank;
        bank = cfg.pi(j * cfg.l / 2 + x) / (cfg.l / 2);
        if (seen[bank]) return x;
        seen[bank] = 1'b1;
      end
    end
    return -1;
  endfunction

  function automatic job_ctx_t context_of(cfg_t cfg, int handle);
    job_ctx_t ctx;
    ctx = '0;
    ctx.job_type = JOB_DECODE;
    ctx.tag = TAG_W'(cfg.tag);
    ctx.term = cfg.term != 0;
    ctx.stop_crc = cfg.stop_crc != 0;
    ctx.stop_stab = cfg.stop_stab != 0;
    ctx.new_data = 1'b1;
    ctx.k = K_W'(cfg.k);
    ctx.p = P_W'(cfg.p);
    ctx.l = K_W'(cfg.l);
    ctx.win = WIN_W'(cfg.win);
    ctx.nu = 3'(cfg.nu);
    ctx.fb = 5'(cfg.fb);
    ctx.ff = 5'(cfg.ff);
    ctx.crc_sel = crc_sel_e'(cfg.crc_sel);
    ctx.max_half = ITER_W'(cfg.max_half);
    ctx.crc_poly = cfg.crc_poly;
    ctx.f1 = (K_W - 1)'(cfg.f1);
    ctx.f2 = (K_W - 1)'(cfg.f2);
    ctx.filler = K_W'(cfg.filler);
    ctx.ext_scale = SCALE_W'(cfg.scale);
    ctx.db = cfg.db != 0;
    ctx.swap = cfg.swap != 0;
    ctx.fb2 = 5'(cfg.fb2);
    ctx.fy = 6'(cfg.fy);
    ctx.fw = 6'(cfg.fw);
    ctx.llr_frac = 2'(cfg.frac);
    ctx.proc = PROC_W'(handle);
    ctx.data_addr = AXI_ADDR_W'(by_handle[handle].data_addr);
    return ctx;
  endfunction

  // random decode configuration with the engine count and block size of this build
  function automatic cfg_t random_cfg(int nu, int max_k, int half_cap);
    cfg_t cfg;
    cfg = new();
    do cfg.randomize_valid(KMAX, NUM_MAP); while (cfg.k > max_k);
    if (nu > 0) begin
      cfg.nu = nu;
      cfg.fb = (1 << nu) | 1 | (int'(rng.below((1 << nu) - 1)) & ~1);
      cfg.ff = 1 + int'(rng.below((2 << nu) - 2));
    end
    if (cfg.max_half > half_cap) cfg.max_half = pick(1, half_cap);
    return cfg;
  endfunction

  // the most engines, up to limit, that split K into segments of a multiple of 8 steps
  function automatic int fit_p(int k, int limit);
    int p;
    p = (limit < NUM_MAP) ? limit : NUM_MAP;
    while (p > 1 && ((k % p) != 0 || (k / p) % 8 != 0 || k / p > L_MAX)) p--;
    return p;
  endfunction

  function automatic cfg_t shaped_cfg(int k, int p, int nu, int term, int max_half);
    cfg_t cfg;
    cfg = random_cfg(nu, KMAX, max_half);
    cfg.k = k;
    cfg.p = p;
    cfg.l = k / p;
    cfg.term = term;
    cfg.max_half = max_half;
    cfg.random_qpp();
    if (cfg.filler + cfg.crc_len() + 8 > k) cfg.filler = 0;
    if (cfg.k0 >= cfg.ncb()) cfg.k0 = 0;
    check(cfg.check(KMAX, NUM_MAP) == 0, $sformatf("invalid test configuration: %s", cfg.sprint()));
    return cfg;
  endfunction

  // job context ports, in request order after a random delay
  task automatic serve_context(virtual hk_ctx_if port);
    handle_t pending[$];
    port.req_ready = 1'b0;
    port.rsp_valid = 1'b0;
    port.rsp_ctx   = '0;
    forever begin
      bit      fire;
      handle_t requested;
      @(negedge clk);
      fire = port.req_valid && port.req_ready;
      requested = port.req_handle;
      drive_point();
      if (fire) pending.push_back(requested);
      port.rsp_valid = 1'b0;
      port.req_ready = chance(60);
      if (pending.size() > 1 || (pending.size() > 0 && chance(40))) begin
        handle_t handle;
        handle = pending.pop_front();
        port.rsp_valid = 1'b1;
        port.rsp_ctx = context_of(by_handle[handle].cfg, int'(handle));
      end
    end
  endtask

  // kill vector, as the job queue drives it
  always @(posedge clk) begin
    #1;
    kill_port.kill = kill_q;
  end

  int kill_phase[6];

  // where the job is when its kill bit rises: loading, loaded, decoding, output slot,
  // output unit, other
  function automatic int phase_of(dec_job job);
    for (int set = 0; set < 2; set++) begin
      if (int'(u_iter.u_jobs.handle_q[set]) == job.handle && u_iter.u_jobs.state_q[set] == 1)
        return 0;
      if (int'(u_iter.u_jobs.handle_q[set]) == job.handle && u_iter.u_jobs.state_q[set] == 2)
        return 1;
    end
    if (int'(u_iter.u_sched.handle_q) == job.handle && u_iter.u_sched.dstate_q != 0) return 2;
    if (int'(u_iter.u_stop.slot_handle_q) == job.handle && u_iter.u_stop.slot_q) return 3;
    if (job.out_taken) return 4;
    return 5;
  endfunction

  task automatic kill_job(dec_job job);
    if (job.killed || job.ended) return;
    job.phase_at_kill = phase_of(job);
    job.out_at_kill   = job.out_taken;
    kill_phase[job.phase_at_kill]++;
    job.killed = 1'b1;
    job.kill_cycle = cycle;
    kill_q[job.handle] = 1'b1;
  endtask

  // job events of the decoder, checked against the ownership protocol
  initial begin
    evt_port.ready = 1'b1;
    forever begin
      @(negedge clk);
      if (rst_n && evt_port.valid) begin
        job_evt_t event_word;
        dec_job   job;
        event_word = evt_port.evt;
        job = by_handle[event_word.handle];
        if (!handle_busy[event_word.handle] || job == null) begin
          fail($sformatf("event %s for free handle %0d", event_word.kind.name(), event_word.handle
               ));
        end else begin
          if (job.killed && !(event_word.kind inside {EVT_RELEASED, EVT_ECC_CORR}))
            fail($sformatf("job %0d: %s after kill", job.id, event_word.kind.name()));
          case (event_word.kind)
            EVT_TAKE: begin
              check(!job.taken, $sformatf("job %0d taken twice", job.id));
              job.taken = 1'b1;
              job.held  = 1'b1;
            end
            EVT_PASS: begin
              check(job.held, $sformatf("job %0d passed while not held", job.id));
              check(job.out_taken, $sformatf("job %0d passed before the output lane took it", job.id
                    ));
              job.held   = 1'b0;
              job.passed = 1'b1;
            end
            EVT_RELEASED: begin
              check(job.killed, $sformatf("job %0d released without a kill", job.id));
              check(job.held, $sformatf("job %0d released while not held", job.id));
              check(cycle - job.kill_cycle <= RELEASE_LIMIT, $sformatf(
                    "job %0d released %0d cycles after its kill", job.id, cycle - job.kill_cycle));
              job.held = 1'b0;
              job.released = 1'b1;
            end
            EVT_ERROR: begin
              check(job.held, $sformatf("job %0d error while not held", job.id));
              check(!job.errored, $sformatf("job %0d second error", job.id));
              job.errored = 1'b1;
              job.status  = int'(event_word.status);
              kill_job(job);
            end
            EVT_ECC_CORR: begin
              job.ecc_corr++;
              ecc_events++;
            end
            default:
            fail($sformatf("job %0d: unexpected event %s", job.id, event_word.kind.name()));
          endcase
        end
      end
    end
  end

  // job events of the output unit
  initial begin
    evt_out.ready = 1'b1;
    forever begin
      @(negedge clk);
      if (REAL_OUT && rst_n && evt_out.valid) begin
        job_evt_t event_word;
        dec_job   job;
        event_word = evt_out.evt;
        job = by_handle[event_word.handle];
        if (!handle_busy[event_word.handle] || job == null) begin
          fail($sformatf(
               "output event %s for free handle %0d", event_word.kind.name(), event_word.handle));
        end else begin
          if (job.killed && event_word.kind != EVT_RELEASED)
            fail($sformatf("job %0d: output %s after kill", job.id, event_word.kind.name()));
          case (event_word.kind)
            EVT_TAKE: begin
              check(!job.out_taken && !job.out_done, $sformatf(
                    "job %0d taken twice by the output", job.id));
              job.out_taken = 1'b1;
              job.out_cycle = cycle;
            end
            EVT_DONE: begin
              check(job.out_taken, $sformatf(
                    "job %0d done while the output does not hold it", job.id));
              job.out_taken = 1'b0;
              job.out_done  = 1'b1;
              score_done(job, int'(event_word.half_iters), event_word.nonconv, event_word.crc_ok);
            end
            EVT_RELEASED: begin
              check(job.killed && job.out_taken, $sformatf(
                    "job %0d released by the output without a kill", job.id));
              check(cycle - job.kill_cycle <= RELEASE_LIMIT, $sformatf(
                    "job %0d released by the output %0d cycles after its kill",
                    job.id,
                    cycle - job.kill_cycle
                    ));
              job.out_taken = 1'b0;
              job.out_released = 1'b1;
            end
            default:
            fail($sformatf("job %0d: unexpected output event %s", job.id, event_word.kind.name()));
          endcase
        end
      end
    end
  end

  // a completed output needs the decoder's pass as well
  always @(negedge clk) begin
    foreach (all_jobs[i]) begin
      dec_job job;
      job = all_jobs[i];
      if (REAL_OUT && !job.ended && !job.killed && job.out_done && job.passed) end_job(job);
    end
  end

  // register pulses
  always @(posedge clk) begin
    if (rst_n) begin
      if (csr.ext_ecc_corr) csr_corr++;
      if (csr.ext_ecc_uncorr) csr_uncorr++;
      if (u_iter.u_ext.injected_q) csr_injected++;
    end
  end

  // a job ends when no unit holds it any more
  task automatic end_job(dec_job job);
    if (job.ended) return;
    job.ended = 1'b1;
    if (job.killed) jobs_killed++;
    if (job.errored) jobs_errored++;
    kill_q[job.handle] = 1'b0;
    handle_busy[job.handle] = 1'b0;
  endtask

  always @(negedge clk) begin
    foreach (all_jobs[i]) begin
      dec_job job;
      job = all_jobs[i];
      if (!job.ended && job.killed && !job.held && !job.out_taken && cycle - job.kill_cycle > 4)
        end_job(job);
      if (!job.ended && job.killed && job.taken && !job.released && !job.passed
          && cycle - job.kill_cycle > RELEASE_LIMIT) begin
        fail($sformatf("job %0d not released %0d cycles after its kill", job.id, RELEASE_LIMIT));
        end_job(job);
      end
    end
  end

  // loader: job handoff, then natural-order words and tails in a random order
  typedef struct {
    bit tail;
    int stream;
    int bank;
    int addr;
    int llr[8];
  } load_word_t;

  initial begin
    load.start_valid = 1'b0;
    load.start_handle = '0;
    load.word_valid = 1'b0;
    load.word_tail = 1'b0;
    load.word_stream = '0;
    load.word_bank = '0;
    load.word_addr = '0;
    load.word_llr = '0;
    load.word_last = 1'b0;
    load.abort = 1'b0;
  end

  task automatic run_loader();
    forever begin
      dec_job job;
      load_word_t words[$];
      int abort_at;
      drive_point();
      if (load_queue.size() == 0 || !rst_n) continue;
      job = load_queue.pop_front();
      if (job.killed) continue;
      load.start_valid  = 1'b1;
      load.start_handle = handle_t'(job.handle);
      forever begin
        @(negedge clk);
        if (load.start_ready || job.killed) break;
        drive_point();
      end
      drive_point();
      load.start_valid = 1'b0;
      if (!job.taken) continue;

      for (int s = 0; s < 3; s++) begin
        for (int n = 0; n < job.cfg.k; n += 8) begin
          load_word_t word;
          word.tail   = 1'b0;
          word.stream = s;
          word.bank   = n / job.cfg.l;
          word.addr   = (n % job.cfg.l) / 8;
          for (int lane = 0; lane < 8; lane++) begin
            word.llr[lane] = (s == 0) ? job.ls[n+lane] : (s == 1 ? job.lp1[n+lane] : job.lp2[n+lane]);
          end
          words.push_back(word);
        end
      end
      foreach (job.lt[m]) begin
        load_word_t word;
        word.tail   = 1'b1;
        word.stream = m % 3;
        word.bank   = 0;
        word.addr   = m;
        foreach (word.llr[lane]) word.llr[lane] = (lane == 0) ? job.lt[m] : pick(-LLR_MAX, LLR_MAX);
        words.push_back(word);
      end
      words.shuffle();
      abort_at = job.abort_load ? pick(0, words.size() - 1) : -1;

      foreach (words[i]) begin
        // no word is offered for a job whose kill has been seen, so idle cycles come first
        while (chance(load_idle_percent)) drive_point();
        if (job.killed || i == abort_at) begin
          // The rate matcher abandons a pass only once it has seen the kill, a cycle after the
          // kill rises. A kill raised here reaches the port at the next edge at the latest.
          if (i == abort_at) begin
            kill_job(job);
            drive_point();
          end
          drive_point();
          load.abort = 1'b1;
          drive_point();
          load.abort = 1'b0;
          break;
        end
        load.word_valid  = 1'b1;
        load.word_tail   = words[i].tail;
        load.word_stream = 2'(words[i].stream);
        load.word_bank   = BANK_W'(words[i].bank);
        load.word_addr   = WORD_W'(words[i].addr);
        for (int lane = 0; lane < 8; lane++) load.word_llr[lane] = LLR_W'(words[i].llr[lane]);
        load.word_last = i == words.size() - 1;
        forever begin
          @(negedge clk);
          if (load.word_ready) break;
          drive_point();
        end
        drive_point();
        load.word_valid = 1'b0;
        load.word_last  = 1'b0;
      end
    end
  endtask

  // behavioural check and output lanes in place of the output unit
  if (!REAL_OUT) begin : g_lanes
    // check lane of the output unit: CRC over positions F to K - 1
    initial begin
      hd.chk_ready = 1'b0;
      hd.chk_rd_en = 1'b0;
      hd.chk_rd_addr = '0;
      hd.chk_done = 1'b0;
      hd.chk_done_buf = '0;
      hd.chk_pass = 1'b0;
    end

    task automatic run_check_lane();
      forever begin
        logic [BUF_W-1:0] buffer;
        handle_t handle;
        dec_job job;
        bit bits[$];
        bit pass;
        drive_point();
        hd.chk_done  = 1'b0;
        hd.chk_ready = chance(50);
        @(negedge clk);
        if (!(hd.chk_valid && hd.chk_ready)) continue;
        buffer = hd.chk_buf;
        handle = hd.chk_handle;
        job = by_handle[handle];
        drive_point();
        hd.chk_ready = 1'b0;
        // words of CHK_W bits, the first and last ones cut to positions F to K - 1
        for (
            int word = job.cfg.filler / CHK_W; word <= (job.cfg.k + CHK_W - 1) / CHK_W; word++
        ) begin
          if (word > job.cfg.filler / CHK_W) begin
            logic [CHK_W-1:0] data;
            data = hd.chk_rd_data;
            for (int b = 0; b < CHK_W; b++) begin
              int n;
              n = CHK_W * (word - 1) + b;
              if (n >= job.cfg.filler && n < job.cfg.k) bits.push_back(data[b]);
            end
          end
          hd.chk_rd_en   = word < (job.cfg.k + CHK_W - 1) / CHK_W;
          hd.chk_rd_addr = BYTE_W'(word);
          drive_point();
        end
        hd.chk_rd_en = 1'b0;
        pass = hk_model_pkg::hk_crc_model::pass(job.cfg.crc_poly, job.cfg.crc_len(), bits);
        repeat (pick(chk_delay_min, chk_delay_max)) drive_point();
        hd.chk_done = 1'b1;
        hd.chk_done_buf = buffer;
        hd.chk_pass = pass;
      end
    endtask

    // output lane of the output unit: takes the final buffer, reads the block, releases it
    initial begin
      hd.out_ready = 1'b0;
      hd.out_rd_en = 1'b0;
      hd.out_rd_addr = '0;
      hd.out_release = 1'b0;
      hd.out_release_buf = '0;
    end

    task automatic run_out_lane();
      forever begin
        logic [BUF_W-1:0] buffer;
        dec_job job;
        int got[$];
        int half_iters;
        bit nonconv;
        bit crc_ok;
        bit dropped;
        bit bits[$];
        drive_point();
        hd.out_release = 1'b0;
        if (chance(out_hold_percent)) begin
          hd.out_ready = 1'b0;
          repeat (pick(1, out_hold_max)) drive_point();
        end
        hd.out_ready = 1'b1;
        @(negedge clk);
        if (!hd.out_valid) continue;
        buffer = hd.out_buf;
        job = by_handle[hd.out_handle];
        half_iters = int'(hd.out_half_iters);
        nonconv = hd.out_nonconv;
        check(job != null && !job.killed, "output for a missing or killed job");
        job.out_taken = 1'b1;
        job.out_cycle = cycle;
        drive_point();
        hd.out_ready = 1'b0;
        dropped = 1'b0;
        for (int byte_index = 0; byte_index <= job.cfg.k / 8; byte_index++) begin
          if (job.killed) begin
            dropped = 1'b1;
            break;
          end
          if (byte_index > 0) begin
            logic [7:0] data;
            data = hd.out_rd_data;
            for (int b = 0; b < 8; b++) got.push_back(int'(data[b]));
          end
          hd.out_rd_en   = byte_index < job.cfg.k / 8;
          hd.out_rd_addr = BYTE_W'(byte_index);
          drive_point();
          while (chance(
              10
          )) begin
            hd.out_rd_en = 1'b0;
            drive_point();
          end
        end
        hd.out_rd_en = 1'b0;
        if (chance(out_hold_percent)) repeat (pick(1, out_hold_max)) drive_point();
        hd.out_release = 1'b1;
        hd.out_release_buf = buffer;
        if (!dropped) begin
          for (int n = job.cfg.filler; n < job.cfg.k; n++) bits.push_back(got[n] != 0);
          crc_ok = hk_model_pkg::hk_crc_model::pass(job.cfg.crc_poly, job.cfg.crc_len(), bits);
          score(job, got, half_iters, nonconv, crc_ok);
        end
        job.out_taken = 1'b0;
        job.out_done  = 1'b1;
        // the job completes once the pass event has been seen
        fork
          begin
            automatic dec_job finished = job;
            repeat (8) @(negedge clk);
            if (!finished.killed) begin
              check(finished.passed, $sformatf("job %0d output without a pass event", finished.id));
              end_job(finished);
            end
          end
        join_none
      end
    endtask

    initial begin
      fork
        run_check_lane();
        run_out_lane();
      join_none
    end
  end

  // memory written by the output unit
  byte unsigned memory           [longint];
  int           dma_hold_percent;
  int           dma_hold_max;

  typedef struct {
    longint addr;
    int beats;
    handle_t handle;
    logic [3:0] tag;
  } dma_req_t;

  task automatic run_dma();
    dma_req_t requests[$];
    dma.req_ready = 1'b0;
    dma.data_ready = 1'b0;
    dma.done_valid = 1'b0;
    dma.done_handle = '0;
    dma.done_spill = 1'b0;
    dma.done_proc = '0;
    dma.done_tag = '0;
    dma.done_err = 1'b0;
    forever begin
      bit req_fire;
      bit data_fire;
      dma_req_t request;
      logic [AXI_DATA_W-1:0] data;
      logic [AXI_STRB_W-1:0] strb;
      bit last;
      @(negedge clk);
      req_fire = dma.req_valid && dma.req_ready;
      request.addr = longint'(dma.req_addr);
      request.beats = int'(dma.req_beats);
      request.handle = dma.req_handle;
      request.tag = dma.req_tag;
      data_fire = dma.data_valid && dma.data_ready;
      data = dma.data;
      strb = dma.data_strb;
      last = dma.data_last;
      drive_point();
      dma.done_valid = 1'b0;
      if (req_fire) requests.push_back(request);
      if (data_fire) begin
        check(requests.size() > 0, "output data without a request");
        if (requests.size() > 0) begin
          for (int lane = 0; lane < AXI_STRB_W; lane++) begin
            if (strb[lane]) memory[requests[0].addr+lane] = data[8*lane+:8];
          end
          requests[0].addr += AXI_STRB_W;
          requests[0].beats--;
          check(last == (requests[0].beats == 0), "output data_last on the wrong beat");
          if (requests[0].beats == 0) begin
            dma.done_valid = 1'b1;
            dma.done_handle = requests[0].handle;
            dma.done_tag = requests[0].tag;
            void'(requests.pop_front());
          end
        end
      end
      if (chance(dma_hold_percent)) begin
        dma.req_ready  = 1'b0;
        dma.data_ready = 1'b0;
        repeat (pick(
            1, dma_hold_max
        )) begin
          drive_point();
          dma.done_valid = 1'b0;
        end
      end
      dma.req_ready  = chance(70);
      dma.data_ready = chance(80);
    end
  endtask

  initial begin
    stat.upd_valid = 1'b0;
    stat.upd_ring = '0;
    stat.upd_ok = 1'b0;
    stat.upd_decode = 1'b0;
    stat.upd_crc_fail = 1'b0;
    stat.upd_nonconv = 1'b0;
    stat.upd_half_iters = '0;
    stat.upd_bits = '0;
    stat.rd_en = 1'b0;
    stat.rd_ring = '0;
    stat.rd_index = '0;
    stat.clear = 1'b0;
    stat.clear_ring = '0;
  end

  // the block written by the output unit and its completion fields against the model
  function automatic void score_done(dec_job job, int half_iters, bit nonconv, bit crc_ok);
    hk_model_pkg::byte_q want;
    int wrong;
    if (job.conflict) begin
      fail($sformatf("job %0d with a bank conflict produced output", job.id));
      return;
    end
    want  = job.model.output_bytes(job.cfg);
    wrong = 0;
    foreach (want[i]) begin
      if (!memory.exists(job.data_addr + i) || memory[job.data_addr+i] != want[i]) wrong++;
    end
    if ($test$plusargs("verbose"))
      $display(
          "%0d: job %0d done: half %0d (model %0d) nonconv %0d crc %0d, %0d bytes wrong",
          cycle,
          job.id,
          half_iters,
          job.model.half_iters,
          nonconv,
          crc_ok,
          wrong
      );
    check(
        wrong == 0, $sformatf(
        "job %0d: %0d of %0d output bytes differ (%s)", job.id, wrong, want.size(), job.cfg.sprint()
        ));
    score_flags(job, half_iters, nonconv, crc_ok);
  endfunction

  // decoded block, iterations and flags against the model
  function automatic void score(dec_job job, int got[$], int half_iters, bit nonconv, bit crc_ok);
    int wrong;
    wrong = 0;
    if ($test$plusargs("verbose"))
      $display(
          "%0d: job %0d out: half %0d (model %0d) nonconv %0d crc %0d trace %0d: %s",
          cycle,
          job.id,
          half_iters,
          job.model.half_iters,
          nonconv,
          crc_ok,
          job.trace_halves,
          job.cfg.sprint()
      );
    if (job.conflict) begin
      fail($sformatf("job %0d with a bank conflict produced output", job.id));
      return;
    end
    for (int n = 0; n < job.cfg.k; n++) if (got[n] != job.model.hd[n]) wrong++;
    check(
        wrong == 0, $sformatf(
        "job %0d: %0d of %0d hard decisions differ (%s)", job.id, wrong, job.cfg.k, job.cfg.sprint()
        ));
    score_flags(job, half_iters, nonconv, crc_ok);
  endfunction

  function automatic void score_flags(dec_job job, int half_iters, bit nonconv, bit crc_ok);
    check(half_iters == job.model.half_iters, $sformatf(
          "job %0d: HALF_ITERS %0d, model %0d", job.id, half_iters, job.model.half_iters));
    check(nonconv == job.model.nonconv, $sformatf(
          "job %0d: NONCONV %0d, model %0d", job.id, nonconv, job.model.nonconv));
    check(crc_ok == job.model.crc_ok, $sformatf(
          "job %0d: CRC_OK %0d, model %0d", job.id, crc_ok, job.model.crc_ok));
    if (job.inject == 1)
      check(job.ecc_corr == 1, $sformatf("job %0d: %0d corrected reads", job.id, job.ecc_corr));
    compare_traces(job);
    jobs_done++;
    half_total += half_iters;
    if (nonconv) nonconv_total++;
    if (job.model.crc_ok && job.cfg.stop_crc != 0 && half_iters < job.cfg.max_half) crc_stops++;
  endfunction

  // read cycle of an interleaved half-iteration in which the conflict flag first rose, -2 for a
  // cycle without a read
  int  ilv_reads;
  int  ilv_first;
  bit  ilv_half;

  always @(negedge clk) begin
    if (!rst_n) begin
      ilv_half  = 1'b0;
      ilv_reads = 0;
      ilv_first = -1;
    end else if (addr.restart) begin
      ilv_half  = addr.interleaved;
      ilv_reads = 0;
      ilv_first = -1;
    end else if (ilv_half) begin
      if (addr.conflict && ilv_first == -1) ilv_first = addr.rd_adv ? ilv_reads : -2;
      if (addr.rd_adv) ilv_reads++;
    end
  end

  // per half-iteration extrinsic and hard decisions as written into the memories
  always @(posedge clk) begin
    if (rst_n && |u_iter.bank_wr_valid) begin
      dec_job job;
      int h;
      job = by_handle[u_iter.u_sched.handle_q];
      h   = int'(u_iter.u_sched.h_q);
      if ($test$plusargs("dbgtrace"))
        $display(
            "%0d trace h %0d handle %0d null %0d", cycle, h, u_iter.u_sched.handle_q, job == null
        );
      if (job != null && h > 0) begin
        if (h > job.trace_halves) job.trace_halves = h;
        for (int port = 0; port < PORTS; port++) begin
          if (u_iter.bank_wr_valid[port]) begin
            int n;
            n = (port / STEPS) * job.cfg.l + STEPS * int'(u_iter.bank_wr_ofs[port]) + port % STEPS;
            if (n < job.cfg.k) begin
              job.trace_le[h*KMAX+n] = int'($signed(u_iter.bank_wr_le[port]));
              job.trace_hd[h*KMAX+n] = int'(u_iter.bank_wr_hd[port]);
            end
          end
        end
        for (int bank = 0; bank < NUM_MAP; bank++) begin
          if (u_iter.third_wr_valid[bank]) begin
            int couple;
            couple = bank * job.cfg.l / 2 + int'(u_iter.bank_wr_ofs[STEPS*bank]);
            job.trace_le11[h*KMAX+couple] = int'($signed(u_iter.third_wr_le[bank]));
          end
        end
      end
    end
  end

  // half-iteration length beyond the engine schedule of (ceil(L/W) + 1) W / STEPS cycles
  longint hi_begin_cycle;
  int     hi_overhead_max;
  int     hi_count;
  int     hi_cycles_max;

  always @(posedge clk) begin
    if (rst_n && u_iter.hi_begin) hi_begin_cycle <= cycle;
    if (rst_n && u_iter.hi_end) begin
      dec_job job;
      int win;
      int schedule;
      job = by_handle[u_iter.u_sched.handle_q];
      if (job != null) begin
        win = (job.cfg.win < job.cfg.l) ? job.cfg.win : job.cfg.l;
        schedule = ((job.cfg.l + win - 1) / win + 1) * win / STEPS;
        if (int'(cycle - hi_begin_cycle) - schedule > hi_overhead_max)
          hi_overhead_max = int'(cycle - hi_begin_cycle) - schedule;
        if (int'(cycle - hi_begin_cycle) > hi_cycles_max)
          hi_cycles_max = int'(cycle - hi_begin_cycle);
        hi_count++;
      end
    end
  end

  // step inputs each engine receives, against the inputs the model derives
  int input_errors;

  function automatic void check_step(int engine, int x, int ls, int la, int lp);
    dec_job job;
    int h;
    int k;
    int pos;
    int want_ls;
    int want_la;
    int want_lp;
    job = by_handle[u_iter.u_sched.handle_q];
    h   = int'(u_iter.u_sched.h_q);
    if (job == null || job.inject == 2 || h > job.model.half_iters) return;
    k   = engine * job.cfg.l + x;
    pos = (h % 2 == 1) ? k : job.cfg.pi(k);
    if (job.cfg.db != 0 && h % 2 == 0) pos = job.cfg.pi_bit(k);
    want_ls = job.ls[pos];
    want_lp = (h % 2 == 1) ? job.lp1[k] : job.lp2[k];
    want_la = (h == 1) ? 0 : job.model.trace_le[h-1][pos];
    checks++;
    if (ls != want_ls || la != want_la || lp != want_lp) begin
      input_errors++;
      if (input_errors <= 10)
        fail($sformatf(
             "job %0d h %0d engine %0d step %0d: Ls %0d La %0d Lp %0d, expected %0d %0d %0d",
             job.id,
             h,
             engine,
             x,
             ls,
             la,
             lp,
             want_ls,
             want_la,
             want_lp
             ));
    end
  endfunction

  // X(11) a priori of couple step x of a double-binary job
  function automatic void check_third(int engine, int x, int la11);
    dec_job job;
    int h;
    int i;
    int want;
    job = by_handle[u_iter.u_sched.handle_q];
    h   = int'(u_iter.u_sched.h_q);
    if (job == null || job.cfg.db == 0 || job.inject == 2 || h > job.model.half_iters) return;
    i = engine * job.cfg.l / 2 + x;
    want = (h == 1) ? 0 : job.model.trace_le11[h-1][(h%2==1)?i : job.cfg.pi(i)];
    checks++;
    if (la11 != want) begin
      input_errors++;
      if (input_errors <= 10)
        fail($sformatf(
             "job %0d h %0d engine %0d couple step %0d: La(11) %0d, expected %0d",
             job.id,
             h,
             engine,
             x,
             la11,
             want
             ));
    end
  endfunction

  for (genvar engine = 0; engine < NUM_MAP; engine++) begin : g_inputs
    int step_q;

    always @(posedge clk) begin
      if (eng[engine].hi_start) step_q <= 0;
      else if (eng[engine].step_valid && eng[engine].en) begin
        for (int lane = 0; lane < STEPS; lane++) begin
          check_step(engine, STEPS * step_q + lane, int'($signed(eng[engine].step_ls[lane])),
                     int'($signed(eng[engine].step_la[lane])), int'($signed(
                     eng[engine].step_lp[lane])));
        end
        if (STEPS == 2) check_third(engine, step_q, int'($signed(eng[engine].step_la_third)));
        step_q <= step_q + 1;
      end
    end
  end

  function automatic void compare_traces(dec_job job);
    for (int h = 1; h <= job.model.half_iters; h++) begin
      int first;
      int wrong;
      first = -1;
      wrong = 0;
      for (int n = 0; n < job.cfg.k; n++) begin
        if (!job.trace_le.exists(
                h * KMAX + n
            ) || job.trace_le[h*KMAX+n] != job.model.trace_le[h][n] ||
                job.trace_hd[h*KMAX+n] != job.model.trace_hd[h][n]) begin
          if (first < 0) first = n;
          wrong++;
        end
      end
      for (int i = 0; i < job.cfg.k / 2 && job.cfg.db != 0; i++) begin
        if (!job.trace_le11.exists(
                h * KMAX + i
            ) || job.trace_le11[h*KMAX+i] != job.model.trace_le11[h][i]) begin
          if (wrong == 0)
            fail($sformatf(
                 "job %0d half-iteration %0d: X(11) of couple %0d is %0d, model %0d",
                 job.id,
                 h,
                 i,
                 job.trace_le11.exists(
                     h * KMAX + i
                 ) ? job.trace_le11[h*KMAX+i] : -999,
                 job.model.trace_le11[h][i]
                 ));
          wrong++;
        end
      end
      if (wrong != 0 && first < 0) return;
      if (wrong != 0) begin
        fail($sformatf(
             "job %0d half-iteration %0d: %0d positions differ, first %0d: Le %0d hd %0d, model Le %0d hd %0d",
             job.id,
             h,
             wrong,
             first,
             job.trace_le.exists(
                 h * KMAX + first
             ) ? job.trace_le[h*KMAX+first] : -999,
             job.trace_hd.exists(
                 h * KMAX + first
             ) ? job.trace_hd[h*KMAX+first] : -999,
             job.model.trace_le[h][first],
             job.model.trace_hd[h][first]
             ));
        return;
      end
    end
  endfunction

  // submit a job for loading under a free handle
  task automatic submit(dec_job job);
    int handle;
    do begin
      handle = pick(0, JOB_SLOTS - 1);
      if (handle_busy[handle]) @(negedge clk);
    end while (handle_busy[handle]);
    job.handle = handle;
    if ($test$plusargs("verbose"))
      $display("%0d: job %0d handle %0d: %s", cycle, job.id, handle, job.cfg.sprint());
    handle_busy[handle] = 1'b1;
    by_handle[handle]   = job;
    load_queue.push_back(job);
  endtask

  task automatic wait_idle(int limit);
    longint start;
    start = cycle;
    forever begin
      bit busy;
      busy = load_queue.size() != 0;
      foreach (all_jobs[i]) if (!all_jobs[i].ended) busy = 1'b1;
      if (!busy) break;
      if (cycle - start > limit) begin
        foreach (all_jobs[i]) begin
          if (!all_jobs[i].ended) begin
            fail($sformatf(
                 "job %0d stuck: taken %0d held %0d killed %0d out %0d (%s)",
                 all_jobs[i].id,
                 all_jobs[i].taken,
                 all_jobs[i].held,
                 all_jobs[i].killed,
                 all_jobs[i].out_taken,
                 all_jobs[i].cfg.sprint()
                 ));
            end_job(all_jobs[i]);
          end
        end
        load_queue = {};
        break;
      end
      @(negedge clk);
    end
  endtask

  // kill jobs that wait in the output slot, or that the output unit holds
  bit kill_outputs;
  bit kill_unit;

  always @(negedge clk) begin
    if (kill_outputs && rst_n && u_iter.u_stop.slot_q && !(hd.out_valid && hd.out_ready) && chance(
            1
        )) begin
      dec_job job;
      job = by_handle[u_iter.u_stop.slot_handle_q];
      if (job != null && !job.killed && !job.passed) kill_job(job);
    end
    if (kill_unit && rst_n && REAL_OUT) begin
      foreach (all_jobs[i]) begin
        if (all_jobs[i].out_taken && !all_jobs[i].killed && chance(1)) kill_job(all_jobs[i]);
      end
    end
  end

  // kills of jobs that the output unit already holds belong to the outkill mode
  task automatic kill_later(dec_job job);
    fork
      begin
        automatic dec_job target = job;
        while (!(target.taken || target.killed)) @(negedge clk);
        repeat (target.kill_delay) @(negedge clk);
        if (!target.passed && !target.out_taken) kill_job(target);
      end
    join_none
  endtask

  // test modes
  task automatic mode_basic();
    int shapes[$] = '{64, 256, 1024, 2048};
    foreach (shapes[i]) begin
      for (int term = 0; term < 2; term++) begin
        int k;
        int p;
        k = shapes[i];
        if (k > KMAX) continue;
        p = fit_p(k, NUM_MAP);
        submit(make_job(shaped_cfg(k, p, 3, term, 6)));
      end
    end
    wait_idle(400000);
  endtask

  task automatic mode_random(int count, int max_k, int half_cap);
    repeat (count) begin
      cfg_t cfg;
      cfg = random_cfg(chance(70) ? 3 : 0, max_k, half_cap);
      submit(make_job(cfg));
      while (load_queue.size() > 2) @(negedge clk);
    end
    wait_idle(200000 + count * 40000);
  endtask

  // each stop rule on its own, including a CRC pass after the first half-iteration
  task automatic mode_stop(int k_big);
    int saved_sigma;
    saved_sigma = noise_sigma;
    for (int rule = 0; rule < 6; rule++) begin
      cfg_t cfg;
      int   p;
      p = fit_p(k_big, NUM_MAP);
      cfg = shaped_cfg(k_big, p, 3, rule % 2, 12);
      cfg.crc_sel = 1 + rule % 3;
      cfg.crc_poly = (rule % 3 == 0) ? 'h1021 : ((rule % 3 == 1) ? 'h864CFB : 'h04C11DB7);
      cfg.filler = 8 * (rule % 2);
      cfg.stop_crc = (rule == 0 || rule == 3 || rule == 5);
      cfg.stop_stab = (rule == 1 || rule == 3 || rule == 4);
      noise_sigma = (rule == 0) ? 0 : ((rule == 4) ? 24 : saved_sigma);
      if (rule == 5) noise_sigma = 40;
      submit(make_job(cfg));
    end
    noise_sigma = saved_sigma;
    wait_idle(600000);
  endtask

  // stops decided on a CRC result that arrives after the next half-iteration has ended stable;
  // the record must still be that of the first half-iteration at which a rule holds
  int late_stops;

  always @(posedge clk) begin
    if (rst_n && u_iter.u_stop.stop && u_iter.u_stop.crc_pass) begin
      for (int buffer = 0; buffer < HD_BUFS; buffer++) begin
        if (u_iter.u_stop.dec_q[buffer] && u_iter.u_stop.fin_q[buffer]
            && u_iter.u_stop.stable_q[buffer]
            && u_iter.u_stop.h_q[buffer] == u_iter.u_stop.h_dec_q + 1'b1)
          late_stops++;
      end
    end
  end

  task automatic mode_stop_late(int count);
    int saved_sigma;
    saved_sigma   = noise_sigma;
    chk_delay_min = 2 * (L_MAX + 64) / STEPS + 200;
    chk_delay_max = chk_delay_min + 400;
    for (int trial = 0; trial < count; trial++) begin
      cfg_t cfg;
      int   p;
      int   k;
      p = 1;
      while (2 * p <= NUM_MAP) p = 2 * p;
      do k = 8 * p * pick(2, L_MAX / 8); while (k < 64);
      cfg = shaped_cfg(k, p, 3, pick(0, 1), 12);
      cfg.crc_sel = 1 + trial % 3;
      cfg.crc_poly = (trial % 3 == 0) ? 'h1021 : ((trial % 3 == 1) ? 'h864CFB : 'h04C11DB7);
      cfg.stop_crc = 1;
      cfg.stop_stab = 1;
      noise_sigma = pick(0, 20);
      submit(make_job(cfg));
      while (load_queue.size() > 1) @(negedge clk);
    end
    wait_idle(200000 + count * 100000);
    noise_sigma   = saved_sigma;
    chk_delay_min = 0;
    chk_delay_max = 6;
    $display("%0d CRC stops decided after a later stable half-iteration", late_stops);
    check(late_stops > 0, "no CRC stop was decided after a later stable half-iteration");
  endtask

  // short jobs back to back with the output lane held off
  task automatic mode_back_to_back(int count);
    int saved_percent;
    int saved_max;
    saved_percent = out_hold_percent;
    saved_max = out_hold_max;
    out_hold_percent = 30;
    out_hold_max = 600;
    dma_hold_percent = 10;
    dma_hold_max = 400;
    repeat (count) begin
      cfg_t cfg;
      int   k;
      int   p;
      k = 8 * pick(8, 48);
      p = fit_p(k, NUM_MAP);
      cfg = shaped_cfg(k, p, 3, pick(0, 1), pick(1, 6));
      cfg.stop_stab = pick(0, 1);
      submit(make_job(cfg));
    end
    wait_idle(200000 + count * 20000);
    kill_outputs = 1'b0;
    out_hold_percent = saved_percent;
    out_hold_max = saved_max;
  endtask

  // kills while loading, waiting, decoding and waiting for the output lane
  task automatic mode_kill(int count);
    int saved_percent;
    int saved_max;
    saved_percent = out_hold_percent;
    saved_max = out_hold_max;
    out_hold_percent = 25;
    out_hold_max = 400;
    kill_outputs = 1'b1;
    dma_hold_percent = 20;
    dma_hold_max = 500;
    repeat (count) begin
      dec_job job;
      job = make_job(random_cfg(3, chance(50) ? 256 : 1024, chance(50) ? 2 : 8));
      if (chance(25)) job.abort_load = 1'b1;
      else if (chance(80)) job.kill_delay = pick(0, 6000);
      submit(job);
      if (job.kill_delay >= 0) kill_later(job);
      while (load_queue.size() > 1) @(negedge clk);
    end
    wait_idle(200000 + count * 20000);
    kill_outputs = 1'b0;
    dma_hold_percent = 2;
    dma_hold_max = 20;
    out_hold_percent = saved_percent;
    out_hold_max = saved_max;
  endtask

  // kills of jobs that the output unit holds, while it reads and writes the block
  task automatic mode_output_kill(int count);
    kill_unit = 1'b1;
    repeat (count) begin
      submit(make_job(random_cfg(3, 2048, 4)));
      while (load_queue.size() > 1) @(negedge clk);
    end
    wait_idle(200000 + count * 20000);
    kill_unit = 1'b0;
  endtask

  // a job that runs every half-iteration, to take an injected error
  function automatic dec_job ecc_job(int inject, int mem);
    dec_job job;
    cfg_t   cfg;
    cfg = shaped_cfg(512, fit_p(512, 4), 3, 1, 5);
    cfg.stop_crc = 0;
    cfg.stop_stab = 0;
    job = make_job(cfg);
    job.inject = inject;
    job.inject_mem = mem;
    return job;
  endfunction

  // a single-bit error is corrected once, and a double-bit error ends the job with ECC_ERR
  function automatic void check_ecc_end(dec_job job, int corr_before, int uncorr_before);
    if (job.inject == 1) begin
      check(!job.errored, $sformatf("job %0d: error after a single-bit error", job.id));
      check(csr_corr == corr_before + 1, $sformatf("corrected pulses %0d", csr_corr - corr_before));
    end else begin
      check(job.errored && job.status == int'(ST_ECC_ERR), $sformatf(
            "job %0d: status %0d after a double-bit error", job.id, job.status));
      check(csr_uncorr >= uncorr_before + 1, "uncorrectable pulse");
    end
  endfunction

  // corrected and uncorrectable errors in both extrinsic memories
  task automatic mode_ecc();
    for (int trial = 0; trial < 4; trial++) begin
      dec_job job;
      int corr_before;
      int uncorr_before;
      int injected_before;
      job = ecc_job(1 + trial / 2, 1 + trial % 2);
      corr_before = csr_corr;
      uncorr_before = csr_uncorr;
      injected_before = csr_injected;
      submit(job);
      while (!job.taken) drive_point();
      ecc_request(job.inject_mem, job.inject == 2);
      check(csr.ext_ecc_armed, "extrinsic memory not armed by the request");
      do drive_point(); while (!u_iter.u_ext.injected_q);
      drive_point();
      check(!csr.ext_ecc_armed, "ARM left set after the corrupted word");
      wait_idle(100000);
      check(csr_injected == injected_before + 1, "one injection pulse");
      check_ecc_end(job, corr_before, uncorr_before);
    end
  endtask

  // A single-bit error is read back, and the job is killed from the cycle of the read data on,
  // one cycle later each time. The corrected read must be reported for the job before its release.
  task automatic mode_ecc_kill();
    for (int trial = 0; trial < 12; trial++) begin
      dec_job job;
      int corr_before;
      int delay;
      bit found;
      delay = trial / 2;
      job = ecc_job(1, 1 + trial % 2);
      corr_before = csr_corr;
      submit(job);
      while (!job.taken) drive_point();
      ecc_request(job.inject_mem, 1'b0);
      do drive_point(); while (!u_iter.u_ext.injected_q);
      found = 1'b0;
      while (!found && !job.ended) begin
        drive_point();
        found = (u_iter.u_ext.rd_valid_q & u_iter.u_ext.single_err) != '0;
      end
      check(found, $sformatf("trial %0d: corrupted word never read", trial));
      repeat (delay) drive_point();
      kill_job(job);
      kill_port.kill = kill_q;
      wait_idle(100000);
      check(csr_corr == corr_before + 1, $sformatf(
            "trial %0d: %0d corrected reads counted, expected 1", trial, csr_corr - corr_before));
      check(job.ecc_corr == csr_corr - corr_before, $sformatf(
            "trial %0d, kill %0d cycles after the read data: %0d corrected reads reported for the job, %0d counted",
            trial,
            delay,
            job.ecc_corr,
            csr_corr - corr_before
            ));
    end
  endtask

  // one cycle of ECC_INJECT request, as the register block sends it
  task automatic ecc_request(int mem, bit double_bit);
    csr.ecc_inject_mem = ecc_mem_e'(mem);
    csr.ecc_inject_double = double_bit;
    csr.ecc_inject_arm = 1'b1;
    csr.ecc_inject_write = 1'b1;
    drive_point();
    csr.ecc_inject_write = 1'b0;
  endtask

  // A request counts for the words written from the next cycle on. One in the cycle in which the
  // corrupted word is chosen takes that word over, and one in the cycle of its write or later
  // arms for one more word. Two requests before any word arm for one.
  task automatic mode_ecc_spacing();
    for (int spacing = 0; spacing < 4; spacing++) begin
      dec_job job;
      int corr_before;
      int injected_before;
      int want;
      job = ecc_job(3, 1 + spacing % 2);
      corr_before = csr_corr;
      injected_before = csr_injected;
      if (spacing == 3) begin
        ecc_request(job.inject_mem, 1'b0);
        ecc_request(job.inject_mem, 1'b0);
        want = 1;
      end
      submit(job);
      while (!job.taken) drive_point();
      if (spacing < 3) begin
        ecc_request(job.inject_mem, 1'b0);
        while (u_iter.u_ext.inject_bank == '0) drive_point();
        if (spacing > 0) drive_point();
        if (spacing > 1) drive_point();
        ecc_request(job.inject_mem, 1'b0);
        check(csr.ext_ecc_armed, $sformatf("spacing %0d: second request not armed", spacing));
        want = spacing == 0 ? 1 : 2;
      end
      wait_idle(100000);
      check(!csr.ext_ecc_armed, $sformatf("spacing %0d: ARM left set", spacing));
      check(
          csr_injected == injected_before + want, $sformatf(
          "spacing %0d: %0d injections, expected %0d", spacing, csr_injected - injected_before, want
          ));
      check(!job.errored, $sformatf("spacing %0d: job %0d ended with an error", spacing, job.id));
      check(csr_corr > corr_before && csr_corr <= corr_before + want, $sformatf(
            "spacing %0d: %0d corrected reads", spacing, csr_corr - corr_before));
    end
  endtask

  // an interleaver that puts two engines on one bank; with an even F2 and an odd F1 no
  // power-of-two engine count can conflict, so three engines are used
  task automatic mode_interleaver();
    int found;
    found = 0;
    for (int trial = 0; trial < 200 && found < 3 && NUM_MAP >= 3; trial++) begin
      cfg_t   cfg;
      dec_job job;
      cfg = shaped_cfg(24 * pick(3, 16), 3, 3, 1, 4);
      if (cfg.k > KMAX || cfg.l > L_MAX) continue;
      cfg.f2 = 2;
      if (!has_conflict(cfg)) continue;
      job = make_job(cfg);
      submit(job);
      wait_idle(100000);
      check(job.errored && job.status == int'(ST_ILV_ERR), $sformatf(
            "job %0d: status %0d for a conflicting interleaver", job.id, job.status));
      found++;
    end
    if (NUM_MAP >= 3) check(found > 0, "no conflicting interleaver was found");
  endtask

  // the largest block at the largest power-of-two engine count, once clean so that the
  // CRC passes after the first half-iteration, once noisy
  task automatic mode_big();
    int p;
    int saved_sigma;
    dec_job clean;
    p = 1;
    while (2 * p <= NUM_MAP) p = 2 * p;
    saved_sigma = noise_sigma;
    for (int trial = 0; trial < 2; trial++) begin
      cfg_t   cfg;
      dec_job job;
      cfg = shaped_cfg(KMAX, p, 3, trial, 6);
      cfg.crc_sel = 3;
      cfg.crc_poly = 'h04C11DB7;
      cfg.stop_crc = 1;
      cfg.stop_stab = 1;
      noise_sigma = (trial == 0) ? 0 : saved_sigma;
      job = make_job(cfg);
      if (trial == 0) clean = job;
      submit(job);
    end
    noise_sigma = saved_sigma;
    wait_idle(600000);
    check(clean.model.half_iters == 1 && clean.model.crc_ok, $sformatf(
          "clean block of K = %0d stopped after %0d half-iterations", KMAX, clean.model.half_iters
          ));
  endtask

  // six fixed iterations of K = 6144 at eight engines and W = 32, back to back, with the
  // loader at one word per cycle and the output lane always ready; the rate is taken
  // between the first and the last output handoff
  task automatic mode_rate();
    dec_job jobs[$];
    longint span;
    int saved_percent;
    int saved_idle;
    real rate;
    if (NUM_MAP < 8 || KMAX < 6144 || 6144 / 8 > L_MAX) return;
    saved_percent = out_hold_percent;
    saved_idle = load_idle_percent;
    out_hold_percent = 0;
    load_idle_percent = 0;
    dma_hold_percent = 0;
    repeat (5) begin
      cfg_t   cfg;
      dec_job job;
      cfg = shaped_cfg(6144, 8, 3, 1, 12);
      cfg.win = 32;
      cfg.filler = 0;
      cfg.crc_sel = 0;
      cfg.stop_crc = 0;
      cfg.stop_stab = 0;
      job = make_job(cfg);
      jobs.push_back(job);
      submit(job);
    end
    wait_idle(200000);
    span = jobs[4].out_cycle - jobs[0].out_cycle;
    rate = real'(4 * 6144) / real'(span);
    $display(
        "rate: K = 6144, six iterations, one job every %0d cycles, %0.3f decoded bits per clock",
        span / 4, rate);
    check(rate >= 0.58, "decoder core below 0.58 decoded bits per clock");
    out_hold_percent  = saved_percent;
    load_idle_percent = saved_idle;
  endtask

  // half-iteration length at K = 6144, P = 8, W = 64, from hi_begin to hi_end; the radix-4
  // bound is 55 % of the radix-2 engine schedule alone, below 55 % of any radix-2 count
  task automatic mode_half_cycles();
    cfg_t   cfg;
    dec_job job;
    int     schedule;
    if (NUM_MAP < 8 || KMAX < 6144 || 6144 / 8 > L_MAX) return;
    cfg = shaped_cfg(6144, 8, 3, 1, 4);
    cfg.win = 64;
    cfg.stop_crc = 0;
    cfg.stop_stab = 0;
    job = make_job(cfg);
    hi_cycles_max = 0;
    submit(job);
    wait_idle(100000);
    schedule = (6144 / 8 / 64 + 1) * 64;
    $display("half-iteration: K = 6144, P = 8, W = 64, RADIX = %0d, %0d cycles", RADIX,
             hi_cycles_max);
    if (RADIX == 4)
      check(real'(hi_cycles_max) <= 0.55 * real'(schedule), $sformatf(
            "radix-4 half-iteration of %0d cycles above 55 %% of the radix-2 schedule of %0d",
            hi_cycles_max,
            schedule
            ));
  endtask

  // double-binary jobs

  // a double-binary version of a configuration, with random polynomials where fb2 is 0
  function automatic cfg_t db_cfg(cfg_t cfg, int swap);
    cfg.db   = 1;
    cfg.swap = swap;
    if (cfg.fb2 == 0) begin
      cfg.fb2 = (1 << cfg.nu) | 1 | (int'(rng.below((1 << cfg.nu) - 1)) & ~1);
      cfg.fy  = 1 + int'(rng.below((4 << cfg.nu) - 2));
      cfg.fw  = 1 + int'(rng.below((4 << cfg.nu) - 2));
    end
    cfg.random_qpp();
    if (cfg.k0 >= cfg.ncb()) cfg.k0 = 0;
    check(cfg.check(KMAX, NUM_MAP, 1'b1) == 0, $sformatf(
          "invalid test configuration: %s", cfg.sprint()));
    return cfg;
  endfunction

  // noiseless blocks of the four-state code of the specification, which must decode to the
  // block that was sent
  task automatic mode_db_basic();
    int saved_sigma;
    dec_job jobs[$];
    saved_sigma = noise_sigma;
    noise_sigma = 0;
    for (int trial = 0; trial < 4; trial++) begin
      cfg_t cfg;
      int   k;
      k = (trial < 2) ? 64 : 512;
      if (k > KMAX) continue;
      cfg = shaped_cfg(k, fit_p(k, NUM_MAP), 2, trial % 2, 4);
      cfg.fb = 'b111;
      cfg.fb2 = 'b101;
      cfg.fy = 'b1011;
      cfg.fw = 'b1101;
      cfg.stop_crc = 0;
      cfg.stop_stab = 0;
      jobs.push_back(make_job(db_cfg(cfg, trial / 2)));
      submit(jobs[$]);
    end
    noise_sigma = saved_sigma;
    wait_idle(200000);
    foreach (jobs[i]) begin
      int wrong;
      wrong = 0;
      foreach (jobs[i].blk[n]) if (jobs[i].model.hd[n] != int'(jobs[i].blk[n])) wrong++;
      check(wrong == 0, $sformatf(
            "noiseless DB job %0d: %0d bits of the model's block wrong", jobs[i].id, wrong));
    end
  endtask

  // random double-binary jobs with a fixed count of two or more half-iterations
  function automatic cfg_t random_db_cfg(int max_k);
    cfg_t cfg;
    cfg = random_cfg(pick(2, 4), max_k, 6);
    cfg.win = chance(50) ? 32 : 64;
    cfg.stop_crc = 0;
    cfg.stop_stab = 0;
    cfg.max_half = pick(2, 6);
    return db_cfg(cfg, pick(0, 1));
  endfunction

  task automatic mode_db_random(int count, int max_k);
    repeat (count) begin
      submit(make_job(random_db_cfg(max_k)));
      while (load_queue.size() > 2) @(negedge clk);
    end
    wait_idle(200000 + count * 40000);
  endtask

  // SWAP with an even half-iteration limit, alone and with a stability or a CRC stop, so that
  // decoder 2 gives the final hard decisions
  task automatic mode_db_stop();
    for (int rule = 0; rule < 3; rule++) begin
      cfg_t cfg;
      cfg = random_db_cfg(1024);
      cfg.max_half = 2 * pick(2, 4);
      cfg.stop_stab = rule == 1;
      if (rule == 2) begin
        cfg.crc_sel  = 1 + int'(rng.below(2));
        cfg.crc_poly = (cfg.crc_sel == 1) ? 'h1021 : ((cfg.crc_sel == 2) ? 'h864CFB : 'h04C11DB7);
        if (cfg.filler + cfg.crc_len() + 8 > cfg.k) cfg.filler = 0;
        cfg.stop_crc = 1;
      end
      submit(make_job(db_cfg(cfg, 1)));
    end
    wait_idle(300000);
  endtask

  // binary and double-binary jobs alternating, so that each kind follows the other while both
  // channel sets are loaded
  task automatic mode_db_mixed(int count);
    for (int index = 0; index < count; index++) begin
      cfg_t cfg;
      if (index % 2 == (count / 2) % 2) cfg = random_db_cfg(1024);
      else cfg = random_cfg(chance(70) ? 3 : 0, 1024, 6);
      submit(make_job(cfg));
      while (load_queue.size() > 1) @(negedge clk);
    end
    wait_idle(200000 + count * 40000);
  endtask

  // corrected and uncorrectable errors in the third halves, which an armed injection reaches in
  // a double-binary job because they lead their bank
  task automatic mode_db_ecc();
    if (STEPS != 2) return;
    for (int trial = 0; trial < 4; trial++) begin
      dec_job job;
      cfg_t cfg;
      int corr_before;
      int uncorr_before;
      int hit;
      cfg = shaped_cfg(512, fit_p(512, 4), 3, 1, 5);
      cfg.stop_crc = 0;
      cfg.stop_stab = 0;
      job = make_job(db_cfg(cfg, trial % 2));
      job.inject = 1 + trial / 2;
      job.inject_mem = 1 + trial % 2;
      corr_before = csr_corr;
      uncorr_before = csr_uncorr;
      submit(job);
      while (!job.taken) drive_point();
      ecc_request(job.inject_mem, job.inject == 2);
      do drive_point(); while (u_iter.u_ext.inject_bank == '0);
      hit = -1;
      for (int mem = 0; mem < 3 * NUM_MAP; mem++) if (u_iter.u_ext.inject_bank[mem]) hit = mem;
      check(hit % 3 == 0, $sformatf("DB injection in memory %0d, not a third half", hit));
      wait_idle(100000);
      check_ecc_end(job, corr_before, uncorr_before);
    end
  endtask

  // a clean double-binary job and a clean binary job, queued behind a job that fails
  task automatic submit_clean_pair(output dec_job db_job, output dec_job binary_job);
    db_job = make_job(random_db_cfg(512));
    binary_job = make_job(random_cfg(chance(70) ? 3 : 0, 512, 6));
    submit(db_job);
    submit(binary_job);
  endtask

  function automatic void check_clean(dec_job job, string after);
    check(job.ended && job.out_done && job.passed && !job.killed && !job.errored, $sformatf(
          "%s job %0d after %s did not complete", job.cfg.db != 0 ? "DB" : "binary", job.id, after
          ));
  endfunction

  // DB jobs whose interleaver is no permutation, so that two segments name one bank. On two
  // engines an even F1 makes both segments name one couple in every step. From three engines
  // on, an F2 that misses a prime of N can give a first conflict in a later step. For a QPP that
  // step is always below P, because the bank distance of two segments depends on the step
  // modulo P.
  function automatic cfg_t conflict_db_cfg(bit later);
    cfg_t cfg;
    int   p;
    int   couples;
    cfg = null;
    for (int trial = 0; trial < 400; trial++) begin
      cfg_t candidate;
      int   k;
      int   step;
      p = later ? pick(3, (NUM_MAP < 7) ? NUM_MAP : 7) : 2;
      k = 16 * p * pick(2, 32 / p);
      if (k > KMAX || k / p > L_MAX) continue;
      candidate = shaped_cfg(k, p, pick(2, 4), pick(0, 1), 4);
      candidate.win = chance(50) ? 32 : 64;
      candidate.stop_crc = 0;
      candidate.stop_stab = 0;
      candidate = db_cfg(candidate, pick(0, 1));
      couples = k / 2;
      if (later) candidate.f2 = 2 * pick(1, couples / 2 - 1);
      else candidate.f1 = 2 * pick(1, couples / 2 - 1);
      step = db_conflict_step(candidate);
      if (later ? step > 0 : step == 0) begin
        cfg = candidate;
        break;
      end
    end
    return cfg;
  endfunction

  // Decoder 2 ends such a job with ILV_ERR and no output. Half-iteration 1 of decoder 1 does not
  // use the interleaver, so it is checked against the model run for that half-iteration alone.
  task automatic mode_db_interleaver(int rounds);
    for (int round = 0; round < rounds; round++) begin
      for (int later = 0; later < 2; later++) begin
        cfg_t   cfg;
        cfg_t   first_half;
        dec_job job;
        dec_job db_job;
        dec_job binary_job;
        int     step;
        if (later == 1 && NUM_MAP < 3) continue;
        cfg  = conflict_db_cfg(later == 1);
        step = (cfg == null) ? -1 : db_conflict_step(cfg);
        check(
            cfg != null, $sformatf(
            "no DB interleaver with its first conflict at step %s", later == 1 ? "1 or later" : "0"
            ));
        if (cfg == null) continue;
        job = make_job(cfg);
        check(job.conflict, $sformatf("job %0d: DB interleaver without a conflict", job.id));
        first_half = cfg.copy();
        first_half.max_half = 1;
        job.model.decode(first_half, job.ls, job.lp1, job.lp2, job.lt);
        if ($test$plusargs("verbose"))
          $display("%0d: job %0d conflicts first in couple step %0d", cycle, job.id, step);
        submit(job);
        submit_clean_pair(db_job, binary_job);
        wait_idle(200000);
        check(job.errored && job.status == int'(ST_ILV_ERR), $sformatf(
              "DB job %0d: status %0d for a conflicting interleaver", job.id, job.status));
        check(job.released && !job.passed && !job.out_done, $sformatf(
              "DB job %0d after ILV_ERR: released %0d passed %0d output %0d",
              job.id,
              job.released,
              job.passed,
              job.out_done
              ));
        check(job.trace_halves >= 1 && job.trace_halves <= 2, $sformatf(
              "DB job %0d wrote half-iterations up to %0d before ILV_ERR", job.id, job.trace_halves
              ));
        compare_traces(job);
        check_clean(db_job, "ILV_ERR");
        check_clean(binary_job, "ILV_ERR");
      end
    end
  endtask

  // Coefficients from the table of latest first conflicts, with the step that the exhaustive
  // search of its generator found, which the reference must reproduce. Each job must end with
  // ILV_ERR in half-iteration 2 at that step, and a clean job of the last shape follows.
  task automatic mode_late_interleaver();
    int    fd;
    string line;
    int    kind;
    int    p;
    int    k;
    int    f1;
    int    f2;
    int    step;
    int    ran;
    cfg_t  cfg;
    ran = 0;
    fd  = $fopen("dv/tests/cases/qpp_late_conflict.txt", "r");
    check(fd != 0, "cannot open dv/tests/cases/qpp_late_conflict.txt");
    while (fd != 0 && $fgets(line, fd) > 0) begin
      dec_job job;
      int     expect_cycle;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %d %d %d %d", kind, p, k, f1, f2, step) != 6) begin
        fail($sformatf("unreadable line of the late conflict table: %s", line));
        continue;
      end
      if ((kind == 1 && STEPS == 1) || p > NUM_MAP || k > KMAX || k / p > L_MAX) continue;
      cfg = shaped_cfg(k, p, pick(2, 4), pick(0, 1), 4);
      cfg.stop_crc = 0;
      cfg.stop_stab = 0;
      if (kind == 1) cfg = db_cfg(cfg, pick(0, 1));
      cfg.f1 = f1;
      cfg.f2 = f2;
      expect_cycle = conflict_cycle(cfg);
      check(expect_cycle == (kind == 1 ? step : step / STEPS), $sformatf(
            "reference conflicts first in cycle %0d, the table in step %0d (%s)",
            expect_cycle,
            step,
            cfg.sprint()
            ));
      job = make_job(cfg);
      submit(job);
      wait_idle(100000);
      check(job.errored && job.status == int'(ST_ILV_ERR), $sformatf(
            "job %0d: status %0d for a conflicting interleaver", job.id, job.status));
      check(job.released && !job.passed && !job.out_done, $sformatf(
            "job %0d after ILV_ERR: released %0d passed %0d output %0d",
            job.id,
            job.released,
            job.passed,
            job.out_done
            ));
      check(job.trace_halves >= 1 && job.trace_halves <= 2, $sformatf(
            "job %0d wrote half-iterations up to %0d before ILV_ERR", job.id, job.trace_halves));
      check(ilv_first == expect_cycle, $sformatf(
            "job %0d (P=%0d K=%0d F1=%0d F2=%0d DB=%0d): conflict first in read cycle %0d, expected %0d",
            job.id,
            p,
            k,
            f1,
            f2,
            kind,
            ilv_first,
            expect_cycle
            ));
      ran++;
    end
    if (fd != 0) $fclose(fd);
    check(ran > 0 || NUM_MAP < 3, "no late conflict case run");
    if (ran > 0) begin
      cfg = cfg.copy();
      cfg.random_qpp();
      submit(make_job(cfg));
      wait_idle(200000);
    end
    $display("%0d late conflict cases", ran);
  endtask

  // kill points of a double-binary job
  typedef enum int {
    KILL_LOAD,
    KILL_STEP,
    KILL_THIRD,
    KILL_OUT_READ,
    KILL_OUT_WRITE
  } kill_point_e;

  // An output kill can come while the decoder still holds the job in its output slot, between
  // the take of the output unit and the pass, so it needs the output unit's hold only.
  function automatic bit killed_at(dec_job job, kill_point_e point);
    case (point)
      KILL_LOAD: return job.phase_at_kill == 0;
      KILL_STEP, KILL_THIRD: return job.phase_at_kill == 2;
      default: return job.out_at_kill;
    endcase
  endfunction

  function automatic bit decoding(dec_job job, int half);
    return int'(u_iter.u_sched.handle_q) == job.handle && u_iter.u_sched.dstate_q != 0 &&
        int'(u_iter.u_sched.h_q) == half;
  endfunction

  // The target counts engine 0 steps or third-half write cycles of one half-iteration, cycles
  // from the output unit's take, or cycles from the job's first write request.
  task automatic kill_at(dec_job job, kill_point_e point, int half, int target);
    fork
      begin
        automatic dec_job victim = job;
        automatic int count = 0;
        automatic bit counting = 1'b0;
        while (!victim.killed && !victim.ended && !victim.out_done) begin
          @(negedge clk);
          case (point)
            KILL_STEP: counting = decoding(victim, half) && eng[0].step_valid && eng[0].en;
            KILL_THIRD: counting = decoding(victim, half) && |u_iter.third_wr_valid;
            KILL_OUT_READ: counting = victim.out_taken;
            KILL_OUT_WRITE:
            counting = counting || (victim.out_taken && dma.req_valid && dma.req_ready &&
                                    int'(dma.req_handle) == victim.handle);
            default: counting = 1'b0;
          endcase
          if (counting) begin
            if (count == target) kill_job(victim);
            count++;
          end
        end
      end
    join_none
  endtask

  // Kills of DB jobs while loading, in a couple step of decoder 1 and decoder 2, during the
  // third-half writes of each decoder, and in the output unit, soon after its take and just after
  // its first write request. The decoder or the output unit must release the job within
  // RELEASE_LIMIT cycles and report nothing else, and a clean DB job and a clean binary job queued
  // behind it must decode as the model does.
  task automatic mode_db_kill(int victims);
    for (int index = 0; index < victims; index++) begin
      cfg_t        cfg;
      dec_job      job;
      dec_job      db_job;
      dec_job      binary_job;
      kill_point_e point;
      int          half;
      int          target;
      int          couples;
      int          k;
      k = 16 * pick(16, 32);
      cfg = shaped_cfg(k, fit_p(k, NUM_MAP), pick(2, 4), pick(0, 1), 4);
      cfg.win = chance(50) ? 32 : 64;
      cfg.stop_crc = 0;
      cfg.stop_stab = 0;
      cfg = db_cfg(cfg, pick(0, 1));
      job = make_job(cfg);
      couples = cfg.l / 2;
      case (index % 7)
        0, 4: point = KILL_THIRD;
        1, 5: point = KILL_STEP;
        2: point = KILL_OUT_WRITE;
        3: point = KILL_LOAD;
        default: point = KILL_OUT_READ;
      endcase
      half = ((index % 7 == 0 || index % 7 == 5) ? 2 : 1) + 2 * pick(0, 1);
      case (point)
        KILL_STEP: target = pick(1, couples - 2);
        KILL_THIRD: target = chance(25) ? couples - 1 : pick(0, couples - 1);
        KILL_OUT_READ: target = pick(0, 15);
        default: target = pick(0, 3);
      endcase
      if (point == KILL_LOAD) job.abort_load = 1'b1;
      if ($test$plusargs("verbose"))
        $display(
            "%0d: job %0d killed at %s, half %0d, count %0d",
            cycle,
            job.id,
            point.name(),
            half,
            target
        );
      submit(job);
      if (point != KILL_LOAD) kill_at(job, point, half, target);
      submit_clean_pair(db_job, binary_job);
      wait_idle(200000);
      check(job.killed && killed_at(job, point), $sformatf(
            "DB job %0d: kill at %s came in phase %0d (killed %0d, output %0d)",
            job.id,
            point.name(),
            job.phase_at_kill,
            job.killed,
            job.out_at_kill
            ));
      if (point == KILL_OUT_READ || point == KILL_OUT_WRITE)
        check(job.out_released && !job.out_done, $sformatf(
              "DB job %0d: output released %0d done %0d after its kill",
              job.id,
              job.out_released,
              job.out_done
              ));
      else
        check(job.released && !job.passed, $sformatf(
              "DB job %0d: released %0d passed %0d after its kill", job.id, job.released, job.passed
              ));
      check_clean(db_job, point.name());
      check_clean(binary_job, point.name());
    end
  endtask

  // +test takes one mode, a comma-separated list of modes, or all
  function automatic bit selected(string name);
    string list;
    int start;
    if (mode == "all") return 1'b1;
    list  = {mode, ","};
    start = 0;
    for (int i = 0; i < list.len(); i++) begin
      if (list[i] == ",") begin
        if (list.substr(start, i - 1) == name) return 1'b1;
        start = i + 1;
      end
    end
    return 1'b0;
  endfunction

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (4) drive_point();
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    int count;
    int kills;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = 20;
    if (!$value$plusargs("test=%s", mode)) mode = "all";
    if (!$value$plusargs("kills=%d", kills)) kills = 7;
    void'($value$plusargs("error_limit=%d", error_limit));
    rng = new(longint'(seed));
    // the model draws its random configurations from the simulator generator
    void'($urandom(seed));
    cycle = 0;
    kill_q = '0;
    out_hold_percent = 5;
    out_hold_max = 40;
    noise_amp = 5;
    load_idle_percent = 20;
    noise_sigma = 12;
    chk_delay_min = 0;
    chk_delay_max = 6;
    csr.ecc_inject_mem = ECC_MEM_SOFTBUF;
    csr.ecc_inject_double = 1'b0;
    csr.ecc_inject_arm = 1'b0;
    csr.ecc_inject_write = 1'b0;
    csr.dma_timeout = '0;
    csr.sb_ecc_armed = 1'b0;
    csr.sb_ecc_corr = 1'b0;
    csr.sb_ecc_uncorr = 1'b0;
    csr.rd_ids_exhausted = 1'b0;
    csr.wr_ids_exhausted = 1'b0;
    csr.job_wr_pending = '0;
    dma_hold_percent = 2;
    dma_hold_max = 20;
    fork
      serve_context(ctx_port);
    join_none
    if (REAL_OUT) begin
      fork
        serve_context(ctx_out);
        run_dma();
      join_none
    end
    reset_dut();
    fork
      run_loader();
    join_none

    if (selected("basic")) mode_basic();
    if (selected("stop")) mode_stop(KMAX >= 2048 ? 2048 : KMAX);
    if (selected("random")) mode_random(count, KMAX, 10);
    if (selected("b2b")) mode_back_to_back(count);
    if (selected("kill")) mode_kill(count);
    if (selected("ecc")) begin
      mode_ecc();
      mode_ecc_spacing();
    end
    if (selected("ilv")) mode_interleaver();
    if (selected("big")) mode_big();
    if (selected("rate")) mode_rate();
    if (selected("halfcycles")) mode_half_cycles();
    if (selected("outkill") && mode != "all") mode_output_kill(count);
    if (selected("ecckill") && mode != "all") mode_ecc_kill();
    if (STEPS == 2 && selected("dbbasic") && mode != "all") mode_db_basic();
    if (STEPS == 2 && selected("dbrandom") && mode != "all") mode_db_random(count, 2048);
    if (STEPS == 2 && selected("dbmixed") && mode != "all") mode_db_mixed(count);
    if (STEPS == 2 && selected("dbstop") && mode != "all") mode_db_stop();
    if (STEPS == 2 && selected("dbecc") && mode != "all") mode_db_ecc();
    if (STEPS == 2 && selected("dbilv") && mode != "all") mode_db_interleaver(1 + count / 8);
    if (selected("ilvlate") && mode != "all") mode_late_interleaver();
    if (STEPS == 2 && selected("dbkill") && mode != "all") mode_db_kill(kills);
    if (selected("stoplate") && mode != "all") begin
      if (REAL_OUT) fail("the stoplate test needs the behavioural check lane");
      else mode_stop_late(count);
    end

    repeat (50) @(negedge clk);
    if (mode != "ilv" && mode != "ecckill") check(jobs_done > 0, "no job was decoded");
    $display(
        "hk_dec_tb NUM_MAP=%0d KMAX=%0d LLR_W=%0d %s: %0d jobs decoded, %0d killed, %0d errored, %0d half-iterations, %0d non-converged, %0d CRC stops, %0d ECC events, %0d checks, %0d errors",
        NUM_MAP, KMAX, LLR_W, mode, jobs_done, jobs_killed, jobs_errored, half_total,
        nonconv_total, crc_stops, ecc_events, checks, errors);
    $display("%0d half-iterations took at most %0d cycles beyond the engine schedule", hi_count,
             hi_overhead_max);
    if (jobs_killed > 0)
      $display(
          "kills while loading %0d, loaded %0d, decoding %0d, in the output slot %0d, in the output unit %0d, elsewhere %0d",
          kill_phase[0],
          kill_phase[1],
          kill_phase[2],
          kill_phase[3],
          kill_phase[4],
          kill_phase[5]
      );
    if (errors != 0) $fatal(1, "FAIL hk_dec_tb: %0d errors", errors);
    $display("PASS hk_dec_tb");
    $finish;
  end

endmodule
