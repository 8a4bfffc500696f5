// posting offsets against the abort write, posting cycle minus write cycle
localparam int POST_CUT_FIRST = -3;
localparam int POST_CUT_LAST = 3;
localparam int OWN_POST_FIRST = 0;

// A decode job of another ring with the tag of a posted job of the aborting
// ring ends DUP_TAG when it would be posted in the cycle of the write or
// earlier, and is posted from the next cycle on.
localparam int DUP_TAG_LAST = 0;

// a status recorded in the cycle of the write or earlier is kept
localparam int STATUS_KEPT_LAST = 0;

// a posted burst goes out only after the job it may bind has been posted
localparam int POST_CUT_BURST_LEAD = 16;
localparam int POST_CUT_STRAY_SYMBOLS = 8;
localparam int ABORT_DONE_LIMIT = 4000;

// The job is placed in the ring's next entry, whose descriptor read may have
// ended in an earlier run, so the old end is cleared first. Returns the
// cycle of the last R beat, or 0 when the read did not end.
task hk_top_tests::submit_timed(hk_kill_watch watch, hk_tb_job job, int ring,
                                output longint unsigned read_done);
  longint unsigned addr;
  int waited;
  addr = env.rings[ring].base + longint'(DESC_BYTES * env.rings[ring].tail);
  watch.read_end.delete(addr);
  env.submit(job, ring);
  hk_tb_log::check(env.rings[ring].base + longint'(DESC_BYTES * job.slot) == addr, $sformatf(
                   "%s: placed in entry %0d, not the one watched", job.name(), job.slot));
  waited = 0;
  @(negedge env.ctl.clk);
  while (!watch.read_end.exists(
      addr
  ) && waited < KILL_JOB_LIMIT) begin
    @(negedge env.ctl.clk);
    waited++;
  end
  read_done = watch.read_end.exists(addr) ? watch.read_end[addr] : 0;
  if (read_done == 0) hk_tb_log::error($sformatf("%s: descriptor read did not end", job.name()));
endtask

