// a killed job gives up its slot within this many cycles
localparam int SLOT_RELEASE_LIMIT = 200;

// a ring that keeps its slots is followed this long for the log
localparam int SLOT_FOLLOW_LIMIT = 5000;

// jobs that fill every slot behind an encoder that waits for its payload
localparam int JOB_SLOTS = 64;
localparam int FILL_ROUNDS_MAX = 8;
localparam int FILL_DMA_TIMEOUT = 10000;

// queued encode job held behind a payload read answered inside its time limit
localparam int QUEUED_DMA_TIMEOUT = 4000;
localparam int QUEUED_PAYLOAD_DELAY = 3000;
localparam int QUEUED_POST_AFTER = 300;
localparam int QUEUED_ABORT_AFTER = 1500;

// a ring aborted with every slot its cap allows held
localparam int HELD_LONG_K = 6144;
localparam int HELD_LONG_HALVES = 24;
localparam int HELD_SHORT_K = 1024;
localparam int HELD_SHORT_HALVES = 8;
localparam int HELD_POST_LEAD = 100;
localparam int HELD_SETUP_LIMIT = 60000;
localparam int HELD_JOB_LIMIT = 100000;

// abort offsets against the last label handshake of the block ahead
localparam int TAKE_FIRST = -30;
localparam int TAKE_LAST = 20;
localparam int TAKE_TRIES = 3;
localparam int TAKE_E = 64;
localparam int TAKE_QUEUE_LEAD = 40;
localparam int TAKE_RELEASE_LEAD = 24;

