// AW and B handshakes of one output buffer and one completion queue
class hk_write_watch;

  virtual hk_axi_bus_if bus;
  longint unsigned data_base;
  longint unsigned data_end;
  longint unsigned queue_base;
  longint unsigned queue_end;

  bit open[int];
  int data_writes;
  int data_responses;
  int early_records;
  longint unsigned last_data_address;
  longint unsigned last_data_response;
  longint unsigned first_record_address;
  bit stop;

  function new(virtual hk_axi_bus_if bus, longint unsigned data_base, longint unsigned data_bytes,
               longint unsigned queue_base, longint unsigned queue_bytes);
    this.bus = bus;
    this.data_base = data_base;
    this.data_end = data_base + data_bytes;
    this.queue_base = queue_base;
    this.queue_end = queue_base + queue_bytes;
  endfunction

  // A record address in the cycle of the last B response counts as early,
  // because the block cannot have seen that response yet.
  task run();
    while (!stop) begin
      @(posedge bus.clk);
      if (!bus.rst_n) continue;
      if (bus.awvalid && bus.awready) begin
        longint unsigned addr;
        addr = longint'(bus.awaddr);
        if (addr >= data_base && addr < data_end) begin
          open[int'(bus.awid)] = 1'b1;
          data_writes++;
          last_data_address = hk_tb_log::cycle;
        end else if (addr >= queue_base && addr < queue_end) begin
          if (first_record_address == 0) first_record_address = hk_tb_log::cycle;
          if (open.size() != 0) early_records++;
        end
      end
      if (bus.bvalid && bus.bready && open.exists(int'(bus.bid))) begin
        open.delete(int'(bus.bid));
        data_responses++;
        last_data_response = hk_tb_log::cycle;
      end
    end
  endtask

endclass

function int hk_top_tests::nonnull_in_stream(hk_job_cfg cfg, int stream);
  int count;
  count = 0;
  for (int n = 0; n < cfg.stream_len(); n++) if (!cfg.is_null(stream, n)) count++;
  return count;
endfunction

function int hk_top_tests::segment_limit();
  hk_job_cfg cfg;
  cfg = new();
  return cfg.lmax(env.kmax, env.num_map);
endfunction

function int hk_top_tests::largest_segment(int parts);
  int length;
  length = segment_limit();
  if (env.kmax / parts < length) length = env.kmax / parts;
  return length / 8 * 8;
endfunction

// smallest power-of-two engine count that takes a block of k bits
function int hk_top_tests::fewest_engines(int k);
  int p;
  p = 1;
  while (k / p > segment_limit()) p = 2 * p;
  return p;
endfunction

function hk_job_cfg hk_top_tests::retransmission(hk_job_cfg first);
  hk_job_cfg cfg;
  cfg = first.copy();
  cfg.new_data = 0;
  cfg.tag = env.new_tag();
  cfg.data_addr = longint'(env.new_buffer((cfg.k - cfg.filler) / 8));
  return cfg;
endfunction

function void hk_top_tests::check_metric_range(hk_tb_job job);
  hk_tb_log::check(
      env.model.turbo.max_acs_gap < env.model.turbo.met_half_range() &&
                   env.model.turbo.max_spread < env.model.turbo.met_half_range(),
      $sformatf(
      "%s: model ACS gap %0d and spread %0d, half range %0d",
      job.name(),
      env.model.turbo.max_acs_gap,
      env.model.turbo.max_spread,
      env.model.turbo.met_half_range()
      ));
endfunction

task hk_top_tests::run_jobs(hk_job_cfg cfgs[$], real ebn0[$], int limit, string what);
  hk_tb_job batch[$];
  foreach (cfgs[n]) begin
    hk_tb_job job;
    job = env.decode_job(cfgs[n], env.esn0_for(cfgs[n], ebn0[n]));
    hk_tb_log::check(job.expected.status == ST_OK, $sformatf(
                     "%s: the model rejects %s", job.name(), cfgs[n].sprint()));
    hk_tb_log::note($sformatf(
                    "%s: %s, model half_iters %0d crc_ok %0d",
                    job.name(),
                    cfgs[n].sprint(),
                    job.expected.half_iters,
                    job.expected.crc_ok
                    ));
    env.submit(job, 0);
    batch.push_back(job);
  end
  env.wait_jobs(batch, limit, what);
endtask

// Segments of 8 steps on every engine, segments shorter than one window,
// and segments that end in a partial window.
task hk_top_tests::short_blocks();
  hk_job_cfg cfgs[$];
  real ebn0[$];
  hk_job_cfg cfg;
  int most;
  int steps;

  env.power_up();
  env.source.gap_pct = 10;
  env.setup_ring(0, 16, 16);
  most = engines();

  // K = 64 on up to eight engines
  for (int nu = 2; nu <= 4; nu++) begin
    cfg = env.decode_cfg(64, most < 8 ? most : 8, nu, nu - 2, 1.0 / 3.0);
    cfg.crc_sel = 1;
    cfg.crc_poly = 'h1021;
    cfg.term = nu != 3;
    cfg.max_half = 8;
    cfgs.push_back(cfg);
    ebn0.push_back(3.0);
  end

  // 8 steps on every engine, or the fewest that keep K at 64 or more
  steps = 8;
  while (steps * most < 64) steps += 8;
  cfg = env.decode_cfg(steps * most, most, 3, 0, 1.0 / 3.0);
  cfg.crc_sel = 1;
  cfg.crc_poly = 'h8005;
  cfg.stop_stab = 1;
  cfgs.push_back(cfg);
  ebn0.push_back(2.0);

  // L < W
  cfg = env.decode_cfg(40 * most, most, 4, 0, 1.0 / 3.0);
  cfg.win = 64;
  cfgs.push_back(cfg);
  ebn0.push_back(2.0);

  cfg = env.decode_cfg(56 * most, most, 2, 1, 0.5);
  cfg.win = 64;
  cfg.term = 0;
  cfgs.push_back(cfg);
  ebn0.push_back(3.0);

  // one full window and a last one of 8 steps
  cfg = env.decode_cfg(72 * most, most, 3, 0, 1.0 / 3.0);
  cfg.win = 64;
  cfgs.push_back(cfg);
  ebn0.push_back(2.0);

  cfg = env.decode_cfg(40 * most, most, 3, 2, 1.0 / 3.0);
  cfg.win = 32;
  cfgs.push_back(cfg);
  ebn0.push_back(3.0);

  // engine counts that are not a power of two
  if (env.num_map >= 6) begin
    cfg = env.decode_cfg(72, 3, 3, 0, 1.0 / 3.0);
    cfg.crc_sel = 1;
    cfg.crc_poly = 'h1021;
    cfgs.push_back(cfg);
    ebn0.push_back(3.0);

    cfg = env.decode_cfg(96, 6, 4, 0, 1.0 / 3.0);
    cfg.crc_sel = 1;
    cfg.crc_poly = 'h1021;
    cfgs.push_back(cfg);
    ebn0.push_back(3.0);
  end

  run_jobs(cfgs, ebn0, 200000, "short blocks");
  env.finish();
endtask

// The CRC passes after decoder 1 and the job stops there. A retransmission
// on the released process must start from zeros.
task hk_top_tests::crc_first();
  hk_tb_job  batch [$];
  hk_tb_job  job;
  hk_tb_job  again;
  hk_job_cfg cfg;
  hk_job_cfg cfgs  [$];
  hk_job_cfg later;

  env.power_up();
  env.setup_ring(0, 16, 16);

  // K = KMAX on the most engines, then smaller blocks with each CRC length
  cfg = env.decode_cfg(env.kmax, engines(), 3, 0, 1.0 / 3.0);
  cfgs.push_back(cfg);
  cfg = env.decode_cfg(1024, fewest_engines(1024), 2, 1, 1.0 / 3.0);
  cfg.crc_sel = 1;
  cfg.crc_poly = 'h1021;
  cfgs.push_back(cfg);
  cfg = env.decode_cfg(1024, engines(), 4, 2, 0.5);
  cfg.crc_sel = 3;
  cfg.crc_poly = 'h04c11db7;
  cfg.filler = 64;
  cfgs.push_back(cfg);

  foreach (cfgs[n]) begin
    cfgs[n].stop_crc = 1;
    cfgs[n].max_half = 16;
    job = env.decode_job(cfgs[n], env.esn0_for(cfgs[n], 12.0));
    hk_tb_log::check(
        job.expected.status == ST_OK && job.expected.half_iters == 1 && job.expected.crc_ok,
        $sformatf(
        "%s: the model stops after %0d half-iterations with CRC-%0d",
        job.name(),
        job.expected.half_iters,
        cfgs[n].crc_len()
        ));
    hk_tb_log::note($sformatf(
                    "%s: K %0d P %0d CRC-%0d, model half_iters %0d",
                    job.name(),
                    cfgs[n].k,
                    cfgs[n].p,
                    cfgs[n].crc_len(),
                    job.expected.half_iters
                    ));
    env.submit(job, 0);
    batch.push_back(job);
  end

  // a CRC pass without STOP_CRC runs on to the stability stop
  cfg = env.decode_cfg(1024, engines(), 3, 0, 1.0 / 3.0);
  cfg.stop_crc = 0;
  cfg.stop_stab = 1;
  job = env.decode_job(cfg, env.esn0_for(cfg, 12.0));
  hk_tb_log::check(job.expected.half_iters == 2 && job.expected.crc_ok, $sformatf(
                   "%s: the model gives %0d half-iterations, CRC_OK %0d",
                   job.name(),
                   job.expected.half_iters,
                   job.expected.crc_ok
                   ));
  env.submit(job, 0);
  batch.push_back(job);
  env.wait_jobs(batch, 400000, "CRC-first jobs");

  // released image, retransmission from zeros
  later = retransmission(job.cfg);
  later.stop_crc = 1;
  later.stop_stab = 0;
  again = env.decode_job(later, env.esn0_for(later, 1.0), 1'b1);
  env.submit(again, 0);
  batch.push_back(again);
  env.wait_jobs(batch, 200000, "retransmission after a CRC pass");
  env.finish();
endtask

// Transmissions that stop before the parity of encoder 2, and one that starts
// at the parity of encoder 2 and wraps past the systematic part, so that the
// parity of encoder 1 is never sent.
task hk_top_tests::puncture();
  hk_job_cfg cfgs[$];
  real ebn0[$];
  hk_job_cfg cfg;
  int k;
  int p;
  int first;
  int second;

  env.power_up();
  env.setup_ring(0, 16, 16);
  k   = env.kmax < 2048 ? env.kmax : 2048;
  p   = engines();

  // rate 1/2 from K0 = 0
  cfg = env.decode_cfg(k, p, 3, 0, 0.5);
  cfg.random_perm();
  cfgs.push_back(cfg);
  ebn0.push_back(5.0);

  // exactly every bit of v0 and v1
  cfg = env.decode_cfg(k, p, 4, 2, 0.5);
  cfg.random_perm();
  cfg.filler = 40;
  cfg.e = nonnull_in_stream(cfg, 0) + nonnull_in_stream(cfg, 1);
  cfg.e = cfg.e / cfg.qm() * cfg.qm();
  cfgs.push_back(cfg);
  ebn0.push_back(3.0);

  // v2, then v0 after the wrap
  for (int nu = 2; nu <= 4; nu += 2) begin
    cfg = env.decode_cfg(k, p, nu, nu == 2 ? 0 : 1, 0.5);
    cfg.random_perm();
    cfg.k0 = 64 * cfg.rows();
    cfg.e  = nonnull_in_stream(cfg, 2) + nonnull_in_stream(cfg, 0);
    cfg.e  = cfg.e / cfg.qm() * cfg.qm();
    cfgs.push_back(cfg);
    ebn0.push_back(5.0);
  end

  foreach (cfgs[n]) begin
    int pos[$];
    env.model.code.positions(cfgs[n], pos);
    first  = 0;
    second = 0;
    foreach (pos[i]) begin
      if (pos[i] >= 32 * cfgs[n].rows() && pos[i] < 64 * cfgs[n].rows()) first++;
      if (pos[i] >= 64 * cfgs[n].rows()) second++;
    end
    if (cfgs[n].k0 == 0) begin
      hk_tb_log::check(second == 0 && first > 0, $sformatf(
                       "case %0d sends %0d bits of v2", n, second));
    end else begin
      hk_tb_log::check(first == 0 && second > 0, $sformatf("case %0d sends %0d bits of v1", n, first
                       ));
    end
  end

  run_jobs(cfgs, ebn0, 400000, "punctured jobs");
  env.finish();
endtask

// Every channel LLR saturated on 16 states, then a retransmission of the
// same codeword that combines into the saturated image.
task hk_top_tests::saturate();
  hk_tb_job batch[$];
  hk_tb_job job;
  hk_job_cfg cfg;
  hk_job_cfg cfgs[$];
  int k;
  int p;
  int llr_max;
  bit payload[$];

  env.power_up();
  env.setup_ring(0, 16, 16);
  llr_max = (1 << (env.llr_w - 1)) - 1;
  k = env.kmax < 2048 ? env.kmax : 2048;
  p = engines();

  cfg = env.decode_cfg(k, p, 4, 0, 1.0 / 3.0);
  cfgs.push_back(cfg);
  cfg = env.decode_cfg(k / 2, p, 4, 1, 0.5);
  cfgs.push_back(cfg);
  cfg = env.decode_cfg(k, p, 4, 2, 1.0 / 3.0);
  cfg.random_perm();
  cfgs.push_back(cfg);

  foreach (cfgs[n]) begin
    int llr[$];
    int unsaturated;
    cfgs[n].crc_sel = 0;
    cfgs[n].stop_crc = 0;
    cfgs[n].stop_stab = 0;
    cfgs[n].max_half = 6;
    cfgs[n].scale = 16;
    cfgs[n].frac = 3;
    env.place(cfgs[n]);
    random_payload(cfgs[n], payload);
    job = env.decode_payload(cfgs[n], payload, 50.0);

    env.model.demap.burst(cfgs[n], job.burst.nv, job.burst.sym_i, job.burst.sym_q, llr);
    unsaturated = 0;
    foreach (llr[i]) if (llr[i] != llr_max && llr[i] != -llr_max) unsaturated++;
    hk_tb_log::check(unsaturated == 0, $sformatf(
                     "%s: %0d of %0d channel LLRs below %0d at NV %0d",
                     job.name(),
                     unsaturated,
                     llr.size(),
                     llr_max,
                     job.burst.nv
                     ));
    hk_tb_log::note($sformatf(
                    "%s: %s, %0d LLRs at NV %0d, model ACS gap %0d spread %0d",
                    job.name(),
                    cfgs[n].sprint(),
                    llr.size(),
                    job.burst.nv,
                    env.model.turbo.max_acs_gap,
                    env.model.turbo.max_spread
                    ));
    check_metric_range(job);
    env.submit(job, 0);
    batch.push_back(job);
  end
  env.wait_jobs(batch, 400000, "saturated jobs");

  // the last codeword again on its process, combining at the limit
  cfg = retransmission(cfgs[cfgs.size()-1]);
  job = env.decode_payload(cfg, payload, 50.0);
  check_metric_range(job);
  env.submit(job, 0);
  batch.push_back(job);
  env.wait_jobs(batch, 200000, "saturated retransmission");
  env.finish();
endtask

// Output writes of ring 0's job are held by slow B responses when ring 0 is
// aborted. Ring 1 runs jobs throughout.
task hk_top_tests::abort_writes();
  hk_job_cfg cfg;
  hk_tb_job victim;
  hk_tb_job others[$];
  hk_tb_job batch[$];
  hk_axi_region held;
  hk_write_watch watch;
  longint unsigned abort_cycle;
  longint unsigned done_cycle;
  longint unsigned out_bytes;
  bit [31:0] value;
  int open_at_abort;
  int waited;

  env.power_up();
  env.slave_cfg.aw_ready_pct = 100;
  env.slave_cfg.w_ready_pct  = 100;
  env.setup_ring(0, 4, 4);
  env.setup_ring(1, 16, 16);

  cfg = env.decode_cfg(env.kmax, engines(), 3, 0, 1.0 / 3.0);
  cfg.stop_crc = 0;
  cfg.max_half = 4;
  victim = env.decode_job(cfg, env.esn0_for(cfg, 2.0));
  victim.expected = env.model.record(cfg, 0, ST_ABORTED);
  out_bytes = longint'((cfg.k - cfg.filler) / 8);

  // B responses 400 to 600 cycles after the last data beat, inside DMA_TIMEOUT
  held = new(longint'(cfg.data_addr), out_bytes, REGION_LATE, 400, 600);
  env.slave.add_region(held);
  watch = new(
      env.bus,
      longint'(cfg.data_addr),
      out_bytes,
      env.rings[0].cq_window.base,
      env.rings[0].cq_window.size
  );
  fork
    watch.run();
  join_none

  env.submit(victim, 0);
  batch.push_back(victim);
  for (int n = 0; n < 2; n++) begin
    cfg = env.decode_cfg(512, 1, 3, 0, 0.5);
    others.push_back(env.decode_job(cfg, env.esn0_for(cfg, 3.0)));
    env.submit(others[n], 1);
    batch.push_back(others[n]);
  end

  while (watch.data_writes == 0 && !victim.done && hk_tb_log::cycle < 1500000) env.wait_cycles(1);

  // ring 1 jobs that run while the abort is carried out
  for (int n = 2; n < 5; n++) begin
    cfg = env.decode_cfg(512, 1, 3, 0, 0.5);
    others.push_back(env.decode_job(cfg, env.esn0_for(cfg, 3.0)));
    env.submit(others[n], 1);
    batch.push_back(others[n]);
  end

  // up to four output writes open, or 300 cycles after the first
  waited = 0;
  while (watch.open.size() < 4 && !victim.done && waited < 300) begin
    env.wait_cycles(1);
    waited++;
  end

  env.apb.write(env.rings[0].reg_addr(RING_CTRL), 32'((env.rings[0].cap << 8) | 2));
  abort_cycle   = hk_tb_log::cycle;
  open_at_abort = watch.open.size();
  hk_tb_log::note($sformatf(
                  "abort with %0d of %0d output writes open", open_at_abort, watch.data_writes));
  hk_tb_log::check(open_at_abort > 0, "no output write of the job was open at the abort");

  waited = 0;
  do begin
    env.apb.read(env.rings[0].reg_addr(RING_STATUS), value);
    waited++;
  end while (!value[0] && waited < 1000);
  done_cycle = hk_tb_log::cycle;
  hk_tb_log::check(value[0] == 1'b1, $sformatf(
                   "ring 0 RING_STATUS reads %08h after the abort", value));
  hk_tb_log::note($sformatf("ABORT_DONE read %0d cycles after the abort", done_cycle - abort_cycle
                  ));
  hk_tb_log::check(done_cycle <= abort_cycle + 2000, $sformatf(
                   "ABORT_DONE read %0d cycles after the abort", done_cycle - abort_cycle));
  env.apb.write(env.rings[0].reg_addr(RING_STATUS), 32'h1);

  env.wait_jobs(batch, 400000, "aborted job and ring 1 jobs");
  watch.stop = 1'b1;

  hk_tb_log::note($sformatf(
                  "last output response at %0d, first record address at %0d",
                  watch.last_data_response,
                  watch.first_record_address
                  ));
  hk_tb_log::check(watch.data_responses == watch.data_writes, $sformatf(
                   "%0d of %0d output writes answered", watch.data_responses, watch.data_writes));
  hk_tb_log::check(
      watch.early_records == 0 && watch.first_record_address > watch.last_data_response, $sformatf(
      "record write at %0d, last output response at %0d",
      watch.first_record_address,
      watch.last_data_response
      ));
  hk_tb_log::check(
      watch.last_data_address <= abort_cycle + 200, $sformatf(
      "output write issued %0d cycles after the abort", watch.last_data_address - abort_cycle));
  foreach (others[n]) begin
    hk_tb_log::check(others[n].done && others[n].seen.status == ST_OK, $sformatf(
                     "%s did not complete", others[n].name()));
  end
  hk_tb_log::check(others[others.size()-1].done_cycle > abort_cycle,
                   "every ring 1 job ended before the abort");
  env.finish();
endtask

// K = KMAX at the largest power-of-two engine count, and every engine when
// NUM_MAP is not a power of two
task hk_top_tests::kmax_blocks();
  hk_job_cfg cfgs[$];
  real ebn0[$];
  hk_job_cfg cfg;
  int length;

  env.power_up();
  env.setup_ring(0, 8, 8);

  cfg = env.decode_cfg(env.kmax, engines(), 3, 0, 1.0 / 3.0);
  cfg.max_half = 8;
  cfgs.push_back(cfg);
  ebn0.push_back(1.0);

  if (engines() != env.num_map) begin
    length = largest_segment(env.num_map);
    cfg = env.decode_cfg(env.num_map * length, env.num_map, 4, 1, 1.0 / 3.0);
    cfg.max_half = 8;
    cfgs.push_back(cfg);
    ebn0.push_back(3.0);
  end

  run_jobs(cfgs, ebn0, 600000, "KMAX jobs");
  env.finish();
endtask
