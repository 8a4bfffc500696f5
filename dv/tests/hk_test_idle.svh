// What the bus shows of the block's activity: reads from address to last
// beat, writes from address to response, and job slots from the descriptor
// read to the response of the write that carries the job's record.
class hk_idle_watch;

  virtual hk_axi_bus_if vif;

  int posted;
  int fetches;
  int records;
  longint unsigned changed_at;

  local bit read_open[int];
  local bit write_open[int];
  local bit record_write[int];
  local int state;

  // expected STATUS.IDLE
  localparam int STATE_BUSY = 0;
  localparam int STATE_IDLE = 1;
  localparam int STATE_OPEN = 2;

  function new(virtual hk_axi_bus_if vif);
    this.vif = vif;
    state = STATE_IDLE;
  endfunction

  function int reads_open();
    return read_open.size();
  endfunction

  function int writes_open();
    return write_open.size();
  endfunction

  function int slots_in_use();
    return fetches - records;
  endfunction

  // a posted descriptor not yet read may or may not hold a slot
  function int expected();
    if (posted > fetches) return STATE_OPEN;
    if (read_open.size() != 0 || write_open.size() != 0 || fetches != records) return STATE_BUSY;
    return STATE_IDLE;
  endfunction

  task run();
    forever begin
      int now;
      @(posedge vif.clk);
      sample ();
      now = expected();
      if (now != state) begin
        state = now;
        changed_at = hk_tb_log::cycle;
      end
    end
  endtask

  local function bit in_area(longint unsigned addr, longint unsigned base, longint unsigned stride);
    return addr >= base && addr < base + stride * longint'(NUM_RINGS);
  endfunction

  local function void sample ();
    if (vif.arvalid && vif.arready) begin
      read_open[int'(vif.arid)] = 1'b1;
      if (in_area(longint'(vif.araddr), hk_tb_env::DESC_AREA, hk_tb_env::DESC_STRIDE)) fetches++;
    end
    if (vif.awvalid && vif.awready) begin
      write_open[int'(vif.awid)] = 1'b1;
      if (in_area(longint'(vif.awaddr), hk_tb_env::CQ_AREA, hk_tb_env::CQ_STRIDE))
        record_write[int'(vif.awid)] = 1'b1;
    end
    if (vif.rvalid && vif.rready && vif.rlast) read_open.delete(int'(vif.rid));
    if (vif.bvalid && vif.bready) begin
      int id;
      id = int'(vif.bid);
      write_open.delete(id);
      if (record_write.exists(id)) begin
        record_write.delete(id);
        records++;
      end
    end
  endfunction

endclass

// STATUS reads judged against the watch. A read is judged only when the
// expectation held for IDLE_LAG cycles before the access and through it,
// because the block may register the bit a few times on its way to prdata.
class hk_idle_poll;

  localparam int IDLE_LAG = 4;

  hk_tb_env env;
  hk_idle_watch watch;

  int judged_idle;
  int judged_busy;
  int judged_bus_only;
  int not_judged;
  int wrong;

  function new(hk_tb_env env, hk_idle_watch watch);
    this.env   = env;
    this.watch = watch;
  endfunction

  task read_once(string phase);
    bit [31:0] value;
    longint unsigned start;
    int state;
    bit bus_only;
    start = hk_tb_log::cycle;
    env.apb.read(REG_STATUS, value);
    state = watch.expected();
    bus_only = watch.slots_in_use() == 0;
    if (state == hk_idle_watch::STATE_OPEN || watch.changed_at + IDLE_LAG + 1 > start) begin
      not_judged++;
      return;
    end
    if (state == hk_idle_watch::STATE_IDLE) judged_idle++;
    else judged_busy++;
    if (state == hk_idle_watch::STATE_BUSY && bus_only) judged_bus_only++;
    hk_tb_log::checks++;
    if (value[2] != (state == hk_idle_watch::STATE_IDLE)) begin
      wrong++;
      if (wrong <= 4) begin
        hk_tb_log::error($sformatf(
                         "%s: STATUS reads %08h, IDLE %0d expected with %0d reads, %0d writes open and %0d slots in use",
                         phase,
                         value,
                         state == hk_idle_watch::STATE_IDLE,
                         watch.reads_open(),
                         watch.writes_open(),
                         watch.slots_in_use()
                         ));
      end
    end
  endtask

  task for_cycles(int cycles, string phase);
    longint unsigned deadline;
    deadline = hk_tb_log::cycle + longint'(cycles);
    while (hk_tb_log::cycle < deadline) read_once(phase);
  endtask

  // polls until the bus and the slots have been quiet long enough to judge
  task until_idle(int limit, string phase);
    longint unsigned deadline;
    deadline = hk_tb_log::cycle + longint'(limit);
    while (hk_tb_log::cycle < deadline) begin
      int judged_before;
      judged_before = judged_idle;
      read_once(phase);
      if (judged_idle > judged_before) break;
    end
    hk_tb_log::check(hk_tb_log::cycle < deadline, $sformatf(
                     "%s: no judged idle read within %0d cycles", phase, limit));
  endtask

  function void report(string phase);
    hk_tb_log::note($sformatf(
                    "%s: STATUS judged idle %0d, busy %0d (%0d with only the bus open), not judged %0d, wrong %0d",
                    phase,
                    judged_idle,
                    judged_busy,
                    judged_bus_only,
                    not_judged,
                    wrong
                    ));
  endfunction

endclass

// A descriptor read is answered long after DMA_TIMEOUT. The job ends with
// FETCH_ERR and frees its slot, but the read stays outstanding until its late
// response, so STATUS must not read idle until then.
task hk_top_tests::idle_late_read(hk_idle_watch watch, int delay);
  hk_idle_poll poll;
  hk_axi_region late;
  hk_job_cfg cfg;
  hk_tb_job job;
  hk_tb_job batch[$];
  longint unsigned limit_end;
  string phase;

  phase = $sformatf("descriptor read answered after %0d cycles", delay);
  poll = new(env, watch);
  late =
      new(env.rings[0].base, longint'(DESC_BYTES * env.rings[0].size), REGION_LATE, delay, delay);
  env.slave.add_region(late);
  poll.for_cycles(40, phase);

  cfg = env.decode_cfg(256, 1, 3, 0, 0.5);
  env.place(cfg);
  job = new(cfg);
  job.expected.status = ST_FETCH_ERR;
  watch.posted++;
  env.submit(job, 0);
  batch.push_back(job);

  while (watch.fetches < watch.posted) env.wait_cycles(1);
  limit_end = hk_tb_log::cycle + longint'(DMA_TIMEOUT_LEAST);
  while (watch.reads_open() != 0) poll.read_once(phase);
  poll.until_idle(2000, phase);
  poll.for_cycles(60, phase);
  env.wait_jobs(batch, 2000, "FETCH_ERR job");

  hk_tb_log::check(
      job.done && job.done_cycle > limit_end, $sformatf(
      "%s: record at %0d, before the read limit at %0d", phase, job.done_cycle, limit_end));
  hk_tb_log::note($sformatf(
                  "%s: record at %0d, late data at %0d", phase, job.done_cycle, job.fetch_cycle));
  hk_tb_log::check(poll.judged_bus_only >= delay / 8, $sformatf(
                   "%s: only %0d reads judged while the slot was free and the read open",
                   phase,
                   poll.judged_bus_only
                   ));
  hk_tb_log::check(poll.wrong == 0, $sformatf("%s: %0d STATUS reads wrong", phase, poll.wrong));
  poll.report(phase);
  env.slave.regions.delete();
endtask

// Spill writes belong to the process, so their held responses outlive every
// job. Four images fill the slots, a fifth process makes room for itself,
// and the responses of the spill are held until every job has its record.
task hk_top_tests::idle_held_spill(hk_idle_watch watch);
  hk_spill_bench bench;
  hk_idle_poll poll;
  hk_axi_region held;
  hk_codeword words[$];
  hk_tb_job round[$];
  hk_tb_job last;
  bit [31:0] limit;
  int spilled;
  string phase;

  phase = "spill responses held";
  bench = new(env);
  bench.start();
  env.monitor.live_limits = 1'b0;

  for (int n = 0; n <= SB_SLOTS; n++) begin
    hk_job_cfg cfg;
    cfg = env.decode_cfg(512, engines(), 3, 0, 0.8);
    words.push_back(bench.codeword(cfg));
    round.push_back(bench.first_job(words[n], env.esn0_for(cfg, 2.0)));
  end
  last = round.pop_back();
  foreach (round[n]) begin
    watch.posted++;
    env.submit(round[n], n % 2);
  end
  env.wait_jobs(round, 200000, "images for every slot");
  bench.settle();

  held = new(env.SPILL_AREA, env.SPILL_STRIDE * NUM_PROC, REGION_OKAY);
  held.hold_b = 1'b1;
  env.slave.add_region(held);
  poll = new(env, watch);
  watch.posted++;
  env.submit(last, 0);
  round.push_back(last);

  // the spill may have to time out before the fifth job can combine
  env.wait_jobs(round, 100000, "job that made room");
  spilled = 0;
  foreach (round[n]) spilled += bench.watch.areas[round[n].cfg.proc].writes;
  hk_tb_log::check(spilled > 0, "no image was spilled for a fifth process");
  hk_tb_log::check(watch.writes_open() > 0 && watch.slots_in_use() == 0, $sformatf(
                   "%s: %0d writes open, %0d slots in use after the last record",
                   phase,
                   watch.writes_open(),
                   watch.slots_in_use()
                   ));

  env.apb.read(REG_DMA_TIMEOUT, limit);
  poll.for_cycles(int'(limit[15:0]) + 200, phase);
  held.hold_b = 1'b0;
  poll.until_idle(3000, phase);
  poll.for_cycles(60, phase);

  hk_tb_log::check(poll.judged_bus_only >= 32, $sformatf(
                   "%s: only %0d reads judged while no slot was in use and a spill write open",
                   phase,
                   poll.judged_bus_only
                   ));
  hk_tb_log::check(poll.wrong == 0, $sformatf("%s: %0d STATUS reads wrong", phase, poll.wrong));
  poll.report(phase);
  env.slave.regions.delete();
endtask

task hk_top_tests::idle_status();
  hk_idle_watch watch;
  hk_idle_poll  poll;

  env.power_up();
  watch = new(env.bus);
  fork
    watch.run();
  join_none
  env.setup_ring(0, 8, 8);
  env.setup_ring(1, 8, 8);
  poll = new(env, watch);
  poll.until_idle(200, "after reset");

  // every other transfer must end within the shortest limit
  env.apb.write(REG_DMA_TIMEOUT, 32'd0);
  env.apb.read_check(REG_DMA_TIMEOUT, DMA_TIMEOUT_LEAST, '1, "DMA_TIMEOUT at its least");
  env.slave_cfg.latency_min  = 1;
  env.slave_cfg.latency_max  = 2;
  env.slave_cfg.ar_ready_pct = 100;
  env.slave_cfg.aw_ready_pct = 100;
  env.slave_cfg.w_ready_pct  = 100;
  env.slave_cfg.r_valid_pct  = 100;
  env.slave_cfg.b_valid_pct  = 100;
  idle_late_read(watch, 200);
  idle_late_read(watch, 64);

  env.apb.write(REG_DMA_TIMEOUT, 32'(DMA_TIMEOUT_DEFAULT));
  env.slave_cfg = new();
  env.slave_cfg.seed = env.seed;
  env.slave.cfg = env.slave_cfg;
  idle_held_spill(watch);

  env.finish();
endtask
