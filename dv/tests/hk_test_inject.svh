// one read of ECC_INJECT, with the cycles it took
class hk_inject_sample;
  longint unsigned start;
  longint unsigned stop;
  bit [31:0] value;
endclass

function bit [31:0] hk_top_tests::inject_value(bit double_bit);
  return ECC_INJECT_ARM | (double_bit ? ECC_INJECT_DOUBLE : 0) | ECC_MEM_SOFT_BUFFER;
endfunction

// armed while nothing writes the soft buffer, so the arm must still be pending
task hk_top_tests::arm_idle(bit double_bit);
  env.apb.write(REG_ECC_INJECT, inject_value(double_bit));
  env.apb.read_check(REG_ECC_INJECT, inject_value(double_bit), '1, "ECC_INJECT armed while idle");
endtask

task hk_top_tests::read_inject(output hk_inject_sample sample);
  sample = new();
  sample.start = hk_tb_log::cycle;
  env.apb.read(REG_ECC_INJECT, sample.value);
  sample.stop = hk_tb_log::cycle;
endtask

// A new-data job that decodes and passes its CRC, so that its image is
// released and no corrupted word of it is spilled or read again later.
function hk_tb_job hk_top_tests::inject_job(int k);
  hk_job_cfg cfg;
  hk_tb_job job;
  bit payload[$];
  for (int attempt = 0; attempt < 8; attempt++) begin
    cfg = ecc_cfg(k);
    env.place(cfg);
    random_payload(cfg, payload);
    job = coded_job(cfg, payload, 2.0 + real'(attempt));
    if (job.expected.crc_ok) break;
    env.monitor.remove(job.window);
  end
  hk_tb_log::check(job.expected.crc_ok, $sformatf("bench: no K = %0d job passes its CRC", k));
  job.auto_burst = 1'b0;
  return job;
endfunction

// the burst goes out once the job is posted, and the call returns at its header
task hk_top_tests::start_burst(hk_tb_job job);
  env.rings[0].hold_cq = 1'b1;
  env.submit(job, 0);
  env.wait_fetched(job);
  env.source.push(job.burst);
  while (job.burst.header_cycle == 0 && !job.done) env.wait_cycles(1);
endtask

task hk_top_tests::release_record(hk_tb_job job);
  hk_tb_job batch[$];
  batch.push_back(job);
  env.rings[0].hold_cq = 1'b0;
  env.wait_jobs(batch, 20000, "job with injected errors");
endtask

// The arm is written again each time it reads 0, while the burst still has
// hundreds of symbols to combine. Every write therefore follows the word of
// the one before, so each gives its own corrupted word of this job, and each
// such word is read at least once when the job loads its image.
task hk_top_tests::inject_rearm_single();
  hk_tb_job job;
  hk_cpl_rec rec;
  hk_inject_sample sample;
  longint unsigned counts_start[4];
  longint unsigned counts_end[4];
  int arms;
  int symbols;

  wait_quiet(null);
  read_ecc_counts(counts_start);
  job = inject_job(1024);
  symbols = job.burst.sym_i.size();
  arm_idle(1'b0);
  start_burst(job);

  arms = 1;
  while (arms < INJECT_REARMS && job.burst.symbols_sent + INJECT_MARGIN < symbols) begin
    read_inject(sample);
    if (sample.value[8] == 1'b0) begin
      env.apb.write(REG_ECC_INJECT, inject_value(1'b0));
      arms++;
    end
  end
  do read_inject(sample); while (sample.value[8] && job.burst.symbols_sent < symbols);
  hk_tb_log::check(arms == INJECT_REARMS && sample.value == ECC_MEM_SOFT_BUFFER, $sformatf(
                   "%0d of %0d arms written, ECC_INJECT reads %08h with %0d of %0d symbols sent",
                   arms,
                   INJECT_REARMS,
                   sample.value,
                   job.burst.symbols_sent,
                   symbols
                   ));

  held_record(job, 100000, rec);
  hk_tb_log::check(rec.status == ST_OK && rec.ecc_corr >= arms, $sformatf(
                   "%0d single-bit injections in one job: status %0d, ECC_CORR %0d",
                   arms,
                   rec.status,
                   rec.ecc_corr
                   ));
  job.expected.ecc_corr = rec.ecc_corr;
  release_record(job);

  read_ecc_counts(counts_end);
  hk_tb_log::check(
      counts_end[COUNT_SB_CORR] - counts_start[COUNT_SB_CORR] == longint'(rec.ecc_corr) &&
      counts_end[COUNT_SB_UNCORR] == counts_start[COUNT_SB_UNCORR] &&
      counts_end[COUNT_EXT_CORR] == counts_start[COUNT_EXT_CORR] &&
      counts_end[COUNT_EXT_UNCORR] == counts_start[COUNT_EXT_UNCORR],
      $sformatf(
      "ECC counters moved by %0d %0d %0d %0d, record ECC_CORR %0d",
      counts_end[0] - counts_start[0],
      counts_end[1] - counts_start[1],
      counts_end[2] - counts_start[2],
      counts_end[3] - counts_start[3],
      rec.ecc_corr
      ));
  hk_tb_log::note($sformatf("%0d arms in one burst: ECC_CORR %0d", arms, rec.ecc_corr));
  env.apb.read_check(REG_ECC_INJECT, ECC_MEM_SOFT_BUFFER, '1, "ECC_INJECT after the re-arms");
endtask

// ECC_INJECT read back to back from the header on, to find where the first
// soft buffer word of a job is written: after the start of the last read of
// ARM = 1 and before the end of the first read of ARM = 0, in cycles after
// the header.
task hk_top_tests::inject_calibrate(output int last_armed, output int first_clear);
  hk_tb_job job;
  hk_cpl_rec rec;
  hk_inject_sample sample;
  longint unsigned header;

  wait_quiet(null);
  job = inject_job(INJECT_K);
  arm_idle(1'b0);
  start_burst(job);
  header = job.burst.header_cycle;
  last_armed = -1;
  first_clear = -1;
  while (first_clear < 0 && hk_tb_log::cycle < header + 2000) begin
    read_inject(sample);
    if (sample.value[8]) last_armed = int'(sample.start - header);
    else first_clear = int'(sample.stop - header);
  end
  hk_tb_log::check(first_clear >= 0, "the arm was not taken within 2,000 cycles of the header");

  held_record(job, 40000, rec);
  hk_tb_log::check(rec.status == ST_OK && rec.ecc_corr >= 1, $sformatf(
                   "calibration job: status %0d, ECC_CORR %0d", rec.status, rec.ecc_corr));
  job.expected.ecc_corr = rec.ecc_corr;
  release_record(job);
  hk_tb_log::note($sformatf(
                  "first soft buffer word after cycle %0d and before cycle %0d from the header",
                  last_armed,
                  first_clear
                  ));
endtask

// A single-bit arm is pending when the job starts, and a double-bit arm is
// written a fixed number of cycles after the header. Written before the
// first word, it replaces the pending arm. Written after it, it corrupts a
// later word of the same burst. Either way the job must end with ECC_ERR.
// A write in the very cycle of the first word is not decided by the ECC
// section, so one delay inside the calibrated window may end otherwise. A
// write takes effect a few cycles after the cycle it is aimed at, hence the
// lead on the window.
task hk_top_tests::inject_at(int delay, output hk_cpl_rec rec, output bit [31:0] after);
  hk_tb_job job;
  hk_cpl_rec decoded;
  longint unsigned counts_start[4];
  longint unsigned counts_end[4];
  longint unsigned aim;

  wait_quiet(null);
  read_ecc_counts(counts_start);
  job = inject_job(INJECT_K);
  decoded = job.expected;
  arm_idle(1'b0);
  start_burst(job);
  aim = job.burst.header_cycle + longint'(delay);
  while (hk_tb_log::cycle < aim) env.wait_cycles(1);
  env.apb.write(REG_ECC_INJECT, inject_value(1'b1));

  held_record(job, 40000, rec);
  if (rec.status == ST_OK) begin
    job.expected = decoded;
  end else begin
    job.expected = env.model.record(job.cfg, job.slot, ST_ECC_ERR);
    env.model.invalidate(job.cfg.proc);
  end
  job.expected.ecc_corr = rec.ecc_corr;
  release_record(job);
  read_ecc_counts(counts_end);
  env.apb.read(REG_ECC_INJECT, after);
  hk_tb_log::note($sformatf(
                  "double-bit arm %0d cycles after the header: status %0d, ECC_CORR %0d, ECC_INJECT %08h",
                  delay,
                  rec.status,
                  rec.ecc_corr,
                  after
                  ));

  // the arm of an ECC_ERR job was taken by the word that failed it
  if (rec.status == ST_ECC_ERR) begin
    hk_tb_log::check(
        counts_end[COUNT_SB_UNCORR] > counts_start[COUNT_SB_UNCORR] &&
        counts_end[COUNT_EXT_UNCORR] == counts_start[COUNT_EXT_UNCORR],
        $sformatf(
        "double-bit arm %0d cycles after the header: uncorrectable counters +%0d and +%0d",
        delay,
        counts_end[COUNT_SB_UNCORR] - counts_start[COUNT_SB_UNCORR],
        counts_end[COUNT_EXT_UNCORR] - counts_start[COUNT_EXT_UNCORR]
        ));
    hk_tb_log::check(after == (inject_value(1'b1) & ~ECC_INJECT_ARM), $sformatf(
                     "ECC_INJECT reads %08h after an arm %0d cycles after the header", after, delay
                     ));
  end
endtask

task hk_top_tests::inject_sweep();
  int last_armed;
  int first_clear;
  int delays[$];
  int undecided[$];

  inject_calibrate(last_armed, first_clear);
  for (int delay = last_armed - INJECT_SPREAD; delay <= first_clear + INJECT_SPREAD; delay++) begin
    if (delay >= 0) delays.push_back(delay);
  end
  for (int step = 16; step <= INJECT_FAR; step *= 2) delays.push_back(first_clear + step);

  // a job that ends OK kept the single-bit word, which it must have read
  foreach (delays[n]) begin
    hk_cpl_rec rec;
    bit [31:0] after;
    inject_at(delays[n], rec, after);
    if (rec.status == ST_ECC_ERR) continue;
    if (rec.status == ST_OK && rec.ecc_corr >= 1 && delays[n] >= last_armed - INJECT_WRITE_LEAD &&
        delays[n] <= first_clear) begin
      undecided.push_back(delays[n]);
    end else begin
      hk_tb_log::error($sformatf(
                       "double-bit arm %0d cycles after the header: status %0d, ECC_CORR %0d, ECC_INJECT %08h, ECC_ERR expected",
                       delays[n],
                       rec.status,
                       rec.ecc_corr,
                       after
                       ));
    end
  end
  hk_tb_log::check(
      undecided.size() <= 1, $sformatf(
      "double-bit arms lost at %0d delays near the first word: %p", undecided.size(), undecided));
endtask

// One double-bit arm per job, each written as soon as the last job has its
// record and the arm reads 0.
task hk_top_tests::inject_double_series();
  for (int n = 0; n < INJECT_SERIES; n++) begin
    hk_tb_job  job;
    hk_cpl_rec rec;
    wait_quiet(null);
    job = inject_job(INJECT_K);
    job.expected = env.model.record(job.cfg, 0, ST_ECC_ERR);
    env.model.invalidate(job.cfg.proc);
    arm_idle(1'b1);
    start_burst(job);
    held_record(job, 40000, rec);
    job.expected.ecc_corr = rec.ecc_corr;
    release_record(job);
    env.apb.read_check(REG_ECC_INJECT, inject_value(1'b1) & ~ECC_INJECT_ARM, '1,
                       "ECC_INJECT after a double-bit word");
  end
endtask

task hk_top_tests::inject_rearm();
  env.power_up();
  env.setup_ring(0, 8, 8);
  inject_rearm_single();
  inject_double_series();
  inject_sweep();
  env.finish();
endtask
