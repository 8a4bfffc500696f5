// payload reads of a killed encode job
localparam int KILL_READ_PAGE = 4096;
localparam int KILL_READ_K = 1024;
localparam int KILL_READ_SPLIT = 64;
localparam int KILL_READ_LATE_MIN = 100;
localparam int KILL_READ_LATE_MAX = 400;
localparam int KILL_READ_ERROR_RUNS = 3;
localparam int KILL_READ_SHORT_TIMEOUT = 150;
localparam int KILL_READ_FIRST = 20;
localparam int KILL_READ_LAST = 80;
localparam int KILL_READ_TRIES = 4;
localparam int KILL_READ_POLL_GAP = 4;
localparam int KILL_FOLLOW_K = 256;

// Both payload reads must be issued before the first answers, so the first
// answers no earlier than this.
localparam int KILL_READ_ANSWER_MIN = 20;
localparam int KILL_READ_ANSWER_MAX = 30;

// an abort 20 to 80 cycles after the first payload address finds the read open
localparam int KILL_READ_HOLD_MIN = 150;
localparam int KILL_READ_HOLD_MAX = 300;

// decode jobs killed with a corrected word in flight
localparam int ECC_KILL_K = 192;
localparam int ECC_KILL_ENGINES = 2;
localparam int ECC_KILL_HALVES = 4;

// One interleaver for every run, so that decoder 2 reads the corrupted word
// of B at the same step each time.
localparam int ECC_KILL_F1 = 23;
localparam int ECC_KILL_F2 = 48;

// sweeps
localparam int ECC_KILL_SETTLE = 256;
localparam int ECC_KILL_TRIES = 3;
localparam int ECC_KILL_SB_FIRST = 4;
localparam int ECC_KILL_SB_LAST = 120;
localparam int ECC_KILL_EXT_FIRST = 4;
localparam int ECC_KILL_EXT_LAST = 700;

