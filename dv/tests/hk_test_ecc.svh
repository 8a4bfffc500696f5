function string hk_top_tests::ecc_mem_name(int mem);
  case (mem)
    ECC_MEM_SOFT_BUFFER: return "soft buffer";
    ECC_MEM_EXTRINSIC_A: return "extrinsic A";
    default: return "extrinsic B";
  endcase
endfunction

// Every position is sent once and decoding runs four half-iterations, so a
// word written to A in half-iteration 2 is read again in half-iteration 3.
function hk_job_cfg hk_top_tests::ecc_cfg(int k);
  hk_job_cfg cfg;
  cfg = env.decode_cfg(k, k >= 512 ? engines() : 1, 3, 0, 1.0 / 3.0);
  cfg.e = cfg.nonnull_count();
  cfg.stop_crc = 0;
  cfg.stop_stab = 0;
  cfg.max_half = 4;
  return cfg;
endfunction

// decode job for a given payload, so that a retransmission can carry the same codeword
function hk_tb_job hk_top_tests::coded_job(hk_job_cfg cfg, bit payload[$], real ebn0_db);
  return env.decode_payload(cfg, payload, env.esn0_for(cfg, ebn0_db));
endfunction

function void hk_top_tests::random_payload(hk_job_cfg cfg, output bit payload[$]);
  payload = {};
  repeat (cfg.k - cfg.filler - cfg.crc_len()) payload.push_back(1'($urandom));
endfunction

task hk_top_tests::read_ecc_counts(output longint unsigned counts[4]);
  int addr[4] = '{REG_ECC_SB_CORR, REG_ECC_SB_UNCORR, REG_ECC_EXT_CORR, REG_ECC_EXT_UNCORR};
  foreach (addr[i]) begin
    bit [31:0] value;
    env.apb.read(addr[i], value);
    counts[i] = longint'(value);
  end
endtask

task hk_top_tests::arm_ecc(int mem, bit double_bit);
  bit [31:0] value;
  value = ECC_INJECT_ARM | (double_bit ? ECC_INJECT_DOUBLE : 0) | mem;
  env.apb.write(REG_ECC_INJECT, value);
  env.apb.read_check(REG_ECC_INJECT, value, '1, "ECC_INJECT while armed");
endtask

// nothing combining or decoding, so the next word written belongs to the next job
task hk_top_tests::wait_quiet(hk_ring_feeder feeder, int limit = 200000);
  int waited;
  if (feeder != null) feeder.paused = 1'b1;
  env.wait_jobs(env.jobs, limit, "jobs before an injection");
  env.wait_source();
  waited = 0;
  while (feeder != null && feeder.busy() && waited < limit) begin
    env.wait_cycles(16);
    waited += 16;
  end
  if (feeder != null && feeder.busy()) hk_tb_log::error("background ring still busy");
endtask

// Waits, with the ring's queue held, until the job's record is in memory,
// and returns it without taking it from the queue.
task hk_top_tests::held_record(hk_tb_job job, int limit, output hk_cpl_rec rec);
  hk_tb_ring ring;
  bit [31:0] tail;
  byte_q bytes;
  longint unsigned addr;
  int waited;

  ring   = env.rings[job.ring];
  waited = 0;
  do begin
    env.wait_cycles(32);
    waited += 32;
    env.apb.read(ring.reg_addr(RING_CQ_TAIL), tail);
  end while (int'(tail[15:0]) == ring.cq_head && waited < limit);
  rec = new();
  if (int'(tail[15:0]) == ring.cq_head) begin
    hk_tb_log::error($sformatf("%s: no record within %0d cycles", job.name(), limit));
    return;
  end
  addr = ring.cq_base + longint'(CPL_BYTES * ring.cq_head);
  for (int b = 0; b < CPL_BYTES; b++) bytes.push_back(env.mem.read_byte(addr + longint'(b)));
  rec.parse_bytes(bytes);
  hk_tb_log::check(
      rec.ring_slot == job.slot, $sformatf(
      "ring %0d: first record names entry %0d, %s expected", job.ring, rec.ring_slot, job.name()));
endtask

// A single-bit error in each memory is corrected and counted, and the block
// still decodes as the model says.
task hk_top_tests::ecc_single(int mem);
  hk_job_cfg cfg;
  hk_tb_job job;
  hk_tb_job batch[$];
  hk_cpl_rec rec;
  longint unsigned counts_start[4];
  longint unsigned counts_end[4];
  bit payload[$];
  longint unsigned corr;
  longint unsigned other_corr;

  wait_quiet(null);
  read_ecc_counts(counts_start);
  cfg = ecc_cfg(512);
  env.place(cfg);
  random_payload(cfg, payload);
  job = coded_job(cfg, payload, 2.0);
  arm_ecc(mem, 1'b0);

  env.rings[0].hold_cq = 1'b1;
  env.submit(job, 0);
  batch.push_back(job);
  held_record(job, 100000, rec);

  // How often one word is read is the block's own choice, so the field is
  // held to at least one here and to the global counter below.
  hk_tb_log::check(rec.ecc_corr >= 1, $sformatf(
                   "single-bit error in the %s: ECC_CORR %0d", ecc_mem_name(mem), rec.ecc_corr));
  if (rec.ecc_corr >= 1) job.expected.ecc_corr = rec.ecc_corr;
  env.rings[0].hold_cq = 1'b0;
  env.wait_jobs(batch, 20000, "job with a single-bit error");

  read_ecc_counts(counts_end);
  corr = mem == ECC_MEM_SOFT_BUFFER ? counts_end[COUNT_SB_CORR] - counts_start[COUNT_SB_CORR] :
      counts_end[COUNT_EXT_CORR] - counts_start[COUNT_EXT_CORR];
  other_corr = mem == ECC_MEM_SOFT_BUFFER ? counts_end[COUNT_EXT_CORR] - counts_start[COUNT_EXT_CORR] :
      counts_end[COUNT_SB_CORR] - counts_start[COUNT_SB_CORR];
  hk_tb_log::note($sformatf(
                  "single-bit error in the %s: ECC_CORR %0d, corrected-word counter +%0d",
                  ecc_mem_name(
                      mem
                  ),
                  rec.ecc_corr,
                  corr
                  ));
  hk_tb_log::check(
      corr == longint'(rec.ecc_corr), $sformatf(
      "%s: corrected-word counter +%0d, record ECC_CORR %0d", ecc_mem_name(mem), corr, rec.ecc_corr
      ));
  hk_tb_log::check(
      other_corr == 0 && counts_end[COUNT_SB_UNCORR] == counts_start[COUNT_SB_UNCORR] &&
                       counts_end[COUNT_EXT_UNCORR] == counts_start[COUNT_EXT_UNCORR],
      $sformatf(
      "%s single-bit error moved other counters: %0d %0d %0d",
      ecc_mem_name(
          mem
      ),
      other_corr,
      counts_end[COUNT_SB_UNCORR] - counts_start[COUNT_SB_UNCORR],
      counts_end[COUNT_EXT_UNCORR] - counts_start[COUNT_EXT_UNCORR]
      ));
  env.apb.read_check(REG_ECC_INJECT, 32'(mem), '1,
                     "ECC_INJECT after the corrupted word was written");
endtask

// A double-bit error ends the job with ECC_ERR while another ring goes on.
// A retransmission of the same process follows, and the model, told what
// became of the image, gives its result.
task hk_top_tests::ecc_double(int mem, hk_ring_feeder feeder);
  hk_job_cfg cfg;
  hk_job_cfg again_cfg;
  hk_tb_job first;
  hk_tb_job again;
  hk_tb_job batch[$];
  hk_job_model other;
  hk_cpl_rec other_rec;
  longint unsigned counts_start[4];
  longint unsigned counts_end[4];
  bit payload[$];
  int proc;
  int background;

  wait_quiet(feeder);
  read_ecc_counts(counts_start);
  cfg = ecc_cfg(512);
  env.place(cfg);
  proc = cfg.proc;
  random_payload(cfg, payload);
  first = coded_job(cfg, payload, -1.0);
  first.expected = env.model.record(cfg, 0, ST_ECC_ERR);

  // only a soft buffer error invalidates the image, and an ECC_ERR job never releases it
  if (mem == ECC_MEM_SOFT_BUFFER) env.model.invalidate(proc);
  else env.model.image_held[proc] = 1;

  feeder.reserved_proc = proc;
  arm_ecc(mem, 1'b1);
  env.submit(first, 0);
  batch.push_back(first);
  while (first.burst.header_cycle == 0 && !first.done) env.wait_cycles(1);
  background = feeder.jobs.size();
  feeder.paused = 1'b0;

  env.wait_jobs(batch, 60000, "job with a double-bit error");
  hk_tb_log::note($sformatf(
                  "double-bit error in the %s: record status %0d at cycle %0d",
                  ecc_mem_name(
                      mem
                  ),
                  first.seen == null ? -1 : first.seen.status,
                  first.done_cycle
                  ));

  // ring 1 keeps off the process, so the model sees its jobs in order
  again_cfg = cfg.copy();
  again_cfg.tag = env.new_tag();
  again_cfg.data_addr = longint'(env.new_buffer((cfg.k - cfg.filler) / 8));
  again_cfg.new_data = 0;
  again_cfg.stop_crc = 1;
  again_cfg.max_half = 16;
  again = coded_job(again_cfg, payload, -1.0);

  // the same burst on the other outcome of the image must decode differently,
  // or the retransmission would not show what became of it
  other = new(env.llr_w, env.kmax, env.num_map);
  void'(other.decode_job(cfg, first.burst.nv, first.burst.sym_i, first.burst.sym_q, 0, other_rec));
  if (mem == ECC_MEM_SOFT_BUFFER) other.image_held[proc] = 1;
  else other.invalidate(proc);
  void'(other.decode_job(
      again_cfg, again.burst.nv, again.burst.sym_i, again.burst.sym_q, 0, other_rec
  ));
  hk_tb_log::check(!other_rec.same_as(again.expected) || other.out_bytes != again.out_bytes,
                   $sformatf(
                   "bench: the retransmission after the %s error decodes alike with or without the image",
                   ecc_mem_name(
                       mem
                   )
                   ));
  hk_tb_log::note($sformatf(
                  "retransmission expected: crc_ok %0d half_iters %0d, with the image %s: crc_ok %0d half_iters %0d",
                  again.expected.crc_ok,
                  again.expected.half_iters,
                  mem == ECC_MEM_SOFT_BUFFER ? "kept" : "dropped",
                  other_rec.crc_ok,
                  other_rec.half_iters
                  ));
  env.submit(again, 0);
  batch.push_back(again);
  env.wait_jobs(batch, 60000, "retransmission after a double-bit error");
  feeder.reserved_proc = -1;

  wait_quiet(feeder);
  hk_tb_log::check(feeder.done_after(first.done_cycle, background) > 0, $sformatf(
                   "no job of ring %0d completed after the %s error", feeder.ring, ecc_mem_name(mem)
                   ));
  read_ecc_counts(counts_end);
  if (mem == ECC_MEM_SOFT_BUFFER) begin
    hk_tb_log::check(
        counts_end[COUNT_SB_UNCORR] > counts_start[COUNT_SB_UNCORR] && counts_end[COUNT_EXT_UNCORR] == counts_start[COUNT_EXT_UNCORR],
        $sformatf(
        "soft buffer double-bit error: uncorrectable counters +%0d and +%0d",
        counts_end[COUNT_SB_UNCORR] - counts_start[COUNT_SB_UNCORR],
        counts_end[COUNT_EXT_UNCORR] - counts_start[COUNT_EXT_UNCORR]
        ));
  end else begin
    hk_tb_log::check(
        counts_end[COUNT_EXT_UNCORR] > counts_start[COUNT_EXT_UNCORR] && counts_end[COUNT_SB_UNCORR] == counts_start[COUNT_SB_UNCORR],
        $sformatf(
        "%s double-bit error: uncorrectable counters +%0d and +%0d",
        ecc_mem_name(
            mem
        ),
        counts_end[COUNT_SB_UNCORR] - counts_start[COUNT_SB_UNCORR],
        counts_end[COUNT_EXT_UNCORR] - counts_start[COUNT_EXT_UNCORR]
        ));
  end
  hk_tb_log::check(
      counts_end[COUNT_SB_CORR] == counts_start[COUNT_SB_CORR] && counts_end[COUNT_EXT_CORR] == counts_start[COUNT_EXT_CORR],
      $sformatf(
      "%s double-bit error: corrected-word counters +%0d and +%0d",
      ecc_mem_name(
          mem
      ),
      counts_end[COUNT_SB_CORR] - counts_start[COUNT_SB_CORR],
      counts_end[COUNT_EXT_CORR] - counts_start[COUNT_EXT_CORR]
      ));
  env.apb.read_check(REG_ECC_INJECT, 32'(ECC_INJECT_DOUBLE | mem), '1,
                     "ECC_INJECT after the corrupted word was written");
endtask

task hk_top_tests::ecc();
  hk_ring_feeder feeder;

  env.power_up();
  env.setup_ring(0, 8, 8);
  env.setup_ring(1, 16, 16);
  feeder = new(env, 1);
  feeder.paused = 1'b1;
  fork
    feeder.run();
  join_none

  for (int mem = ECC_MEM_SOFT_BUFFER; mem <= ECC_MEM_EXTRINSIC_B; mem++) ecc_single(mem);
  for (int mem = ECC_MEM_SOFT_BUFFER; mem <= ECC_MEM_EXTRINSIC_B; mem++) ecc_double(mem, feeder);

  feeder.stopped = 1'b1;
  wait_quiet(feeder);
  env.finish();
endtask
