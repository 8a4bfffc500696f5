// Reset in the middle of traffic, twice, then an APB access and a burst
// header in the first cycle after reset, then a clean job.
task hk_top_tests::reset_traffic();
  hk_job_cfg cfg;
  hk_tb_job batch[$];
  hk_tb_burst stray;
  bit [31:0] value;
  bit err;

  env.power_up();
  for (int round = 0; round < 2; round++) begin
    env.source.gap_pct = 20;
    env.sink.ready_pct = 50;
    env.setup_ring(0, 8, 8);
    env.setup_ring(1, 8, 8);
    batch.delete();
    for (int n = 0; n < 4; n++) begin
      hk_tb_job job;
      cfg = env.decode_cfg(1024, 1 << $urandom_range(floor_log2(engines())), 3, 0, 1.0 / 3.0);
      job = env.decode_job(cfg, env.esn0_for(cfg, 2.0));
      env.submit(job, n % 2);
      batch.push_back(job);
    end

    // the first round cuts a burst, the second a decode or an output write
    while (!(batch[0].burst.started || batch[0].done)) env.wait_cycles(1);
    env.wait_cycles(round == 0 ? int'($urandom_range(800, 100)) : int'($urandom_range(6000, 2500)));
    hk_tb_log::note($sformatf("reset in round %0d, %0d records so far", round, env.sb.records));
    env.enter_reset(int'($urandom_range(12, 4)));

    // first cycle after reset: the setup phase of an APB read and a header beat
    stray = env.stray_burst(int'($urandom_range(16'hffff)), 9);
    env.dropped_expected++;
    env.release_reset();
    fork
      env.apb.access(1'b0, REG_ID, '0, 4'h0, value, err, 1'b1);
      env.source.send(stray, 1'b1);
    join
    hk_tb_log::check(!err && value == BLOCK_ID, $sformatf(
                     "APB read of ID in the first cycle after reset: %08h error %0d", value, err));
    hk_tb_log::check(stray.done && !stray.cut, "the burst after reset was not taken whole");
    env.start_run();
    env.wait_cycles(20);

    // registers are back at reset, except for the one dropped burst
    env.apb.read_check(REG_DROPPED, 32'h1, '1, "DROPPED after the burst in the first cycle");
    env.apb.read_check(REG_STATUS, 32'h4, '1, "STATUS after reset");
    for (int r = 0; r < 2; r++) begin
      for (int offset = 0; offset <= 'h34; offset += 4) begin
        env.apb.read_check(env.rings[r].reg_addr(offset), offset == RING_CTRL ? 32'h400 : 32'h0, '1,
                           $sformatf("ring %0d after reset", r));
      end
      for (int offset = 0; offset <= 'h14; offset += 4) begin
        env.apb.read_check(env.rings[r].stat_addr(offset), 32'h0, '1, $sformatf(
                           "ring %0d statistics after reset", r));
      end
    end
  end

  // a clean job afterwards
  env.setup_ring(0, 8, 8);
  batch.delete();
  cfg = env.decode_cfg(1024, engines(), 3, 0, 1.0 / 3.0);
  batch.push_back(env.decode_job(cfg, env.esn0_for(cfg, 2.0)));
  env.submit(batch[0], 0);
  env.wait_jobs(batch, 60000, "job after reset");
  env.finish();
endtask
