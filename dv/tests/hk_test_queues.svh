task hk_top_tests::cq_full();
  hk_job_cfg base;
  hk_tb_job blocked[$];
  hk_tb_job others[$];
  bit [31:0] value;
  bit [31:0] head_before;
  int waited;

  env.power_up();
  env.source.gap_pct = 10;
  env.setup_ring(0, 16, 4);
  env.setup_ring(1, 16, 16);
  base = env.decode_cfg(256, 1, 3, 0, 0.5);

  // ring 0's queue holds three records and software leaves them
  env.rings[0].hold_cq = 1'b1;
  for (int n = 0; n < 10; n++) begin
    hk_tb_job job;
    job = env.decode_job(base.copy(), env.esn0_for(base, 3.0));
    env.submit(job, 0);
    blocked.push_back(job);
  end
  waited = 0;
  do begin
    env.wait_cycles(50);
    env.apb.read(env.rings[0].reg_addr(RING_STATUS), value);
    waited += 50;
  end while (!value[2] && waited < 100000);
  hk_tb_log::check(value[2] == 1'b1, "ring 0 never showed CQ_FULL");
  env.apb.read_check(env.rings[0].reg_addr(RING_CQ_TAIL), 32'h3, '1, "ring 0 CQ_TAIL when full");
  env.apb.read(env.rings[0].reg_addr(RING_HEAD), head_before);

  // ring 1 completes while ring 0 is full, and ring 0 fetches nothing meanwhile
  for (int n = 0; n < 6; n++) begin
    hk_tb_job job;
    job = env.decode_job(base.copy(), env.esn0_for(base, 3.0));
    env.submit(job, 1);
    others.push_back(job);
  end
  env.wait_jobs(others, 100000, "ring 1 jobs while ring 0 is full");
  env.apb.read_check(env.rings[0].reg_addr(RING_HEAD), head_before, '1,
                     "ring 0 RING_HEAD while full");
  env.apb.read_check(env.rings[0].reg_addr(RING_CQ_TAIL), 32'h3, '1, "ring 0 CQ_TAIL while full");
  env.apb.read(env.rings[0].reg_addr(RING_STATUS), value);
  hk_tb_log::check(value[2] == 1'b1, $sformatf("ring 0 RING_STATUS reads %08h while full", value));

  // software catches up and the rest arrive
  env.rings[0].hold_cq = 1'b0;
  env.wait_jobs(blocked, 200000, "ring 0 jobs after the queue drained");
  env.apb.read(env.rings[0].reg_addr(RING_STATUS), value);
  hk_tb_log::check(value[2] == 1'b0, $sformatf("ring 0 RING_STATUS reads %08h after draining", value
                   ));
  env.finish();
endtask

// more posted jobs than soft buffer slots, bursts in the reverse of posting order
task hk_top_tests::reverse();
  hk_job_cfg cfg;
  hk_tb_job  batch[$];

  env.power_up();
  env.source.gap_pct = 5;
  env.setup_ring(0, 8, 8);
  env.setup_ring(1, 8, 8);
  for (int n = 0; n < SB_SLOTS + 2; n++) begin
    hk_tb_job job;
    cfg = env.decode_cfg(1024, 1 << $urandom_range(floor_log2(engines())), 3, 0, 1.0 / 3.0);
    job = env.decode_job(cfg, env.esn0_for(cfg, 2.0));
    job.auto_burst = 1'b0;
    env.submit(job, n < CAP_MAX ? 0 : 1);
    batch.push_back(job);
  end
  foreach (batch[n]) env.wait_fetched(batch[n]);
  for (int n = batch.size() - 1; n >= 0; n--) env.source.push(batch[n].burst);
  env.wait_jobs(batch, 200000, "jobs with reversed bursts");
  env.finish();
endtask

// short jobs back to back while output writes are held off
task hk_top_tests::short_b2b();
  hk_job_cfg cfg;
  hk_tb_job batch[$];
  hk_axi_region slow;

  env.power_up();
  env.slave_cfg.aw_ready_pct = 15;
  env.slave_cfg.w_ready_pct = 40;
  slow = new(env.DATA_AREA, 64'h4000_0000, REGION_LATE, 200, 450);
  env.slave.add_region(slow);
  env.setup_ring(0, 16, 16);
  for (int n = 0; n < 8; n++) begin
    hk_tb_job job;
    cfg = env.decode_cfg(1024, engines(), 3, 0, 1.0 / 3.0);
    cfg.max_half = 8;
    job = env.decode_job(cfg, env.esn0_for(cfg, uniform(1.0, 4.0)));
    env.submit(job, 0);
    batch.push_back(job);
  end
  env.wait_jobs(batch, 300000, "short jobs");
  env.finish();
endtask

// Bursts follow each other on their own schedule, so a ring's later bursts
// arrive while its earlier jobs still decode. Bound decode jobs leave the
// posting cap, so each burst finds its descriptor posted.
task hk_top_tests::cap_bound();
  localparam int CAP_RINGS = 2;
  int caps[CAP_RINGS] = '{CAP_MAX, 1};
  int counts[CAP_RINGS] = '{CAP_MAX + 3, 3};
  hk_tb_job per_ring[CAP_RINGS][$];
  hk_tb_job batch[$];
  int most;
  int early;

  env.power_up();
  foreach (caps[r]) env.setup_ring(r, 16, 16, caps[r]);

  // 8PSK at rate 0.8, so that a burst is far shorter than a decode of 16 half-iterations
  foreach (counts[r]) begin
    for (int n = 0; n < counts[r]; n++) begin
      hk_job_cfg cfg;
      hk_tb_job  job;
      cfg = env.decode_cfg(1024, engines(), 3, 1, 0.8);
      cfg.stop_crc = 0;
      cfg.stop_stab = 0;
      cfg.max_half = 16;
      job = env.decode_job(cfg, env.esn0_for(cfg, 3.0));
      job.auto_burst = 1'b0;
      env.submit(job, r);
      per_ring[r].push_back(job);
      batch.push_back(job);
    end
  end

  // every burst is queued once each ring has its first CAP jobs posted
  foreach (caps[r]) for (int n = 0; n < caps[r]; n++) env.wait_fetched(per_ring[r][n]);
  most = counts[0] > counts[1] ? counts[0] : counts[1];
  for (int n = 0; n < most; n++) begin
    foreach (counts[r]) if (n < counts[r]) env.source.push(per_ring[r][n].burst);
  end
  env.wait_jobs(batch, 400000, "jobs with bursts back to back");

  // The case is reached only when a burst came before the job CAP places
  // ahead of it on its ring had its record.
  foreach (counts[r]) begin
    early = 0;
    for (int n = caps[r]; n < counts[r]; n++) begin
      hk_tb_job ahead;
      ahead = per_ring[r][n-caps[r]];
      if (per_ring[r][n].burst.header_cycle < ahead.done_cycle) early++;
    end
    hk_tb_log::note($sformatf(
                    "ring %0d, CAP %0d: %0d of %0d bursts came before the record of the job %0d places ahead",
                    r,
                    caps[r],
                    early,
                    counts[r] - caps[r],
                    caps[r]
                    ));
    hk_tb_log::check(early > 0, $sformatf(
                     "ring %0d: no burst came while the job %0d places ahead was in flight",
                     r,
                     caps[r]
                     ));
  end
  env.finish();
endtask
