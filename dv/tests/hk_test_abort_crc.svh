localparam int LATE_CRC_K = 256;
localparam int LATE_CRC_ENGINES = 2;
localparam int LATE_CRC_MAX_HALF = 16;
localparam int LATE_CRC_RETX_MAX_HALF = 3;
localparam int LATE_CRC_HALF_LEAST = 3;
localparam int LATE_CRC_HALF_MOST = 5;
localparam int LATE_CRC_SEARCH = 1000;
localparam real LATE_CRC_FIRST_EBN0 = 1.0;
localparam real LATE_CRC_RETX_EBN0 = 0.0;
localparam real LATE_CRC_EBN0_STEP = 0.05;
localparam int LATE_CRC_POST_MARGIN = 32;
localparam int LATE_CRC_JOB_LIMIT = 40000;

// abort offsets before the first output address and after the record address
localparam int LATE_CRC_LEAD = 96;
localparam int LATE_CRC_TRAIL = 4;

// The job's timing can differ by some cycles from run to run, so the window
// keeps this distance from the end of the load pass.
localparam int LATE_CRC_LOAD_MARGIN = 32;

// Symbol beats, output writes and record writes of one watched job, and
// abort writes, counted in one process so that they compare exactly.
class hk_abort_crc_watch;

  hk_tb_env env;
  longint unsigned now;

  int tag = -1;
  int ctrl_addr = -1;
  longint unsigned data_base;
  longint unsigned data_end;
  longint unsigned queue_base;
  longint unsigned queue_end;

  longint unsigned burst_end;
  longint unsigned first_data_address;
  longint unsigned last_data_response;
  longint unsigned record_address;
  longint unsigned abort;
  int data_writes;
  int data_responses;

  local bit open[int];
  local bit in_burst;
  local int burst_tag = -1;

  function new(hk_tb_env env);
    this.env = env;
  endfunction

  task start();
    @(negedge env.ctl.clk);
    now = 0;
    fork
      run();
    join_none
  endtask

  function void arm(hk_tb_job job, hk_tb_ring ring);
    tag = job.cfg.tag & 'hffff;
    ctrl_addr = ring.reg_addr(RING_CTRL);
    data_base = longint'(job.cfg.data_addr);
    data_end = data_base + longint'((job.cfg.k - job.cfg.filler) / 8);
    queue_base = ring.cq_base;
    queue_end = ring.cq_base + longint'(CPL_BYTES * ring.cq_size);
    burst_end = 0;
    first_data_address = 0;
    last_data_response = 0;
    record_address = 0;
    abort = 0;
    data_writes = 0;
    data_responses = 0;
    open.delete();
  endfunction

  function string since_abort(longint unsigned cycle);
    if (cycle == 0) return "none";
    return $sformatf("%0d", longint'(cycle) - longint'(abort));
  endfunction

  local task run();
    forever begin
      @(posedge env.bus.clk);
      now++;
      if (!env.bus.rst_n) begin
        in_burst = 1'b0;
        continue;
      end

      if (env.sym_vif.tvalid && env.sym_vif.tready) begin
        if (!in_burst) burst_tag = int'(env.sym_vif.tdata[15:0]);
        if (env.sym_vif.tlast && burst_tag == tag) burst_end = now;
        in_burst = !env.sym_vif.tlast;
      end

      if (env.bus.awvalid && env.bus.awready) begin
        longint unsigned addr;
        addr = longint'(env.bus.awaddr);
        if (addr >= data_base && addr < data_end) begin
          open[int'(env.bus.awid)] = 1'b1;
          data_writes++;
          if (first_data_address == 0) first_data_address = now;
        end else if (addr >= queue_base && addr < queue_end && record_address == 0) begin
          record_address = now;
        end
      end
      if (env.bus.bvalid && env.bus.bready && open.exists(int'(env.bus.bid))) begin
        open.delete(int'(env.bus.bid));
        data_responses++;
        last_data_response = now;
      end

      if (env.apb_vif.psel && env.apb_vif.penable && env.apb_vif.pready && env.apb_vif.pwrite &&
          int'(env.apb_vif.paddr) == ctrl_addr && env.apb_vif.pwdata[1] && abort == 0) begin
        abort = now;
      end
    end
  endtask

endclass

// the swept job and its retransmission, with what the model gives for each
class hk_abort_crc_case;

  hk_job_cfg first_cfg;
  hk_job_cfg retx_cfg;
  hk_tb_burst first_burst;
  hk_tb_burst retx_burst;

  hk_cpl_rec first_rec;
  byte_q first_bytes;
  int first_image[$];

  // the retransmission into the first job's image, and from zeros
  hk_cpl_rec kept_rec;
  byte_q kept_bytes;
  hk_cpl_rec zero_rec;
  byte_q zero_bytes;

  function bit predict_first(hk_job_model model);
    bit known;
    model.invalidate(first_cfg.proc);
    known = model.decode_job(first_cfg, first_burst.nv, first_burst.sym_i, first_burst.sym_q, 0,
                             first_rec);
    first_bytes = model.out_bytes;
    first_image = model.image[first_cfg.proc];
    return known;
  endfunction

  function bit predict_retx(hk_job_model model);
    bit known;
    model.image[retx_cfg.proc] = first_image;
    model.image_held[retx_cfg.proc] = 1'b1;
    model.image_known[retx_cfg.proc] = 1'b1;
    known =
        model.decode_job(retx_cfg, retx_burst.nv, retx_burst.sym_i, retx_burst.sym_q, 0, kept_rec);
    kept_bytes = model.out_bytes;
    model.invalidate(retx_cfg.proc);
    known &= model.decode_job(
        retx_cfg, retx_burst.nv, retx_burst.sym_i, retx_burst.sym_q, 0, zero_rec
    );
    zero_bytes = model.out_bytes;
    return known;
  endfunction

  // kept and zero images give records that tell them apart
  function bit telling();
    return kept_rec.status == ST_OK && kept_rec.crc_ok && zero_rec.status == ST_OK &&
        !zero_rec.crc_ok;
  endfunction

endclass

// a job on the given symbols with a tag and buffer of its own, expecting the given record
function hk_tb_job hk_top_tests::late_crc_job(hk_job_cfg base, hk_tb_burst symbols, hk_cpl_rec rec,
                                              byte_q bytes);
  hk_job_cfg cfg;
  hk_tb_job  job;
  cfg = base.copy();
  cfg.tag = env.new_tag();
  cfg.data_addr = longint'(env.new_buffer((cfg.k - cfg.filler) / 8));
  job = new(cfg);
  job.burst = new();
  job.burst.tag = cfg.tag & 'hffff;
  job.burst.nv = symbols.nv;
  job.burst.sym_i = symbols.sym_i;
  job.burst.sym_q = symbols.sym_q;
  job.expected = env.model.record(cfg, 0, rec.status);
  job.expected.crc_ok = rec.crc_ok;
  job.expected.nonconv = rec.nonconv;
  job.expected.half_iters = rec.half_iters;
  job.out_bytes = bytes;
  job.add_window(env.monitor);
  return job;
endfunction

task hk_top_tests::late_crc_abort(hk_abort_crc_watch watch, hk_tb_ring ring, longint unsigned cycle,
                                  int port_delay);
  @(negedge env.ctl.clk);
  while (watch.now + longint'(port_delay) < cycle) @(negedge env.ctl.clk);
  env.apb.write(ring.reg_addr(RING_CTRL), 32'((ring.cap << 8) | 2));
endtask

// A decode job on two engines whose CRC passes after three to five
// half-iterations is aborted once per offset, in every cycle from
// LATE_CRC_LEAD before the first output address of a run without an abort
// to LATE_CRC_TRAIL after its record address, and a retransmission of the
// same process follows.
// The specification's rules, from the Abort, Status codes, Completion
// record, Stop rules and Soft buffer sections:
//
// * a job whose status is recorded up to the cycle of the ABORT write keeps
//   it, and every other job of the ring ends ABORTED, with CRC_OK,
//   NONCONV and HALF_ITERS zero;
// * OK means the block is written, and a failed output write would end the
//   job AXI_ERR, so the status cannot be OK before the last output write
//   response, and it has been recorded once the record address is out;
// * the image is released only by an output that passes its CRC (CRC_OK = 1),
//   and a job that ends with an error after its load pass keeps it, so a
//   retransmission after an ABORTED record combines with the first burst, and
//   one after an OK record starts from zeros.
//
// The load pass has ended once half-iteration 2 has run, because the first
// two half-iterations read every position of the three streams. The lockstep
// engines take at least L / (RADIX / 2) cycles for each later half-iteration,
// so a CRC pass after h half-iterations, and the first output address after
// it, come that many cycles times h - 2 after the load pass, and the window
// starts later than that. The bursts are the same at every offset and the
// bus answers in one cycle, so the offsets are taken from the first run. A
// run whose output address comes before its abort is checked against the
// load pass with its own time, and runs whose output moved are counted.
task hk_top_tests::abort_crc_pass();
  hk_abort_crc_watch watch;
  hk_abort_crc_case late;
  hk_job_model search;
  hk_tb_ring ring;
  hk_tb_job job;
  hk_tb_job retx_job;
  hk_tb_job batch[$];
  bit payload[$];
  bit covered[int];
  string passes;
  real ebn0;
  longint address_delay;
  longint record_delay;
  int reference_writes;
  int load_bound;
  int first_offset;
  int last_offset;
  int total;
  int runs;
  int port_delay;
  int aborted_runs;
  int ok_runs;
  int shifted_runs;
  bit found;
  bit hung;

  env.slave_cfg.latency_min = 1;
  env.slave_cfg.latency_max = 1;
  env.slave_cfg.ar_ready_pct = 100;
  env.slave_cfg.aw_ready_pct = 100;
  env.slave_cfg.w_ready_pct = 100;
  env.slave_cfg.r_valid_pct = 100;
  env.slave_cfg.b_valid_pct = 100;
  env.post_margin = LATE_CRC_POST_MARGIN;
  env.power_up();
  env.setup_ring(0, 8, 8);
  ring  = env.rings[0];
  watch = new(env);
  watch.start();

  // a first burst whose CRC passes late, and a retransmission that passes
  // only in the first burst's image
  late = new();
  late.first_cfg = env.decode_cfg(LATE_CRC_K, LATE_CRC_ENGINES, 3, 0, 0.5);
  env.place(late.first_cfg);
  late.first_cfg.max_half = LATE_CRC_MAX_HALF;
  late.retx_cfg = late.first_cfg.copy();
  late.retx_cfg.new_data = 0;
  late.retx_cfg.k0 = late.first_cfg.ncb() / 2;
  late.retx_cfg.e = late.first_cfg.e / 2;
  late.retx_cfg.max_half = LATE_CRC_RETX_MAX_HALF;

  // the engine split is free for a retransmission, and more engines decode it sooner
  late.retx_cfg.p = engines();
  late.retx_cfg.l = LATE_CRC_K / late.retx_cfg.p;
  late.retx_cfg.win = late.retx_cfg.l >= 64 ? 64 : 32;
  random_payload(late.first_cfg, payload);
  search = new(env.llr_w, env.kmax, env.num_map);

  found  = 1'b0;
  ebn0   = LATE_CRC_FIRST_EBN0;
  for (int n = 0; n < LATE_CRC_SEARCH && !found; n++) begin
    late.first_burst = env.burst_of(late.first_cfg, payload, env.esn0_for(late.first_cfg, ebn0));
    if (!late.predict_first(search)) break;
    if (late.first_rec.crc_ok) passes = {passes, $sformatf(" %0d", late.first_rec.half_iters)};
    if (late.first_rec.status != ST_OK || !late.first_rec.crc_ok) ebn0 += LATE_CRC_EBN0_STEP;
    else if (late.first_rec.half_iters < LATE_CRC_HALF_LEAST) ebn0 -= LATE_CRC_EBN0_STEP;
    else if (late.first_rec.half_iters > LATE_CRC_HALF_MOST) ebn0 += LATE_CRC_EBN0_STEP;
    else found = 1'b1;
  end
  hk_tb_log::check(found, $sformatf(
                   "no burst in %0d whose CRC passes after %0d to %0d half-iterations, passes after%s",
                   LATE_CRC_SEARCH,
                   LATE_CRC_HALF_LEAST,
                   LATE_CRC_HALF_MOST,
                   passes
                   ));
  if (!found) begin
    env.finish();
    return;
  end

  found = 1'b0;
  ebn0  = LATE_CRC_RETX_EBN0;
  for (int n = 0; n < LATE_CRC_SEARCH && !found; n++) begin
    late.retx_burst = env.burst_of(late.retx_cfg, payload, env.esn0_for(late.retx_cfg, ebn0));
    if (!late.predict_retx(search)) break;
    if (late.telling()) found = 1'b1;
    else if (late.zero_rec.crc_ok) ebn0 -= LATE_CRC_EBN0_STEP;
    else ebn0 += LATE_CRC_EBN0_STEP;
  end
  hk_tb_log::check(
      found, $sformatf(
      "no retransmission in %0d that passes its CRC in the kept image only", LATE_CRC_SEARCH));
  if (!found) begin
    env.finish();
    return;
  end
  hk_tb_log::note($sformatf(
                  "first job: CRC passes after %0d half-iterations; retransmission: kept image %0d half-iterations CRC_OK %0d, zeros %0d half-iterations CRC_OK %0d",
                  late.first_rec.half_iters,
                  late.kept_rec.half_iters,
                  late.kept_rec.crc_ok,
                  late.zero_rec.half_iters,
                  late.zero_rec.crc_ok
                  ));

  // first run without an abort, for the times of the output and the record
  job = late_crc_job(late.first_cfg, late.first_burst, late.first_rec, late.first_bytes);
  job.auto_burst = 1'b0;
  env.submit(job, 0);
  env.wait_fetched(job);
  watch.arm(job, ring);
  env.source.push(job.burst);
  batch = {job};
  env.wait_jobs(batch, LATE_CRC_JOB_LIMIT, "job without an abort");
  if (!job.done || watch.burst_end == 0 || watch.first_data_address == 0 ||
      watch.record_address == 0) begin
    hk_tb_log::error($sformatf(
                     "job without an abort: burst end %0d, first output address %0d, record address %0d",
                     watch.burst_end,
                     watch.first_data_address,
                     watch.record_address
                     ));
    env.finish();
    return;
  end
  address_delay = longint'(watch.first_data_address) - longint'(watch.burst_end);
  record_delay = longint'(watch.record_address) - longint'(watch.burst_end);
  reference_writes = watch.data_writes;

  // its image was released, so the retransmission starts from zeros
  retx_job = late_crc_job(late.retx_cfg, late.retx_burst, late.zero_rec, late.zero_bytes);
  env.submit(retx_job, 0);
  batch = {retx_job};
  env.wait_jobs(batch, LATE_CRC_JOB_LIMIT, "retransmission after an OK record");

  load_bound   = (late.first_rec.half_iters - 2) * late.first_cfg.l * 2 / env.radix;
  first_offset = -LATE_CRC_LEAD;
  if (first_offset < -load_bound + LATE_CRC_LOAD_MARGIN) begin
    first_offset = -load_bound + LATE_CRC_LOAD_MARGIN;
  end
  last_offset = int'(record_delay - address_delay) + LATE_CRC_TRAIL;
  total = last_offset - first_offset + 1;
  hk_tb_log::note($sformatf(
                  "output address %0d and record address %0d cycles after the burst, %0d output writes; offsets %0d to %0d, load pass over by %0d",
                  address_delay,
                  record_delay,
                  reference_writes,
                  first_offset,
                  last_offset,
                  -load_bound
                  ));

  runs = 0;
  aborted_runs = 0;
  ok_runs = 0;
  shifted_runs = 0;
  hung = 1'b0;

  // cycles from the call of the abort write to its access phase, corrected by each run
  port_delay = 3;

  while (covered.size() < total && runs < KILL_TRIES * total && !hung) begin
    longint target;
    int offset;
    int seen;
    int records_before;
    int waited;
    int shift;
    bit written;
    bit recorded;
    bit kept;
    string shown;

    offset = first_offset;
    while (covered.exists(offset)) offset++;

    job = late_crc_job(late.first_cfg, late.first_burst, late.first_rec, late.first_bytes);
    job.auto_burst = 1'b0;
    records_before = ring.records;
    env.submit(job, 0);
    env.wait_fetched(job);

    // no polling on the register port while the abort is placed, and the
    // record stays in the queue until its expectation is known
    ring.hold_cq = 1'b1;
    env.wait_cycles(32);
    watch.arm(job, ring);
    env.source.push(job.burst);
    waited = 0;
    while (watch.burst_end == 0 && waited < LATE_CRC_JOB_LIMIT) begin
      @(negedge env.ctl.clk);
      waited++;
    end
    if (watch.burst_end == 0) begin
      hk_tb_log::error($sformatf("offset %0d: the burst was not taken", offset));
      hung = 1'b1;
      break;
    end
    target = longint'(watch.burst_end) + address_delay + longint'(offset);
    late_crc_abort(watch, ring, longint'(target), port_delay);
    abort_reenable(ring, $sformatf("abort at offset %0d", offset));
    seen = int'(longint'(watch.abort) - longint'(watch.burst_end) - address_delay);
    port_delay += int'(longint'(watch.abort) - target);
    if (port_delay < 1) port_delay = 1;

    // the window is placed from the first run, and the output of this run is compared with it
    shift = 0;
    if (watch.first_data_address != 0 && watch.first_data_address <= watch.abort) begin
      shift = int'(longint'(watch.first_data_address) - longint'(watch.burst_end) - address_delay);
      if (shift != 0) shifted_runs++;
    end
    if (seen - shift <= -load_bound) begin
      hk_tb_log::error(
          $sformatf("abort at offset %0d, which may come before the end of the load pass", seen));
      hung = 1'b1;
      break;
    end

    // the legal records at this offset
    written = watch.data_writes == reference_writes && watch.data_responses == reference_writes &&
        watch.last_data_response <= watch.abort;
    recorded = watch.record_address != 0 && watch.record_address <= watch.abort;
    if (recorded) begin
      hk_tb_log::check(written, $sformatf(
                       "offset %0d: record address before the last output response", seen));
    end else if (!written) begin
      job.expected = env.model.record(job.cfg, job.slot, ST_ABORTED);
    end else begin
      // The block is written and the record address is not yet out. The
      // specification gives no cycle for the end of an OK decode job, so
      // both statuses are legal here.
      job.alternatives = {ST_ABORTED};
    end
    ring.hold_cq = 1'b0;
    batch = {job};
    env.wait_jobs(batch, LATE_CRC_JOB_LIMIT, $sformatf("job aborted at offset %0d", seen));
    if (!job.done) begin
      hung = 1'b1;
      break;
    end
    if (job.seen.status == ST_ABORTED) begin
      hk_tb_log::check(
          watch.record_address != 0 && watch.record_address <= watch.abort + RECOVERY_LIMIT,
          $sformatf(
          "offset %0d: ABORTED record address %0d cycles after the abort",
          seen,
          longint'(watch.record_address) - longint'(watch.abort)
          ));
    end

    // the image that the retransmission combines with
    if (job.seen.status == ST_ABORTED) begin
      kept = 1'b1;
    end else if (job.seen.status == ST_OK) begin
      kept = 1'b0;
    end else begin
      hk_tb_log::error($sformatf("offset %0d: status %0d", seen, job.seen.status));
      hung = 1'b1;
      break;
    end
    retx_job = late_crc_job(
        late.retx_cfg,
        late.retx_burst,
        kept ? late.kept_rec : late.zero_rec,
        kept ? late.kept_bytes : late.zero_bytes
    );
    env.submit(retx_job, 0);
    batch = {retx_job};
    env.wait_jobs(batch, LATE_CRC_JOB_LIMIT, $sformatf(
                  "retransmission after the abort at offset %0d", seen));
    if (!retx_job.done) begin
      hung = 1'b1;
      break;
    end
    hk_tb_log::check(ring.records - records_before == 2, $sformatf(
                     "offset %0d: %0d records, 2 expected", seen, ring.records - records_before));

    if (retx_job.seen.crc_ok == late.kept_rec.crc_ok &&
        retx_job.seen.half_iters == late.kept_rec.half_iters) begin
      shown = "the first burst's image";
    end else if (retx_job.seen.crc_ok == late.zero_rec.crc_ok &&
                 retx_job.seen.half_iters == late.zero_rec.half_iters) begin
      shown = "zeros";
    end else begin
      shown = "neither image";
    end
    hk_tb_log::note($sformatf(
                    "run %0d: abort at offset %0d, output address at %s and record address at %s from the abort, %0d output writes answered, status %0d, retransmission combined with %s",
                    runs,
                    seen,
                    watch.since_abort(
                        watch.first_data_address
                    ),
                    watch.since_abort(
                        watch.record_address
                    ),
                    watch.data_responses,
                    job.seen.status,
                    shown
                    ));
    if (kept) aborted_runs++;
    else ok_runs++;
    if (seen >= first_offset && seen <= last_offset) covered[seen] = 1'b1;
    runs++;
  end

  hk_tb_log::check(covered.size() == total, $sformatf(
                   "aborts hit %0d of the %0d offsets in %0d runs", covered.size(), total, runs));
  hk_tb_log::note($sformatf(
                  "%0d runs wrote their output at another time than the first run", shifted_runs));
  hk_tb_log::check(
      aborted_runs > 0 && ok_runs > 0, $sformatf(
      "%0d ABORTED and %0d OK records, the window misses the end of the job", aborted_runs, ok_runs
      ));
  env.wait_source();
  env.finish();
endtask
