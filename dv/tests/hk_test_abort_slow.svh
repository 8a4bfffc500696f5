localparam int SLOW_K = 1024;
localparam int SLOW_GAP_PCT = 90;
localparam int SLOW_ABORT_AT = 300;
localparam int SLOW_NEXT_K = 1024;

// the too-long burst: a short block and a tail of extra symbols
localparam int SLOW_LEN_K = 256;
localparam int SLOW_TAIL = 400;

// Polling goes on this long past the burst's last beat, so that a slot held
// until that beat is still seen to be released.
localparam int SLOW_AFTER_LAST = 4000;
localparam int SLOW_JOB_LIMIT = 100000;

// The stall starts once the beat under way has been taken, and lasts until the
// release is seen or for twice the recovery time.
localparam int SLOW_STALL_SETTLE = 64;
localparam int SLOW_STALL_LIMIT = 2 * RECOVERY_LIMIT;

// Polls leave the register port free for this many cycles, because the ring's
// interrupt service must still read its records.
localparam int SLOW_POLL_GAP = 8;

// what the release poll records, by the first cycle it was seen
localparam int SLOW_JOBS_ZERO = 0;
localparam int SLOW_INACTIVE = 1;
localparam int SLOW_IDLE = 2;
localparam int SLOW_ABORT_DONE = 3;
localparam int SLOW_EVENTS = 4;

