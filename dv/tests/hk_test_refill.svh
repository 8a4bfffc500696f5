// A posted retransmission whose image was spilled, aborted in one cycle per
// run from 6 before its posting to 8 after it. The refill cannot be ordered
// before posting, and a run that still issues a refill read shows that it was
// ordered before the last kills, so the window holds the order. Each run must
// end with one ABORTED record written after every refill burst issued for the
// job has ended, and with no refill address presented after the release time.
// The first pass answers the refill in time, the second past its time limit.
task hk_top_tests::refill_post_window();
  // posting after the last beat of the descriptor read, with no other descriptor in validation
  localparam int POST_CYCLES = 17;
  localparam int FIRST_OFFSET = POST_CYCLES - 6;
  localparam int LAST_OFFSET = POST_CYCLES + 8;
  localparam int TRIES = 3;
  localparam int LATE_TIMEOUT = 150;
  hk_spill_bench bench;
  hk_refill_watch watch;
  hk_codeword words[$];
  hk_codeword word;
  hk_tb_job round[$];
  hk_tb_job killed;
  hk_tb_job job;
  hk_job_cfg cfg;
  hk_axi_region late;
  hk_spill_area area;
  int procs[$];
  int spilled[$];
  int image[$];
  int zeros[$];
  bit state[3];
  int port_delay;
  bit [31:0] value;
  int waited;

  env.power_up();
  bench = new(env);
  bench.start();
  watch = new(env.bus, env.apb_vif);
  fork
    watch.run();
  join_none
  for (int r = 0; r < 2; r++) env.setup_ring(r, 8, 8);

  // one image more than the slots, so that one is spilled
  for (int n = 0; n <= SB_SLOTS; n++) begin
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
  area = bench.watch.areas[spilled[0]];

  // new data that passes its CRC frees a slot on chip for the refill
  foreach (words[n]) begin
    if (bench.watch.areas[words[n].cfg.proc].writes == 0) word = words[n];
  end
  cfg = word.cfg.copy();
  cfg.tag = env.new_tag();
  cfg.data_addr = longint'(env.new_buffer((cfg.k - cfg.filler) / 8));
  job = bench.transmission(word, cfg, env.esn0_for(cfg, 6.0));
  hk_tb_log::check(job.expected.crc_ok, "the model does not pass the new data that frees a slot");
  env.submit(job, 1);
  round = {job};
  env.wait_jobs(round, 100000, "new data that frees a slot");
  bench.settle();
  foreach (words[n]) if (words[n].cfg.proc == area.proc) word = words[n];

  // cycles from the call of the abort write to its access phase, corrected by each run
  port_delay = 3;

  for (int pass = 0; pass < 2; pass++) begin
    bit covered [int];
    int timeout;
    int runs;
    int refills;
    timeout = DMA_TIMEOUT_DEFAULT;
    if (pass == 1) begin
      timeout = LATE_TIMEOUT;
      env.apb.write(REG_DMA_TIMEOUT, 32'(timeout));
      late = new(area.base, area.size, REGION_LATE, 2 * LATE_TIMEOUT, 3 * LATE_TIMEOUT);
      env.slave.add_region(late);
    end

    runs = 0;
    refills = 0;
    while (covered.size() < LAST_OFFSET - FIRST_OFFSET + 1 &&
           runs < TRIES * (LAST_OFFSET - FIRST_OFFSET + 1)) begin
      int offset;
      int seen;

      offset = FIRST_OFFSET;
      while (covered.exists(offset)) offset++;

      // the killed job never binds, so the model keeps the image as it was
      bench.save(area.proc, image, state);
      killed = bench.retransmission(word, word.cfg.ncb() / 2, 1800, env.esn0_for(word.cfg, 2.0));
      bench.restore(area.proc, image, state);
      killed.auto_burst = 1'b0;
      killed.expected   = env.model.record(killed.cfg, 0, ST_ABORTED);
      watch.arm(area, env.rings[0], timeout);
      env.submit(killed, 0);

      waited = 0;
      while (watch.desc_end == 0 && waited < 20000) begin
        env.wait_cycles(1);
        waited++;
      end
      if (watch.desc_end == 0) begin
        hk_tb_log::error($sformatf(
                         "pass %0d: the descriptor of the retransmission was not read", pass));
        break;
      end
      while (watch.cycle < watch.desc_end + longint'(offset - port_delay)) env.wait_cycles(1);
      env.apb.write(env.rings[0].reg_addr(RING_CTRL), 32'((env.rings[0].cap << 8) | 2));

      round = {killed};
      env.wait_jobs(round, 20000, "aborted retransmission");
      waited = 0;
      do begin
        env.wait_cycles(20);
        env.apb.read(env.rings[0].reg_addr(RING_STATUS), value);
        waited += 20;
      end while (!value[0] && waited < 4000);
      hk_tb_log::check(value[0] == 1'b1, $sformatf(
                       "ring 0 RING_STATUS reads %08h after the abort", value));
      env.apb.write(env.rings[0].reg_addr(RING_STATUS), 32'h1);
      waited = 0;
      while ((watch.refill_open() || watch.record_writes == 0) && waited < 4000) begin
        env.wait_cycles(1);
        waited++;
      end
      env.wait_cycles(50);
      env.apb.write(env.rings[0].reg_addr(RING_CTRL), env.rings[0].ctrl_value(1'b1));

      seen = int'(longint'(watch.kill) - longint'(watch.desc_end));
      watch.disarm();
      port_delay += seen - offset;
      if (port_delay < 1) port_delay = 1;
      if (watch.refill_issued != 0) refills++;
      hk_tb_log::note($sformatf(
                      "pass %0d run %0d: kill %0d cycles after the descriptor, %0d from posting, first refill address at %0d, %0d bursts issued, %0d after the kill, record %0d cycles after the kill",
                      pass,
                      runs,
                      seen,
                      seen - POST_CYCLES,
                      watch.first_ar == 0 ? -1 : int'(watch.first_ar - watch.desc_end),
                      watch.refill_issued,
                      watch.issued_after_kill,
                      longint'(watch.record_aw) - longint'(watch.kill)
                      ));
      hk_tb_log::check(watch.kill != 0 && watch.record_aw > watch.kill, $sformatf(
                       "pass %0d run %0d: kill in cycle %0d, record address in cycle %0d",
                       pass,
                       runs,
                       watch.kill,
                       watch.record_aw
                       ));
      hk_tb_log::check(
          watch.record_writes == 1, $sformatf(
          "pass %0d run %0d: %0d record writes for the aborted job", pass, runs, watch.record_writes
          ));
      hk_tb_log::check(!watch.refill_open() && watch.refill_ended == watch.refill_issued, $sformatf(
                       "pass %0d run %0d: %0d of %0d refill bursts ended",
                       pass,
                       runs,
                       watch.refill_ended,
                       watch.refill_issued
                       ));
      if (seen >= FIRST_OFFSET && seen <= LAST_OFFSET) covered[seen] = 1'b1;
      runs++;
    end

    hk_tb_log::check(covered.size() == LAST_OFFSET - FIRST_OFFSET + 1, $sformatf(
                     "pass %0d: kills hit %0d of the %0d offsets in %0d runs",
                     pass,
                     covered.size(),
                     LAST_OFFSET - FIRST_OFFSET + 1,
                     runs
                     ));
    hk_tb_log::check(refills != 0, $sformatf("pass %0d: no run issued a refill read", pass));
    bench.settle();
  end
  env.slave.regions.delete();
  env.apb.write(REG_DMA_TIMEOUT, 32'(DMA_TIMEOUT_DEFAULT));
  bench.settle();

  // the image was never bound, so the retransmission refills it whole
  repeat (word.cfg.ncb()) zeros.push_back(0);
  job = bench.unlike_image(word, zeros, env.esn0_for(word.cfg, 1.0));
  env.submit(job, 1);
  round = {job};
  env.wait_jobs(round, 100000, "retransmission after the kills");
  env.finish();
endtask
