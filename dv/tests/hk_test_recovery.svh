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

// address ranges that fail or answer late
localparam longint unsigned FAIL_AREA = 64'h0066_0000_0000;
localparam longint unsigned SLOW_AREA = 64'h0055_0000_0000;
localparam longint unsigned FAIL_SIZE = 64'h0010_0000;

// Short decode jobs on one ring, two at a time, so that the ring is seen to
// go on while a job of another ring fails.
class hk_ring_feeder;

  hk_tb_env env;
  int ring;
  bit paused;
  bit stopped;
  int reserved_proc = -1;
  hk_tb_job jobs[$];

  function new(hk_tb_env env, int ring);
    this.env  = env;
    this.ring = ring;
  endfunction

  function int pending();
    int count;
    count = 0;
    foreach (jobs[i]) if (!jobs[i].done) count++;
    return count;
  endfunction

  function bit busy();
    return pending() != 0;
  endfunction

  function int done_after(longint unsigned cycle, int first = 0);
    int count;
    count = 0;
    for (int i = first; i < jobs.size(); i++) begin
      if (jobs[i].done && jobs[i].done_cycle > cycle) count++;
    end
    return count;
  endfunction

  task run();
    while (!stopped) begin
      hk_job_cfg cfg;
      hk_tb_job  job;
      if (paused || pending() >= 2) begin
        env.wait_cycles(16);
        continue;
      end
      cfg = env.decode_cfg(256, 1 << floor_log2(env.num_map < 8 ? env.num_map : 8), 3, 0, 0.5);
      do env.place(cfg); while (cfg.proc == reserved_proc);
      job = env.decode_job(cfg, env.esn0_for(cfg, 3.0), 1'b1);
      jobs.push_back(job);
      env.submit(job, ring);
    end
  endtask

endclass

// first error response to a read of one address range
class hk_read_error_watch;

  virtual hk_axi_bus_if vif;
  longint unsigned base;
  longint unsigned size;
  longint unsigned first_cycle;

  local longint unsigned addr_of[int];

  function new(virtual hk_axi_bus_if vif, longint unsigned base, longint unsigned size);
    this.vif  = vif;
    this.base = base;
    this.size = size;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) continue;
      if (vif.arvalid && vif.arready) addr_of[int'(vif.arid)] = longint'(vif.araddr);
      if (vif.rvalid && vif.rready && vif.rresp != RESP_OKAY && first_cycle == 0 && addr_of.exists(
              int'(vif.rid)
          )) begin
        longint unsigned addr;
        addr = addr_of[int'(vif.rid)];
        if (addr >= base && addr < base + size) first_cycle = hk_tb_log::cycle;
      end
    end
  endtask

endclass

// cycles from an event to the job's error record, against the recovery bound
function void hk_top_tests::recovery_measure(string what, longint unsigned event_cycle,
                                             hk_tb_job job, ref longint worst);
  longint cycles;
  if (event_cycle == 0 || !job.done) begin
    hk_tb_log::error($sformatf(
                     "%s: %s", what, event_cycle == 0 ? "the event was not seen" : "no record"));
    worst = longint'(RECOVERY_LIMIT) + 1;
    return;
  end
  if (first_event == 0 || event_cycle < first_event) first_event = event_cycle;
  cycles = longint'(job.done_cycle) - longint'(event_cycle);
  hk_tb_log::note($sformatf(
                  "%s: status %0d record %0d cycles after the event at %0d",
                  what,
                  job.seen.status,
                  cycles,
                  event_cycle
                  ));
  hk_tb_log::check(
      cycles <= RECOVERY_LIMIT, $sformatf(
      "%s: error record %0d cycles after the event, limit %0d", what, cycles, RECOVERY_LIMIT));
  if (cycles > worst) worst = cycles;
endfunction

// an encode job whose payload read fails, and a descriptor read that fails
task hk_top_tests::recover_read(region_kind_e kind, ref longint worst);
  hk_job_cfg cfg;
  hk_tb_job payload_job;
  hk_tb_job fetch_job;
  hk_tb_job batch[$];
  hk_axi_region payload_region;
  hk_axi_region desc_region;
  hk_read_error_watch payload_watch;
  hk_read_error_watch desc_watch;
  byte unsigned payload[$];
  longint unsigned desc_bytes;

  payload_region = new(FAIL_AREA, FAIL_SIZE, kind);
  env.slave.add_region(payload_region);
  desc_bytes  = longint'(DESC_BYTES * env.rings[2].size);
  desc_region = new(env.rings[2].base, desc_bytes, kind);
  env.slave.add_region(desc_region);
  payload_watch = new(env.bus, FAIL_AREA, FAIL_SIZE);
  desc_watch = new(env.bus, env.rings[2].base, desc_bytes);
  fork
    payload_watch.run();
    desc_watch.run();
  join_none

  cfg = env.decode_cfg(1024, 1, 3, 0, 1.0 / 3.0);
  cfg.job_type = JOB_ENCODE;
  env.place(cfg);
  cfg.data_addr = longint'(FAIL_AREA + 64'(16 * $urandom_range(255)));
  repeat ((cfg.k - cfg.filler) / 8) payload.push_back(8'($urandom));
  payload_job = env.encode_job(cfg, payload);
  payload_job.expected = env.model.record(cfg, 0, ST_AXI_ERR);
  payload_job.expect_labels = 1'b0;
  env.submit(payload_job, 0);
  batch.push_back(payload_job);

  // a descriptor that cannot be read gives a record with tag 0
  cfg = env.decode_cfg(256, 1, 3, 0, 0.5);
  env.place(cfg);
  fetch_job = new(cfg);
  fetch_job.expected.status = ST_FETCH_ERR;
  env.submit(fetch_job, 2);
  batch.push_back(fetch_job);

  env.wait_jobs(batch, 40000, "jobs with failing reads");
  hk_tb_log::check(fetch_job.fetch_failed, "the descriptor read had no error response");
  recovery_measure("payload read", payload_watch.first_cycle, payload_job, worst);
  recovery_measure("descriptor read", desc_watch.first_cycle, fetch_job, worst);
  env.slave.regions.delete();
endtask

// the block's output goes to a region that never answers
task hk_top_tests::recover_write_timeout(ref longint worst);
  hk_job_cfg cfg;
  hk_tb_job stuck;
  hk_tb_job batch[$];
  hk_axi_region never;
  bit [31:0] limit;

  env.monitor.live_limits = 1'b0;
  env.check_idle = 1'b0;
  never = new(env.SILENT_AREA, 64'h10_0000, REGION_SILENT);
  env.slave.add_region(never);
  env.apb.read(REG_DMA_TIMEOUT, limit);

  cfg = env.decode_cfg(1024, engines(), 3, 0, 1.0 / 3.0);
  env.place(cfg);
  cfg.data_addr = longint'(env.SILENT_AREA + 64'(16 * $urandom_range(255)));
  stuck = env.decode_job(cfg, env.esn0_for(cfg, 3.0), 1'b1);
  stuck.expected = env.model.record(cfg, 0, ST_AXI_ERR);
  env.submit(stuck, 0);
  batch.push_back(stuck);
  env.wait_jobs(batch, 100000, "job writing to a silent region");

  hk_tb_log::check(stuck.window.writes > 0, "no write reached the silent region");
  recovery_measure("output write time-out", stuck.window.first_write_cycle + longint'(limit[15:0]),
                   stuck, worst);
endtask

// A double-bit error is written with the job's first soft buffer word, which
// can be read no earlier than the cycle after the header, or with its first
// extrinsic word, which waits for the end of the burst.
task hk_top_tests::recover_ecc(int mem, hk_ring_feeder feeder, ref longint worst);
  hk_job_cfg cfg;
  hk_tb_job job;
  hk_tb_job batch[$];
  bit payload[$];
  longint unsigned event_cycle;

  wait_quiet(feeder);
  cfg = ecc_cfg(64);
  env.place(cfg);
  random_payload(cfg, payload);
  job = coded_job(cfg, payload, 2.0);
  job.expected = env.model.record(cfg, 0, ST_ECC_ERR);
  if (mem == ECC_MEM_SOFT_BUFFER) env.model.invalidate(cfg.proc);
  else env.model.image_held[cfg.proc] = 1;

  arm_ecc(mem, 1'b1);
  env.submit(job, 0);
  batch.push_back(job);
  while (job.burst.header_cycle == 0 && !job.done) env.wait_cycles(1);
  feeder.paused = 1'b0;
  env.wait_jobs(batch, 40000, "job with a double-bit error");

  event_cycle = mem == ECC_MEM_SOFT_BUFFER ? job.burst.header_cycle + 1 : job.burst.end_cycle;
  recovery_measure($sformatf("double-bit error in the %s", ecc_mem_name(mem)), event_cycle, job,
                   worst);
endtask

// posting and expiry, in cycles after the last beat of the descriptor read
// and after posting plus POST_TIMEOUT·POST_GRANULE
localparam int POST_DELAY = 17;
localparam int POST_GRANULE = 1024;
localparam int EXPIRY_FIRST = 1;
localparam int EXPIRY_LAST = 64;
localparam int LOOKUP_DELAY = 2;

// headers accepted up to BIND_LAST after the limit always bind, and from
// DROP_FIRST on never do
localparam int BIND_LAST = EXPIRY_FIRST - LOOKUP_DELAY;
localparam int DROP_FIRST = EXPIRY_LAST - LOOKUP_DELAY + 1;

// a short limit, so that the expiring jobs of several rings meet
localparam int BURST_POST_TIMEOUT = 2;

// One process counts the cycles of descriptor reads and headers, so that the
// two compare exactly. Cycles are given in the bench's count.
class hk_post_watch;

  hk_tb_env env;
  longint unsigned offset;
  longint unsigned now;
  longint unsigned read_end[longint unsigned];
  longint unsigned header_cycle[int];

  local longint unsigned addr_of[int];
  local bit in_burst;

  function new(hk_tb_env env);
    this.env = env;
  endfunction

  // the count is read between clock edges, where it has settled
  task start();
    @(negedge env.ctl.clk);
    offset = hk_tb_log::cycle;
    now = 0;
    fork
      run();
    join_none
  endtask

  function longint unsigned bench_now();
    return offset + now;
  endfunction

  local task run();
    forever begin
      @(posedge env.bus.clk);
      now++;
      if (!env.bus.rst_n) begin
        in_burst = 1'b0;
        continue;
      end
      if (env.bus.arvalid && env.bus.arready) begin
        addr_of[int'(env.bus.arid)] = longint'(env.bus.araddr);
      end
      if (env.bus.rvalid && env.bus.rready && env.bus.rlast && addr_of.exists(
              int'(env.bus.rid)
          )) begin
        read_end[addr_of[int'(env.bus.rid)]] = bench_now();
      end
      if (env.sym_vif.tvalid && env.sym_vif.tready) begin
        if (!in_burst) header_cycle[int'(env.sym_vif.tdata[15:0])] = bench_now();
        in_burst = !env.sym_vif.tlast;
      end
    end
  endtask

  // Posting as it is when no other descriptor is being validated, and the
  // earliest posting otherwise. Entries are reused, so this is read soon
  // after the fetch.
  function longint unsigned posted(hk_tb_job job);
    longint unsigned addr;
    addr = env.rings[job.ring].base + longint'(DESC_BYTES * job.slot);
    if (!job.fetched || !read_end.exists(addr)) return 0;
    return read_end[addr] + longint'(POST_DELAY);
  endfunction

endclass

// Presents a burst so that its header is accepted in the given cycle, which
// needs an idle symbol source and a block that takes the header at once.
task hk_top_tests::header_at(hk_post_watch watch, hk_tb_burst burst, longint unsigned cycle);
  @(negedge env.ctl.clk);
  while (watch.bench_now() + 1 < cycle) @(negedge env.ctl.clk);
  hk_tb_log::check(env.source.idle() && watch.bench_now() + 1 == cycle, $sformatf(
                   "header of tag %04h cannot be placed in cycle %0d", burst.tag, cycle));
  env.source.send(burst, 1'b1);
  hk_tb_log::check(watch.header_cycle.exists(burst.tag) && watch.header_cycle[burst.tag] == cycle,
                   $sformatf(
                   "header of tag %04h aimed at cycle %0d was accepted in cycle %0d",
                   burst.tag,
                   cycle,
                   watch.header_cycle.exists(
                       burst.tag
                   ) ? watch.header_cycle[burst.tag] : 0
                   ));
endtask

// A NO_BURST record cannot be written before the earliest expiry, and it
// must follow posting plus the limit within the recovery bound.
function void hk_top_tests::expiry_measure(string what, hk_tb_job job, longint unsigned limit,
                                           ref longint worst, ref longint earliest_seen);
  longint after_limit;
  if (limit != 0 && job.done) begin
    after_limit = longint'(job.done_cycle) - longint'(limit);
    hk_tb_log::check(after_limit >= EXPIRY_FIRST, $sformatf(
                     "%s: NO_BURST record %0d cycles after the limit, before the earliest expiry",
                     what,
                     after_limit
                     ));
    if (after_limit < earliest_seen) earliest_seen = after_limit;
  end
  recovery_measure(what, limit, job, worst);
endfunction

// a burst with the tag of a job that has expired, which must be dropped; the
// tag is kept from later jobs
function hk_tb_burst hk_top_tests::own_tag_burst(hk_tb_job job);
  env.stray_tags[job.cfg.tag&'hffff] = 1'b1;
  return env.stray_burst(job.cfg.tag & 'hffff, int'($urandom_range(24, 1)));
endfunction

// A burst with a wrong tag is dropped, and the job it was meant for ends
// with NO_BURST when its posting limit expires. The limit is counted from the
// earliest posting, because the other ring's descriptors may delay it. Then,
// with the other ring quiet, headers are placed on both edges of the expiry
// window, and a limit is lowered under a posted job.
task hk_top_tests::recover_tag_mismatch(hk_ring_feeder feeder, ref longint worst);
  hk_post_watch watch;
  hk_job_cfg cfg;
  hk_tb_job batch[$];
  hk_tb_job lowered;
  hk_tb_job binds;
  hk_tb_job dropped;
  hk_tb_burst probe;
  longint unsigned limit[$];
  longint unsigned written;
  longint earliest_seen;
  int stray_tag;

  watch = new(env);
  watch.start();
  env.apb.write(REG_POST_TIMEOUT, 32'h1);
  for (int n = 0; n < 6; n++) begin
    hk_tb_job job;
    cfg = env.decode_cfg(256, 1, 3, 0, 0.5);
    job = env.decode_job(cfg, env.esn0_for(cfg, 3.0));
    job.auto_burst = 1'b0;
    job.expected = env.model.record(cfg, 0, ST_NO_BURST);
    env.submit(job, 0);
    batch.push_back(job);
    env.wait_fetched(job);
    limit.push_back(watch.posted(job) + longint'(POST_GRANULE));
    stray_tag = (cfg.tag ^ 'h8000) & 'hffff;
    while (env.tag_in_use(stray_tag)) stray_tag = (stray_tag + 1) & 'hffff;
    env.send_stray(env.stray_burst(stray_tag, 16));
    env.wait_cycles(int'($urandom_range(700, 100)));
  end
  env.wait_jobs(batch, 20000, "jobs whose bursts carried another tag");
  earliest_seen = longint'(RECOVERY_LIMIT);
  foreach (batch[n]) begin
    expiry_measure($sformatf("posting limit of job %0d", n), batch[n], limit[n], worst,
                   earliest_seen);
    env.send_stray(own_tag_burst(batch[n]));
  end
  $display("EXPIRY tag_mismatch record after posting plus the limit: %0d to %0d cycles",
           earliest_seen, worst);

  // a header on the last cycle that must bind
  wait_quiet(feeder);
  cfg = env.decode_cfg(256, 1, 3, 0, 0.5);
  binds = env.decode_job(cfg, env.esn0_for(cfg, 3.0));
  binds.auto_burst = 1'b0;
  env.submit(binds, 0);
  env.wait_fetched(binds);
  header_at(watch, binds.burst, watch.posted(binds) + longint'(POST_GRANULE + BIND_LAST));

  // a header on the first cycle that must be dropped
  cfg = env.decode_cfg(256, 1, 3, 0, 0.5);
  env.place(cfg);
  dropped = env.early_job(cfg, ST_NO_BURST);
  env.submit(dropped, 0);
  env.wait_fetched(dropped);
  limit.delete();
  limit.push_back(watch.posted(dropped) + longint'(POST_GRANULE));
  probe = own_tag_burst(dropped);
  env.dropped_expected++;
  header_at(watch, probe, limit[0] + longint'(DROP_FIRST));
  batch.delete();
  batch.push_back(binds);
  batch.push_back(dropped);
  env.wait_jobs(batch, 20000, "jobs with headers at the expiry window");
  expiry_measure("header after the expiry window", dropped, limit[0], worst, earliest_seen);

  // A lowered limit that has already passed expires within EXPIRY_LAST cycles
  // of the write. The header allows one cycle for where the write is counted.
  env.apb.write(REG_POST_TIMEOUT, 32'h4);
  cfg = env.decode_cfg(256, 1, 3, 0, 0.5);
  env.place(cfg);
  lowered = env.early_job(cfg, ST_NO_BURST);
  env.submit(lowered, 0);
  env.wait_fetched(lowered);
  env.wait_cycles(POST_GRANULE + 500 - env.post_margin);
  env.apb.write(REG_POST_TIMEOUT, 32'h1);
  written = hk_tb_log::cycle;
  probe   = own_tag_burst(lowered);
  env.dropped_expected++;
  header_at(watch, probe, written + longint'(EXPIRY_LAST - LOOKUP_DELAY + 2));
  batch.delete();
  batch.push_back(lowered);
  env.wait_jobs(batch, 20000, "job under a lowered limit");
  recovery_measure("limit lowered under a posted job", written, lowered, worst);

  feeder.paused = 1'b0;
  env.apb.write(REG_POST_TIMEOUT, 32'(POST_TIMEOUT_DEFAULT));
endtask

// Rings 1 to 7 fill their posting caps with jobs whose bursts never come, so
// that 28 jobs expire close together and their records queue for the one
// completion writer, while ring 0 decodes. One more job per ring waits for
// room under the cap and expires later. The descriptors are read back to
// back, so the limits are counted from the earliest posting.
task hk_top_tests::expiry_burst();
  hk_post_watch watch;
  hk_ring_feeder feeder;
  hk_tb_job batch[$];
  hk_tb_job extra[NUM_RINGS];
  longint unsigned limit[int];
  longint worst;
  longint earliest_seen;
  longint unsigned first_limit;
  longint unsigned last_limit;
  longint unsigned first_record[NUM_RINGS];
  int post_timeout;
  int completed;
  int waited;

  post_timeout = BURST_POST_TIMEOUT;
  env.power_up();
  watch = new(env);
  watch.start();
  env.apb.write(REG_POST_TIMEOUT, 32'(post_timeout));
  env.setup_ring(0, 16, 16);
  for (int r = 1; r < NUM_RINGS; r++) env.setup_ring(r, 8, 8);
  feeder = new(env, 0);
  fork
    feeder.run();
  join_none
  while (feeder.jobs.size() < 2) env.wait_cycles(16);

  for (int r = 1; r < NUM_RINGS; r++) begin
    for (int n = 0; n <= env.rings[r].cap; n++) begin
      hk_job_cfg cfg;
      hk_tb_job  job;
      cfg = env.decode_cfg(256, 1, 3, 0, 0.5);
      env.place(cfg);
      job = env.early_job(cfg, ST_NO_BURST);
      env.submit(job, r);
      if (n < env.rings[r].cap) batch.push_back(job);
      else extra[r] = job;
    end
  end
  foreach (batch[n]) env.wait_fetched(batch[n]);

  // every ring holds its cap and fetches no further
  for (int r = 1; r < NUM_RINGS; r++) begin
    bit [31:0] value;
    env.apb.read(env.rings[r].reg_addr(RING_STATUS), value);
    hk_tb_log::check(int'(value[14:8]) == env.rings[r].cap && !extra[r].fetch_issued, $sformatf(
                     "ring %0d: JOBS %0d at a cap of %0d, next descriptor %s",
                     r,
                     value[14:8],
                     env.rings[r].cap,
                     extra[r].fetch_issued ? "read" : "not read"
                     ));
  end

  first_limit = 0;
  last_limit  = 0;
  foreach (batch[n]) begin
    limit[batch[n].id] = watch.posted(batch[n]) + longint'(post_timeout * POST_GRANULE);
    if (first_limit == 0 || limit[batch[n].id] < first_limit) first_limit = limit[batch[n].id];
    if (limit[batch[n].id] > last_limit) last_limit = limit[batch[n].id];
  end
  hk_tb_log::note(
      $sformatf("%0d jobs posted, limits from %0d to %0d", batch.size(), first_limit, last_limit));

  // bursts of unknown tags while the jobs wait
  for (int n = 0; n < 3; n++) begin
    env.send_stray(env.stray_burst(env.new_stray_tag(), int'($urandom_range(40, 1))));
    env.wait_cycles(int'($urandom_range(400, 100)));
  end

  for (int r = 1; r < NUM_RINGS; r++) begin
    env.wait_fetched(extra[r], 4 * post_timeout * POST_GRANULE);
    limit[extra[r].id] = watch.posted(extra[r]) + longint'(post_timeout * POST_GRANULE);
    batch.push_back(extra[r]);
  end
  env.wait_jobs(batch, 4 * post_timeout * POST_GRANULE, "jobs whose bursts never came");

  worst = -1;
  earliest_seen = longint'(RECOVERY_LIMIT);
  first_event = 0;
  foreach (first_record[r]) first_record[r] = 0;
  foreach (batch[n]) begin
    hk_tb_job job;
    job = batch[n];
    expiry_measure(job.name(), job, limit[job.id], worst, earliest_seen);
    env.send_stray(own_tag_burst(job));
    if (job.done && job != extra[job.ring] &&
        (first_record[job.ring] == 0 || job.done_cycle < first_record[job.ring])) begin
      first_record[job.ring] = job.done_cycle;
    end
  end

  // the job over the cap is read only once an earlier record is written
  for (int r = 1; r < NUM_RINGS; r++) begin
    longint unsigned read_at;
    read_at = watch.posted(extra[r]) - longint'(POST_DELAY);
    hk_tb_log::check(
        extra[r].fetched && first_record[r] != 0 && read_at > first_record[r], $sformatf(
        "ring %0d: job over the cap read at %0d, first record at %0d", r, read_at, first_record[r]
        ));
  end
  $display("EXPIRY expiry_burst record after posting plus the limit: %0d to %0d cycles",
           earliest_seen, worst);
  $display("RECOVERY expiry_burst %0d", worst);

  // ring 0 decoded through the expiries
  completed = feeder.done_after(first_limit);
  waited = 0;
  while (feeder.done_after(
      last_limit
  ) == 0 && waited < 50000) begin
    env.wait_cycles(16);
    waited += 16;
  end
  hk_tb_log::check(feeder.done_after(last_limit) > 0, "ring 0 completed no job after the expiries");
  hk_tb_log::note(
      $sformatf(
      "ring 0: %0d jobs, %0d completed after the first limit", feeder.jobs.size(), completed));
  feeder.stopped = 1'b1;
  wait_quiet(feeder);
  env.apb.write(REG_POST_TIMEOUT, 32'(POST_TIMEOUT_DEFAULT));
  env.finish();
endtask

function string hk_top_tests::job_stage(hk_tb_job job);
  if (job.done) return "ended";
  if (!job.fetch_issued) return "waiting for fetch";
  if (!job.fetched) return "being fetched";
  if (!job.is_decode())
    return job.labels_seen.size() > 0 || env.sink.current.size() > 0 ?
      "sending labels" : "encoding";
  if (job.window != null && job.window.writes > 0) return "writing output";
  if (job.burst.header_cycle == 0) return "posted";
  if (!job.burst.done) return "burst arriving";
  return "burst received";
endfunction

// Ring 0 is aborted with a job in every stage it has: being fetched, posted,
// burst arriving, loaded, decoding, writing its block, and an encode job
// sending labels. The first job decodes long and then writes its block into
// a region that answers late, which holds the moment open: the second job,
// loaded meanwhile, is decoding then, the third is loading, and the burst of
// the fourth is let go at that point.
task hk_top_tests::recover_abort(ref longint worst);
  hk_job_cfg cfg;
  hk_tb_job jobs[$];
  hk_tb_job fetching;
  hk_tb_job output_job;
  hk_tb_job arriving;
  hk_tb_job encode;
  hk_cpl_rec ok_expected[$];
  bit writing[$];
  int index;
  hk_axi_region slow_desc;
  hk_axi_region slow_data;
  hk_tb_ring ring;
  byte unsigned payload[$];
  longint unsigned abort_cycle;
  bit [31:0] tail;
  bit [31:0] value;
  int waited;
  int sizes[4] = '{2048, 512, 512, 1024};
  int halves[4] = '{24, 24, 6, 6};

  ring = env.rings[0];
  slow_desc = new(ring.base, longint'(DESC_BYTES * ring.size), REGION_LATE, 300, 500);
  env.slave.add_region(slow_desc);
  slow_data = new(SLOW_AREA, FAIL_SIZE, REGION_LATE, 600, 700);
  env.slave.add_region(slow_data);
  env.sink.ready_pct = 10;
  ring.hold_cq = 1'b1;

  foreach (sizes[n]) begin
    hk_tb_job job;
    cfg = env.decode_cfg(sizes[n], engines(), 3, 0, 1.0 / 3.0);
    cfg.stop_crc = 0;
    cfg.max_half = halves[n];
    env.place(cfg);
    if (n == 0) cfg.data_addr = longint'(SLOW_AREA + 64'(16 * $urandom_range(255)));
    job = env.decode_job(cfg, env.esn0_for(cfg, 2.0), 1'b1);
    jobs.push_back(job);
  end
  output_job = jobs[0];
  arriving   = jobs[3];
  foreach (jobs[n]) jobs[n].auto_burst = 1'b0;

  cfg = env.decode_cfg(1024, 1, 3, 0, 1.0 / 3.0);
  cfg.job_type = JOB_ENCODE;
  env.place(cfg);
  repeat ((cfg.k - cfg.filler) / 8) payload.push_back(8'($urandom));
  encode = env.encode_job(cfg, payload);
  jobs.push_back(encode);

  cfg = env.decode_cfg(256, 1, 3, 0, 0.5);
  jobs.push_back(env.decode_job(cfg, env.esn0_for(cfg, 2.0)));
  jobs[jobs.size()-1].auto_burst = 1'b0;

  foreach (jobs[n]) begin
    ok_expected.push_back(jobs[n].expected);
    env.submit(jobs[n], 0);
  end

  // descriptor reads may answer out of order, so the bursts go in job order
  for (int n = 0; n < 3; n++) env.wait_fetched(jobs[n]);
  for (int n = 0; n < 3; n++) env.source.push(jobs[n].burst);

  // the block of the first job is being written, then one more descriptor is fetched
  waited = 0;
  while (!(output_job.window.writes > 0 || output_job.done) && waited < 100000) begin
    env.wait_cycles(1);
    waited++;
  end
  env.source.push(arriving.burst);
  cfg = env.decode_cfg(256, 1, 3, 0, 0.5);
  fetching = env.decode_job(cfg, env.esn0_for(cfg, 2.0));
  fetching.auto_burst = 1'b0;
  ok_expected.push_back(fetching.expected);
  env.submit(fetching, 0);
  jobs.push_back(fetching);
  waited = 0;
  while (!(fetching.fetch_issued && arriving.burst.symbols_sent >= 64) && waited < 500) begin
    env.wait_cycles(1);
    waited++;
  end

  foreach (jobs[n]) begin
    hk_tb_log::note($sformatf("%s: %s", jobs[n].name(), job_stage(jobs[n])));
    writing.push_back(jobs[n].window != null && jobs[n].window.writes > 0);
  end
  env.apb.write(ring.reg_addr(RING_CTRL), 32'((ring.cap << 8) | 2));
  abort_cycle = hk_tb_log::cycle;
  foreach (jobs[n]) begin
    for (int i = 0; i < env.waiting.size(); i++) begin
      if (env.waiting[i] == jobs[n]) begin
        env.waiting.delete(i);
        break;
      end
    end
  end

  // every record of the ring is in the queue before software looks
  waited = 0;
  do begin
    env.wait_cycles(32);
    waited += 32;
    env.apb.read(ring.reg_addr(RING_CQ_TAIL), tail);
  end while ((int'(tail[15:0]) - ring.cq_head + ring.cq_size) % ring.cq_size < jobs.size() &&
             waited < 20000);

  // A job that was writing its block may have ended and keep OK, and a job
  // killed while its descriptor was read may give tag 0. Anything else ends
  // ABORTED.
  for (
      int entry = ring.cq_head; entry != int'(tail[15:0]); entry = (entry + 1) % ring.cq_size
  ) begin
    byte_q bytes;
    hk_cpl_rec rec;
    hk_tb_job job;
    longint unsigned addr;
    addr = ring.cq_base + longint'(CPL_BYTES * entry);
    for (int b = 0; b < CPL_BYTES; b++) bytes.push_back(env.mem.read_byte(addr + longint'(b)));
    rec = new();
    rec.parse_bytes(bytes);
    if (!ring.slots.exists(rec.ring_slot)) continue;
    job   = ring.slots[rec.ring_slot];
    index = -1;
    foreach (jobs[n]) if (jobs[n] == job) index = n;
    if (rec.status == ST_OK && index >= 0 && writing[index]) begin
      job.expected = ok_expected[index];
    end else begin
      job.expected = env.model.record(job.cfg, job.slot, ST_ABORTED);
      if (job == fetching && rec.tag == 0) begin
        job.expected.tag = 0;
        hk_tb_log::note($sformatf("%s: killed while being fetched, record with tag 0", job.name()));
      end
    end
    if (job.is_decode() && job.burst.header_cycle != 0 && rec.status != ST_OK) begin
      env.model.invalidate(job.cfg.proc);
    end
  end
  ring.hold_cq = 1'b0;
  env.wait_jobs(jobs, 20000, "jobs of the aborted ring");

  foreach (jobs[n]) begin
    if (jobs[n].done && jobs[n].done_cycle > abort_cycle) begin
      recovery_measure($sformatf("abort, %s", jobs[n].name()), abort_cycle, jobs[n], worst);
    end
  end

  // a killed encode job that presented no label sends nothing
  if (env.sink.expected.size() > 0 && env.sink.expected[0] == encode &&
      env.sink.current.size() == 0) begin
    env.wait_cycles(100);
    if (env.sink.expected.size() > 0 && env.sink.expected[0] == encode &&
        env.sink.current.size() == 0) begin
      void'(env.sink.expected.pop_front());
    end
  end

  // a burst whose header comes after the abort matches no job
  env.wait_source();
  foreach (jobs[n]) begin
    if (jobs[n].is_decode() && jobs[n].burst.header_cycle > abort_cycle) env.dropped_expected++;
  end

  env.apb.read(ring.reg_addr(RING_STATUS), value);
  hk_tb_log::check(value[0] == 1'b1, $sformatf(
                   "ring 0 RING_STATUS reads %08h after the abort", value));
  env.apb.write(ring.reg_addr(RING_STATUS), 32'h1);
  env.sink.ready_pct = 100;
  env.slave.regions.delete();
endtask

// Target 3, one event per test: the error record within RECOVERY_LIMIT
// cycles, while ring 1 keeps completing short jobs.
task hk_top_tests::recover(string event_name);
  hk_ring_feeder feeder;
  longint worst;
  int waited;

  env.power_up();
  env.setup_ring(0, 16, 16);
  env.setup_ring(1, 16, 16);
  env.setup_ring(2, 8, 8);
  feeder = new(env, 1);
  fork
    feeder.run();
  join_none
  while (feeder.jobs.size() < 2) env.wait_cycles(16);
  env.wait_cycles(500);

  worst = -1;
  first_event = 0;
  case (event_name)
    "read_slverr": recover_read(REGION_SLVERR, worst);
    "read_decerr": recover_read(REGION_DECERR, worst);
    "write_timeout": recover_write_timeout(worst);
    "ecc_sb": recover_ecc(ECC_MEM_SOFT_BUFFER, feeder, worst);
    "ecc_ext": begin
      recover_ecc(ECC_MEM_EXTRINSIC_A, feeder, worst);
      recover_ecc(ECC_MEM_EXTRINSIC_B, feeder, worst);
    end
    "tag_mismatch": recover_tag_mismatch(feeder, worst);
    "abort": recover_abort(worst);
    default: $fatal(1, "no recovery event named %s", event_name);
  endcase
  $display("RECOVERY %s %0d", event_name, worst);

  // the other ring completes jobs after the failure, without a reset
  waited = 0;
  while (feeder.done_after(
      first_event
  ) == 0 && waited < 50000) begin
    env.wait_cycles(16);
    waited += 16;
  end
  hk_tb_log::check(first_event != 0 && feeder.done_after(first_event) > 0, $sformatf(
                   "ring %0d completed no job after the %s", feeder.ring, event_name));
  hk_tb_log::note($sformatf(
                  "ring %0d: %0d jobs completed after the first event",
                  feeder.ring,
                  feeder.done_after(
                      first_event
                  )
                  ));
  feeder.stopped = 1'b1;
  wait_quiet(feeder);
  env.finish();
endtask