// ABORT_DONE, its clear and the ring enabled again
task hk_top_tests::abort_reenable(hk_tb_ring ring, string what);
  bit [31:0] value;
  int waited;
  waited = 0;
  do begin
    env.wait_cycles(20);
    env.apb.read(ring.reg_addr(RING_STATUS), value);
    waited += 20;
  end while (!value[0] && waited < ABORT_DONE_LIMIT);
  hk_tb_log::check(value[0] == 1'b1, $sformatf(
                   "%s: ring %0d RING_STATUS reads %08h after the abort", what, ring.index, value));
  env.apb.write(ring.reg_addr(RING_STATUS), 32'h1);
  env.apb.write(ring.reg_addr(RING_CTRL), ring.ctrl_value(1'b1));
endtask

// Ring 0 holds a posted decode job, and ring 1 takes a descriptor with the
// same tag whose posting falls from 3 cycles before to 3 cycles after the
// ABORT write of ring 0, one run per offset. No other descriptor is in
// validation, so the posting is 17 cycles after its last R beat. The job of
// ring 1 ends DUP_TAG when it would be posted in the cycle of the write or
// earlier, and is posted from the next cycle on. Its burst is sent after the
// posting in both cases, and must bind and decode as the model says when
// the job was posted, and be dropped and counted when it was not. The job of
// ring 0 ends ABORTED at every offset.
task hk_top_tests::abort_dup_window();
  hk_kill_watch watch;
  hk_tb_ring aborted;
  hk_tb_ring other;
  bit covered[int];
  int total;
  int runs;
  int port_delay;
  longint worst;
  bit hung;

  env.power_up();
  env.setup_ring(0, 8, 8);
  env.setup_ring(1, 8, 8);
  aborted = env.rings[0];
  other   = env.rings[1];
  watch   = new(env);
  watch.start();
  total = POST_CUT_LAST - POST_CUT_FIRST + 1;
  runs = 0;
  worst = -1;
  hung = 1'b0;

  // cycles from the call of the abort write to its access phase, corrected by each run
  port_delay = 3;

  while (covered.size() < total && runs < KILL_TRIES * total && !hung) begin
    hk_job_cfg cfg;
    hk_tb_job held;
    hk_tb_job rival;
    hk_tb_job batch[$];
    hk_cpl_rec posted_record;
    bit [31:0] dropped_before;
    bit [31:0] dropped_after;
    longint unsigned read_done;
    longint unsigned posting;
    int offset;
    int seen;
    int dropped;
    int held_records;
    int rival_records;
    bit duplicate;
    string what;

    offset = POST_CUT_FIRST;
    while (covered.exists(offset)) offset++;

    // the posted job that the abort kills
    cfg = env.decode_cfg(KILL_K, engines(), 3, 0, 0.5);
    env.place(cfg);
    held = env.early_job(cfg, ST_ABORTED);
    env.submit(held, 0);
    env.wait_fetched(held);

    // the job of the other ring, on its own process
    cfg = env.decode_cfg(KILL_K, engines(), 3, 0, 0.5);
    env.place(cfg);
    cfg.tag = held.cfg.tag;
    rival = env.decode_job(cfg, env.esn0_for(cfg, 3.0), 1'b1);
    rival.auto_burst = 1'b0;
    posted_record = rival.expected;

    env.apb.read(REG_DROPPED, dropped_before);
    held_records = aborted.records;
    rival_records = other.records;

    // no polling on the register port while the abort is placed
    aborted.hold_cq = 1'b1;
    other.hold_cq = 1'b1;
    env.wait_cycles(32);
    watch.arm(aborted.reg_addr(RING_CTRL));
    submit_timed(watch, rival, 1, read_done);
    if (read_done == 0) begin
      hung = 1'b1;
      break;
    end
    posting = read_done + longint'(POST_DELAY);
    abort_in_cycle(watch, aborted, posting - longint'(offset), port_delay);
    if (watch.kill == 0) begin
      hk_tb_log::error($sformatf("run %0d: the abort write was not seen", runs));
      hung = 1'b1;
      break;
    end
    seen = int'(longint'(posting) - longint'(watch.kill));
    port_delay += int'(longint'(watch.kill) - longint'(posting - longint'(offset)));
    if (port_delay < 1) port_delay = 1;
    what = $sformatf("run %0d: posting %0d cycles after the abort write", runs, seen);

    duplicate = seen <= DUP_TAG_LAST;
    if (duplicate) rival.expected = env.model.early(rival.cfg, rival.slot, ST_DUP_TAG);
    else rival.expected = posted_record;
    aborted.hold_cq = 1'b0;
    other.hold_cq   = 1'b0;

    while (watch.now < posting + longint'(POST_CUT_BURST_LEAD)) @(negedge env.ctl.clk);
    env.source.push(rival.burst);
    batch = {held, rival};
    env.wait_jobs(batch, KILL_JOB_LIMIT, what);
    if (!env.all_done(batch)) begin
      hung = 1'b1;
      break;
    end
    recovery_measure(what, watch.bench(watch.kill), held, worst);
    abort_reenable(aborted, what);
    env.wait_source();
    env.wait_cycles(200);

    env.apb.read(REG_DROPPED, dropped_after);
    dropped = int'(dropped_after - dropped_before);
    hk_tb_log::check(dropped == int'(duplicate), $sformatf(
                     "%s: DROPPED went up by %0d, expected %0d", what, dropped, duplicate));
    env.dropped_expected += int'(duplicate);
    hk_tb_log::check(aborted.records - held_records == 1 && other.records - rival_records == 1,
                     $sformatf(
                     "%s: %0d records on ring 0 and %0d on ring 1, one each expected",
                     what,
                     aborted.records - held_records,
                     other.records - rival_records
                     ));
    hk_tb_log::note(
        $sformatf("%s: ring 1 job status %0d, call lead %0d", what, rival.seen.status, port_delay));

    if (seen >= POST_CUT_FIRST && seen <= POST_CUT_LAST) covered[seen] = 1'b1;
    runs++;
  end

  hk_tb_log::check(covered.size() == total, $sformatf(
                   "postings hit %0d of the %0d offsets in %0d runs", covered.size(), total, runs));
  $display("RECOVERY abort_dup_window %0d", worst);
  env.wait_source();
  env.finish();
endtask

// Ring 0 takes a descriptor whose posting falls near its own ABORT write,
// one run per offset. A valid decode job is placed from the cycle of the
// write to 3 cycles after it, and ends ABORTED. A burst with its tag whose
// header is looked up in the cycle of the posting, or in the cycle after the
// write when that is later, must be dropped and counted, because a job of
// the ring posted after the write never matches a tag and no lookup after
// the write finds a job of the ring. A decode job of ring 1 with the same
// tag is then fetched, so that it is posted after the write, and must be
// posted and decode its burst as the model says. A descriptor that fails
// validation is placed from 3 cycles before the write to 3 after it, and
// keeps INVALID when it would have been posted in the cycle of the write or
// earlier, and ends ABORTED after that.
task hk_top_tests::abort_post_window();
  hk_kill_watch watch;
  int port_delay;
  longint worst;
  bit hung;

  env.power_up();
  env.setup_ring(0, 8, 8);
  env.setup_ring(1, 8, 8);
  watch = new(env);
  watch.start();
  worst = -1;
  port_delay = 3;
  own_post_pass(watch, 1'b0, port_delay, worst, hung);
  if (!hung) own_post_pass(watch, 1'b1, port_delay, worst, hung);
  $display("RECOVERY abort_post_window %0d", worst);
  env.wait_source();
  env.finish();
endtask

task hk_top_tests::own_post_pass(hk_kill_watch watch, bit failing, ref int port_delay,
                                 ref longint worst, output bit hung);
  hk_tb_ring aborted;
  hk_tb_ring other;
  bit covered[int];
  int first_offset;
  int total;
  int runs;

  aborted = env.rings[0];
  other = env.rings[1];
  first_offset = failing ? POST_CUT_FIRST : OWN_POST_FIRST;
  total = POST_CUT_LAST - first_offset + 1;
  runs = 0;
  hung = 1'b0;

  while (covered.size() < total && runs < KILL_TRIES * total && !hung) begin
    hk_job_cfg cfg;
    hk_tb_job late;
    hk_tb_job follower;
    hk_tb_job batch[$];
    hk_tb_burst stray;
    bit [31:0] dropped_before;
    bit [31:0] dropped_after;
    longint unsigned read_done;
    longint unsigned posting;
    longint unsigned write;
    longint unsigned lookup;
    longint unsigned header;
    int tag;
    int offset;
    int seen;
    int dropped;
    int late_records;
    int follower_records;
    bit expect_drop;
    string what;

    offset = first_offset;
    while (covered.exists(offset)) offset++;

    cfg = env.decode_cfg(KILL_K, engines(), 3, 0, 0.5);
    env.place(cfg);
    if (failing) cfg.max_half = 0;
    tag  = cfg.tag & 'hffff;
    late = env.early_job(cfg, ST_ABORTED);
    if (!failing) stray = env.stray_burst(tag, POST_CUT_STRAY_SYMBOLS);

    env.apb.read(REG_DROPPED, dropped_before);
    late_records = aborted.records;
    follower_records = other.records;
    aborted.hold_cq = 1'b1;
    other.hold_cq = 1'b1;
    env.wait_cycles(32);
    watch.arm(aborted.reg_addr(RING_CTRL));
    submit_timed(watch, late, 0, read_done);
    if (read_done == 0) begin
      hung = 1'b1;
      break;
    end
    posting = read_done + longint'(POST_DELAY);
    write   = posting - longint'(offset);

    // A lookup in the cycle of the write could still bind a job posted in
    // that cycle, so the header is looked up one cycle later then.
    lookup  = posting > write ? posting : write + 1;
    if (failing) begin
      abort_in_cycle(watch, aborted, write, port_delay);
      header = 0;
    end else begin
      fork
        abort_in_cycle(watch, aborted, write, port_delay);
        header_in_cycle(watch, stray, lookup - longint'(LOOKUP_DELAY));
      join
      header = watch.header_cycle.exists(tag) ? watch.header_cycle[tag] : 0;
    end
    if (watch.kill == 0 || (!failing && header == 0)) begin
      hk_tb_log::error(
          $sformatf("run %0d: abort in cycle %0d, header in cycle %0d", runs, watch.kill, header));
      hung = 1'b1;
      break;
    end
    seen = int'(longint'(posting) - longint'(watch.kill));
    port_delay += int'(longint'(watch.kill) - longint'(write));
    if (port_delay < 1) port_delay = 1;

    // the status of a failing descriptor is recorded when it would have been posted
    if (failing) begin
      what = $sformatf("run %0d: failing descriptor %0d cycles after the abort write", runs, seen);
      if (seen <= STATUS_KEPT_LAST) late.expected = env.model.early(cfg, late.slot, ST_INVALID);
      else late.expected = env.model.record(cfg, late.slot, ST_ABORTED);
      aborted.hold_cq = 1'b0;
      other.hold_cq = 1'b0;
      batch = {late};
      env.wait_jobs(batch, KILL_JOB_LIMIT, what);
      if (!env.all_done(batch)) begin
        hung = 1'b1;
        break;
      end
      abort_reenable(aborted, what);
      env.wait_cycles(200);
      hk_tb_log::check(aborted.records - late_records == 1, $sformatf(
                       "%s: %0d records on ring 0, 1 expected", what, aborted.records - late_records
                       ));
      hk_tb_log::note($sformatf("%s: status %0d, call lead %0d", what, late.seen.status, port_delay
                      ));
      if (seen >= first_offset && seen <= POST_CUT_LAST) covered[seen] = 1'b1;
      runs++;
      continue;
    end

    lookup = header + longint'(LOOKUP_DELAY);
    what = $sformatf(
        "run %0d: posting %0d and lookup %0d cycles after the abort write",
        runs,
        seen,
        int'(longint'(lookup) - longint'(watch.kill))
    );

    // a run that missed its cycles still has a known outcome, because a job
    // posted in cycle P is found by lookups from P + 1 on
    if (lookup > watch.kill || lookup <= posting) begin
      expect_drop = 1'b1;
    end else begin
      expect_drop = 1'b0;
      env.model.invalidate(cfg.proc);
    end

    // the same tag on the other ring, posted after the write
    cfg = env.decode_cfg(KILL_K, engines(), 3, 0, 0.5);
    env.place(cfg);
    cfg.tag  = late.cfg.tag;
    follower = env.decode_job(cfg, env.esn0_for(cfg, 3.0), 1'b1);
    env.submit(follower, 1);
    aborted.hold_cq = 1'b0;
    other.hold_cq = 1'b0;

    batch = {late, follower};
    env.wait_jobs(batch, KILL_JOB_LIMIT, what);
    if (!env.all_done(batch)) begin
      hung = 1'b1;
      break;
    end
    recovery_measure(what, watch.bench(watch.kill), late, worst);
    abort_reenable(aborted, what);
    env.wait_source();
    env.wait_cycles(200);

    env.apb.read(REG_DROPPED, dropped_after);
    dropped = int'(dropped_after - dropped_before);
    hk_tb_log::check(dropped == int'(expect_drop), $sformatf(
                     "%s: DROPPED went up by %0d, expected %0d", what, dropped, expect_drop));
    env.dropped_expected += int'(expect_drop);
    hk_tb_log::check(aborted.records - late_records == 1 && other.records - follower_records == 1,
                     $sformatf(
                     "%s: %0d records on ring 0 and %0d on ring 1, one each expected",
                     what,
                     aborted.records - late_records,
                     other.records - follower_records
                     ));
    hk_tb_log::note($sformatf(
                    "%s: DROPPED up by %0d, ring 1 job status %0d, call lead %0d",
                    what,
                    dropped,
                    follower.seen.status,
                    port_delay
                    ));

    if (seen >= first_offset && seen <= POST_CUT_LAST && lookup > watch.kill) covered[seen] = 1'b1;
    runs++;
  end

  hk_tb_log::check(covered.size() == total, $sformatf(
                   "%s postings hit %0d of the %0d offsets in %0d runs",
                   failing ? "failing" : "valid",
                   covered.size(),
                   total,
                   runs
                   ));
endtask
