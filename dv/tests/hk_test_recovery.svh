// abort in the middle of a long burst, with a new job on another ring behind it
task hk_top_tests::abort_reuse();
  hk_job_cfg cfg;
  hk_tb_job long_job;
  hk_tb_job next_job;
  hk_tb_job batch[$];
  longint unsigned abort_cycle;
  bit [31:0] value;
  int waited;

  env.power_up();
  env.setup_ring(0, 8, 8);
  env.setup_ring(1, 8, 8);

  cfg = env.decode_cfg(env.kmax, engines(), 3, 0, 1.0 / 3.0);
  long_job = env.decode_job(cfg, env.esn0_for(cfg, 2.0));
  long_job.expected = env.model.record(cfg, 0, ST_ABORTED);
  env.submit(long_job, 0);
  batch.push_back(long_job);

  while (long_job.burst.symbols_sent < 1000 && !long_job.done) env.wait_cycles(1);
  env.apb.write(env.rings[0].reg_addr(RING_CTRL), 32'((env.rings[0].cap << 8) | 2));
  abort_cycle = hk_tb_log::cycle;
  hk_tb_log::note(
      $sformatf(
      "abort at symbol %0d of %0d", long_job.burst.symbols_sent, long_job.burst.sym_i.size()));

  cfg = env.decode_cfg(1024, engines(), 3, 0, 1.0 / 3.0);
  next_job = env.decode_job(cfg, env.esn0_for(cfg, 2.0));
  env.submit(next_job, 1);
  batch.push_back(next_job);

  env.wait_jobs(batch, 200000, "aborted and following jobs");
  hk_tb_log::check(long_job.done && long_job.done_cycle <= abort_cycle + 2000, $sformatf(
                   "ABORTED record %0d cycles after the abort", long_job.done_cycle - abort_cycle));

  waited = 0;
  do begin
    env.apb.read(env.rings[0].reg_addr(RING_STATUS), value);
    waited++;
  end while (!value[0] && waited < 100);
  hk_tb_log::check(value[0] == 1'b1, $sformatf(
                   "ring 0 RING_STATUS reads %08h after the abort", value));
  env.apb.write(env.rings[0].reg_addr(RING_STATUS), 32'h1);
  env.apb.read_check(env.rings[0].reg_addr(RING_CTRL), 32'(env.rings[0].cap << 8), '1,
                     "RING_CTRL after the abort");
  hk_tb_log::check(env.rings[0].abort_done_seen > 0, "no ABORT_DONE interrupt cause was seen");
  env.wait_source();
  env.finish();
endtask

// One job writes its block into a region that never answers. Its error record
// must follow the first write's time limit within the recovery bound, while
// another ring keeps completing.
task hk_top_tests::silent();
  hk_job_cfg cfg;
  hk_tb_job stuck;
  hk_tb_job batch[$];
  hk_axi_region never;
  longint unsigned failed_at;

  env.power_up();
  env.monitor.live_limits = 1'b0;
  env.check_idle = 1'b0;
  never = new(env.SILENT_AREA, 64'h10_0000, REGION_SILENT);
  env.slave.add_region(never);
  env.setup_ring(0, 8, 8);
  env.setup_ring(1, 16, 16);

  cfg = env.decode_cfg(1024, engines(), 3, 0, 1.0 / 3.0);
  env.place(cfg);
  cfg.data_addr = longint'(env.SILENT_AREA + 64'h3c0);
  stuck = env.decode_job(cfg, env.esn0_for(cfg, 3.0), 1'b1);
  stuck.expected = env.model.record(cfg, 0, ST_AXI_ERR);
  env.submit(stuck, 0);
  batch.push_back(stuck);

  // the other ring starts once the block has a write outstanding that will never answer
  while (stuck.window.writes == 0 && !stuck.done && hk_tb_log::cycle < 400000) env.wait_cycles(1);
  for (int n = 0; n < 4; n++) begin
    hk_tb_job job;
    cfg = env.decode_cfg(512, 1, 3, 0, 0.5);
    job = env.decode_job(cfg, env.esn0_for(cfg, 3.0));
    env.submit(job, 1);
    batch.push_back(job);
  end
  env.wait_jobs(batch, 300000, "jobs beside the silent region");

  hk_tb_log::check(stuck.window.writes > 0, "no write reached the silent region");
  failed_at = stuck.window.first_write_cycle + longint'(DMA_TIMEOUT_DEFAULT);
  hk_tb_log::note($sformatf(
                  "AXI_ERR record %0d cycles after the first write timed out",
                  longint'(stuck.done_cycle) - longint'(failed_at)
                  ));
  hk_tb_log::check(stuck.done_cycle <= failed_at + 2000, $sformatf(
                   "AXI_ERR record %0d cycles after the first write timed out",
                   longint'(stuck.done_cycle) - longint'(failed_at)
                   ));
  env.finish();
endtask
