// A combining process as software sees it: the code and payload of its
// latest new codeword, which every retransmission repeats.
class hk_rings_proc;
  hk_job_cfg cfg;
  bit payload[$];
  int transmissions;
endclass

// Random traffic on all eight rings at once.
class hk_rings_traffic;

  hk_tb_env env;

  // job mix
  int kmax_short = 1024;
  int kmax_long = 8192;
  int long_pct = 5;
  int encode_pct = 30;
  int retransmit_pct = 60;
  int reuse_pct = 15;
  int stray_pct = 10;
  int gap_max = 300;
  real ebn0_low = -1.0;
  real ebn0_high = 4.0;
  bit [NUM_RINGS-1:0] encode_rings;

  // Processes that wait for a retransmission stay below SB_SLOTS, so that
  // their images can stay on chip. The spill mix raises the limit.
  int awaiting_max = SB_SLOTS - 1;

  // Jobs a ring keeps outstanding. A shallow queue brings records back
  // sooner, so that waiting processes come free for retransmissions.
  int depth[NUM_RINGS];

  hk_rings_proc procs[int];
  hk_tb_job jobs[$];
  int stat_clear_ring = -1;

  // what was sent
  int decodes;
  int encodes;
  int retransmissions;
  int reused;
  int strays;
  int long_blocks;
  int held_peak;
  int by_mod[3];
  int by_nu[5];
  int by_crc[4];
  int by_stop[4];
  int by_term[2];

  function new(hk_tb_env env);
    this.env = env;
    foreach (depth[r]) depth[r] = 64;
  endfunction

  function real uniform(real low, real high);
    return low + (high - low) * real'($urandom_range(1000)) / 1000.0;
  endfunction

  // processes with an image after every job made so far has ended
  function int held_count();
    int count;
    count = 0;
    for (int proc = 0; proc < NUM_PROC; proc++) if (env.model.image_held[proc]) count++;
    return count;
  endfunction

  // processes that wait for a retransmission and have no unfinished job
  function void awaiting(output int list[$]);
    list = {};
    foreach (procs[proc]) begin
      if (env.model.image_held[proc] && !env.proc_in_use(proc)) list.push_back(proc);
    end
  endfunction

  function int fresh_proc();
    int proc;
    for (int tries = 0; tries < 4 * NUM_PROC; tries++) begin
      proc = int'($urandom_range(NUM_PROC - 1));
      if (!env.model.image_held[proc] && !env.proc_in_use(proc)) return proc;
    end
    return -1;
  endfunction

  function void stop_rules(hk_job_cfg cfg);
    cfg.stop_crc  = (cfg.crc_sel != 0) ? int'($urandom_range(1)) : 0;
    cfg.stop_stab = int'($urandom_range(1));
    cfg.max_half  = ($urandom_range(9) == 0) ? int'($urandom_range(24, 1)) :
        int'($urandom_range(12, 1));
  endfunction

  function void modulation(hk_job_cfg cfg);
    cfg.modulation = int'($urandom_range(2));
    if ($urandom_range(1) == 0 && cfg.modulation < 2) env.gray_labels(cfg);
    else cfg.random_labels();
    cfg.rr  = int'($urandom_range(230, 64));
    cfg.amp = int'($urandom_range(2047, 128));
  endfunction

  // E from half of K up to five times the stream, in whole symbols
  function void burst_length(hk_job_cfg cfg, int longest_pct = 500);
    int low;
    int high;
    low  = (cfg.k / 2 + cfg.qm() - 1) / cfg.qm();
    high = (longest_pct * cfg.stream_len()) / (100 * cfg.qm());
    if (high < low) high = low;
    cfg.e = cfg.qm() * int'($urandom_range(high, low));
  endfunction

  // segment count and window for a given K
  function void engines(hk_job_cfg cfg);
    int options[$];
    for (int p = 1; p <= env.num_map; p++) begin
      int l;
      if (cfg.k % p != 0) continue;
      l = cfg.k / p;
      if (l % 8 == 0 && l <= cfg.lmax(env.kmax, env.num_map)) options.push_back(p);
    end
    cfg.p = options[$urandom_range(options.size() - 1)];
    cfg.l = cfg.k / cfg.p;
    cfg.win = 8 * int'($urandom_range(8, 4));
  endfunction

  function hk_job_cfg random_code(bit long_block);
    hk_job_cfg cfg;
    int limit;
    limit = long_block ? kmax_long : kmax_short;
    if (limit > env.kmax) limit = env.kmax;
    cfg = new();
    for (int tries = 0; tries < 20; tries++) begin
      cfg.randomize_valid(limit, env.num_map);
      if (!long_block || cfg.k >= limit / 2) break;
    end
    stop_rules(cfg);
    if (long_block) begin
      if (cfg.max_half > 8) cfg.max_half = 8;
      burst_length(cfg, 200);
    end
    return cfg;
  endfunction

  function hk_tb_job make_decode(int proc, bit long_block, output hk_rings_proc entry);
    hk_job_cfg cfg;
    cfg = random_code(long_block);
    env.place(cfg);
    cfg.proc = proc;
    cfg.spill_addr = longint'(hk_tb_env::SPILL_AREA + hk_tb_env::SPILL_STRIDE * longint'(proc));
    entry = new();
    entry.cfg = cfg.copy();
    repeat (cfg.k - cfg.filler - cfg.crc_len()) entry.payload.push_back(1'($urandom));
    entry.transmissions = 1;
    return env.decode_payload(cfg, entry.payload, env.esn0_for(cfg, uniform(ebn0_low, ebn0_high)));
  endfunction

  // A fresh process is kept only when the model says that the images stay
  // within awaiting_max after the job. Otherwise it goes back as it was.
  function hk_tb_job fresh_decode(bit long_block);
    hk_rings_proc entry;
    hk_tb_job job;
    int proc;
    if (held_count() > awaiting_max) return null;
    proc = fresh_proc();
    if (proc < 0) return null;
    job = make_decode(proc, long_block, entry);
    if (held_count() > awaiting_max) begin
      env.model.invalidate(proc);
      env.monitor.remove(job.window);
      return null;
    end
    procs[proc] = entry;
    return job;
  endfunction

  // new data, into a fresh process or one that waits for a retransmission
  function hk_tb_job new_decode(bit long_block);
    hk_rings_proc entry;
    hk_tb_job job;
    int list[$];
    int proc;

    awaiting(list);
    job = null;
    if (list.size() == 0 || $urandom_range(99) >= reuse_pct) job = fresh_decode(long_block);
    if (job == null) begin
      if (list.size() == 0) return null;
      proc = list[$urandom_range(list.size()-1)];
      job = make_decode(proc, long_block, entry);
      procs[proc] = entry;
      reused++;
    end
    if (long_block) long_blocks++;
    return job;
  endfunction

  // a new decode job as soon as a process comes free
  task wait_decode(bit long_block, output hk_tb_job job);
    job = new_decode(long_block);
    for (int waited = 0; job == null && waited < 400000; waited += 64) begin
      env.wait_cycles(64);
      job = new_decode(long_block);
    end
    if (job == null) hk_tb_log::error("no combining process came free for a new job");
  endtask

  // Same K, F, NU, TERM, CRC and PERM as the process's codeword, and the
  // same polynomials and interleaver. Everything else may change.
  function hk_tb_job retransmit();
    hk_rings_proc entry;
    hk_job_cfg cfg;
    int list[$];
    int proc;
    int failed;

    awaiting(list);
    if (list.size() == 0) return null;
    proc  = list[$urandom_range(list.size()-1)];
    entry = procs[proc];
    cfg   = entry.cfg.copy();
    cfg.new_data = 0;
    cfg.tag = env.new_tag();
    cfg.data_addr = longint'(env.new_buffer((cfg.k - cfg.filler) / 8));
    if ($urandom_range(1) == 0) cfg.k0 = (int'($urandom_range(3)) * cfg.ncb()) / 4;
    else cfg.k0 = int'($urandom_range(cfg.ncb() - 1));
    modulation(cfg);
    burst_length(cfg, cfg.k > kmax_short ? 200 : 500);
    stop_rules(cfg);
    if (cfg.k > kmax_short && cfg.max_half > 8) cfg.max_half = 8;
    engines(cfg);
    cfg.scale = int'($urandom_range(16, 4));
    cfg.frac  = int'($urandom_range(3));
    failed = cfg.check(env.kmax, env.num_map);
    if (failed != INV_NONE) begin
      hk_tb_log::error($sformatf("bench: retransmission of process %0d fails check %0d: %s", proc,
                                 failed, cfg.sprint()));
      return null;
    end
    entry.transmissions++;
    retransmissions++;
    return env.decode_payload(cfg, entry.payload, env.esn0_for(cfg, uniform(ebn0_low, ebn0_high)));
  endfunction

  // a long block sends K of QPSK labels or more
  function hk_tb_job encode_job(bit long_block = 1'b0);
    hk_job_cfg cfg;
    byte unsigned bytes[$];
    cfg = new();
    cfg.randomize_valid(kmax_short < env.kmax ? kmax_short : env.kmax, env.num_map);
    if (long_block) begin
      cfg.modulation = 0;
      cfg.random_labels();
      cfg.e = 2 * cfg.k + 2 * int'($urandom_range(2 * cfg.stream_len()));
    end
    cfg.job_type = JOB_ENCODE;
    env.place(cfg);
    repeat ((cfg.k - cfg.filler) / 8) bytes.push_back(8'($urandom));
    encodes++;
    return env.encode_job(cfg, bytes);
  endfunction

  // a burst that must be dropped: a fresh tag, a bare header, or a header
  // beat without TUSER that carries the tag of an unfinished job
  function hk_tb_burst stray();
    hk_tb_burst burst;
    int choice;
    choice = int'($urandom_range(5));
    if (choice == 0) return env.stray_burst(env.new_stray_tag(), 0);
    burst = env.stray_burst(env.new_stray_tag(), int'($urandom_range(400, 1)));
    if (choice == 1) begin
      for (int i = jobs.size() - 1; i >= 0; i--) begin
        if (jobs[i].is_decode() && !jobs[i].done) begin
          burst.tag = jobs[i].cfg.tag & 'hffff;
          break;
        end
      end
      burst.header_user = 1'b0;
    end
    return burst;
  endfunction

  function void tally(hk_tb_job job);
    int held;
    held = held_count();
    if (held > held_peak) held_peak = held;
    if (!job.is_decode()) return;
    decodes++;
    by_mod[job.cfg.modulation]++;
    by_nu[job.cfg.nu]++;
    by_crc[job.cfg.crc_sel]++;
    by_stop[2 * job.cfg.stop_crc + job.cfg.stop_stab]++;
    by_term[job.cfg.term]++;
  endfunction

  function bit ring_has_room(hk_tb_ring target);
    return !target.slots.exists(target.tail) && target.pending() < target.size - 1 &&
        target.pending() < depth[target.index];
  endfunction

  task ring_traffic(int ring, int count);
    hk_tb_ring target;
    int made;
    target = env.rings[ring];
    made   = 0;
    while (made < count) begin
      hk_tb_job job;
      while (!ring_has_room(target)) env.wait_cycles(16);

      // a decode job waits for a process rather than give way to an encode job
      if (encode_rings[ring] && $urandom_range(99) < encode_pct) begin
        job = encode_job();
      end else begin
        bit long_block;
        long_block = $urandom_range(99) < long_pct;
        job = null;
        for (int waited = 0; job == null && waited < 400000; waited += 64) begin
          if ($urandom_range(99) < retransmit_pct) job = retransmit();
          if (job == null) job = new_decode(long_block);
          if (job == null) env.wait_cycles(64);
        end
        if (job == null) begin
          hk_tb_log::error($sformatf("ring %0d: no combining process came free", ring));
          return;
        end
      end
      tally(job);
      jobs.push_back(job);
      env.submit(job, ring);
      made++;

      if ($urandom_range(99) < stray_pct) begin
        env.send_stray(stray());
        strays++;
      end
      if (ring == stat_clear_ring && made == count / 2) clear_statistics(ring);
      env.wait_cycles(int'($urandom_range(gap_max)));
    end
  endtask

  // STAT_CLEAR once the ring has no job left, so that no count can meet it
  task clear_statistics(int ring);
    int waited;
    waited = 0;
    while (env.rings[ring].pending() != 0 && waited < 400000) begin
      env.wait_cycles(32);
      waited += 32;
    end
    if (env.rings[ring].pending() != 0) begin
      hk_tb_log::error($sformatf("ring %0d kept jobs for %0d cycles before STAT_CLEAR", ring, waited
                       ));
      return;
    end
    env.check_stats(ring);
    env.apb.write(env.rings[ring].stat_addr(STAT_CLEAR), $urandom);
    env.sb.stats[ring].clear_registers();
    env.check_stats(ring);
    hk_tb_log::note($sformatf("ring %0d statistics cleared", ring));
  endtask

  // global counters against the scoreboard
  task check_counters();
    bit [31:0] sb_corr;
    bit [31:0] ext_corr;
    int uncorrectable;
    env.apb.read(REG_ECC_SB_CORR, sb_corr);
    env.apb.read(REG_ECC_EXT_CORR, ext_corr);
    hk_tb_log::check(longint'(sb_corr) + longint'(ext_corr) == env.sb.ecc_corr_total(), $sformatf(
                     "ECC_SB_CORR %0d and ECC_EXT_CORR %0d, records give %0d corrected words",
                     sb_corr, ext_corr, env.sb.ecc_corr_total()));
    uncorrectable = 0;
    foreach (jobs[i]) if (jobs[i].done && jobs[i].expected.status == ST_ECC_ERR) uncorrectable++;
    env.apb.read_check(REG_ECC_SB_UNCORR, 32'(uncorrectable), '1, "ECC_SB_UNCORR");
    env.apb.read_check(REG_ECC_EXT_UNCORR, 32'(uncorrectable), '1, "ECC_EXT_UNCORR");
  endtask

  function void report();
    int outcome[string];
    foreach (jobs[i]) begin
      hk_cpl_rec rec;
      rec = jobs[i].expected;
      if (!jobs[i].is_decode()) outcome["encode"]++;
      else if (rec.status != ST_OK) outcome["error"]++;
      else if (rec.crc_ok) outcome["crc pass"]++;
      else if (jobs[i].cfg.crc_sel != 0) outcome["crc fail"]++;
      else outcome["no crc"]++;
      if (jobs[i].is_decode() && rec.nonconv) outcome["nonconv"]++;
      if (jobs[i].is_decode() && !jobs[i].cfg.new_data && rec.crc_ok) outcome["retx crc pass"]++;
    end
    $display("rings: %0d jobs, %0d decode (%0d retransmissions, %0d new data into a waiting process, %0d long), %0d encode, %0d stray bursts, %0d images at most",
             jobs.size(), decodes, retransmissions, reused, long_blocks, encodes, strays, held_peak);
    $display("rings: modulation %0d/%0d/%0d, states 4/8/16 %0d/%0d/%0d, CRC none/16/24/32 %0d/%0d/%0d/%0d, stop none/stab/crc/both %0d/%0d/%0d/%0d, open/terminated %0d/%0d",
             by_mod[0], by_mod[1], by_mod[2], by_nu[2], by_nu[3], by_nu[4], by_crc[0], by_crc[1],
             by_crc[2], by_crc[3], by_stop[0], by_stop[1], by_stop[2], by_stop[3], by_term[0],
             by_term[1]);
    foreach (outcome[name]) $display("rings: %0d %s", outcome[name], name);
    foreach (jobs[i]) begin
      if (!jobs[i].done) continue;
      if (!jobs[i].seen.same_as(jobs[i].expected)) explain(jobs[i]);
      else if (jobs[i].seen.status == ST_OK && jobs[i].is_decode() && !output_right(jobs[i]))
        explain(jobs[i]);
    end
  endfunction

  function bit output_right(hk_tb_job job);
    foreach (job.out_bytes[i]) begin
      if (env.mem.read_byte(longint'(job.cfg.data_addr) + longint'(i)) != job.out_bytes[i])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function string output_text(hk_tb_job job, byte unsigned expected[$]);
    string text;
    text = "";
    foreach (expected[i]) begin
      byte unsigned value;
      value = env.mem.read_byte(longint'(job.cfg.data_addr) + longint'(i));
      text = {text, $sformatf(" %02h/%02h", value, expected[i])};
      if (i == 15) break;
    end
    return text;
  endfunction

  // For a failing job into a process with history, the record that a zero
  // image would give tells a lost image from a wrong decode.
  function void explain(hk_tb_job job);
    hk_job_model fresh;
    hk_job_cfg cfg;
    hk_cpl_rec cpl;
    $display("rings: failing %s proc %0d new data %0d transmission %0d: %s", job.name(),
             job.cfg.proc, job.cfg.new_data,
             procs.exists(job.cfg.proc) ? procs[job.cfg.proc].transmissions : 0, job.cfg.sprint());
    $display("rings:   record %s", job.seen.sprint());
    $display("rings:   expected %s", job.expected.sprint());
    $display("rings:   bytes seen/expected%s", output_text(job, job.out_bytes));
    $display("rings:   header at %0d, burst end %0d, record at %0d", job.burst.header_cycle,
             job.burst.end_cycle, job.done_cycle);
    if (!job.is_decode() || job.cfg.new_data != 0) return;
    fresh = new(env.llr_w, env.kmax, env.num_map);
    cfg = job.cfg.copy();
    cfg.new_data = 1;
    void'(fresh.decode_job(cfg, job.burst.nv, job.burst.sym_i, job.burst.sym_q, job.slot, cpl));
    $display("rings:   from a zero image the model gives %s, %s the record, bytes %s", cpl.sprint(),
             job.seen.same_as(cpl) ? "equal to" : "unlike",
             output_text(job, fresh.out_bytes));
  endfunction

  // the mix the test claims, on a run long enough to hold it
  function void check_mix();
    foreach (by_mod[m]) hk_tb_log::check(by_mod[m] > 0, $sformatf("no decode job with MOD %0d", m));
    for (int nu = 2; nu <= 4; nu++) begin
      hk_tb_log::check(by_nu[nu] > 0, $sformatf("no decode job with NU %0d", nu));
    end
    foreach (by_crc[c]) hk_tb_log::check(by_crc[c] > 0, $sformatf("no decode job with CRC %0d", c));
    foreach (by_stop[s]) begin
      hk_tb_log::check(by_stop[s] > 0, $sformatf("no decode job with stop rule %0d", s));
    end
    foreach (by_term[t]) hk_tb_log::check(by_term[t] > 0, $sformatf("no decode job with TERM %0d", t));
    hk_tb_log::check(retransmissions > 0, "no retransmission");
    hk_tb_log::check(reused > 0, "no new data into a waiting process");
    hk_tb_log::check(encodes > 0, "no encode job");
    hk_tb_log::check(strays > 0, "no stray burst");
    hk_tb_log::check(long_blocks > 0, "no long block");
  endfunction

endclass

task hk_top_tests::rings();
  hk_rings_traffic traffic;
  int total;
  int spill_mix;
  int per_ring[NUM_RINGS];
  int finished;

  if (!$value$plusargs("JOBS=%d", total)) total = 200;
  if (!$value$plusargs("SPILL_MIX=%d", spill_mix)) spill_mix = 0;

  // failing jobs are explained at the end, so the run goes on past the usual limit
  hk_tb_log::error_limit = 100;

  env.power_up();
  traffic = new(env);
  if (spill_mix != 0) traffic.awaiting_max = 3 * SB_SLOTS;
  void'($value$plusargs("AWAITING=%d", traffic.awaiting_max));

  // backpressure and gaps on every port
  env.source.gap_pct = int'($urandom_range(30, 5));
  env.sink.ready_pct = int'($urandom_range(90, 30));
  env.slave_cfg.ar_ready_pct = int'($urandom_range(100, 40));
  env.slave_cfg.aw_ready_pct = int'($urandom_range(100, 40));
  env.slave_cfg.w_ready_pct = int'($urandom_range(100, 40));
  env.slave_cfg.r_valid_pct = int'($urandom_range(100, 40));
  env.slave_cfg.b_valid_pct = int'($urandom_range(100, 40));
  env.slave_cfg.latency_max = int'($urandom_range(120, 20));
  hk_tb_log::note($sformatf(
                  "symbol gaps %0d%%, label ready %0d%%, AXI ready %0d/%0d/%0d%% valid %0d/%0d%% latency up to %0d",
                  env.source.gap_pct,
                  env.sink.ready_pct,
                  env.slave_cfg.ar_ready_pct,
                  env.slave_cfg.aw_ready_pct,
                  env.slave_cfg.w_ready_pct,
                  env.slave_cfg.r_valid_pct,
                  env.slave_cfg.b_valid_pct,
                  env.slave_cfg.latency_max
                  ));

  // every ring, some polled and some on interrupts
  foreach (env.rings[r]) begin
    env.setup_ring(r, int'($urandom_range(16, 4)), int'($urandom_range(16, 3)),
                   int'($urandom_range(CAP_MAX, 1)), int'($urandom_range(7)));
    traffic.depth[r] = int'($urandom_range(4, 1));
    hk_tb_log::note($sformatf("ring %0d: size %0d, queue %0d, cap %0d, irq enable %0d, depth %0d",
                              r, env.rings[r].size, env.rings[r].cq_size, env.rings[r].cap,
                              env.rings[r].irq_enable, traffic.depth[r]));
  end
  while ($countones(traffic.encode_rings) < 3) traffic.encode_rings[$urandom_range(NUM_RINGS-1)] = 1'b1;
  traffic.stat_clear_ring = int'($urandom_range(NUM_RINGS - 1));

  foreach (per_ring[r]) per_ring[r] = total / NUM_RINGS + (r < total % NUM_RINGS ? 1 : 0);

  // the bench's own processes are children too, so the ring threads are counted
  finished = 0;
  foreach (per_ring[r]) begin
    automatic int ring = r;
    fork
      begin
        traffic.ring_traffic(ring, per_ring[ring]);
        finished++;
      end
    join_none
  end
  while (finished < NUM_RINGS) env.wait_cycles(64);

  env.wait_jobs(traffic.jobs, 40000 * NUM_RINGS * CAP_MAX, "ring traffic");
  traffic.report();
  if (total >= 100) traffic.check_mix();
  traffic.check_counters();
  env.finish();
endtask

// Reset while several rings decode and an encode job sends labels, then an
// APB access and a burst header in the first cycle after reset, then clean
// jobs on every ring.
task hk_top_tests::reset_rings();
  hk_rings_traffic traffic;
  hk_tb_job batch[$];
  hk_tb_job encode;
  hk_tb_burst stray;
  bit [31:0] value;
  bit err;
  int spill_mix;
  int used[$];

  if (!$value$plusargs("SPILL_MIX=%d", spill_mix)) spill_mix = 0;

  env.power_up();
  traffic = new(env);
  for (int round = 0; round < 2; round++) begin
    env.source.gap_pct = 10;
    env.sink.ready_pct = 15;
    for (int r = 0; r < 5; r++) env.setup_ring(r, 8, 8);
    batch.delete();

    // With SPILL_MIX the first transmissions are weak, so that more images
    // wait for a retransmission than the soft buffer holds.
    if (spill_mix != 0) begin
      traffic.awaiting_max = 3 * SB_SLOTS;
      traffic.ebn0_low = -3.0;
      traffic.ebn0_high = -1.0;
    end
    for (int n = 0; n < (spill_mix != 0 ? 16 : 8); n++) begin
      hk_tb_job job;
      job = traffic.new_decode(1'b0);
      if (job == null) job = traffic.retransmit();
      if (job == null) traffic.wait_decode(1'b0, job);
      if (job == null) break;
      env.submit(job, n % 4);
      batch.push_back(job);
      used.push_back(job.cfg.proc);
    end
    encode = traffic.encode_job(1'b1);
    env.submit(encode, 4);
    batch.push_back(encode);
    if (spill_mix != 0) begin
      for (int n = 0; n < 2 * SB_SLOTS; n++) begin
        hk_tb_job job;
        env.wait_cycles(2000);
        job = traffic.retransmit();
        if (job == null) continue;
        env.submit(job, n % 4);
        batch.push_back(job);
      end
    end

    // the encode job is sending and a burst is in
    while (!(batch[0].burst.started || batch[0].done)) env.wait_cycles(1);
    while (!(env.sink.current.size() > 0 || encode.done)) env.wait_cycles(1);
    env.wait_cycles(int'($urandom_range(1500, 100)));
    hk_tb_log::note($sformatf(
                    "reset in round %0d, %0d records so far, %0d labels of the open block",
                    round,
                    env.sb.records,
                    env.sink.current.size()
                    ));
    env.enter_reset(int'($urandom_range(12, 4)));

    // first cycle after reset: an APB access and a header beat
    stray = env.stray_burst(int'($urandom_range(16'hffff)), int'($urandom_range(20)));
    env.dropped_expected++;
    env.release_reset();
    if (round == 0) begin
      fork
        env.apb.access(1'b0, REG_ID, '0, 4'h0, value, err, 1'b1);
        env.source.send(stray, 1'b1);
      join
      hk_tb_log::check(!err && value == ID_RESET, $sformatf(
                       "APB read of ID in the first cycle after reset: %08h error %0d", value, err));
    end else begin
      fork
        env.apb.access(1'b1, env.rings[7].reg_addr(RING_IRQ_ENABLE), 32'h5, 4'hf, value, err, 1'b1);
        env.source.send(stray, 1'b1);
      join
      hk_tb_log::check(!err, "APB write in the first cycle after reset had an error");
      env.apb.read_check(env.rings[7].reg_addr(RING_IRQ_ENABLE), 32'h5, '1,
                         "IRQ_ENABLE written in the first cycle after reset");
      env.apb.write(env.rings[7].reg_addr(RING_IRQ_ENABLE), 32'h0);
    end
    hk_tb_log::check(stray.done && !stray.cut, "the burst after reset was not taken whole");
    env.start_run();
    env.wait_cycles(20);

    // every ring back at reset
    env.apb.read_check(REG_DROPPED, 32'h1, '1, "DROPPED after the burst in the first cycle");
    env.apb.read_check(REG_STATUS, 32'h4, '1, "STATUS after reset");
    env.apb.read_check(REG_IRQ_PENDING, 32'h0, '1, "IRQ_PENDING after reset");
    env.apb.read_check(REG_DMA_TIMEOUT, 32'(DMA_TIMEOUT_DEFAULT), '1, "DMA_TIMEOUT after reset");
    env.apb.read_check(REG_POST_TIMEOUT, 32'(POST_TIMEOUT_DEFAULT), '1, "POST_TIMEOUT after reset");
    for (int addr = REG_ECC_SB_CORR; addr <= REG_ECC_EXT_UNCORR; addr += 4) begin
      env.apb.read_check(addr, 32'h0, '1, "ECC counter after reset");
    end
    foreach (env.rings[r]) begin
      for (int offset = 0; offset <= 'h34; offset += 4) begin
        env.apb.read_check(env.rings[r].reg_addr(offset), offset == RING_CTRL ? 32'h400 : 32'h0, '1,
                           $sformatf("ring %0d register %02h after reset", r, offset));
      end
      for (int offset = 0; offset <= 'h14; offset += 4) begin
        env.apb.read_check(env.rings[r].stat_addr(offset), 32'h0, '1, $sformatf(
                           "ring %0d statistic %02h after reset", r, offset));
      end
    end
  end

  // clean jobs on every ring; a retransmission into a process from before
  // the reset starts from zeros, because reset leaves no image
  traffic.awaiting_max = SB_SLOTS - 1;
  traffic.ebn0_low = 1.0;
  traffic.ebn0_high = 4.0;
  traffic.jobs.delete();
  env.sink.ready_pct = 60;
  foreach (env.rings[r]) env.setup_ring(r, 8, 8);
  batch.delete();
  foreach (used[i]) begin
    hk_rings_proc entry;
    hk_job_cfg cfg;
    hk_tb_job job;
    if (!traffic.procs.exists(used[i]) || env.proc_in_use(used[i])) continue;
    entry = traffic.procs[used[i]];
    cfg = entry.cfg.copy();
    cfg.new_data = 0;
    cfg.tag = env.new_tag();
    cfg.data_addr = longint'(env.new_buffer((cfg.k - cfg.filler) / 8));
    job = env.decode_payload(cfg, entry.payload, env.esn0_for(cfg, 3.0));
    env.submit(job, 0);
    batch.push_back(job);
    break;
  end
  foreach (env.rings[r]) begin
    for (int n = 0; n < 2; n++) begin
      hk_tb_job job;
      if (r == 7 && n == 1) job = traffic.encode_job();
      else traffic.wait_decode(1'b0, job);
      if (job == null) continue;
      env.submit(job, r);
      batch.push_back(job);
    end
  end
  hk_tb_log::check(batch.size() >= 2 * NUM_RINGS, $sformatf(
                   "only %0d clean jobs after reset", batch.size()));
  env.wait_jobs(batch, 400000, "jobs after reset");
  env.finish();
endtask
