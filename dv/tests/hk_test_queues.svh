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