// Bus, register port and symbol stream around one killed job, sampled in one
// process so that the cycles below compare exactly.
class hk_read_kill_watch;

  virtual hk_axi_bus_if bus;
  virtual hk_tb_apb_if apb;
  virtual hk_tb_sym_if sym;

  longint unsigned cycle;

  // the job's read range, its ring and the time limit
  longint unsigned read_base;
  longint unsigned read_end;
  longint unsigned desc_base;
  longint unsigned desc_end;
  longint unsigned cq_base;
  longint unsigned cq_end;
  int ctrl_addr = -1;
  int timeout;

  // one run
  longint unsigned first_issue;
  longint unsigned first_error;
  longint unsigned kill;
  longint unsigned burst_end;
  longint unsigned record_aw;
  longint unsigned fetch_after;
  longint unsigned ended_latest;
  int issued;
  int issued_before_error;
  int ended;
  int open_at_kill;
  int early_records;
  int early_fetches;
  int polls_open;

  local bit armed;
  local bit aw_held;
  local longint unsigned issue_cycle[int];

  function new(virtual hk_axi_bus_if bus, virtual hk_tb_apb_if apb, virtual hk_tb_sym_if sym);
    this.bus = bus;
    this.apb = apb;
    this.sym = sym;
  endfunction

  function void arm(longint unsigned base, longint unsigned bytes, hk_tb_ring ring, int limit);
    read_base = base;
    read_end = base + bytes;
    desc_base = ring.base;
    desc_end = ring.base + longint'(DESC_BYTES * ring.size);
    cq_base = ring.cq_base;
    cq_end = ring.cq_base + longint'(CPL_BYTES * ring.cq_size);
    ctrl_addr = ring.reg_addr(RING_CTRL);
    timeout = limit;
    first_issue = 0;
    first_error = 0;
    kill = 0;
    burst_end = 0;
    record_aw = 0;
    fetch_after = 0;
    ended_latest = 0;
    issued = 0;
    issued_before_error = 0;
    ended = 0;
    open_at_kill = 0;
    early_records = 0;
    early_fetches = 0;
    polls_open = 0;
    aw_held = 1'b0;
    issue_cycle.delete();
    armed = 1'b1;
  endfunction

  function void disarm();
    armed = 1'b0;
  endfunction

  task run();
    forever begin
      @(posedge bus.clk);
      cycle++;
      if (armed && bus.rst_n) sample ();
    end
  endtask

  // the kill or the first error response, whichever came first
  function longint unsigned event_cycle();
    if (kill != 0 && (first_error == 0 || kill < first_error)) return kill;
    return first_error;
  endfunction

  // A read ends with its last beat or at its time limit. A response in the
  // cycle of the limit is still in time.
  function int reads_open();
    int count;
    count = 0;
    foreach (issue_cycle[id]) if (cycle <= issue_cycle[id] + longint'(timeout)) count++;
    return count;
  endfunction

  // every issued read has had its last beat, also after its limit
  function bit responses_done();
    return issue_cycle.size() == 0;
  endfunction

  local function string open_list();
    string text;
    text = "";
    foreach (issue_cycle[id]) begin
      if (cycle <= issue_cycle[id] + longint'(timeout)) begin
        text = {text, $sformatf(" ID %0d issued in cycle %0d", id, issue_cycle[id])};
      end
    end
    return text;
  endfunction

  local function bit in_reads(longint unsigned addr);
    return addr >= read_base && addr < read_end;
  endfunction

  local function void sample ();
    bit aw_record;

    // record and descriptor addresses against the reads as they stood before this cycle
    aw_record = bus.awvalid && longint'(bus.awaddr) >= cq_base && longint'(bus.awaddr) < cq_end;
    if (aw_record && !aw_held) begin
      if (record_aw == 0) record_aw = cycle;
      if (reads_open() != 0 || (ended_latest != 0 && cycle <= ended_latest)) begin
        early_records++;
        hk_tb_log::error($sformatf(
                         "record address in cycle %0d, %0d cycles after the kill, with the job's reads open:%s (last ended in cycle %0d)",
                         cycle,
                         longint'(cycle) - longint'(event_cycle()),
                         open_list(),
                         ended_latest
                         ));
      end
    end
    aw_held = aw_record && !bus.awready;

    if (bus.arvalid && bus.arready) begin
      longint unsigned addr;
      addr = longint'(bus.araddr);
      if (in_reads(addr)) begin
        issue_cycle[int'(bus.arid)] = cycle;
        issued++;
        if (first_error == 0) issued_before_error++;
        if (first_issue == 0) first_issue = cycle;
      end else if (addr >= desc_base && addr < desc_end && event_cycle() != 0) begin
        if (fetch_after == 0) fetch_after = cycle;
        if (reads_open() != 0) begin
          early_fetches++;
          hk_tb_log::error($sformatf(
                           "descriptor read of %h in cycle %0d with the killed job's reads open:%s",
                           addr,
                           cycle,
                           open_list()
                           ));
        end
      end
    end

    if (bus.rvalid && bus.rready && issue_cycle.exists(int'(bus.rid))) begin
      int id;
      id = int'(bus.rid);
      if (bus.rresp != RESP_OKAY && first_error == 0) first_error = cycle;
      if (bus.rlast) begin
        longint unsigned limit;
        limit = issue_cycle[id] + longint'(timeout);
        if (cycle < limit && cycle > ended_latest) ended_latest = cycle;
        if (cycle >= limit && limit > ended_latest) ended_latest = limit;
        issue_cycle.delete(id);
        ended++;
      end
    end

    if (apb.psel && apb.penable && apb.pready && apb.pwrite && int'(apb.paddr) == ctrl_addr &&
        apb.pwdata[1] && kill == 0) begin
      kill = cycle;
      open_at_kill = reads_open();
    end

    if (sym.tvalid && sym.tready && sym.tlast) burst_end = cycle;
  endfunction

endclass

// RING_STATUS.JOBS while a read of the killed job is open. The job holds its
// slot until its record is written, which is after the read.
task hk_top_tests::kill_jobs_poll(hk_read_kill_watch watch, hk_tb_ring ring);
  while (watch.reads_open() != 0) begin
    bit [31:0] value;
    env.apb.read(ring.reg_addr(RING_STATUS), value);
    if (watch.reads_open() != 0) begin
      watch.polls_open++;
      hk_tb_log::check(value[14:8] != 0, $sformatf(
                       "ring %0d RING_STATUS reads %08h (JOBS 0) with a read of its killed job open",
                       ring.index,
                       value
                       ));
    end
    env.wait_cycles(KILL_READ_POLL_GAP);
  end
endtask

// record checks common to both kinds of kill
function void hk_top_tests::kill_read_checks(hk_read_kill_watch watch, hk_tb_job job, string what);
  longint unsigned event_cycle;
  event_cycle = watch.event_cycle();
  hk_tb_log::check(job.done && watch.record_aw != 0, $sformatf("%s: no record address", what));
  hk_tb_log::check(watch.ended == watch.issued && watch.responses_done(), $sformatf(
                   "%s: %0d of %0d payload reads answered", what, watch.ended, watch.issued));
  hk_tb_log::check(watch.early_records == 0 && watch.early_fetches == 0, $sformatf(
                   "%s: %0d record and %0d descriptor addresses before the reads ended",
                   what,
                   watch.early_records,
                   watch.early_fetches
                   ));
  hk_tb_log::check(
      event_cycle != 0 && watch.record_aw > event_cycle &&
                    watch.record_aw - event_cycle <= RECOVERY_LIMIT,
      $sformatf(
      "%s: record address in cycle %0d, kill in cycle %0d", what, watch.record_aw, event_cycle));
  hk_tb_log::note($sformatf(
                  "%s: %0d reads, kill in cycle %0d with %0d open, last read ended %0d cycles after it, record address %0d after it, %0d JOBS reads while open",
                  what,
                  watch.issued,
                  event_cycle,
                  watch.kill != 0 ? watch.open_at_kill : watch.issued,
                  longint'(watch.ended_latest) - longint'(event_cycle),
                  longint'(watch.record_aw) - longint'(event_cycle),
                  watch.polls_open
                  ));
endfunction

// an encode job of the given size with a random payload at addr
function hk_tb_job hk_top_tests::kill_read_job(int k, longint unsigned addr, int status);
  hk_job_cfg cfg;
  hk_tb_job job;
  byte unsigned payload[$];
  cfg = env.decode_cfg(k, 1, 3, int'($urandom_range(2)), 1.0 / 3.0);
  cfg.job_type = JOB_ENCODE;
  env.place(cfg);
  cfg.data_addr = longint'(addr);
  repeat ((cfg.k - cfg.filler) / 8) payload.push_back(8'($urandom));
  job = env.encode_job(cfg, payload);
  job.expected = env.model.record(cfg, 0, status);
  job.expect_labels = 1'b0;
  return job;
endfunction

// The payload lies 64 bytes below a 4 KB boundary, so it is read in two
// bursts. The first answers SLVERR and the second late, or past its limit.
// Another encode job is posted as soon as the record has been seen.
task hk_top_tests::kill_read_error(hk_read_kill_watch watch, int late_min, int late_max,
                                   int timeout, string what);
  hk_tb_ring ring;
  hk_tb_job failing;
  hk_tb_job follower;
  hk_tb_job batch[$];
  hk_axi_region first_half;
  hk_axi_region second_half;
  longint unsigned area;
  longint unsigned page;
  int bytes;
  int waited;

  ring = env.rings[0];
  bytes = KILL_READ_K / 8;
  area = env.new_buffer(KILL_READ_PAGE + bytes);
  page = (area + KILL_READ_SPLIT + KILL_READ_PAGE - 1) & ~longint'(KILL_READ_PAGE - 1);
  failing = kill_read_job(KILL_READ_K, page - KILL_READ_SPLIT, ST_AXI_ERR);
  first_half = new(page - KILL_READ_SPLIT, KILL_READ_SPLIT, REGION_SLVERR);
  second_half = new(page, longint'(bytes - KILL_READ_SPLIT), REGION_LATE, late_min, late_max);
  env.slave.add_region(first_half);
  env.slave.add_region(second_half);
  env.apb.write(REG_DMA_TIMEOUT, 32'(timeout));

  watch.arm(page - KILL_READ_SPLIT, longint'(bytes), ring, timeout);
  env.submit(failing, 0);
  batch  = {failing};
  waited = 0;
  while (watch.first_error == 0 && !failing.done && waited < 20000) begin
    env.wait_cycles(1);
    waited++;
  end
  fork
    kill_jobs_poll(watch, ring);
  join_none

  env.wait_jobs(batch, timeout + RECOVERY_LIMIT, what);
  follower = label_job(KILL_FOLLOW_K);
  env.submit(follower, 0);
  batch = {follower};
  env.wait_jobs(batch, 40000, {what, ", the next encode job"});

  waited = 0;
  while (!watch.responses_done() && waited < 4 * late_max) begin
    env.wait_cycles(1);
    waited++;
  end
  hk_tb_log::check(
      watch.issued_before_error == 2, $sformatf(
      "%s: %0d payload reads issued before the error, 2 expected", what, watch.issued_before_error
      ));
  kill_read_checks(watch, failing, what);
  watch.disarm();
  env.slave.regions.delete();
  env.apb.write(REG_DMA_TIMEOUT, 32'(DMA_TIMEOUT_DEFAULT));
endtask

// The ring is aborted offset cycles after the first payload address of its
// encode job, whose reads answer late. ENABLE is set again at once and a
// further job posted, which may be fetched only after ABORT_DONE.
task hk_top_tests::kill_read_abort(hk_read_kill_watch watch, int offset, ref int port_delay,
                                   output int seen);
  hk_tb_ring ring;
  hk_tb_job killed;
  hk_tb_job follower;
  hk_tb_job batch[$];
  hk_axi_region held;
  bit [31:0] value;
  string what;
  int waited;

  ring = env.rings[0];
  killed = kill_read_job(KILL_READ_K, env.new_buffer(KILL_READ_K / 8), ST_ABORTED);
  held = new(
      longint'(killed.cfg.data_addr),
      longint'(KILL_READ_K / 8),
      REGION_LATE,
      KILL_READ_HOLD_MIN,
      KILL_READ_HOLD_MAX
  );
  env.slave.add_region(held);
  watch.arm(longint'(killed.cfg.data_addr), longint'(KILL_READ_K / 8), ring, DMA_TIMEOUT_DEFAULT);
  env.submit(killed, 0);

  waited = 0;
  while (watch.first_issue == 0 && !killed.done && waited < 20000) begin
    env.wait_cycles(1);
    waited++;
  end
  @(negedge env.ctl.clk);
  while (watch.cycle + longint'(port_delay) < watch.first_issue + longint'(offset)) begin
    @(negedge env.ctl.clk);
  end
  env.apb.write(ring.reg_addr(RING_CTRL), 32'((ring.cap << 8) | 2));
  fork
    kill_jobs_poll(watch, ring);
  join_none
  env.apb.write(ring.reg_addr(RING_CTRL), ring.ctrl_value(1'b1));
  follower = label_job(KILL_FOLLOW_K);
  env.submit(follower, 0);

  seen  = int'(longint'(watch.kill) - longint'(watch.first_issue));
  what  = $sformatf("abort %0d cycles after the first payload address", seen);
  batch = {killed, follower};
  env.wait_jobs(batch, DMA_TIMEOUT_DEFAULT + RECOVERY_LIMIT + 40000, what);
  waited = 0;
  while (!watch.responses_done() && waited < 4 * KILL_READ_HOLD_MAX) begin
    env.wait_cycles(1);
    waited++;
  end

  hk_tb_log::check(watch.open_at_kill != 0, $sformatf("%s: no payload read open at the abort", what
                   ));
  hk_tb_log::check(watch.fetch_after > watch.record_aw, $sformatf(
                   "%s: next descriptor read in cycle %0d, record address in cycle %0d",
                   what,
                   watch.fetch_after,
                   watch.record_aw
                   ));
  kill_read_checks(watch, killed, what);
  watch.disarm();
  env.slave.regions.delete();

  env.apb.read(ring.reg_addr(RING_STATUS), value);
  hk_tb_log::check(value[0] == 1'b1, $sformatf("%s: RING_STATUS reads %08h", what, value));
  env.apb.write(ring.reg_addr(RING_STATUS), 32'h1);
  port_delay += seen - offset;
  if (port_delay < 1) port_delay = 1;
endtask

// An encode job whose payload read fails or is aborted while a payload read
// is open. The record must follow the end of every issued read.
task hk_top_tests::enc_kill_read();
  hk_read_kill_watch watch;
  bit covered[int];
  int step;
  int port_delay;
  int runs;
  int missed;

  if (!$value$plusargs("OFFSET_STEP=%d", step)) step = 1;
  env.power_up();
  env.setup_ring(0, 8, 8);
  watch = new(env.bus, env.apb_vif, env.sym_vif);
  fork
    watch.run();
  join_none

  // SLVERR on the first burst, the second answered in time or past its limit
  env.slave_cfg.ar_ready_pct = 100;
  env.slave_cfg.latency_min  = KILL_READ_ANSWER_MIN;
  env.slave_cfg.latency_max  = KILL_READ_ANSWER_MAX;
  for (int run = 0; run < KILL_READ_ERROR_RUNS; run++) begin
    kill_read_error(watch, KILL_READ_LATE_MIN, KILL_READ_LATE_MAX, DMA_TIMEOUT_DEFAULT, $sformatf(
                    "SLVERR run %0d", run));
  end
  kill_read_error(watch, 2 * KILL_READ_SHORT_TIMEOUT, KILL_READ_LATE_MAX, KILL_READ_SHORT_TIMEOUT,
                  "SLVERR with the second burst past its limit");
  env.slave_cfg.latency_min = 1;
  env.slave_cfg.latency_max = 40;
  env.slave_cfg.ar_ready_pct = 70;

  // aborts over the offsets of the sweep
  port_delay = 3;
  runs = 0;
  missed = 0;
  for (int offset = KILL_READ_FIRST; offset <= KILL_READ_LAST; offset += step) begin
    for (int tries = 0; tries < KILL_READ_TRIES && !covered.exists(offset); tries++) begin
      int seen;
      kill_read_abort(watch, offset, port_delay, seen);
      covered[seen] = 1'b1;
      runs++;
    end
    if (!covered.exists(offset)) missed++;
  end
  hk_tb_log::check(missed == 0, $sformatf("aborts missed %0d offsets in %0d runs", missed, runs));
  env.finish();
endtask

// Every position is sent once and the job runs four half-iterations, so a
// word of B written by decoder 1 is read by decoder 2.
function hk_job_cfg hk_top_tests::ecc_kill_cfg();
  hk_job_cfg cfg;
  cfg = env.decode_cfg(ECC_KILL_K, env.num_map < ECC_KILL_ENGINES ? 1 : ECC_KILL_ENGINES, 3, 0,
                       1.0 / 3.0);
  cfg.e = cfg.nonnull_count();
  cfg.stop_crc = 0;
  cfg.stop_stab = 0;
  cfg.max_half = ECC_KILL_HALVES;
  cfg.f1 = ECC_KILL_F1;
  cfg.f2 = ECC_KILL_F2;
  return cfg;
endfunction

// One NEW_DATA job with a single-bit error armed in mem, aborted offset
// cycles after the last beat of its burst. The record's ECC_CORR must equal
// the corrected words that the job added to the global counters.
task hk_top_tests::ecc_kill_run(hk_read_kill_watch watch, int mem, int proc, int offset,
                                ref int port_delay, output int seen, output longint corrected);
  hk_tb_ring ring;
  hk_job_cfg cfg;
  hk_tb_job job;
  hk_tb_job batch[$];
  hk_cpl_rec rec;
  hk_cpl_rec model_rec;
  longint unsigned start[4];
  longint unsigned finish[4];
  bit payload[$];
  bit [31:0] value;
  longint own;
  longint other;
  string counter;
  string what;
  int waited;

  ring = env.rings[0];
  counter = "ECC_EXT_CORR";
  if (mem == ECC_MEM_SOFT_BUFFER) counter = "ECC_SB_CORR";
  read_ecc_counts(start);
  cfg = ecc_kill_cfg();
  env.place(cfg);
  cfg.proc = proc;
  cfg.spill_addr = longint'(hk_tb_env::SPILL_AREA + hk_tb_env::SPILL_STRIDE * longint'(proc));
  random_payload(cfg, payload);
  job = coded_job(cfg, payload, 2.0);
  model_rec = job.expected;
  arm_ecc(mem, 1'b0);

  ring.hold_cq = 1'b1;
  watch.arm(0, 0, ring, DMA_TIMEOUT_DEFAULT);
  env.submit(job, 0);
  waited = 0;
  while (watch.burst_end == 0 && !job.done && waited < 20000) begin
    env.wait_cycles(1);
    waited++;
  end
  @(negedge env.ctl.clk);
  while (watch.cycle + longint'(port_delay) < watch.burst_end + longint'(offset)) begin
    @(negedge env.ctl.clk);
  end
  env.apb.write(ring.reg_addr(RING_CTRL), 32'((ring.cap << 8) | 2));
  seen = int'(longint'(watch.kill) - longint'(watch.burst_end));
  what = $sformatf("%s error, abort %0d cycles after the burst", ecc_mem_name(mem), seen);

  held_record(job, 20000, rec);
  env.wait_cycles(ECC_KILL_SETTLE);
  read_ecc_counts(finish);
  if (mem == ECC_MEM_SOFT_BUFFER) begin
    own   = longint'(finish[COUNT_SB_CORR] - start[COUNT_SB_CORR]);
    other = longint'(finish[COUNT_EXT_CORR] - start[COUNT_EXT_CORR]);
  end else begin
    own   = longint'(finish[COUNT_EXT_CORR] - start[COUNT_EXT_CORR]);
    other = longint'(finish[COUNT_SB_CORR] - start[COUNT_SB_CORR]);
  end
  corrected = own + other;
  hk_tb_log::note($sformatf(
                  "%s: status %0d, ECC_CORR %0d, corrected-word counters +%0d and +%0d",
                  what,
                  rec.status,
                  rec.ecc_corr,
                  own,
                  other
                  ));
  hk_tb_log::check(longint'(rec.ecc_corr) == corrected, $sformatf(
                   "%s: record ECC_CORR %0d, the job added %0d to %s and %0d to the other counter",
                   what,
                   rec.ecc_corr,
                   own,
                   counter,
                   other
                   ));
  hk_tb_log::check(
      other == 0 && finish[COUNT_SB_UNCORR] == start[COUNT_SB_UNCORR] &&
                       finish[COUNT_EXT_UNCORR] == start[COUNT_EXT_UNCORR],
      $sformatf(
      "%s: other ECC counters moved, +%0d +%0d +%0d",
      what,
      other,
      finish[COUNT_SB_UNCORR] - start[COUNT_SB_UNCORR],
      finish[COUNT_EXT_UNCORR] - start[COUNT_EXT_UNCORR]
      ));

  // a job that ended before the abort keeps its own record
  if (rec.status == ST_ABORTED) begin
    job.expected = env.model.record(cfg, job.slot, ST_ABORTED);
  end else begin
    job.expected = model_rec;
  end
  job.expected.ecc_corr = int'(corrected);
  ring.hold_cq = 1'b0;
  batch = {job};
  env.wait_jobs(batch, 20000, what);

  waited = 0;
  do begin
    env.apb.read(ring.reg_addr(RING_STATUS), value);
    waited++;
  end while (!value[0] && waited < 100);
  hk_tb_log::check(value[0] == 1'b1, $sformatf("%s: RING_STATUS reads %08h", what, value));
  env.apb.write(ring.reg_addr(RING_STATUS), 32'h1);
  env.apb.write(ring.reg_addr(RING_CTRL), ring.ctrl_value(1'b1));
  env.apb.write(REG_ECC_INJECT, 32'h0);
  watch.disarm();
  port_delay += seen - offset;
  if (port_delay < 1) port_delay = 1;
endtask

// offsets first to last, each hit once
task hk_top_tests::ecc_kill_sweep(hk_read_kill_watch watch, int mem, int first, int last);
  bit covered[int];
  longint corrected;
  int port_delay;
  int proc;
  int counted;
  int runs;

  proc = env.new_proc();
  port_delay = 3;
  counted = 0;
  runs = 0;
  for (int offset = first; offset <= last; offset++) begin
    for (int tries = 0; tries < ECC_KILL_TRIES && !covered.exists(offset); tries++) begin
      int seen;
      ecc_kill_run(watch, mem, proc, offset, port_delay, seen, corrected);
      if (seen >= first && seen <= last) covered[seen] = 1'b1;
      if (corrected != 0) counted++;
      runs++;
    end
  end
  hk_tb_log::check(covered.size() == last - first + 1, $sformatf(
                   "%s: aborts hit %0d of %0d offsets in %0d runs",
                   ecc_mem_name(
                       mem
                   ),
                   covered.size(),
                   last - first + 1,
                   runs
                   ));
  hk_tb_log::check(counted != 0, $sformatf(
                   "%s: no run counted a corrected word, so no case was reached", ecc_mem_name(mem)
                   ));
endtask

// Single-bit errors in the soft buffer and in extrinsic B, with the ring
// aborted one offset per run after the burst, across the time the corrected
// word is read.
task hk_top_tests::ecc_corr_kill();
  hk_read_kill_watch watch;
  int sb_first;
  int sb_last;
  int ext_first;
  int ext_last;

  if (!$value$plusargs("SB_FIRST=%d", sb_first)) sb_first = ECC_KILL_SB_FIRST;
  if (!$value$plusargs("SB_LAST=%d", sb_last)) sb_last = ECC_KILL_SB_LAST;
  if (!$value$plusargs("EXT_FIRST=%d", ext_first)) ext_first = ECC_KILL_EXT_FIRST;
  if (!$value$plusargs("EXT_LAST=%d", ext_last)) ext_last = ECC_KILL_EXT_LAST;
  env.power_up();
  env.setup_ring(0, 8, 8);
  watch = new(env.bus, env.apb_vif, env.sym_vif);
  fork
    watch.run();
  join_none

  ecc_kill_sweep(watch, ECC_MEM_SOFT_BUFFER, sb_first, sb_last);
  ecc_kill_sweep(watch, ECC_MEM_EXTRINSIC_B, ext_first, ext_last);
  env.finish();
endtask
