// Binary decode jobs whose SWAP, FB2, FY and FW hold values that a
// double-binary job would read. A binary job ignores them, so each decodes as
// the model gives.
task hk_top_tests::binary_couple();
  hk_tb_job batch[$];
  int states[2] = '{3, 4};

  env.power_up();
  env.setup_ring(0, 8, 8);
  foreach (states[n]) begin
    hk_job_cfg cfg;
    hk_tb_job  job;
    cfg = env.decode_cfg(512, engines(), states[n], n, 1.0 / 3.0);
    cfg.swap = 1;
    cfg.fb2 = 'h1f;
    cfg.fy = int'($urandom_range(63, 1));
    cfg.fw = int'($urandom_range(63, 1));
    hk_tb_log::check(
        cfg.check(env.kmax, env.num_map, env.config_db) == INV_NONE, $sformatf(
        "bench: binary job with FB2 %0h FY %0h FW %0h is refused", cfg.fb2, cfg.fy, cfg.fw));
    job = env.decode_job(cfg, env.esn0_for(cfg, 3.0));
    env.submit(job, 0);
    batch.push_back(job);
  end
  env.wait_jobs(batch, 100000, "binary jobs with double-binary fields set");
  env.finish();
endtask

// a block that decodes for a fixed number of half-iterations on one engine
function hk_job_cfg hk_top_tests::fixed_decode_cfg();
  hk_job_cfg cfg;
  cfg = env.decode_cfg(512, 1, 3, 0, 1.0 / 3.0);
  cfg.stop_crc = 0;
  cfg.max_half = 8;
  return cfg;
endfunction

// A reset of RESET_CYCLES cycles from power-up, then another in the middle of
// a decode, each followed by an APB read and a burst header in the first
// cycle after reset and by a job.
task hk_top_tests::short_reset();
  hk_job_cfg cfg;
  hk_tb_job batch[$];
  hk_tb_job cut;
  longint unsigned span;
  int cycles;

  if (!$value$plusargs("RESET_CYCLES=%d", cycles)) cycles = 1;
  hk_tb_log::note($sformatf("resets of %0d cycles", cycles));

  // power-up from random state
  env.ctl.rst_n <= 1'b0;
  env.start();
  env.wait_cycles(cycles);
  first_cycle_after_reset();
  env.setup_ring(0, 8, 8);
  cfg = fixed_decode_cfg();
  batch.push_back(env.decode_job(cfg, env.esn0_for(cfg, 2.0)));
  env.submit(batch[0], 0);
  env.wait_jobs(batch, 40000, "job after power-up");
  span = batch[0].done_cycle - batch[0].burst.end_cycle;

  // reset halfway between the end of a burst and its record
  cfg  = fixed_decode_cfg();
  cut  = env.decode_job(cfg, env.esn0_for(cfg, 2.0));
  env.submit(cut, 0);
  while (!cut.burst.done) env.wait_cycles(1);
  env.wait_cycles(int'(span / 2));
  hk_tb_log::check(!cut.done, $sformatf(
                   "the job ended within %0d cycles of its burst, before the reset", span / 2));
  hk_tb_log::note(
      $sformatf(
      "reset %0d cycles after the burst, %0d to its record in the first job", span / 2, span));
  env.enter_reset(cycles);
  first_cycle_after_reset();

  env.setup_ring(0, 8, 8);
  batch.delete();
  cfg = fixed_decode_cfg();
  batch.push_back(env.decode_job(cfg, env.esn0_for(cfg, 2.0)));
  env.submit(batch[0], 0);
  env.wait_jobs(batch, 40000, "job after the reset in a decode");
  env.finish();
endtask

// Descriptor reads outlive the shortest DMA_TIMEOUT, so their jobs end with
// FETCH_ERR, and DMA_TIMEOUT is raised above their age before the late
// responses arrive. The failed reads stay failed, and more of them are open
// than the live limit allows.
task hk_top_tests::timeout_raise();
  localparam int LATE_READS = AXI_RD_LIVE + 2;
  localparam int RAISED_LIMIT = 4000;
  localparam int LATE_MIN = 2000;
  localparam int LATE_MAX = 2400;
  hk_axi_region late;
  hk_tb_job failed[$];
  hk_tb_job later[$];
  longint unsigned raised_at;
  int waited;

  env.power_up();
  env.monitor.live_limits = 1'b0;
  env.setup_ring(0, 16, 16);
  env.setup_ring(1, 16, 16);

  // a quick bus, so that only the descriptor reads reach the limit
  env.slave_cfg.latency_min  = 1;
  env.slave_cfg.latency_max  = 2;
  env.slave_cfg.ar_ready_pct = 100;
  env.slave_cfg.aw_ready_pct = 100;
  env.slave_cfg.w_ready_pct  = 100;
  env.slave_cfg.r_valid_pct  = 100;
  env.slave_cfg.b_valid_pct  = 100;
  env.apb.write(REG_DMA_TIMEOUT, 32'(DMA_TIMEOUT_LEAST));
  late = new(env.DESC_AREA, 2 * env.DESC_STRIDE, REGION_LATE, LATE_MIN, LATE_MAX);
  env.slave.add_region(late);

  for (int n = 0; n < LATE_READS; n++) begin
    hk_job_cfg cfg;
    hk_tb_job  job;
    cfg = env.decode_cfg(256, 1, 3, 0, 0.5);
    env.place(cfg);
    job = new(cfg);
    job.expected.status = ST_FETCH_ERR;
    env.submit(job, n % 2);
    failed.push_back(job);
  end
  env.wait_jobs(failed, LATE_MIN / 2, "FETCH_ERR jobs");

  env.apb.write(REG_DMA_TIMEOUT, 32'(RAISED_LIMIT));
  raised_at = hk_tb_log::cycle;
  hk_tb_log::check(env.monitor.open_reads() == LATE_READS, $sformatf(
                   "%0d of %0d late descriptor reads open when DMA_TIMEOUT was raised",
                   env.monitor.open_reads(),
                   LATE_READS
                   ));
  env.apb.read_check(REG_DMA_TIMEOUT, 32'(RAISED_LIMIT), '1, "DMA_TIMEOUT raised");

  waited = 0;
  while (env.monitor.open_reads() != 0 && waited < 2 * LATE_MAX) begin
    env.wait_cycles(1);
    waited++;
  end
  hk_tb_log::check(env.monitor.open_reads() == 0, $sformatf(
                   "%0d late descriptor reads still open", env.monitor.open_reads()));
  hk_tb_log::note(
      $sformatf("DMA_TIMEOUT raised at %0d, last late response %0d cycles later", raised_at, waited
      ));
  foreach (failed[n]) begin
    hk_tb_log::check(
        failed[n].done_cycle < raised_at, $sformatf(
        "%s: record at %0d, after DMA_TIMEOUT was raised", failed[n].name(), failed[n].done_cycle));
  end

  // later jobs on both rings at the usual bus
  env.slave.regions.delete();
  env.slave_cfg = new();
  env.slave_cfg.seed = env.seed;
  env.slave.cfg = env.slave_cfg;
  for (int n = 0; n < 4; n++) begin
    hk_job_cfg cfg;
    cfg = env.decode_cfg(1024, engines(), 3, 0, 1.0 / 3.0);
    later.push_back(env.decode_job(cfg, env.esn0_for(cfg, 2.0)));
    env.submit(later[n], n % 2);
  end
  env.wait_jobs(later, 100000, "jobs after the late responses");
  env.apb.write(REG_DMA_TIMEOUT, 32'(DMA_TIMEOUT_DEFAULT));
  env.monitor.live_limits = 1'b1;
  env.finish();
endtask