// Symbol beats and abort writes, in the bench's cycle count. A marked beat is
// the symbol with that number in the burst of that tag.
class hk_slow_watch;

  hk_tb_env env;
  int ctrl_addr = -1;
  longint unsigned kill;
  int mark_tag = -1;
  int mark_symbol;
  longint unsigned mark_cycle;

  // bursts sent as soon as the one on the stream ends
  hk_tb_burst queued[$];

  local bit in_burst;
  local int tag;
  local int symbols;

  function new(hk_tb_env env);
    this.env = env;
  endfunction

  task start();
    fork
      run();
    join_none
  endtask

  function void arm(int addr);
    ctrl_addr = addr;
    kill = 0;
  endfunction

  function void mark(int burst_tag, int symbol);
    mark_tag = burst_tag;
    mark_symbol = symbol;
    mark_cycle = 0;
  endfunction

  local task run();
    forever begin
      @(posedge env.ctl.clk);
      if (!env.ctl.rst_n) begin
        in_burst = 1'b0;
        continue;
      end
      if (env.sym_vif.tvalid && env.sym_vif.tready) begin
        if (!in_burst) begin
          tag = int'(env.sym_vif.tdata[15:0]);
          symbols = 0;
        end else begin
          symbols++;
          if (tag == mark_tag && symbols == mark_symbol && mark_cycle == 0)
            mark_cycle = hk_tb_log::cycle;
        end
        in_burst = !env.sym_vif.tlast;
      end
      if (env.apb_vif.psel && env.apb_vif.penable && env.apb_vif.pready && env.apb_vif.pwrite &&
          int'(env.apb_vif.paddr) == ctrl_addr && env.apb_vif.pwdata[1] && kill == 0) begin
        kill = hk_tb_log::cycle;
      end
    end
  endtask

endclass

// a long burst whose job is killed, so the model gives only its record
function hk_tb_job hk_top_tests::slow_job(int k);
  hk_job_cfg cfg;
  hk_tb_job job;
  bit payload[$];
  cfg = env.decode_cfg(k, engines(), 3, 0, 1.0 / 3.0);
  env.place(cfg);
  random_payload(cfg, payload);
  job = new(cfg);
  job.burst = env.burst_of(cfg, payload, env.esn0_for(cfg, 3.0));
  job.auto_burst = 1'b0;
  job.expected = env.model.record(cfg, 0, ST_ABORTED);
  return job;
endfunction

function hk_tb_job hk_top_tests::slow_next_job(int k);
  hk_job_cfg cfg;
  hk_tb_job  job;
  cfg = env.decode_cfg(k, engines(), 3, 0, 1.0 / 3.0);
  job = env.decode_job(cfg, env.esn0_for(cfg, 3.0));
  job.auto_burst = 1'b0;
  return job;
endfunction

// First cycles in which the ring's JOBS reads 0, its ACTIVE 0, STATUS.IDLE 1
// and ABORT_DONE 1, polled from the kill until all are seen and the record
// has arrived, or until well past the burst's last beat, or until the cycle
// given. A later call goes on from the cycles already seen. No other job is
// posted meanwhile, so once IDLE has read 1 the ring's JOBS and ACTIVE must
// read 0.
task hk_top_tests::slow_release(hk_tb_ring ring, hk_tb_job job, longint unsigned kill, bit aborted,
                                longint unsigned stop_cycle, inout longint unsigned seen[]);
  bit [31:0] value;
  if (seen.size() != SLOW_EVENTS) seen = new[SLOW_EVENTS];
  forever begin
    bit all_seen;
    env.apb.read(REG_STATUS, value);
    if (value[2] && seen[SLOW_IDLE] == 0) seen[SLOW_IDLE] = hk_tb_log::cycle;
    env.apb.read(ring.reg_addr(RING_STATUS), value);
    if (value[14:8] == 0 && seen[SLOW_JOBS_ZERO] == 0) seen[SLOW_JOBS_ZERO] = hk_tb_log::cycle;
    if (!value[3] && seen[SLOW_INACTIVE] == 0) seen[SLOW_INACTIVE] = hk_tb_log::cycle;
    if (value[0] && seen[SLOW_ABORT_DONE] == 0) seen[SLOW_ABORT_DONE] = hk_tb_log::cycle;
    hk_tb_log::check(seen[SLOW_IDLE] == 0 || (value[14:8] == 0 && !value[3]), $sformatf(
                     "STATUS.IDLE read 1 in cycle %0d, and ring %0d's RING_STATUS reads %08h after it",
                     seen[SLOW_IDLE],
                     ring.index,
                     value
                     ));
    env.wait_cycles(SLOW_POLL_GAP);

    all_seen = job.done;
    foreach (seen[i]) if (seen[i] == 0 && (i != SLOW_ABORT_DONE || aborted)) all_seen = 0;
    if (all_seen) break;
    if (job.burst.done && hk_tb_log::cycle > job.burst.end_cycle + longint'(SLOW_AFTER_LAST)) break;
    if (hk_tb_log::cycle > kill + longint'(SLOW_JOB_LIMIT) * 4) break;
    if (stop_cycle != 0 && hk_tb_log::cycle >= stop_cycle) break;
  end
endtask

// Each release must be seen, and before the burst's last beat. A bound of
// zero leaves the cycle count unchecked.
function void hk_top_tests::slow_judge(string what, hk_tb_job job, longint unsigned kill,
                                       longint unsigned seen, int bound);
  longint unsigned last;
  last = job.burst.done ? job.burst.end_cycle : hk_tb_log::cycle + 1;
  hk_tb_log::check(seen != 0, $sformatf(
                   "%s: %s not seen by cycle %0d (kill at %0d, last beat %s)",
                   job.name(),
                   what,
                   hk_tb_log::cycle,
                   kill,
                   job.burst.done ? $sformatf(
                       "at %0d", job.burst.end_cycle
                   ) : "not yet sent"
                   ));
  hk_tb_log::check(seen < last, $sformatf(
                   "%s: %s in cycle %0d, not before the burst's last beat in cycle %0d (kill at %0d)",
                   job.name(),
                   what,
                   seen,
                   last,
                   kill
                   ));
  if (bound > 0) begin
    hk_tb_log::check(seen <= kill + longint'(bound), $sformatf(
                     "%s: %s %0d cycles after the kill in cycle %0d, limit %0d",
                     job.name(),
                     what,
                     longint'(seen) - longint'(kill),
                     kill,
                     bound
                     ));
  end
endfunction

function void hk_top_tests::slow_report(string what, hk_tb_job job, longint unsigned kill,
                                        int symbol, longint unsigned seen[]);
  hk_tb_log::note($sformatf(
                  "%s: kill %0d at symbol %0d of %0d, record %0d, JOBS 0 at %0d, ACTIVE 0 at %0d, IDLE at %0d, ABORT_DONE at %0d, last beat %0d",
                  what,
                  kill,
                  symbol,
                  job.burst.sym_i.size(),
                  job.done ? job.done_cycle : 0,
                  seen[SLOW_JOBS_ZERO],
                  seen[SLOW_INACTIVE],
                  seen[SLOW_IDLE],
                  seen[SLOW_ABORT_DONE],
                  job.burst.done ? job.burst.end_cycle : 0
                  ));
endfunction

// Ring 0's job is aborted 300 symbols into a long QPSK burst. With stalled set
// the source sends no beat from just before the abort until the release has
// been seen, so that nothing the block does can wait for a beat. The ABORTED
// record, ABORT_DONE, the ring's JOBS and ACTIVE at 0 and STATUS.IDLE must
// all come within the recovery time of the abort and before the burst's last
// beat, which the block still takes. Jobs of ring 1 and of the re-enabled ring
// 0, posted while the burst drains, then send their bursts right behind its
// last beat and must decode as the model says.
task hk_top_tests::slow_abort_pass(hk_slow_watch watch, int k, bit stalled);
  string names[SLOW_EVENTS] = '{"JOBS at 0", "ACTIVE low", "STATUS.IDLE", "ABORT_DONE"};
  string what;
  bit [31:0] value;
  hk_tb_ring ring;
  hk_tb_job killed;
  hk_tb_job next[$];
  longint unsigned seen[];
  int kill_symbol;
  int waited;

  what   = $sformatf("K = %0d, abort with the stream %s", k, stalled ? "stalled" : "running");
  ring   = env.rings[0];
  killed = slow_job(k);
  env.submit(killed, 0);
  env.wait_fetched(killed);
  env.source.gap_pct = SLOW_GAP_PCT;
  fork
    begin
      env.source.send(killed.burst, 1'b0);
      env.source.gap_pct = 0;
      while (watch.queued.size() == 0) @(posedge env.ctl.clk);
      while (watch.queued.size() > 0) env.source.send(watch.queued.pop_front(), 1'b1);
    end
  join_none
  waited = 0;
  while (killed.burst.symbols_sent < SLOW_ABORT_AT && waited < SLOW_JOB_LIMIT) begin
    env.wait_cycles(1);
    waited++;
  end
  if (stalled) begin
    env.source.gap_cycles = SLOW_JOB_LIMIT;
    env.wait_cycles(SLOW_STALL_SETTLE);
  end

  // abort and release
  env.apb.read(ring.reg_addr(RING_STATUS), value);
  hk_tb_log::check(value[14:8] == 1 && value[3], $sformatf(
                   "%s: RING_STATUS reads %08h before the abort, one job expected", what, value));
  watch.arm(ring.reg_addr(RING_CTRL));
  kill_symbol = killed.burst.symbols_sent;
  env.apb.write(ring.reg_addr(RING_CTRL), 32'((ring.cap << 8) | 2));
  env.model.invalidate(killed.cfg.proc);
  slow_release(ring, killed, watch.kill, 1'b1,
               stalled ? watch.kill + longint'(SLOW_STALL_LIMIT) : 0, seen);
  if (stalled) begin
    hk_tb_log::check(
        killed.burst.symbols_sent == kill_symbol, $sformatf(
        "%s: %0d symbols taken during the stall", what, killed.burst.symbols_sent - kill_symbol));
    env.source.gap_cycles = 0;
    slow_release(ring, killed, watch.kill, 1'b1, 0, seen);
  end
  slow_report(what, killed, watch.kill, kill_symbol, seen);
  hk_tb_log::check(watch.kill != 0, "the abort write was not seen");
  slow_judge("ABORTED record", killed, watch.kill, killed.done ? killed.done_cycle : 0,
             RECOVERY_LIMIT);
  foreach (seen[i]) slow_judge(names[i], killed, watch.kill, seen[i], RECOVERY_LIMIT);

  // other rings and the aborted ring go on while the burst drains
  env.apb.write(ring.reg_addr(RING_STATUS), 32'h1);
  env.apb.write(ring.reg_addr(RING_CTRL), ring.ctrl_value(1'b1));
  next.push_back(slow_next_job(SLOW_NEXT_K));
  env.submit(next[0], 1);
  next.push_back(slow_next_job(SLOW_NEXT_K));
  env.submit(next[1], 0);
  foreach (next[i]) env.wait_fetched(next[i]);
  foreach (next[i]) begin
    hk_tb_log::check(!killed.burst.done, $sformatf(
                     "%s: %s was posted only after the aborted burst's last beat in cycle %0d",
                     what,
                     next[i].name(),
                     killed.burst.end_cycle
                     ));
    watch.queued.push_back(next[i].burst);
  end

  waited = 0;
  while (!killed.burst.done && waited < SLOW_JOB_LIMIT * 4) begin
    env.wait_cycles(16);
    waited += 16;
  end
  hk_tb_log::check(killed.burst.done && !killed.burst.cut, $sformatf(
                   "%s: the burst was not taken to its last beat, %0d of %0d symbols",
                   what,
                   killed.burst.symbols_sent,
                   killed.burst.sym_i.size()
                   ));
  env.wait_jobs(next, SLOW_JOB_LIMIT, "jobs behind the aborted burst");
  hk_tb_log::note($sformatf(
                  "%s: burst ended in cycle %0d, next headers at %0d and %0d",
                  what,
                  killed.burst.end_cycle,
                  next[0].burst.header_cycle,
                  next[1].burst.header_cycle
                  ));
endtask

// A job of ring 1 whose burst runs on past its E/Qm symbols is killed at
// symbol E/Qm with BURST_LEN, and its record, JOBS, ACTIVE and STATUS.IDLE
// must come before the burst's last beat. The symbols up to E/Qm come at full
// rate and the tail slowly. A job of ring 0 posted while the tail drains sends
// its burst right behind it.
task hk_top_tests::slow_length_pass(hk_slow_watch watch, int tail);
  string names[SLOW_EVENTS] = '{"JOBS at 0", "ACTIVE low", "STATUS.IDLE", "ABORT_DONE"};
  hk_job_cfg cfg;
  hk_tb_job long_job;
  hk_tb_job next[$];
  longint unsigned seen[];
  bit [31:0] value;
  int waited;

  cfg = env.decode_cfg(SLOW_LEN_K, engines(), 3, 0, 1.0 / 3.0);
  long_job = env.decode_job(cfg, env.esn0_for(cfg, 3.0), 1'b0, tail);
  long_job.auto_burst = 1'b0;
  hk_tb_log::check(
      long_job.expected.status == ST_BURST_LEN, $sformatf(
      "the model gives status %0d for the long burst, BURST_LEN expected", long_job.expected.status
      ));
  env.submit(long_job, 1);
  env.wait_fetched(long_job);
  watch.mark(long_job.cfg.tag & 'hffff, long_job.cfg.e / long_job.cfg.qm());
  fork
    begin
      env.source.send(long_job.burst, 1'b0);
      env.source.gap_pct = 0;
      while (watch.queued.size() == 0) @(posedge env.ctl.clk);
      while (watch.queued.size() > 0) env.source.send(watch.queued.pop_front(), 1'b1);
    end
  join_none
  waited = 0;
  while (long_job.burst.symbols_sent == 0 && waited < SLOW_JOB_LIMIT) begin
    env.wait_cycles(1);
    waited++;
  end
  env.apb.read(env.rings[1].reg_addr(RING_STATUS), value);
  hk_tb_log::check(value[14:8] == 1 && value[3] && watch.mark_cycle == 0, $sformatf(
                   "RING_STATUS of ring 1 reads %08h in the long burst, one job expected", value));
  while (watch.mark_cycle == 0 && waited < SLOW_JOB_LIMIT) begin
    env.wait_cycles(1);
    waited++;
  end
  env.source.gap_pct = SLOW_GAP_PCT;

  slow_release(env.rings[1], long_job, watch.mark_cycle, 1'b0, 0, seen);
  slow_report($sformatf("burst %0d symbols past E/Qm", tail), long_job, watch.mark_cycle,
              watch.mark_symbol, seen);
  hk_tb_log::check(watch.mark_cycle != 0, "symbol E/Qm of the long burst was not seen");
  slow_judge("BURST_LEN record", long_job, watch.mark_cycle,
             long_job.done ? long_job.done_cycle : 0, 0);
  for (int i = 0; i < SLOW_ABORT_DONE; i++)
    slow_judge(names[i], long_job, watch.mark_cycle, seen[i], 0);

  // the next job is posted while the tail drains
  next = {slow_next_job(SLOW_LEN_K)};
  env.submit(next[0], 0);
  env.wait_fetched(next[0]);
  hk_tb_log::check(!long_job.burst.done, $sformatf(
                   "%s was posted only after the long burst's last beat in cycle %0d",
                   next[0].name(),
                   long_job.burst.end_cycle
                   ));
  watch.queued.push_back(next[0].burst);
  env.wait_jobs(next, SLOW_JOB_LIMIT * 4, "job behind the long burst");
  hk_tb_log::note($sformatf(
                  "burst %0d symbols past E/Qm ended in cycle %0d, next header at %0d",
                  tail,
                  long_job.burst.end_cycle,
                  next[0].burst.header_cycle
                  ));
endtask

// A retransmission whose spilled image refills from memory that answers only
// after twice to three times the time limit. Its slow burst binds before the
// limit passes, so the failed refill kills the job with AXI_ERR while the
// burst arrives. The record must come within the recovery time of the failure
// and, with JOBS, ACTIVE and STATUS.IDLE, before the burst's last beat. The
// first new data on one image more than the soft buffer holds forces a spill.
task hk_top_tests::slow_refill_pass(hk_slow_watch watch);
  string names[SLOW_EVENTS] = '{"JOBS at 0", "ACTIVE low", "STATUS.IDLE", "ABORT_DONE"};
  hk_spill_bench bench;
  hk_codeword words[$];
  hk_codeword target;
  hk_tb_job round[$];
  hk_tb_job failed;
  hk_tb_job next[$];
  hk_axi_region late;
  hk_spill_area area;
  longint unsigned failure;
  longint unsigned seen[];
  int procs[$];
  int spilled[$];
  int image[$];
  bit state[3];
  bit bound_first;
  int failure_symbol;
  int waited;

  bench = new(env);
  bench.start();
  for (int n = 0; n <= SB_SLOTS; n++) begin
    hk_job_cfg cfg;
    cfg = env.decode_cfg(SLOW_NEXT_K, engines(), 3, 0, 0.8);
    words.push_back(bench.codeword(cfg));
    procs.push_back(words[n].cfg.proc);
    round.push_back(bench.first_job(words[n], env.esn0_for(cfg, 2.0)));
    env.submit(round[n], n % 2);
  end
  env.wait_jobs(round, SLOW_JOB_LIMIT * 4, "new data before the refill");
  bench.settle();
  bench.watch.spilled(procs, spilled);
  if (spilled.size() == 0) begin
    hk_tb_log::error($sformatf("none of %0d images was spilled", procs.size()));
    return;
  end
  foreach (words[n]) if (words[n].cfg.proc == spilled[0]) target = words[n];
  area = bench.watch.areas[spilled[0]];
  late = new(area.base, area.size, REGION_LATE, 2 * DMA_TIMEOUT_DEFAULT, 3 * DMA_TIMEOUT_DEFAULT);
  env.slave.add_region(late);
  env.monitor.live_limits = 1'b0;

  // the job binds its burst, so the model drops the image
  bench.save(area.proc, image, state);
  failed = bench.retransmission(target, target.cfg.ncb() / 2, 1800, env.esn0_for(target.cfg, 2.0));
  bench.restore(area.proc, image, state);
  env.model.invalidate(area.proc);
  failed.expected   = env.model.record(failed.cfg, 0, ST_AXI_ERR);
  failed.auto_burst = 1'b0;
  env.submit(failed, 0);
  env.wait_fetched(failed);
  env.source.gap_pct = SLOW_GAP_PCT;
  fork
    begin
      env.source.send(failed.burst, 1'b0);
      env.source.gap_pct = 0;
      while (watch.queued.size() == 0) @(posedge env.ctl.clk);
      while (watch.queued.size() > 0) env.source.send(watch.queued.pop_front(), 1'b1);
    end
  join_none

  // the first refill burst is the first to pass its limit
  waited = 0;
  while ((area.first_read_cycle == 0 || hk_tb_log::cycle <= area.first_read_cycle +
          longint'(DMA_TIMEOUT_DEFAULT)) && waited < SLOW_JOB_LIMIT) begin
    env.wait_cycles(1);
    waited++;
  end
  failure_symbol = failed.burst.symbols_sent;
  failure = area.first_read_cycle == 0 ? 0 :
      area.first_read_cycle + longint'(DMA_TIMEOUT_DEFAULT) + 1;
  bound_first = failure != 0 && failed.burst.header_cycle != 0 &&
      failed.burst.header_cycle + longint'(LOOKUP_DELAY) < failure;
  hk_tb_log::check(bound_first, $sformatf(
                   "refill address in cycle %0d, header in cycle %0d, binding before the limit expected",
                   area.first_read_cycle,
                   failed.burst.header_cycle
                   ));
  slow_release(env.rings[0], failed, failure, 1'b0, 0, seen);
  slow_report("refill past its time limit", failed, failure, failure_symbol, seen);
  slow_judge("AXI_ERR record", failed, failure, failed.done ? failed.done_cycle : 0,
             RECOVERY_LIMIT);
  for (int i = 0; i < SLOW_IDLE; i++)
    slow_judge(names[i], failed, failure, seen[i], RECOVERY_LIMIT);
  slow_judge(names[SLOW_IDLE], failed, failure, seen[SLOW_IDLE], 0);

  // the next job is posted while the burst drains
  next = {slow_next_job(SLOW_LEN_K)};
  env.submit(next[0], 1);
  env.wait_fetched(next[0]);
  hk_tb_log::check(!failed.burst.done, $sformatf(
                   "%s was posted only after the failed job's last beat in cycle %0d",
                   next[0].name(),
                   failed.burst.end_cycle
                   ));
  watch.queued.push_back(next[0].burst);
  env.wait_jobs(next, SLOW_JOB_LIMIT * 4, "job behind the failed refill");
  hk_tb_log::note($sformatf(
                  "failed refill: burst ended in cycle %0d, next header at %0d",
                  failed.burst.end_cycle,
                  next[0].burst.header_cycle
                  ));
  env.slave.regions.delete();
endtask

// CI aborts with the stream stalled only, and +SLOW_RUNNING=1 adds an abort
// while the beats keep coming. +SLOW_REFILL=1 adds the failed refill.
task hk_top_tests::abort_slow_burst();
  hk_slow_watch watch;
  int k;
  int tail;
  int running;
  int refill;

  if (!$value$plusargs("SLOW_K=%d", k)) k = SLOW_K;
  if (k > env.kmax) k = env.kmax;
  if (!$value$plusargs("SLOW_TAIL=%d", tail)) tail = SLOW_TAIL;
  if (!$value$plusargs("SLOW_RUNNING=%d", running)) running = 0;
  if (!$value$plusargs("SLOW_REFILL=%d", refill)) refill = 0;
  env.power_up();
  env.setup_ring(0, 8, 8);
  env.setup_ring(1, 8, 8);
  watch = new(env);
  watch.start();

  if (running != 0) slow_abort_pass(watch, k, 1'b0);
  slow_abort_pass(watch, k, 1'b1);
  slow_length_pass(watch, tail);
  if (refill != 0) slow_refill_pass(watch);
  env.wait_source();
  env.finish();
endtask