// bus events, label handshakes and register accesses, counted in one process
class hk_enc_watch;

  hk_tb_env env;
  longint unsigned base;
  longint unsigned now;
  longint unsigned read_at[longint unsigned];
  longint unsigned read_end[longint unsigned];
  longint unsigned block_ends[$];
  longint unsigned abort_at[int];
  longint unsigned status_at[int];
  bit [31:0] status_seen[int];
  longint unsigned block_end;

  // cycles from a register read's call at a falling edge to its access
  int read_delay;

  // RING_STATUS reads after an abort, in cycles from the ABORT write, and the verdicts that wait
  // for the last of them
  longint first_free[int];
  longint last_held[int];
  bit verdicts[$];
  string verdict_texts[$];

  // B responses of completion writes, all rings, and by ring and RING_SLOT with the job written
  longint unsigned record_ends[$];
  longint unsigned record_end[int];
  hk_tb_job record_job[int];

  local longint unsigned addr_of[int];
  local longint unsigned write_addr[int];
  local int write_slot[int];
  local int owed_ids[$];
  local int owed_beats[$];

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
      @(posedge env.ctl.clk);
      now++;
      if (!env.ctl.rst_n) continue;
      if (env.bus.arvalid && env.bus.arready && !read_at.exists(longint'(env.bus.araddr))) begin
        read_at[longint'(env.bus.araddr)] = now;
      end
      if (env.bus.arvalid && env.bus.arready) addr_of[int'(env.bus.arid)] = longint'(env.bus.araddr);
      if (env.bus.rvalid && env.bus.rready && env.bus.rlast && addr_of.exists(int'(env.bus.rid)) &&
          !read_end.exists(addr_of[int'(env.bus.rid)])) begin
        read_end[addr_of[int'(env.bus.rid)]] = now;
      end
      if (env.bus.awvalid && env.bus.awready) begin
        write_addr[int'(env.bus.awid)] = longint'(env.bus.awaddr);
        owed_ids.push_back(int'(env.bus.awid));
        owed_beats.push_back(int'(env.bus.awlen) + 1);
      end
      if (env.bus.wvalid && env.bus.wready && owed_ids.size() > 0) written_beat();
      if (env.bus.bvalid && env.bus.bready) write_ended(int'(env.bus.bid));
      if (env.lbl_vif.tvalid && env.lbl_vif.tready && env.lbl_vif.tlast && !env.lbl_vif.tuser) begin
        block_end = now;
        block_ends.push_back(now);
      end
      if (env.apb_vif.psel && env.apb_vif.penable && env.apb_vif.pready) register(
          int'(env.apb_vif.paddr));
    end
  endtask

  // The cycle from which no holder counts in RING_STATUS.JOBS, from a job's B response b on
  // b + 8 and one more for each other slot that can be released in b to b + 7, and never
  // before the given cycle. 0 while a holder's write has not ended, which is also the case for a
  // write past its time limit, because it gives no B response here.
  function longint unsigned free_from(hk_tb_job holders[$], longint unsigned earliest);
    longint unsigned latest;
    latest = earliest;
    foreach (holders[n]) begin
      longint unsigned b;
      longint unsigned free;
      b = ended(holders[n]);
      if (b == 0) return 0;
      free = b + 8 + longint'(releases_near(b));
      if (free > latest) latest = free;
    end
    return latest;
  endfunction

  function int queue_of(longint unsigned addr);
    foreach (env.rings[r]) begin
      if (env.rings[r].configured && addr >= env.rings[r].cq_base &&
          addr < env.rings[r].cq_base + longint'(CPL_BYTES * env.rings[r].cq_size)) return r;
    end
    return -1;
  endfunction

  // a record is one beat, RING_SLOT in bits 63:48
  local function void written_beat();
    int id;
    id = owed_ids[0];
    if (queue_of(write_addr[id]) >= 0) write_slot[id] = int'(env.bus.wdata[63:48]);
    owed_beats[0]--;
    if (owed_beats[0] == 0) begin
      void'(owed_ids.pop_front());
      void'(owed_beats.pop_front());
    end
  endfunction

  local function void write_ended(int id);
    int ring;
    int key;
    if (!write_addr.exists(id)) return;
    ring = queue_of(write_addr[id]);
    write_addr.delete(id);
    if (ring < 0 || !write_slot.exists(id)) return;
    record_ends.push_back(now);
    key = 65536 * ring + write_slot[id];
    record_end[key] = now;
    record_job[key] = env.rings[ring].slots.exists(write_slot[id]) ?
        env.rings[ring].slots[write_slot[id]] : null;
    write_slot.delete(id);
  endfunction

  // cycle of the B response of the job's completion write, 0 while none was seen
  function longint unsigned ended(hk_tb_job job);
    int key;
    key = 65536 * job.ring + job.slot;
    return record_end.exists(key) && record_job[key] == job ? record_end[key] : 0;
  endfunction

  // Bound on the slots released in cycles b to b + 7 besides the one of the write ending in b. A
  // write ending in c frees its slot in c or later and before c + 8 + its own bound, and releases
  // come one per cycle, so eight bounds every write. The bounds of the writes ending from b - 16
  // on are tightened from there, the older ones keep eight. Writes end one per cycle at most, so
  // only the 16 before and 8 after a write can overlap it.
  function int releases_near(longint unsigned b);
    int bound[$];
    int start;
    bit changed;
    start = record_ends.size();
    while (start > 0 && record_ends[start-1] + 16 >= b) start--;
    foreach (record_ends[i]) bound.push_back(8);
    do begin
      changed = 1'b0;
      for (int j = start; j < record_ends.size(); j++) begin
        int count;
        count = 0;
        for (int i = (j > 16 ? j - 16 : 0); i < record_ends.size() && i <= j + 8; i++) begin
          if (i == j || record_ends[i] > record_ends[j] + 7) continue;
          if (record_ends[i] + 7 + longint'(bound[i]) >= record_ends[j]) count++;
        end
        if (count < bound[j]) begin
          bound[j] = count;
          changed = 1'b1;
        end
      end
    end while (changed);
    for (int i = start; i < record_ends.size(); i++) if (record_ends[i] == b) return bound[i];
    return 8;
  endfunction

  local function void register(int addr);
    int ring;
    int offset;
    if (addr < int'(RING_REGS_BASE) || addr >= int'(RING_REGS_BASE) + NUM_RINGS * RING_REGS_STRIDE)
      return;
    ring   = (addr - int'(RING_REGS_BASE)) / RING_REGS_STRIDE;
    offset = (addr - int'(RING_REGS_BASE)) % RING_REGS_STRIDE;
    if (env.apb_vif.pwrite && offset == RING_CTRL && env.apb_vif.pwdata[1]) abort_at[ring] = now;
    if (!env.apb_vif.pwrite && offset == RING_STATUS) begin
      status_at[ring]   = now;
      status_seen[ring] = env.apb_vif.prdata;
    end
  endfunction

  // the last RING_STATUS read of the ring, noted against its abort
  function bit released(int ring);
    longint elapsed;
    bit free;
    elapsed = longint'(status_at[ring]) - longint'(abort_at[ring]);
    free = status_seen[ring][14:8] == 0 && !status_seen[ring][3];
    if (!free) last_held[ring] = elapsed;
    else if (first_free[ring] < 0) first_free[ring] = elapsed;
    return free;
  endfunction

  function longint unsigned read_of(longint unsigned addr);
    return read_at.exists(addr) ? read_at[addr] : 0;
  endfunction

endclass

// an encode job in QPSK with NU = 2, its labels from the model
function hk_tb_job hk_top_tests::slot_job(int k, int e);
  hk_job_cfg cfg;
  hk_tb_job job;
  byte unsigned payload[$];
  cfg = env.decode_cfg(k, 1, 2, 0, 1.0 / 3.0);
  cfg.job_type = JOB_ENCODE;
  cfg.e = e;
  env.place(cfg);
  repeat ((cfg.k - cfg.filler) / 8) payload.push_back(8'($urandom));
  job = env.encode_job(cfg, payload);
  hk_tb_log::check(job.expected.status == ST_OK, $sformatf(
                   "bench: encode job K %0d E %0d is invalid", k, e));
  return job;
endfunction

function hk_tb_job hk_top_tests::killed_slot_job(int k, int e);
  hk_tb_job job;
  job = slot_job(k, e);
  job.expected = env.model.record(job.cfg, 0, ST_ABORTED);
  job.expect_labels = 1'b0;
  return job;
endfunction

// The ABORT write of the ring is placed in the given cycle when port_delay is right.
task hk_top_tests::abort_at_cycle(hk_enc_watch watch, hk_tb_ring ring, longint unsigned cycle,
                                  int port_delay);
  @(negedge env.ctl.clk);
  while (watch.now + longint'(port_delay) < cycle) @(negedge env.ctl.clk);
  env.apb.write(ring.reg_addr(RING_CTRL), 32'((ring.cap << 8) | 2));
endtask

// RING_STATUS of the ring read exactly in the cycle from which its jobs must have let go. The
// kills come one per cycle from the cycle after the ABORT write and each job releases the units
// within 200 cycles of its kill, but a job holds its slot until its completion write has ended,
// and JOBS counts it until 8 cycles after the B response, later by one for each other slot freed
// in those cycles. The deciding read is placed in the later of the two, and must show no job and
// ACTIVE low, because every descriptor read of the ring has ended. Every job of the ring that
// the bench has seen fetched and has not seen recorded holds a slot, and its completion write
// must end within record_limit cycles of the abort. Until the deciding read the register is
// polled back to back, and record polling stops, so that nothing else holds up the port. The
// verdicts are given by slots_follow at once with follow set, and otherwise when the caller calls
// slots_follow or slots_judge.
task hk_top_tests::slots_released(hk_enc_watch watch, hk_tb_ring ring, int killed, string what,
                                  bit follow = 1'b1, int record_limit = RECOVERY_LIMIT);
  longint unsigned aborted_at;
  longint unsigned unit_bound;
  longint unsigned deciding;
  longint unsigned settled;
  longint unsigned give_up;
  longint unsigned last_end;
  longint unsigned issued;
  longint elapsed;
  bit [31:0] value;
  bit held[NUM_RINGS];
  bit moved;
  bit in_time;
  int rings[$];
  hk_tb_job holders[$];

  foreach (env.rings[r]) begin
    held[r] = env.rings[r].hold_cq;
    env.rings[r].hold_cq = 1'b1;
  end
  aborted_at = watch.abort_at[ring.index];
  unit_bound = aborted_at + longint'(killed + SLOT_RELEASE_LIMIT + 1);
  give_up = aborted_at + longint'(record_limit);
  watch.first_free[ring.index] = -1;
  watch.last_held[ring.index] = -1;
  foreach (ring.slots[i]) begin
    if (ring.slots[i].fetch_issued || ring.slots[i].fetched) holders.push_back(ring.slots[i]);
  end

  // Probes run while one more still leaves room for the deciding read. A call at a falling edge
  // starts there, so that back-to-back calls for rings aborted one write apart keep their cycles.
  // A write that ends while the deciding read is under way can move the release cycle past it,
  // and the read then counts as a probe.
  if (env.ctl.clk) @(negedge env.ctl.clk);
  moved = 1'b0;
  forever begin
    deciding = watch.free_from(holders, unit_bound);
    if (deciding == 0 && watch.now > give_up) break;
    if (deciding == 0 || watch.read_delay == 0 ||
        watch.now + longint'(2 * watch.read_delay) <= deciding) begin
      issued = watch.now;
      env.apb.read(ring.reg_addr(RING_STATUS), value);
      @(negedge env.ctl.clk);
      watch.read_delay = int'(watch.status_at[ring.index] - issued);
      void'(watch.released(ring.index));
      continue;
    end
    while (watch.now + longint'(watch.read_delay) < deciding) @(negedge env.ctl.clk);
    env.apb.read(ring.reg_addr(RING_STATUS), value);
    @(negedge env.ctl.clk);
    settled = watch.free_from(holders, unit_bound);
    if (watch.status_at[ring.index] >= settled) break;
    void'(watch.released(ring.index));
    moved = 1'b1;
  end
  foreach (env.rings[r]) env.rings[r].hold_cq = held[r];

  // every holder's completion write in time
  last_end = 0;
  in_time = 1'b1;
  foreach (holders[n]) begin
    longint unsigned b;
    b = watch.ended(holders[n]);
    if (b > last_end) last_end = b;
    if (b == 0 || b > give_up) begin
      in_time = 1'b0;
      watch.verdicts.push_back(1'b0);
      watch.verdict_texts.push_back($sformatf(
                                    "%s: %s: completion write %s %0d cycles after the abort",
                                    what,
                                    holders[n].name(),
                                    b == 0 ? "not ended" : "ended more than",
                                    record_limit
                                    ));
    end
  end
  if (!in_time) begin
    if (follow) slots_judge(watch);
    return;
  end

  value = watch.status_seen[ring.index];
  elapsed = longint'(watch.status_at[ring.index]) - longint'(aborted_at);
  hk_tb_log::note($sformatf(
                  "%s: ring %0d deciding read %0d cycles after the abort, %0d jobs killed, %0d held, units bound %0d, last completion write ended at %0d",
                  what,
                  ring.index,
                  longint'(settled) - longint'(aborted_at),
                  killed,
                  holders.size(),
                  longint'(unit_bound) - longint'(aborted_at),
                  holders.size() > 0 ? longint'(last_end) - longint'(aborted_at) : -1
                  ));
  if (moved && watch.status_at[ring.index] > settled) begin
    hk_tb_log::note($sformatf(
                    "%s: ring %0d release cycle moved by a write during the read before, read %0d cycles late",
                    what,
                    ring.index,
                    watch.status_at[ring.index] - settled
                    ));
  end
  watch.verdicts.push_back(watch.status_at[ring.index] == settled || moved);
  watch.verdict_texts.push_back($sformatf(
                                "%s: bench: ring %0d RING_STATUS read %0d cycles after the abort, not %0d",
                                what,
                                ring.index,
                                elapsed,
                                longint'(settled) - longint'(aborted_at)
                                ));
  watch.verdicts.push_back(watch.released(ring.index));
  watch.verdict_texts.push_back($sformatf(
                                "%s: ring %0d RING_STATUS reads %08h (JOBS %0d, ACTIVE %0d) %0d cycles after the abort, %0d jobs killed",
                                what,
                                ring.index,
                                value,
                                value[14:8],
                                value[3],
                                elapsed,
                                killed
                                ));
  if (follow) begin
    rings.push_back(ring.index);
    slots_follow(watch, rings, what);
  end
endtask

// The aborted rings that still held a slot at their deciding read are polled on in turn, so that
// the log shows when each let go, and only then are the verdicts given, because the first error
// ends the run. Without judge the verdicts wait for the caller's slots_judge.
task hk_top_tests::slots_follow(hk_enc_watch watch, int rings[$], string what,
                                bit judge = 1'b1);
  longint unsigned give_up;
  bit [31:0] value;
  bit waiting;

  give_up = watch.now + SLOT_FOLLOW_LIMIT;
  do begin
    waiting = 1'b0;
    foreach (rings[i]) begin
      if (watch.first_free[rings[i]] >= 0) continue;
      waiting = 1'b1;
      env.apb.read(env.rings[rings[i]].reg_addr(RING_STATUS), value);
      @(negedge env.ctl.clk);
      void'(watch.released(rings[i]));
    end
  end while (waiting && watch.now < give_up);

  foreach (rings[i]) begin
    if (watch.first_free[rings[i]] < 0) begin
      hk_tb_log::note($sformatf("%s: ring %0d kept its slots", what, rings[i]));
    end else begin
      hk_tb_log::note($sformatf(
                      "%s: ring %0d JOBS 0 and ACTIVE 0 %0d cycles after the abort, last held at %0d",
                      what,
                      rings[i],
                      watch.first_free[rings[i]],
                      watch.last_held[rings[i]]
                      ));
    end
  end
  if (judge) slots_judge(watch);
endtask

function void hk_top_tests::slots_judge(hk_enc_watch watch);
  foreach (watch.verdicts[n]) hk_tb_log::check(watch.verdicts[n], watch.verdict_texts[n]);
  watch.verdicts.delete();
  watch.verdict_texts.delete();
endfunction

// Ring 0's encode job waits in the encoder for a payload read that the slave answers inside the
// time limit, and ring 1 queues three encode jobs behind it and is aborted. Ring 1's jobs must
// end ABORTED and give up their slots within 200 cycles of the abort, while ring 0's job
// runs to the end.
task hk_top_tests::enc_kill_queued(hk_enc_watch watch);
  hk_tb_ring first;
  hk_tb_ring aborted;
  hk_tb_job held;
  hk_tb_job batch[$];
  hk_axi_region late;
  longint unsigned payload_read;
  longint unsigned posted;
  longint unsigned abort_cycle;
  longint limit;
  int ks[3] = '{128, 256, 384};
  bit [31:0] value;

  env.apb.write(REG_DMA_TIMEOUT, QUEUED_DMA_TIMEOUT);
  env.setup_ring(0, 4, 4, 4);
  env.setup_ring(1, 4, 4, 4);
  first   = env.rings[0];
  aborted = env.rings[1];

  held = slot_job(128, 200);
  late = new(longint'(held.cfg.data_addr), 16, REGION_LATE, QUEUED_PAYLOAD_DELAY,
             QUEUED_PAYLOAD_DELAY);
  env.slave.add_region(late);
  env.submit(held, 0);
  while (watch.read_of(longint'(held.cfg.data_addr)) == 0 && watch.now < KILL_JOB_LIMIT) begin
    env.wait_cycles(1);
  end
  payload_read = watch.read_of(longint'(held.cfg.data_addr));
  hk_tb_log::check(payload_read != 0, "ring 0's payload read was not seen");

  while (watch.now < payload_read + QUEUED_POST_AFTER) env.wait_cycles(1);
  posted = watch.now;
  foreach (ks[n]) begin
    hk_tb_job job;
    job = killed_slot_job(ks[n], 200);
    env.submit(job, 1);
    batch.push_back(job);
  end

  // the three jobs hold their slots while queued
  while (watch.now + 8 < posted + QUEUED_ABORT_AFTER) env.wait_cycles(1);
  foreach (batch[n]) begin
    hk_tb_log::check(batch[n].fetched, $sformatf("%s: not fetched before the abort", batch[n].name(
                     )));
  end
  env.apb.read(aborted.reg_addr(RING_STATUS), value);
  hk_tb_log::check(value[14:8] == 3, $sformatf(
                   "ring 1 RING_STATUS reads %08h before the abort, JOBS 3 expected", value));

  while (watch.now + 3 < posted + QUEUED_ABORT_AFTER) @(negedge env.ctl.clk);
  env.apb.write(aborted.reg_addr(RING_CTRL), 32'((aborted.cap << 8) | 2));
  @(negedge env.ctl.clk);
  abort_cycle = watch.abort_at[1];
  hk_tb_log::check(payload_read + QUEUED_PAYLOAD_DELAY > abort_cycle + SLOT_RELEASE_LIMIT,
                   "bench: ring 0's payload answers before the release limit");
  // The records may wait for issued transactions, by up to the time limit beyond the usual bound.
  limit = longint'(RECOVERY_LIMIT + QUEUED_DMA_TIMEOUT - DMA_TIMEOUT_DEFAULT);
  slots_released(watch, aborted, batch.size(), "queued behind an answered payload read", 1'b1,
                 int'(limit));
  env.wait_jobs(batch, RECOVERY_LIMIT + QUEUED_DMA_TIMEOUT, "killed queued encode jobs");
  foreach (batch[n]) begin
    longint cycles;
    cycles = longint'(batch[n].done_cycle) - longint'(watch.bench(abort_cycle));
    hk_tb_log::check(batch[n].done && cycles <= limit, $sformatf(
                     "%s: ABORTED record %0d cycles after the abort, limit %0d",
                     batch[n].name(),
                     cycles,
                     limit
                     ));
  end
  // configuration registers open again while the ring is disabled
  env.apb.write_expect(aborted.reg_addr(RING_CQ_BASE_LO), aborted.cq_base[31:0], 1'b0);
  abort_reenable(aborted, "queued behind an answered payload read");

  batch = {held};
  env.wait_jobs(batch, QUEUED_DMA_TIMEOUT + 4000, "ring 0's encode job");
  hk_tb_log::check(held.labels_done && !held.labels_closed, $sformatf(
                   "%s: block %s", held.name(), held.labels_done ? "closed early" : "not sent"));
endtask

// Ring 0's encode job waits in the encoder for a payload read that never answers, while rings 1
// to 6 queue encode jobs behind it and are aborted, round after round, until the killed jobs
// would hold every other slot. A decode job of ring 7, which is never aborted, must then be
// fetched and decoded as usual. The time limit is lowered at the end, so that ring 0's job ends
// AXI_ERR at once.
task hk_top_tests::enc_kill_fill(hk_enc_watch watch);
  hk_tb_job stuck;
  hk_tb_job side;
  hk_tb_job batch[$];
  hk_axi_region never;
  hk_job_cfg cfg;
  longint unsigned limit;
  longint worst;
  int remaining;
  int killed;
  int round;
  int port_delay;
  longint unsigned next_abort;
  bit in_time;

  env.apb.write(REG_DMA_TIMEOUT, FILL_DMA_TIMEOUT);
  env.check_idle = 1'b0;
  for (int r = 2; r < NUM_RINGS; r++) env.setup_ring(r, 8, 8, 4);

  stuck = slot_job(128, 200);
  stuck.expected = env.model.record(stuck.cfg, 0, ST_AXI_ERR);
  stuck.expect_labels = 1'b0;
  never = new(longint'(stuck.cfg.data_addr), 16, REGION_SILENT);
  env.slave.add_region(never);
  env.submit(stuck, 0);
  while (watch.read_of(longint'(stuck.cfg.data_addr)) == 0 && !stuck.done &&
         watch.now < KILL_JOB_LIMIT) begin
    env.wait_cycles(1);
  end
  hk_tb_log::check(watch.read_of(longint'(stuck.cfg.data_addr)) != 0,
                   "ring 0's payload read was not seen");

  // every slot but the stuck job's, filled with jobs that are killed while queued
  remaining = JOB_SLOTS - 1;
  killed = 0;
  round = 0;
  while (remaining > 0 && round < FILL_ROUNDS_MAX) begin
    hk_tb_job jobs[$];
    int rings[$];
    int counts[$];
    string what;
    int queued;

    what = $sformatf("fill round %0d", round);
    for (int r = 1; r < NUM_RINGS - 1; r++) begin
      int count;
      count = env.rings[r].cap < env.rings[r].size - 1 ? env.rings[r].cap : env.rings[r].size - 1;
      if (count > remaining) count = remaining;
      if (count == 0) continue;
      rings.push_back(r);
      counts.push_back(count);
      remaining -= count;
      repeat (count) begin
        hk_tb_job job;
        job = killed_slot_job(128, 200);
        env.submit(job, r);
        jobs.push_back(job);
      end
    end

    // validation takes the descriptors one at a time
    limit = watch.now + KILL_JOB_LIMIT;
    queued = 0;
    while (queued < jobs.size() && watch.now < limit) begin
      env.wait_cycles(1);
      queued = 0;
      foreach (jobs[n]) queued += int'(jobs[n].fetched);
    end
    foreach (jobs[n]) begin
      hk_tb_log::check(jobs[n].fetched, $sformatf("%s: %s: not fetched", what, jobs[n].name()));
    end
    env.wait_cycles(POST_DELAY + 9 * jobs.size());

    // Each abort is placed so that its deciding read comes at least one register access after the
    // one before, and record polling waits until the last of them. Odd rounds abort the rings in
    // reverse order, so that ring 6 has the earliest release cycle there.
    foreach (env.rings[r]) env.rings[r].hold_cq = 1'b1;
    if (round % 2 == 1) begin
      rings.reverse();
      counts.reverse();
    end
    port_delay = watch.read_delay > 0 ? watch.read_delay : 3;
    @(negedge env.ctl.clk);
    next_abort = watch.now + longint'(port_delay);
    foreach (rings[i]) begin
      if (i > 0) begin
        next_abort = watch.abort_at[rings[i-1]] + longint'(port_delay);
        if (counts[i-1] > counts[i]) next_abort += longint'(counts[i-1] - counts[i]);
      end
      abort_at_cycle(watch, env.rings[rings[i]], next_abort, port_delay);
    end
    foreach (rings[i]) begin
      slots_released(watch, env.rings[rings[i]], counts[i], what, 1'b0,
                     RECOVERY_LIMIT + FILL_DMA_TIMEOUT - DMA_TIMEOUT_DEFAULT);
    end
    slots_follow(watch, rings, what);
    foreach (env.rings[r]) env.rings[r].hold_cq = 1'b0;
    env.wait_jobs(jobs, KILL_JOB_LIMIT, what);
    foreach (rings[i]) abort_reenable(env.rings[rings[i]], what);
    killed += jobs.size();
    round++;
  end
  hk_tb_log::note($sformatf(
                  "%0d encode jobs killed in %0d rounds, %0d cycles after the payload read",
                  killed,
                  round,
                  watch.now - watch.read_of(longint'(stuck.cfg.data_addr))
                  ));

  // The fetch is given the recovery time of the requirements.
  cfg = env.decode_cfg(KILL_K, engines(), 3, 0, 0.5);
  side = env.decode_job(cfg, env.esn0_for(cfg, 3.0));
  env.submit(side, NUM_RINGS - 1);
  limit = watch.now + RECOVERY_LIMIT;
  while (!side.fetch_issued && watch.now < limit) env.wait_cycles(1);
  in_time = side.fetch_issued;
  batch = {side};
  env.wait_jobs(batch, KILL_JOB_LIMIT, "ring 7's decode job");
  hk_tb_log::note($sformatf(
                  "%s: descriptor read %0d cycles after RING_TAIL was written",
                  side.name(),
                  longint'(watch.bench(watch.read_of(env.rings[NUM_RINGS - 1].base))) -
                      longint'(side.post_cycle)
                  ));
  hk_tb_log::check(in_time, $sformatf(
                   "%s: descriptor not read in %0d cycles after %0d killed encode jobs",
                   side.name(),
                   RECOVERY_LIMIT,
                   killed
                   ));
  hk_tb_log::check(!stuck.done, "bench: ring 0's payload read timed out before ring 7's job ended");

  // a lower limit applies to the outstanding read at once
  env.apb.write(REG_DMA_TIMEOUT, DMA_TIMEOUT_DEFAULT);
  limit = hk_tb_log::cycle;
  batch = {stuck};
  env.wait_jobs(batch, RECOVERY_LIMIT + 2000, "ring 0's job after the lowered limit");
  worst = -1;
  recovery_measure("payload read past a lowered time limit", limit, stuck, worst);
endtask

task hk_top_tests::enc_kill_slots();
  hk_enc_watch watch;
  env.power_up();
  watch = new(env);
  watch.start();
  enc_kill_queued(watch);
  enc_kill_fill(watch);
  env.finish();
endtask

// One pass of the take sweep. The encoder holds two encode jobs, the first with its last label
// held by the sink, so ring 1's next encode job is offered at the head of the queue while the
// encoder is busy, and a further one waits behind it. The sink takes the last label, which
// frees the encoder, and ring 1 is aborted the offset's cycles later, one run per offset. The two
// jobs in the encoder are ring 0's, or with own_ring set ring 1's, so that an abort before the
// last label empties the encoder. Ring 0's blocks must be whole with OK records, and ring 1's
// jobs must end with one record each and give up their slots within 200 cycles. A killed job
// sends no label, or the labels it presented and a closing beat.
task hk_top_tests::take_pass(hk_enc_watch watch, bit own_ring, bit fast_bus, int first, int last,
                             ref int port_delay, ref int release_lead, ref longint worst,
                             output bit hung);
  hk_tb_ring ring;
  bit covered[int];
  int total;
  int runs;
  int lead;

  ring = env.rings[1];
  total = last - first + 1;
  runs = 0;
  hung = 1'b0;
  lead = TAKE_RELEASE_LEAD > 8 - first ? TAKE_RELEASE_LEAD : 8 - first;
  if (fast_bus) begin
    env.slave_cfg.latency_min  = 1;
    env.slave_cfg.latency_max  = 1;
    env.slave_cfg.ar_ready_pct = 100;
    env.slave_cfg.aw_ready_pct = 100;
    env.slave_cfg.w_ready_pct  = 100;
    env.slave_cfg.r_valid_pct  = 100;
    env.slave_cfg.b_valid_pct  = 100;
  end

  while (covered.size() < total && runs < TAKE_TRIES * total && !hung) begin
    hk_tb_job sending;
    hk_tb_job encoded;
    hk_tb_job head;
    hk_tb_job behind;
    hk_tb_job batch[$];
    hk_tb_job killed[$];
    longint unsigned block_before;
    longint unsigned end_target;
    longint unsigned abort_target;
    longint unsigned aborted_at;
    longint unsigned taken;
    longint unsigned released;
    longint unsigned limit;
    int offset;
    int seen;
    string what;

    offset = first;
    while (covered.exists(offset)) offset++;

    sending = slot_job(128, TAKE_E);
    encoded = slot_job(128, TAKE_E);
    head = killed_slot_job(128, TAKE_E);
    behind = killed_slot_job(128, TAKE_E);
    env.sink.hold_at = sending.labels.size() - 1;
    env.submit(sending, own_ring ? 1 : 0);
    env.submit(encoded, own_ring ? 1 : 0);
    batch = {sending, encoded};
    limit = watch.now + KILL_JOB_LIMIT;
    while (!(sending.fetched && encoded.fetched) && watch.now < limit) env.wait_cycles(1);
    env.submit(head, 1);
    env.submit(behind, 1);

    // the last label waits, the second job has its payload and ring 1's jobs are queued
    while (!(env.sink.holding && env.lbl_vif.tvalid && env.lbl_vif.tlast &&
             watch.read_end.exists(longint'(encoded.cfg.data_addr)) && head.fetched &&
             behind.fetched && hk_tb_log::cycle >= head.fetch_cycle + TAKE_QUEUE_LEAD &&
             hk_tb_log::cycle >= behind.fetch_cycle + TAKE_QUEUE_LEAD) && watch.now < limit) begin
      env.wait_cycles(1);
    end
    if (watch.now >= limit) begin
      hk_tb_log::error($sformatf("run %0d: the last label or ring 1's jobs did not arrive", runs));
      hung = 1'b1;
      break;
    end
    if (watch.read_of(longint'(head.cfg.data_addr)) != 0) begin
      hk_tb_log::note($sformatf("run %0d: %s read its payload before the release", runs, head.name(
                      )));
    end

    // no record polling until the expectations are set
    foreach (env.rings[r]) env.rings[r].hold_cq = 1'b1;
    env.wait_cycles(8);
    block_before = watch.block_end;
    end_target = watch.now + longint'(lead);
    abort_target = longint'(longint'(end_target) + offset);
    fork
      begin
        @(negedge env.ctl.clk);
        while (watch.now + longint'(release_lead) < end_target) @(negedge env.ctl.clk);
        env.sink.holding = 1'b0;
      end
      abort_at_cycle(watch, ring, abort_target, port_delay);
    join
    limit = watch.now + 64;
    while (watch.block_end == block_before && watch.now < limit) @(negedge env.ctl.clk);
    released = 0;
    foreach (watch.block_ends[n]) begin
      if (released == 0 && watch.block_ends[n] > block_before) released = watch.block_ends[n];
    end
    if (released == 0) begin
      hk_tb_log::error($sformatf("run %0d: the held last label was not taken", runs));
      hung = 1'b1;
      break;
    end
    aborted_at = watch.abort_at[ring.index];
    seen = int'(longint'(aborted_at) - longint'(released));
    port_delay += int'(longint'(aborted_at) - longint'(abort_target));
    release_lead += int'(longint'(released) - longint'(end_target));
    if (port_delay < 1) port_delay = 1;
    if (release_lead < 1) release_lead = 1;
    what = $sformatf("run %0d: abort %0d cycles after the last label", runs, seen);

    // An abort before the last label is taken kills the job, whose block then gets a closing
    // beat. After it either record is taken here, because this sweep counts from the port watch
    // of the abort; top_meet_tlast checks the cycle of the end against the tlast handshake.
    killed = {head, behind};
    if (own_ring) begin
      encoded.expected = env.model.record(encoded.cfg, encoded.slot, ST_ABORTED);
      killed.push_back(encoded);
      if (seen < 0) begin
        sending.expected = env.model.record(sending.cfg, sending.slot, ST_ABORTED);
        killed.push_back(sending);
      end else sending.alternatives = {ST_ABORTED};
    end
    // an abort in the cycle of the tlast handshake kills the sending job too
    slots_released(watch, ring, killed.size() + int'(own_ring && seen == 0), what);
    foreach (env.rings[r]) env.rings[r].hold_cq = 1'b0;

    batch = {sending, encoded, head, behind};
    env.wait_jobs(batch, KILL_JOB_LIMIT, what);
    if (!env.all_done(batch)) begin
      hung = 1'b1;
      break;
    end
    foreach (killed[n]) recovery_measure(what, watch.bench(aborted_at), killed[n], worst);
    env.wait_cycles(TAKE_QUEUE_LEAD);
    for (int n = 0; n < 2; n++) begin
      hk_tb_job job;
      job = n == 0 ? sending : encoded;
      if (job.seen.status == ST_OK) begin
        hk_tb_log::check(job.labels_done && !job.labels_closed, $sformatf(
                         "%s: %s: OK block %s",
                         what,
                         job.name(),
                         job.labels_done ? "closed by a tuser beat" : "not sent"
                         ));
      end else if (job.labels_done) begin
        hk_tb_log::check(job.labels_closed, $sformatf(
                         "%s: %s: killed block without a closing beat", what, job.name()));
      end else if (env.sink.current.size() == 0) begin
        // a killed block that presented no label sends nothing
        foreach (env.sink.expected[k]) begin
          if (env.sink.expected[k] == job) begin
            env.sink.expected.delete(k);
            job.expect_labels = 1'b0;
            break;
          end
        end
      end
    end
    taken = watch.read_of(longint'(head.cfg.data_addr));
    hk_tb_log::note($sformatf(
                    "%s: statuses %0d and %0d, labels %0d (closed %0d) and %0d (closed %0d)",
                    what,
                    sending.seen.status,
                    encoded.seen.status,
                    sending.labels_seen.size(),
                    sending.labels_closed,
                    encoded.labels_seen.size(),
                    encoded.labels_closed
                    ));
    if (taken != 0) begin
      hk_tb_log::note($sformatf(
                      "%s: head job's payload read %0d cycles after the abort",
                      what,
                      longint'(taken) - longint'(aborted_at)
                      ));
    end
    abort_reenable(ring, what);

    if (seen >= first && seen <= last) covered[seen] = 1'b1;
    runs++;
  end

  hk_tb_log::check(covered.size() == total, $sformatf(
                   "aborts hit %0d of the %0d offsets in %0d runs", covered.size(), total, runs));
endtask

// A killed encode job at the head of the encoder queue against the encoder's take of it. The
// default bus runs first, then one that answers in one cycle.
task hk_top_tests::enc_kill_take();
  hk_enc_watch watch;
  int first;
  int last;
  int passes;
  int port_delay;
  int release_lead;
  longint worst;
  bit hung;

  if (!$value$plusargs("TAKE_FIRST=%d", first)) first = TAKE_FIRST;
  if (!$value$plusargs("TAKE_LAST=%d", last)) last = TAKE_LAST;
  if (!$value$plusargs("TAKE_PASSES=%d", passes)) passes = 'b1111;
  env.power_up();
  watch = new(env);
  watch.start();
  env.setup_ring(0, 8, 8);
  env.setup_ring(1, 8, 8);
  env.sink.ready_pct = 100;
  port_delay = 3;
  release_lead = 2;
  worst = -1;
  hung = 1'b0;
  for (int pass = 0; pass < 4 && !hung; pass++) begin
    if (passes[pass]) begin
      take_pass(watch, pass >= 2, pass % 2 == 1, first, last, port_delay, release_lead, worst, hung
                );
    end
  end

  // a second record of any job would arrive by now
  env.wait_cycles(SLOT_RELEASE_LIMIT);
  $display("RECOVERY enc_kill_take %0d", worst);
  env.finish();
endtask

// Ring 0 is aborted while it holds as many slots as its cap lets it: four jobs in the decoder (one
// decoding, two combined or loading, one whose burst waits for a soft buffer slot), two in the
// encoder (one with its last label held by the sink, one with its payload read), and at its cap of
// four, two encode jobs queued behind them and two decode jobs posted without a burst. Ring 1 has a
// decode job loaded behind the one decoding, a decode job whose burst follows ring 0's, and an
// encode job queued behind ring 0's. The last label stays held until the deciding RING_STATUS read,
// because a killed encode job is released at once. Every record of both rings comes from the model.
task hk_top_tests::abort_held_slots();
  hk_enc_watch watch;
  hk_tb_ring aborted;
  hk_job_cfg cfg;
  hk_tb_job decoding;
  hk_tb_job sending;
  hk_tb_job taken;
  hk_tb_job bound[$];
  hk_tb_job reserved[$];
  hk_tb_job killed[$];
  hk_tb_job running[$];
  hk_tb_job bursts[$];
  hk_tb_job everything[$];
  hk_tb_job encode_other;
  int rings[$];
  longint unsigned limit;
  longint unsigned aborted_at;
  longint worst;
  bit [31:0] value;
  bit ready;
  string what;

  env.power_up();
  watch = new(env);
  watch.start();
  env.setup_ring(0, 16, 16, CAP_MAX);
  env.setup_ring(1, 16, 16, CAP_MAX);
  aborted = env.rings[0];
  env.sink.ready_pct = 100;
  what = "abort with every slot held";

  // decode jobs of both rings, in burst order
  cfg = env.decode_cfg(HELD_LONG_K, engines(), 3, 0, 1.0 / 3.0);
  cfg.stop_crc = 0;
  cfg.max_half = HELD_LONG_HALVES;
  decoding = env.decode_job(cfg, env.esn0_for(cfg, 2.0));
  decoding.expected = env.model.record(cfg, 0, ST_ABORTED);
  decoding.auto_burst = 1'b0;
  env.submit(decoding, 0);
  killed.push_back(decoding);
  bursts.push_back(decoding);

  cfg = env.decode_cfg(HELD_SHORT_K, engines(), 3, 0, 1.0 / 3.0);
  running.push_back(env.decode_job(cfg, env.esn0_for(cfg, 2.0)));
  running[0].auto_burst = 1'b0;
  env.submit(running[0], 1);
  bursts.push_back(running[0]);

  for (int n = 0; n < 3; n++) begin
    hk_tb_job job;
    cfg = env.decode_cfg(HELD_SHORT_K, engines(), 3, 0, 1.0 / 3.0);
    cfg.stop_crc = 0;
    cfg.max_half = HELD_SHORT_HALVES;
    job = env.decode_job(cfg, env.esn0_for(cfg, 2.0));
    job.expected = env.model.record(cfg, 0, ST_ABORTED);
    job.auto_burst = 1'b0;
    env.submit(job, 0);
    bound.push_back(job);
    killed.push_back(job);
    bursts.push_back(job);
  end

  cfg = env.decode_cfg(HELD_SHORT_K, engines(), 3, 0, 1.0 / 3.0);
  running.push_back(env.decode_job(cfg, env.esn0_for(cfg, 2.0)));
  running[1].auto_burst = 1'b0;
  env.submit(running[1], 1);
  bursts.push_back(running[1]);

  // two encode jobs in the encoder, the first held at its last label, and two queued
  sending = slot_job(128, 200);
  sending.expected = env.model.record(sending.cfg, 0, ST_ABORTED);
  env.sink.hold_at = sending.labels.size() - 1;
  env.submit(sending, 0);
  killed.push_back(sending);
  taken = killed_slot_job(128, 200);
  env.submit(taken, 0);
  killed.push_back(taken);
  for (int n = 0; n < 2; n++) begin
    hk_tb_job job;
    job = killed_slot_job(128, 200);
    env.submit(job, 0);
    reserved.push_back(job);
    killed.push_back(job);
  end

  // two decode jobs posted without a burst, which the cap admits once the bursts above bind
  for (int n = 0; n < 2; n++) begin
    hk_tb_job job;
    cfg = env.decode_cfg(HELD_SHORT_K, engines(), 3, 0, 1.0 / 3.0);
    job = env.decode_job(cfg, env.esn0_for(cfg, 2.0));
    job.auto_burst = 1'b0;
    job.expected = env.model.record(cfg, 0, ST_ABORTED);
    env.submit(job, 0);
    reserved.push_back(job);
    killed.push_back(job);
  end

  // descriptor reads may answer out of order, so the bursts go in job order
  limit = watch.now + HELD_SETUP_LIMIT;
  foreach (bursts[n]) begin
    env.wait_fetched(bursts[n]);
    env.source.push(bursts[n].burst);
    bursts[n].burst_queued = 1'b1;
  end

  // ring 1's encode job is fetched behind ring 0's
  while (!reserved[1].fetched && watch.now < limit) env.wait_cycles(1);
  encode_other = slot_job(128, 200);
  env.submit(encode_other, 1);
  running.push_back(encode_other);

  // every ring 0 job in place, the long decode still running
  ready = 1'b0;
  while (!ready && watch.now < limit) begin
    env.wait_cycles(1);
    ready = decoding.burst.done && !decoding.done && env.sink.holding && env.lbl_vif.tvalid &&
        env.lbl_vif.tlast && watch.read_end.exists(longint'(taken.cfg.data_addr)) &&
        encode_other.fetched;
    foreach (bound[n]) ready &= bound[n].burst.header_cycle != 0;
    foreach (reserved[n]) begin
      ready &= reserved[n].fetched && hk_tb_log::cycle >= reserved[n].fetch_cycle + HELD_POST_LEAD;
    end
    foreach (killed[n]) ready &= !killed[n].done;
  end
  foreach (killed[n]) hk_tb_log::note($sformatf("%s: %s", killed[n].name(), job_stage(killed[n])));
  foreach (running[n]) hk_tb_log::note($sformatf("%s: %s", running[n].name(), job_stage(running[n])));
  hk_tb_log::check(ready, "bench: ring 0's jobs did not reach their places");
  if (!ready) begin
    env.finish();
    return;
  end

  // no record polling until the deciding read
  foreach (env.rings[r]) env.rings[r].hold_cq = 1'b1;
  env.wait_cycles(8);
  env.apb.read(aborted.reg_addr(RING_STATUS), value);
  hk_tb_log::check(value[14:8] == killed.size(), $sformatf(
                   "%s: ring 0 RING_STATUS reads %08h before the abort, JOBS %0d expected",
                   what,
                   value,
                   killed.size()
                   ));
  @(negedge env.ctl.clk);
  hk_tb_log::note($sformatf("%s: AXI open reads %0d writes %0d at the abort", what,
                            env.monitor.open_reads(), env.monitor.open_writes()));
  env.apb.write(aborted.reg_addr(RING_CTRL), 32'((aborted.cap << 8) | 2));
  @(negedge env.ctl.clk);
  aborted_at = watch.abort_at[aborted.index];
  foreach (bound[n]) env.model.invalidate(bound[n].cfg.proc);

  // the release verdict comes last, so that a late release does not hide the records
  slots_released(watch, aborted, killed.size(), what, 1'b0);
  rings.push_back(aborted.index);
  slots_follow(watch, rings, what, 1'b0);

  // the held label goes, followed by a closing beat
  env.sink.holding = 1'b0;
  foreach (env.rings[r]) env.rings[r].hold_cq = 1'b0;
  everything = {killed, running};
  env.wait_jobs(everything, HELD_JOB_LIMIT, what);
  worst = -1;
  foreach (killed[n]) recovery_measure(what, watch.bench(aborted_at), killed[n], worst);
  hk_tb_log::check(sending.labels_done && sending.labels_closed, $sformatf(
                   "%s: %s: held block %s",
                   what,
                   sending.name(),
                   sending.labels_done ? "without a closing beat" : "not sent"
                   ));
  foreach (running[n]) begin
    hk_tb_log::check(running[n].done && running[n].done_cycle > watch.bench(aborted_at),
                     $sformatf("%s: %s did not complete after the abort", what, running[n].name()));
  end
  abort_reenable(aborted, what);
  env.wait_source();
  $display("RECOVERY abort_held_slots %0d", worst);
  env.finish();
  slots_judge(watch);
endtask
