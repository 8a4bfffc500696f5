// Releases reset with the setup phase of an APB read and a burst header in
// the first cycle, then starts the bench again. Registers are back at reset,
// except for the one dropped burst.
task hk_top_tests::first_cycle_after_reset();
  hk_tb_burst stray;
  bit [31:0] value;
  bit err;

  stray = env.stray_burst(int'($urandom_range(16'hffff)), 9);
  env.dropped_expected++;
  env.release_reset();
  fork
    env.apb.access(1'b0, REG_ID, '0, 4'h0, value, err, 1'b1);
    env.source.send(stray, 1'b1);
  join
  hk_tb_log::check(!err && value == ID_RESET, $sformatf(
                   "APB read of ID in the first cycle after reset: %08h error %0d", value, err));
  hk_tb_log::check(stray.done && !stray.cut, "the burst after reset was not taken whole");
  env.start_run();
  env.wait_cycles(20);

  env.apb.read_check(REG_DROPPED, 32'h1, '1, "DROPPED after the burst in the first cycle");
  env.apb.read_check(REG_STATUS, 32'h4, '1, "STATUS after reset");
endtask

// Reset in the middle of traffic, twice, then an APB access and a burst
// header in the first cycle after reset, then a clean job.
task hk_top_tests::reset_traffic();
  hk_job_cfg cfg;
  hk_tb_job  batch[$];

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

    first_cycle_after_reset();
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

// Reset in a cycle in which a spill has write bursts without their response,
// or in which the R beats of a refill arrive. Every process that held an
// image before the reset then has none, so its next retransmission starts
// from zeros, and spill and refill work again afterwards.
task hk_top_tests::reset_spill_transfer(bit refill);
  hk_spill_bench bench;
  hk_codeword words[$];
  hk_codeword word;
  hk_tb_job round[$];
  hk_tb_job job;
  hk_axi_region held;
  hk_spill_area cut;
  int_q previous[int];
  int procs[$];
  int spilled[$];
  int refills;
  int in_data;
  int waited;

  env.power_up();
  bench = new(env);
  bench.start();
  env.source.gap_pct = 5;
  env.setup_ring(0, 8, 8);
  env.setup_ring(1, 8, 8);

  // one image more than the soft buffer holds
  for (int n = 0; n <= SB_SLOTS; n++) begin
    hk_job_cfg cfg;
    cfg = env.decode_cfg(1024, engines(), 3, 0, 0.8);
    words.push_back(bench.codeword(cfg));
    procs.push_back(words[n].cfg.proc);
    round.push_back(bench.first_job(words[n], env.esn0_for(cfg, 2.0)));
    env.submit(round[n], n % 2);
  end
  env.wait_jobs(round, 300000, "new data");
  bench.settle();
  bench.watch.spilled(procs, spilled);
  if (spilled.size() == 0) begin
    hk_tb_log::error($sformatf("none of %0d images was spilled", procs.size()));
    env.finish();
    return;
  end
  foreach (procs[n]) begin
    if (env.model.image_held[procs[n]]) previous[procs[n]] = env.model.image[procs[n]];
  end

  cut = null;
  if (refill) begin
    // a retransmission of the spilled process refills its image
    cut = bench.watch.areas[spilled[0]];
    foreach (words[n]) if (words[n].cfg.proc == cut.proc) word = words[n];
    job = bench.retransmission(word, word.cfg.ncb() / 2, 1800, env.esn0_for(word.cfg, 2.0));
    env.submit(job, 1);
    waited  = 0;
    in_data = 0;
    while (in_data == 0 && waited < 40000) begin
      env.wait_cycles(1);
      waited++;
      in_data = bench.watch.reads_in_data(cut, 4);
    end
    if (in_data == 0) cut = null;
  end else begin
    // new data needs a slot, and the spill it starts gets no write response
    hk_job_cfg cfg;
    held = new(env.SPILL_AREA, env.SPILL_STRIDE * NUM_PROC, REGION_OKAY);
    held.hold_b = 1'b1;
    env.slave.add_region(held);
    cfg  = env.decode_cfg(1024, engines(), 3, 0, 0.8);
    word = bench.codeword(cfg);
    words.push_back(word);
    env.submit(bench.first_job(word, env.esn0_for(cfg, 2.0)), 0);
    waited = 0;
    while (cut == null && waited < 40000) begin
      env.wait_cycles(1);
      waited++;
      foreach (procs[n]) begin
        if (bench.watch.areas[procs[n]].writes_open > 0) cut = bench.watch.areas[procs[n]];
      end
    end
    if (cut != null) env.wait_cycles(int'($urandom_range(200)));
    if (env.model.image_held[word.cfg.proc]) begin
      previous[word.cfg.proc] = env.model.image[word.cfg.proc];
    end
  end
  if (cut == null) begin
    hk_tb_log::error(refill ? "no refill read delivered data" : "no spill write was issued");
    env.finish();
    return;
  end

  hk_tb_log::note($sformatf(
                  "reset while process %0d is %s", cut.proc, refill ? "refilled" : "spilled"));
  env.enter_reset(int'($urandom_range(12, 4)));
  if (refill) begin
    hk_tb_log::check(bench.watch.reads_in_data_at_reset > 0,
                     "no refill read was delivering data in the first cycle of reset");
  end else begin
    hk_tb_log::check(bench.watch.writes_open_at_reset > 0,
                     "no spill write was waiting for its response in the first cycle of reset");
  end
  hk_tb_log::note($sformatf(
                  "first cycle of reset: %0d spill writes open, %0d refill reads open, %0d in data",
                  bench.watch.writes_open_at_reset,
                  bench.watch.reads_open_at_reset,
                  bench.watch.reads_in_data_at_reset
                  ));
  env.slave.regions.delete();
  first_cycle_after_reset();
  env.setup_ring(0, 8, 8);
  env.setup_ring(1, 8, 8);

  // a retransmission of every process, each drawn so that the image from
  // before the reset would give another record or block
  round = {};
  foreach (words[n]) begin
    int proc;
    proc = words[n].cfg.proc;
    if (previous.exists(proc)) begin
      job = bench.unlike_image(words[n], previous[proc], env.esn0_for(words[n].cfg, 1.0));
    end else begin
      job = bench.retransmission(words[n], 0, 1800, env.esn0_for(words[n].cfg, 1.0));
    end
    bench.watch.may_spill[proc] = 1'b1;
    env.submit(job, n % 2);
    round.push_back(job);
  end
  bench.describe(round);
  env.wait_jobs(round, 300000, "retransmissions after the reset");
  bench.settle();

  // more images than slots, then a retransmission of each, so that spill and
  // refill run again
  refills = 0;
  foreach (bench.watch.areas[proc]) refills -= bench.watch.areas[proc].reads;
  round = {};
  for (int n = 0; n < SB_SLOTS; n++) begin
    hk_job_cfg cfg;
    cfg = env.decode_cfg(1024, engines(), 3, 0, 0.8);
    words.push_back(bench.codeword(cfg));
    round.push_back(bench.first_job(words[words.size()-1], env.esn0_for(cfg, 2.0)));
    env.submit(round[n], n % 2);
  end
  env.wait_jobs(round, 300000, "new data after the reset");
  bench.settle();
  round = {};
  foreach (words[n]) begin
    if (!env.model.image_held[words[n].cfg.proc]) continue;
    job = bench.retransmission(words[n], words[n].cfg.ncb() / 3, 1536,
                               env.esn0_for(words[n].cfg, 2.0));
    env.submit(job, round.size() % 2);
    round.push_back(job);
  end
  env.wait_jobs(round, 400000, "second retransmissions after the reset");
  bench.settle();
  foreach (bench.watch.areas[proc]) refills += bench.watch.areas[proc].reads;
  hk_tb_log::check(refills > 0, "no image was refilled after the reset");
  hk_tb_log::note($sformatf("%0d refill reads after the reset", refills));
  env.finish();
endtask
