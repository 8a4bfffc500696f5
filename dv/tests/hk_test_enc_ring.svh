// encode jobs of one ring against a killed or failed payload read of another
localparam int ENC_RING_K = 1024;
localparam int ENC_RING_E = 2048;
localparam int ENC_RING_DMA_TIMEOUT = 20000;

// the killed read answers this many cycles after its address, unless +LATE says otherwise
localparam int ENC_RING_LATE = 3000;

localparam int ENC_RING_ABORT_AFTER = 50;
localparam int ENC_RING_POST_AFTER = 10;
localparam int ENC_RING_SECOND_LATE = 300;
localparam int ENC_RING_BUS_LATENCY = 4;
localparam int ENC_RING_JOB_LIMIT = 20000;

// a killed job releases every resource within this many cycles
localparam int ENC_RING_RELEASE = 200;

// Bus, register port and records of rings 0 and 1, sampled in one process so
// that the cycles below compare exactly.
class hk_ring_watch;

  hk_tb_env env;
  longint unsigned now;

  // reads by start address: address handshake, first and last R beat, first error beat
  longint unsigned read_at[longint unsigned];
  longint unsigned read_first[longint unsigned];
  longint unsigned read_end[longint unsigned];
  longint unsigned error_at[longint unsigned];

  // per ring: RING_TAIL writes, ABORT writes and record addresses as first presented
  longint unsigned tail_at[NUM_RINGS];
  longint unsigned abort_at[NUM_RINGS];
  longint unsigned records[NUM_RINGS][$];

  local longint unsigned addr_of[int];
  local bit aw_held;

  function new(hk_tb_env env);
    this.env = env;
  endfunction

  task start();
    fork
      run();
    join_none
  endtask

  local task run();
    forever begin
      @(posedge env.ctl.clk);
      now++;
      if (!env.ctl.rst_n) begin
        aw_held = 1'b0;
        continue;
      end
      sample ();
    end
  endtask

  local function int ring_of_record(longint unsigned addr);
    foreach (env.rings[r]) begin
      if (env.rings[r].configured && addr >= env.rings[r].cq_base &&
          addr < env.rings[r].cq_base + longint'(CPL_BYTES * env.rings[r].cq_size)) begin
        return r;
      end
    end
    return -1;
  endfunction

  local function void sample ();
    virtual hk_axi_bus_if bus;
    virtual hk_tb_apb_if  apb;
    bus = env.bus;
    apb = env.apb_vif;

    if (bus.awvalid && !aw_held) begin
      int ring;
      ring = ring_of_record(longint'(bus.awaddr));
      if (ring >= 0) records[ring].push_back(now);
    end
    aw_held = bus.awvalid && !bus.awready;

    if (bus.arvalid && bus.arready) begin
      addr_of[int'(bus.arid)] = longint'(bus.araddr);
      if (!read_at.exists(longint'(bus.araddr))) read_at[longint'(bus.araddr)] = now;
    end
    if (bus.rvalid && bus.rready && addr_of.exists(int'(bus.rid))) begin
      longint unsigned addr;
      addr = addr_of[int'(bus.rid)];
      if (!read_first.exists(addr)) read_first[addr] = now;
      if (bus.rresp != RESP_OKAY && !error_at.exists(addr)) error_at[addr] = now;
      if (bus.rlast && !read_end.exists(addr)) read_end[addr] = now;
    end

    if (apb.psel && apb.penable && apb.pready && apb.pwrite) begin
      int addr;
      int ring;
      int offset;
      addr = int'(apb.paddr);
      if (addr >= int'(RING_REGS_BASE) &&
          addr < int'(RING_REGS_BASE) + NUM_RINGS * RING_REGS_STRIDE) begin
        ring   = (addr - int'(RING_REGS_BASE)) / RING_REGS_STRIDE;
        offset = (addr - int'(RING_REGS_BASE)) % RING_REGS_STRIDE;
        if (offset == RING_TAIL) tail_at[ring] = now;
        if (offset == RING_CTRL && apb.pwdata[1]) abort_at[ring] = now;
      end
    end
  endfunction

  // the first record address of the ring at or after the cycle, 0 if none
  function longint unsigned record_after(int ring, longint unsigned cycle);
    foreach (records[ring][n]) if (records[ring][n] >= cycle) return records[ring][n];
    return 0;
  endfunction

  function longint unsigned ended(longint unsigned addr);
    return read_end.exists(addr) ? read_end[addr] : 0;
  endfunction

  function longint unsigned issued(longint unsigned addr);
    return read_at.exists(addr) ? read_at[addr] : 0;
  endfunction

endclass

// Rings 0 and 1 on a bus that answers after a fixed latency, so that one
// encode job takes the same time in every run.
task hk_top_tests::enc_ring_start(output hk_ring_watch watch);
  env.power_up();
  env.slave_cfg.ar_ready_pct = 100;
  env.slave_cfg.aw_ready_pct = 100;
  env.slave_cfg.w_ready_pct = 100;
  env.slave_cfg.r_valid_pct = 100;
  env.slave_cfg.b_valid_pct = 100;
  env.slave_cfg.latency_min = ENC_RING_BUS_LATENCY;
  env.slave_cfg.latency_max = ENC_RING_BUS_LATENCY;
  env.sink.ready_pct = 100;
  watch = new(env);
  watch.start();
  env.apb.write(REG_DMA_TIMEOUT, 32'(ENC_RING_DMA_TIMEOUT));
  env.setup_ring(0, 8, 8);
  env.setup_ring(1, 8, 8);
endtask

// Ring 1's encode job posted and its record address, in watch cycles. The
// job must end OK, with its block checked by the label sink.
task hk_top_tests::enc_ring_post(hk_ring_watch watch, hk_tb_job job, output longint unsigned posted,
                                 output longint unsigned recorded);
  hk_tb_job batch[$];
  env.submit(job, 1);
  @(negedge env.ctl.clk);
  posted = watch.tail_at[1];
  batch  = {job};
  env.wait_jobs(batch, ENC_RING_JOB_LIMIT, $sformatf("ring 1's %s", job.name()));
  recorded = watch.record_after(1, posted);
  hk_tb_log::note($sformatf(
                  "%s: payload address %0d, first payload beat %0d and record %0d cycles after RING_TAIL",
                  job.name(),
                  longint'(watch.issued(
                      longint'(job.cfg.data_addr)
                  )) - longint'(posted),
                  longint'(watch.read_first.exists(
                      longint'(job.cfg.data_addr)
                  ) ? watch.read_first[longint'(job.cfg.data_addr)] : 0) - longint'(posted),
                  longint'(recorded) - longint'(posted)
                  ));
  hk_tb_log::check(job.done && job.labels_done && !job.labels_closed, $sformatf(
                   "%s: record %0d, block %s",
                   job.name(),
                   job.done,
                   job.labels_done ? (job.labels_closed ? "closed" : "whole") : "not sent"
                   ));
endtask

// the time of ring 1's encode job with ring 0 idle, from RING_TAIL to its record
task hk_top_tests::enc_ring_reference(hk_ring_watch watch, output longint span,
                                      output longint read_lead);
  hk_tb_job job;
  longint unsigned posted;
  longint unsigned recorded;
  job = slot_job(ENC_RING_K, ENC_RING_E);
  enc_ring_post(watch, job, posted, recorded);
  span = longint'(recorded) - longint'(posted);
  read_lead = longint'(watch.issued(longint'(job.cfg.data_addr))) - longint'(posted);
  hk_tb_log::check(recorded != 0, "ring 1's first encode job wrote no record");
  hk_tb_log::note($sformatf(
                  "ring 1's encode job alone: payload address %0d and record %0d cycles after RING_TAIL",
                  read_lead,
                  span
                  ));
endtask

// Ring 1's job must be fetched, encoded and recorded within the time it
// takes alone and the release time of the killed job.
function void hk_top_tests::enc_ring_judge(string what, longint unsigned posted,
                                           longint unsigned recorded, longint idle_span);
  longint span;
  span = longint'(recorded) - longint'(posted);
  hk_tb_log::note($sformatf(
                  "%s: ring 1's record %0d cycles after RING_TAIL, %0d alone", what, span, idle_span
                  ));
  hk_tb_log::check(recorded != 0 && span <= idle_span + ENC_RING_RELEASE, $sformatf(
                   "%s: ring 1's encode job took %0d cycles from RING_TAIL to its record, limit %0d",
                   what,
                   span,
                   idle_span + ENC_RING_RELEASE
                   ));
endfunction

// The killed job's record must follow the last R beat of each of its reads.
function void hk_top_tests::enc_ring_record_late(
    hk_ring_watch watch, string what, longint unsigned event_cycle, longint unsigned reads[$]);
  longint unsigned recorded;
  recorded = watch.record_after(0, event_cycle);
  hk_tb_log::check(recorded != 0, $sformatf("%s: ring 0 wrote no record", what));
  foreach (reads[n]) begin
    longint unsigned ended;
    ended = watch.ended(reads[n]);
    hk_tb_log::check(ended != 0 && recorded > ended, $sformatf(
                     "%s: ring 0's record address in cycle %0d, last R beat of its read at %h in cycle %0d",
                     what,
                     recorded,
                     reads[n],
                     ended
                     ));
  end
  hk_tb_log::note($sformatf(
                  "%s: ring 0's record address %0d cycles after the event",
                  what,
                  longint'(recorded) - longint'(event_cycle)
                  ));
endfunction

// Ring 0's encode job is killed while its payload read is open, so ABORT is
// written ENC_RING_ABORT_AFTER cycles after the read address and ABORT_DONE
// awaited. With port_delay right, the write lands in the cycle aimed at.
task hk_top_tests::enc_ring_kill(hk_ring_watch watch, int answer_delay, output hk_tb_job killed,
                                 output longint unsigned issued);
  hk_axi_region late;
  hk_tb_ring ring;
  longint unsigned limit;
  int port_delay;

  ring = env.rings[0];
  killed = killed_slot_job(ENC_RING_K, ENC_RING_E);
  late = new(
      longint'(killed.cfg.data_addr),
      longint'(ENC_RING_K / 8),
      REGION_LATE,
      answer_delay,
      answer_delay
  );
  env.slave.add_region(late);
  env.submit(killed, 0);
  limit = watch.now + ENC_RING_JOB_LIMIT;
  while (watch.issued(longint'(killed.cfg.data_addr)) == 0 && watch.now < limit) env.wait_cycles(1);
  issued = watch.issued(longint'(killed.cfg.data_addr));
  hk_tb_log::check(issued != 0, "ring 0's payload read was not issued");

  port_delay = 3;
  @(negedge env.ctl.clk);
  while (watch.now + longint'(port_delay) < issued + ENC_RING_ABORT_AFTER) @(negedge env.ctl.clk);
  env.apb.write(ring.reg_addr(RING_CTRL), 32'((ring.cap << 8) | 2));
  @(negedge env.ctl.clk);
  hk_tb_log::note($sformatf(
                  "ring 0 aborted %0d cycles after its payload read address",
                  longint'(watch.abort_at[0]) - longint'(issued)
                  ));
  hk_tb_log::check(watch.ended(longint'(killed.cfg.data_addr)) == 0,
                   "bench: ring 0's payload read ended before the abort");
endtask

// Ring 0's encode job is aborted 50 cycles after its payload read address,
// and the read is answered 3,000 cycles after that. Ring 1 posts an encode job
// 10 cycles after the abort, which must run as if ring 0 were idle, and then a
// second one whose payload beats arrive together with the killed read's.
task hk_top_tests::enc_ring_abort();
  hk_ring_watch watch;
  hk_tb_job killed;
  hk_tb_job first;
  hk_tb_job second;
  hk_tb_job batch[$];
  hk_axi_region beside;
  longint unsigned issued;
  longint unsigned posted;
  longint unsigned recorded;
  longint unsigned answer;
  longint unsigned payload_first;
  longint unsigned payload_last;
  longint unsigned reads[$];
  longint idle_span;
  longint read_lead;
  longint delay;
  longint unsigned payload;
  longint unsigned old_payload;
  int late;

  if (!$value$plusargs("LATE=%d", late)) late = ENC_RING_LATE;
  enc_ring_start(watch);
  enc_ring_reference(watch, idle_span, read_lead);
  enc_ring_kill(watch, late, killed, issued);
  old_payload = longint'(killed.cfg.data_addr);
  answer = issued + longint'(late);

  // first job of ring 1, 10 cycles after the ABORT write
  while (watch.now < watch.abort_at[0] + ENC_RING_POST_AFTER) env.wait_cycles(1);
  first = slot_job(ENC_RING_K, ENC_RING_E);
  enc_ring_post(watch, first, posted, recorded);
  enc_ring_judge("abort", posted, recorded, idle_span);

  // A shorter LATE can leave ring 0's read answered before ring 1's job could end.
  if (answer > posted + longint'(idle_span + ENC_RING_RELEASE)) begin
    hk_tb_log::check(recorded != 0 && recorded < answer, $sformatf(
                     "ring 1's record address in cycle %0d, ring 0's payload answered from cycle %0d",
                     recorded,
                     answer
                     ));
  end

  // The second job's payload is answered in the cycle in which the killed
  // read is, and the slave switches reads at every beat it can.
  second  = slot_job(ENC_RING_K, ENC_RING_E);
  payload = longint'(second.cfg.data_addr);
  delay   = longint'(answer) - longint'(watch.now) - read_lead;
  if (delay < 1) delay = 1;
  beside = new(payload, longint'(ENC_RING_K / 8), REGION_LATE, int'(delay), int'(delay));
  env.slave.add_region(beside);
  env.slave_cfg.switch_pct = 100;
  enc_ring_post(watch, second, posted, recorded);
  payload_first = watch.read_first.exists(payload) ? watch.read_first[payload] : 0;
  payload_last  = watch.ended(payload);
  hk_tb_log::note($sformatf(
                  "second job's payload beats in cycles %0d to %0d, the killed read's in %0d to %0d",
                  payload_first,
                  payload_last,
                  watch.read_first.exists(
                      old_payload
                  ) ? watch.read_first[old_payload] : 0,
                  watch.ended(
                      old_payload
                  )
                  ));

  batch = {killed};
  env.wait_jobs(batch, late + RECOVERY_LIMIT, "ring 0's killed job");
  reads = {old_payload};
  enc_ring_record_late(watch, "abort", watch.abort_at[0], reads);
  abort_reenable(env.rings[0], "abort with the payload read open");
  env.finish();
endtask

// Ring 0's payload lies 64 bytes below a 4 KB boundary, so it is read in two
// bursts. The first answers SLVERR and the second 300 cycles after its address.
// Ring 1 posts an encode job 10 cycles after the SLVERR beat, which must run as
// if ring 0 were idle. Ring 0's AXI_ERR record follows the second burst.
task hk_top_tests::enc_ring_error();
  hk_ring_watch watch;
  hk_tb_job failing;
  hk_tb_job side;
  hk_tb_job batch[$];
  hk_axi_region first_half;
  hk_axi_region second_half;
  longint unsigned area;
  longint unsigned page;
  longint unsigned failed;
  longint unsigned posted;
  longint unsigned recorded;
  longint unsigned limit;
  longint unsigned reads[$];
  longint idle_span;
  longint read_lead;

  enc_ring_start(watch);
  enc_ring_reference(watch, idle_span, read_lead);

  area = env.new_buffer(KILL_READ_PAGE + ENC_RING_K / 8);
  page = (area + KILL_READ_SPLIT + KILL_READ_PAGE - 1) & ~longint'(KILL_READ_PAGE - 1);
  failing = kill_read_job(ENC_RING_K, page - KILL_READ_SPLIT, ST_AXI_ERR);
  first_half = new(page - KILL_READ_SPLIT, KILL_READ_SPLIT, REGION_SLVERR);
  second_half = new(
      page,
      longint'(ENC_RING_K / 8 - KILL_READ_SPLIT),
      REGION_LATE,
      ENC_RING_SECOND_LATE,
      ENC_RING_SECOND_LATE
  );
  env.slave.add_region(first_half);
  env.slave.add_region(second_half);
  env.submit(failing, 0);

  limit = watch.now + ENC_RING_JOB_LIMIT;
  while (!watch.error_at.exists(page - KILL_READ_SPLIT) && watch.now < limit) env.wait_cycles(1);
  hk_tb_log::check(watch.error_at.exists(page - KILL_READ_SPLIT),
                   "ring 0's first payload burst gave no SLVERR beat");
  failed = watch.error_at.exists(page - KILL_READ_SPLIT) ? watch.error_at[page-KILL_READ_SPLIT] : 0;
  hk_tb_log::check(watch.issued(page) != 0 && watch.ended(page) == 0, $sformatf(
                   "bench: ring 0's second payload burst %s at the SLVERR beat",
                   watch.issued(
                       page
                   ) == 0 ? "not issued" : "already answered"
                   ));

  while (watch.now < failed + ENC_RING_POST_AFTER) env.wait_cycles(1);
  side = slot_job(ENC_RING_K, ENC_RING_E);
  enc_ring_post(watch, side, posted, recorded);
  enc_ring_judge("SLVERR", posted, recorded, idle_span);

  batch = {failing};
  env.wait_jobs(batch, ENC_RING_JOB_LIMIT, "ring 0's failed job");
  reads = {page - KILL_READ_SPLIT, page};
  enc_ring_record_late(watch, "SLVERR", failed, reads);
  env.finish();
endtask

// Ring 0's encode job is aborted with its payload read open, as in
// enc_ring_abort. Once ABORT_DONE is set the ring is enabled again and takes
// one more encode job, which must send its own block and record only.
task hk_top_tests::enc_ring_reuse();
  hk_ring_watch watch;
  hk_tb_job killed;
  hk_tb_job next_job;
  hk_tb_job batch[$];
  longint unsigned issued;
  longint unsigned posted;
  longint unsigned reads[$];
  int late;

  if (!$value$plusargs("LATE=%d", late)) late = ENC_RING_LATE;
  enc_ring_start(watch);
  enc_ring_kill(watch, late, killed, issued);
  reads = {longint'(killed.cfg.data_addr)};
  batch = {killed};
  env.wait_jobs(batch, late + RECOVERY_LIMIT, "ring 0's killed job");
  enc_ring_record_late(watch, "abort", watch.abort_at[0], reads);
  abort_reenable(env.rings[0], "abort with the payload read open");

  next_job = slot_job(ENC_RING_K, ENC_RING_E);
  env.submit(next_job, 0);
  @(negedge env.ctl.clk);
  posted = watch.tail_at[0];
  batch  = {next_job};
  env.wait_jobs(batch, ENC_RING_JOB_LIMIT, "ring 0's next encode job");
  hk_tb_log::check(next_job.done && next_job.labels_done && !next_job.labels_closed, $sformatf(
                   "%s: record %0d, block %s",
                   next_job.name(),
                   next_job.done,
                   next_job.labels_done ? (next_job.labels_closed ? "closed" : "whole") : "not sent"
                   ));
  hk_tb_log::note($sformatf(
                  "ring 0's next job: record %0d cycles after RING_TAIL",
                  longint'(watch.record_after(
                      0, posted
                  )) - longint'(posted)
                  ));

  // a stray block or record of the killed job would arrive by now
  env.wait_cycles(ENC_RING_SECOND_LATE);
  env.finish();
endtask
