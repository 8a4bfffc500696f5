// Port cycles of the events whose cut-offs the soak judges, on a count of its own
class hk_soak_watch;

  hk_tb_env env;
  longint unsigned base;
  longint unsigned now;

  // latest header with TUSER set, per tag
  longint unsigned header_at[int];

  // last R beat of each read, per address
  longint unsigned read_end[longint unsigned];

  // ABORT write of each ring
  longint unsigned abort_at[NUM_RINGS];

  local longint unsigned addr_of[int];
  local bit in_burst;

  function new(hk_tb_env env);
    this.env = env;
  endfunction

  task start();
    @(negedge env.ctl.clk);
    base = hk_tb_log::cycle;
    now  = 0;
    fork
      run();
    join_none
  endtask

  function longint unsigned bench(longint unsigned cycle);
    return base + cycle;
  endfunction

  local task run();
    forever begin
      @(posedge env.bus.clk);
      now++;
      if (!env.bus.rst_n) begin
        in_burst = 1'b0;
        continue;
      end
      if (env.bus.arvalid && env.bus.arready)
        addr_of[int'(env.bus.arid)] = longint'(env.bus.araddr);
      if (env.bus.rvalid && env.bus.rready && env.bus.rlast && addr_of.exists(
              int'(env.bus.rid)
          )) begin
        read_end[addr_of[int'(env.bus.rid)]] = now;
      end
      if (env.sym_vif.tvalid && env.sym_vif.tready) begin
        if (!in_burst && env.sym_vif.tuser) header_at[int'(env.sym_vif.tdata[15:0])] = now;
        in_burst = !env.sym_vif.tlast;
      end
      if (env.apb_vif.psel && env.apb_vif.penable && env.apb_vif.pready && env.apb_vif.pwrite &&
          env.apb_vif.pwdata[1]) begin
        foreach (env.rings[r]) begin
          if (int'(env.apb_vif.paddr) == env.rings[r].reg_addr(RING_CTRL)) abort_at[r] = now;
        end
      end
    end
  endtask

  function longint unsigned header(hk_tb_job job);
    int tag;
    tag = job.cfg.tag & 'hffff;
    return header_at.exists(tag) ? header_at[tag] : 0;
  endfunction

  function longint unsigned descriptor_end(hk_tb_job job);
    longint unsigned addr;
    addr = env.rings[job.ring].base + longint'(DESC_BYTES * job.slot);
    return read_end.exists(addr) ? read_end[addr] : 0;
  endfunction

endclass

// a job of an aborted ring, with the port cycle of the ABORT write
class hk_soak_abort;
  hk_tb_job job;
  longint unsigned abort_at;
endclass

// Ring traffic with aborts, failing transfers, jobs that expire and resets
class hk_soak_traffic extends hk_rings_traffic;

  hk_soak_watch watch;

  // event mix
  int error_pct = 3;
  int expiry_pct = 2;
  int abort_gap = 20000;
  bit late_errors;
  int post_limit = 48;

  hk_axi_region fail_regions[3];
  longint unsigned fail_next;

  localparam longint unsigned FAIL_AREA = 64'h0033_0000_0000;
  localparam longint unsigned FAIL_STRIDE = 64'h0000_0100_0000;

  // a descriptor in validation delays the next posting by 9 cycles
  localparam int POST_SLACK = 9 * NUM_RINGS * CAP_MAX;

  // what was sent, and what the checks found
  int aborts;
  int error_jobs;
  int expiry_jobs;
  int killed;
  int dropped_by_abort;
  int bound_before_abort;
  int labels_removed;
  longint worst_abort_record;
  longint worst_expiry_record;
  longint worst_header_delay;

  bit stop_events;
  bit aborting[NUM_RINGS];
  hk_soak_abort suspects[int];
  longint unsigned read_done[int];
  int generation;
  bit doubt[int];
  int phase_jobs;
  int finished_rings;

  function new(hk_tb_env env, hk_soak_watch watch);
    super.new(env);
    this.watch = watch;
    fail_next  = 0;
  endfunction

  // one region of each kind, the late one answering past the time limit
  function void add_regions();
    fail_regions[0] = new(FAIL_AREA, FAIL_STRIDE, REGION_SLVERR);
    fail_regions[1] = new(FAIL_AREA + FAIL_STRIDE, FAIL_STRIDE, REGION_DECERR);
    fail_regions[2] = new(
        FAIL_AREA + 2 * FAIL_STRIDE,
        FAIL_STRIDE,
        REGION_LATE,
        DMA_TIMEOUT_DEFAULT + 100,
        2 * DMA_TIMEOUT_DEFAULT
    );
    foreach (fail_regions[n]) env.slave.add_region(fail_regions[n]);
  endfunction

  function longint unsigned fail_buffer(int bytes);
    int kind;
    longint unsigned addr;
    kind = int'($urandom_range(late_errors ? 2 : 1));
    if (fail_next + longint'(bytes) + 4096 >= FAIL_STRIDE) fail_next = 0;
    addr = fail_regions[kind].base + fail_next + longint'(16 * $urandom_range(255));
    fail_next = (fail_next + longint'(bytes) + 4096) & ~longint'(15);
    return addr;
  endfunction

  // The process leaves the pool of retransmissions, because what its image holds depends on
  // where the job ended.
  function void taint(hk_tb_job job);
    if (!job.is_decode()) return;
    env.model.invalidate(job.cfg.proc);
    if (procs.exists(job.cfg.proc)) procs.delete(job.cfg.proc);
  endfunction

  // a decode job that writes its block, or an encode job that reads its payload, where the bus
  // fails
  function hk_tb_job error_job();
    hk_tb_job job;
    if ($urandom_range(1) == 0) begin
      job = encode_job();
      job.cfg.data_addr = longint'(fail_buffer((job.cfg.k - job.cfg.filler) / 8));
      foreach (job.payload[i]) begin
        env.mem.write_byte(longint'(job.cfg.data_addr) + longint'(i), job.payload[i]);
      end
      env.monitor.remove(job.window);
      job.add_window(env.monitor);
    end else begin
      int proc;
      hk_rings_proc entry;
      proc = fresh_proc();
      if (proc < 0) return null;
      job = make_decode(proc, 1'b0, entry);
      env.monitor.remove(job.window);
      job.cfg.data_addr = longint'(fail_buffer((job.cfg.k - job.cfg.filler) / 8));
      job.add_window(env.monitor);
      taint(job);
    end
    job.expected = env.model.record(job.cfg, 0, ST_AXI_ERR);
    job.expect_labels = 1'b0;
    error_jobs++;
    return job;
  endfunction

  // a decode job whose burst is never sent
  function hk_tb_job expiry_job();
    hk_job_cfg cfg;
    hk_tb_job job;
    int proc;
    proc = fresh_proc();
    if (proc < 0) return null;
    cfg = random_code(1'b0);
    env.place(cfg);
    cfg.proc = proc;
    cfg.new_data = 1;
    cfg.spill_addr = longint'(hk_tb_env::SPILL_AREA + hk_tb_env::SPILL_STRIDE * longint'(proc));
    job = new(cfg);
    job.burst = new();
    job.auto_burst = 1'b0;
    job.expected = env.model.record(cfg, 0, ST_NO_BURST);
    job.add_window(env.monitor);
    expiry_jobs++;
    return job;
  endfunction

  // A thread of a run that a reset ended makes no job, because making one changes the model.
  task next_job(int ring, int my_epoch, output hk_tb_job job, output bit failed);
    int pick;
    failed = 1'b0;
    job = null;
    pick = int'($urandom_range(99));
    if (pick < error_pct) job = error_job();
    else if (pick < error_pct + expiry_pct) job = expiry_job();
    if (job != null) return;
    if (encode_rings[ring] && $urandom_range(99) < encode_pct) begin
      job = encode_job();
      return;
    end
    begin
      bit long_block;
      long_block = $urandom_range(99) < long_pct;
      for (int waited = 0; job == null && waited < 400000; waited += 64) begin
        if (hk_tb_log::epoch != my_epoch) return;
        if ($urandom_range(99) < retransmit_pct) job = retransmit();
        if (job == null) job = new_decode(long_block);
        if (job == null) env.wait_cycles(64);
      end
      if (job == null && hk_tb_log::epoch == my_epoch) begin
        hk_tb_log::error($sformatf("ring %0d: no combining process came free", ring));
        failed = 1'b1;
      end
    end
  endtask

  task soak_ring(int ring, int count);
    hk_tb_ring target;
    int my_epoch;
    int made;
    my_epoch = hk_tb_log::epoch;
    target = env.rings[ring];
    made = 0;
    while (made < count) begin
      hk_tb_job job;
      bit failed;
      while (!ring_has_room(target) && hk_tb_log::epoch == my_epoch) env.wait_cycles(16);
      if (hk_tb_log::epoch != my_epoch) return;
      next_job(ring, my_epoch, job, failed);
      if (failed || job == null || hk_tb_log::epoch != my_epoch) return;
      tally(job);
      jobs.push_back(job);
      phase_jobs++;
      fork
        descriptor_time(job);
      join_none
      env.submit(job, ring);
      if (hk_tb_log::epoch != my_epoch) return;
      made++;
      if ($urandom_range(99) < stray_pct) begin
        env.send_stray(stray());
        strays++;
      end
      env.wait_cycles(int'($urandom_range(gap_max)));
    end
    finished_rings++;
  endtask

  // The last R beat of the job's own descriptor read, before a later job of the slot reads it
  // again
  task descriptor_time(hk_tb_job job);
    int my_epoch;
    my_epoch = hk_tb_log::epoch;
    while (!job.posted || !(job.fetched || job.fetch_failed || job.done)) begin
      @(negedge env.ctl.clk);
      if (hk_tb_log::epoch != my_epoch) return;
    end
    if (job.fetched) read_done[job.id] = watch.descriptor_end(job);
  endtask

  // ABORT, the records of every job the ring had, ABORT_DONE, then the ring is enabled again
  task abort_ring(int ring);
    hk_tb_ring target;
    hk_tb_job pending[$];
    hk_tb_job passed[$];
    longint unsigned written;
    bit [31:0] value;
    bit [31:0] head;
    int my_epoch;
    int waited;

    my_epoch = hk_tb_log::epoch;
    target = env.rings[ring];
    aborting[ring] = 1'b1;
    env.apb.write(target.reg_addr(RING_CTRL), 32'((target.cap << 8) | 2));
    if (hk_tb_log::epoch != my_epoch) return;
    written = hk_tb_log::cycle;
    @(negedge env.ctl.clk);
    aborts++;

    // Every job the ring holds may end ABORTED. A burst of a killed job may still be queued, so
    // its tag stays out of use. A descriptor that an earlier abort left unread can only be
    // killed by this one.
    foreach (target.slots[slot]) begin
      hk_tb_job job;
      hk_soak_abort entry;
      job = target.slots[slot];
      pending.push_back(job);
      if (job.expected.status != ST_ABORTED && !may_abort(job))
        job.alternatives.push_back(ST_ABORTED);
      taint(job);
      if (job.is_decode()) env.stray_tags[job.cfg.tag&'hffff] = 1'b1;
      else if (!job.labels_done) doubt[job.id] = 1'b1;
      entry = new();
      entry.job = job;
      entry.abort_at = watch.abort_at[ring];
      suspects[job.id] = entry;
    end

    waited = 0;
    do begin
      env.wait_cycles(16);
      if (hk_tb_log::epoch != my_epoch) return;
      env.apb.read(target.reg_addr(RING_STATUS), value);
      if (hk_tb_log::epoch != my_epoch) return;
      waited += 16;
    end while (!value[0] && waited < 40000);
    hk_tb_log::check(value[0], $sformatf(
                     "ring %0d: no ABORT_DONE %0d cycles after the abort", ring, waited));
    if (!value[0]) return;

    // Descriptors that RING_HEAD has not passed wait for the next enable. Every other job has
    // its record written by now.
    env.apb.read(target.reg_addr(RING_HEAD), head);
    if (hk_tb_log::epoch != my_epoch) return;
    passed = {};
    foreach (pending[n]) begin
      int behind;
      behind = (pending[n].slot - int'(head[15:0]) + target.size) % target.size;
      if (behind >= (target.tail - int'(head[15:0]) + target.size) % target.size) begin
        passed.push_back(pending[n]);
      end
    end
    waited = 0;
    while (!all_recorded(
        passed
    ) && waited < 4000) begin
      env.wait_cycles(16);
      if (hk_tb_log::epoch != my_epoch) return;
      waited += 16;
    end
    hk_tb_log::check(
        all_recorded(passed), $sformatf(
        "ring %0d: jobs passed by RING_HEAD %0d without a record after ABORT_DONE", ring, head[15:0]
        ));

    // target 3, where the queue has room for every record the ring can owe
    foreach (passed[n]) begin
      longint span;
      span = longint'(passed[n].done_cycle) - longint'(written);
      if (!passed[n].done || passed[n].seen.status != ST_ABORTED) continue;
      killed++;
      if (target.cq_size - 1 < depth[ring]) continue;
      if (span > worst_abort_record) worst_abort_record = span;
      hk_tb_log::check(
          span <= RECOVERY_LIMIT, $sformatf(
          "ring %0d: %s recorded ABORTED %0d cycles after the abort", ring, passed[n].name(), span
          ));
    end

    env.apb.write(target.reg_addr(RING_STATUS), 32'h1);
    env.apb.write(target.reg_addr(RING_CTRL), 32'(target.ctrl_value(1'b1)));
    aborting[ring] = 1'b0;
  endtask

  static function bit may_abort(hk_tb_job job);
    foreach (job.alternatives[n]) if (job.alternatives[n] == ST_ABORTED) return 1'b1;
    return 1'b0;
  endfunction

  function bit any_aborting();
    foreach (aborting[r]) if (aborting[r]) return 1'b1;
    return 1'b0;
  endfunction

  function bit all_recorded(hk_tb_job batch[$]);
    foreach (batch[n]) if (!batch[n].done) return 1'b0;
    return 1'b1;
  endfunction

  task abort_events();
    int my_generation;
    my_generation = generation;
    forever begin
      int ring;
      env.wait_cycles(int'($urandom_range(3 * abort_gap / 2, abort_gap / 2)));
      if (stop_events || generation != my_generation) return;
      ring = int'($urandom_range(NUM_RINGS - 1));
      if (aborting[ring] || !env.rings[ring].configured) continue;
      fork
        abort_ring(ring);
      join_none
    end
  endtask

  // An encode job that may have been killed sends a block only when it presented a beat before
  // the kill. Once the open block is no prefix of its labels, the block belongs to a later job.
  task sink_doubt();
    int my_generation;
    my_generation = generation;
    forever begin
      hk_tb_job head;
      @(negedge env.ctl.clk);
      if (generation != my_generation) return;
      if (env.sink.expected.size() == 0 || env.sink.current.size() == 0) continue;
      head = env.sink.expected[0];
      if (!doubt.exists(head.id) || is_prefix(env.sink.current, head.labels)) continue;
      void'(env.sink.expected.pop_front());
      head.expect_labels = 1'b0;
      labels_removed++;
    end
  endtask

  static function bit is_prefix(int part[$], int whole[$]);
    if (part.size() > whole.size()) return 1'b0;
    foreach (part[n]) if (part[n] != whole[n]) return 1'b0;
    return 1'b1;
  endfunction

  // after the last record: blocks of killed encode jobs that sent nothing, and bursts that came
  // after an abort and were counted in DROPPED
  function void settle();
    foreach (doubt[id]) begin
      for (int k = env.sink.expected.size() - 1; k >= 0; k--) begin
        hk_tb_job job;
        job = env.sink.expected[k];
        if (job.id != id || !job.done || job.seen.status == ST_OK) continue;
        env.sink.expected.delete(k);
        job.expect_labels = 1'b0;
        labels_removed++;
      end
    end
    foreach (suspects[id]) begin
      hk_tb_job job;
      longint unsigned header;
      bit bound;
      job = suspects[id].job;
      if (!job.is_decode() || !job.done || job.seen.status != ST_ABORTED) continue;
      if (!job.burst_queued || !job.burst.done) continue;
      header = watch.header(job);
      bound  = header + 2 <= suspects[id].abort_at;
      if (bound) begin
        bound_before_abort++;
      end else begin
        env.dropped_expected++;
        dropped_by_abort++;
      end
      hk_tb_log::note($sformatf(
                      "%s: header at port cycle %0d, ABORT write at %0d, %s",
                      job.name(),
                      header,
                      suspects[id].abort_at,
                      bound ? "bound" : "dropped"
                      ));
    end
    suspects.delete();
    doubt.delete();
  endfunction

  // expiry inside its window, headers of the other jobs well inside theirs
  function void judge_times();
    longint limit;
    limit = longint'(post_limit) * 1024;
    foreach (jobs[n]) begin
      hk_tb_job job;
      longint   posted;
      job = jobs[n];
      if (!job.is_decode() || !job.done) continue;
      if (!read_done.exists(job.id)) continue;
      posted = longint'(read_done[job.id]) + longint'(POST_DELAY);
      if (job.seen.status == ST_NO_BURST) begin
        longint span;
        span = longint'(job.done_cycle) - longint'(watch.bench(longint'(posted)));
        hk_tb_log::check(
            span > limit, $sformatf(
            "%s: NO_BURST record %0d cycles after posting, limit %0d", job.name(), span, limit));
        if (env.rings[job.ring].cq_size - 1 >= depth[job.ring]) begin
          if (span - limit > worst_expiry_record) worst_expiry_record = span - limit;
          hk_tb_log::check(
              span <= limit + POST_SLACK + 64 + RECOVERY_LIMIT, $sformatf(
              "%s: NO_BURST record %0d cycles after posting, limit %0d", job.name(), span, limit));
        end
      end else if (job.burst_queued && job.burst.done && job.seen.status != ST_ABORTED) begin
        longint delay;
        delay = longint'(watch.header(job)) - posted;
        if (delay > worst_header_delay) worst_header_delay = delay;
        hk_tb_log::check(delay < limit - 1, $sformatf(
                         "bench: %s header %0d cycles after posting, past the limit %0d",
                         job.name(),
                         delay,
                         limit
                         ));
      end
    end
  endfunction

  function void outcomes();
    int count[string];
    foreach (jobs[n]) begin
      string name;
      if (!jobs[n].done) continue;
      name = $sformatf("%s status %0d", jobs[n].is_decode() ? "decode" : "encode",
                       jobs[n].seen.status);
      count[name]++;
    end
    foreach (count[name]) $display("soak: %0d records of %s", count[name], name);
  endfunction

  function void soak_report();
    $display(
        "soak: %0d aborts, %0d jobs killed by them, %0d bursts bound before and %0d dropped after",
        aborts, killed, bound_before_abort, dropped_by_abort);
    $display(
        "soak: %0d jobs on failing transfers, %0d jobs left to expire, %0d killed blocks that sent no label",
        error_jobs, expiry_jobs, labels_removed);
    $display(
        "soak: worst ABORTED record %0d cycles after the abort, worst NO_BURST record %0d cycles past the limit, longest header wait %0d cycles",
        worst_abort_record, worst_expiry_record, worst_header_delay);
  endfunction

endclass

task hk_top_tests::soak();
  hk_soak_watch watch;
  hk_soak_traffic traffic;
  int total;
  int phases;
  int reset_pct;
  int resets;

  if (!$value$plusargs("JOBS=%d", total)) total = 400;
  if (!$value$plusargs("PHASES=%d", phases)) phases = 4;
  if (!$value$plusargs("RESET_PCT=%d", reset_pct)) reset_pct = 50;
  hk_tb_log::error_limit = 100;

  env.power_up();
  watch = new(env);
  watch.start();
  traffic = new(env, watch);
  void'($value$plusargs("ABORT_GAP=%d", traffic.abort_gap));
  void'($value$plusargs("POST_LIMIT=%d", traffic.post_limit));
  void'($value$plusargs("ERROR_PCT=%d", traffic.error_pct));
  void'($value$plusargs("EXPIRY_PCT=%d", traffic.expiry_pct));
  traffic.add_regions();

  for (int phase = 0; phase < phases; phase++) begin
    int per_ring[NUM_RINGS];
    string ending;
    int count;
    int cut;
    bit reset_phase;

    count = total / phases + (phase < total % phases ? 1 : 0);
    reset_phase = phase < phases - 1 && $urandom_range(99) < reset_pct;
    cut = reset_phase ? int'($urandom_range(count * 9 / 10, count / 4)) : count + 1;

    // Every second phase has failing transfers that run past the time limit. They keep their IDs
    // until the late response, so the live limits of the monitor do not hold then.
    traffic.late_errors = phase % 2 == 1;
    env.monitor.live_limits = !traffic.late_errors;

    env.source.gap_pct = int'($urandom_range(30, 5));
    env.sink.ready_pct = int'($urandom_range(90, 30));
    env.slave_cfg.ar_ready_pct = int'($urandom_range(100, 40));
    env.slave_cfg.aw_ready_pct = int'($urandom_range(100, 40));
    env.slave_cfg.w_ready_pct = int'($urandom_range(100, 40));
    env.slave_cfg.r_valid_pct = int'($urandom_range(100, 40));
    env.slave_cfg.b_valid_pct = int'($urandom_range(100, 40));
    env.slave_cfg.latency_max = int'($urandom_range(120, 20));
    env.apb.write(REG_POST_TIMEOUT, 32'(traffic.post_limit));
    traffic.encode_rings = '0;
    while ($countones(
        traffic.encode_rings
    ) < 3) begin
      traffic.encode_rings[$urandom_range(NUM_RINGS-1)] = 1'b1;
    end
    foreach (env.rings[r]) begin
      if (env.rings[r].configured)
        env.apb.write(env.rings[r].reg_addr(RING_CTRL), 32'(env.rings[r].ctrl_value(1'b0)));
      env.setup_ring(r, int'($urandom_range(16, 4)), int'($urandom_range(16, 3)),
                     int'($urandom_range(CAP_MAX, 1)), int'($urandom_range(7)));
      traffic.depth[r] = int'($urandom_range(4, 1));
      traffic.aborting[r] = 1'b0;
    end
    if (reset_phase) ending = $sformatf("reset after %0d", cut);
    else ending = "drained";
    if (traffic.late_errors) ending = {ending, ", with late responses"};
    hk_tb_log::note($sformatf("phase %0d: %0d jobs, %s", phase, count, ending));

    foreach (per_ring[r]) per_ring[r] = count / NUM_RINGS + (r < count % NUM_RINGS ? 1 : 0);
    traffic.jobs.delete();
    traffic.phase_jobs = 0;
    traffic.finished_rings = 0;
    traffic.stop_events = 1'b0;
    traffic.generation++;
    foreach (per_ring[r]) begin
      automatic int ring = r;
      fork
        traffic.soak_ring(ring, per_ring[ring]);
      join_none
    end
    fork
      traffic.abort_events();
      traffic.sink_doubt();
    join_none

    if (reset_phase) begin
      while (traffic.phase_jobs < cut && traffic.finished_rings < NUM_RINGS) env.wait_cycles(64);
      env.wait_cycles(int'($urandom_range(3000, 1)));
      hk_tb_log::note(
          $sformatf(
          "phase %0d: reset with %0d records of %0d jobs", phase, env.sb.records, traffic.phase_jobs
          ));
      traffic.stop_events = 1'b1;
      traffic.generation++;
      env.enter_reset(int'($urandom_range(12, 1)));
      traffic.procs.delete();
      traffic.suspects.delete();
      traffic.doubt.delete();
      first_cycle_after_reset();
      foreach (env.rings[r]) begin
        for (int offset = 0; offset <= 'h34; offset += 4) begin
          env.apb.read_check(env.rings[r].reg_addr(offset), offset == RING_CTRL ? 32'h400 : 32'h0,
                             '1, $sformatf("ring %0d register %02h after reset", r, offset));
        end
      end
      env.apb.read_check(REG_POST_TIMEOUT, 32'(POST_TIMEOUT_DEFAULT), '1,
                         "POST_TIMEOUT after reset");
      resets++;
      continue;
    end

    while (traffic.finished_rings < NUM_RINGS) env.wait_cycles(64);
    env.wait_jobs(traffic.jobs, 40000 * NUM_RINGS * CAP_MAX, $sformatf("phase %0d", phase));
    traffic.stop_events = 1'b1;
    while (traffic.any_aborting()) env.wait_cycles(64);
    env.wait_source();

    // late responses keep their IDs, and IDLE waits for them
    env.wait_cycles(traffic.late_errors ? 4 * DMA_TIMEOUT_DEFAULT : 200);
    traffic.settle();
    traffic.judge_times();
    traffic.outcomes();
    traffic.check_counters();
    env.finish();
    traffic.soak_report();
  end
  hk_tb_log::note($sformatf("soak: %0d resets in traffic", resets));
endtask
