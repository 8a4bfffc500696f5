class hk_tb_stats;
  longint unsigned jobs_ok;
  longint unsigned jobs_err;
  longint unsigned crc_fail;
  longint unsigned nonconv;
  longint unsigned half_iters;
  longint unsigned bits;
  longint unsigned ecc_corr;

  function void clear();
    clear_registers();
    ecc_corr = 0;
  endfunction

  // the six that STAT_CLEAR zeroes
  function void clear_registers();
    jobs_ok = 0;
    jobs_err = 0;
    crc_fail = 0;
    nonconv = 0;
    half_iters = 0;
    bits = 0;
  endfunction
endclass

class hk_tb_scoreboard;

  hk_axi_mem mem;
  hk_tb_axi_monitor monitor;
  hk_tb_stats stats[NUM_RINGS];
  int records;
  int mismatches;

  // called back when a job completes, to free its tag, process and buffer
  hk_tb_job finished[$];

  function new(hk_axi_mem mem, hk_tb_axi_monitor monitor);
    this.mem = mem;
    this.monitor = monitor;
    foreach (stats[r]) begin
      stats[r] = new();
      stats[r].clear();
    end
  endfunction

  function bit status_allowed(hk_tb_job job, int status);
    if (status == job.expected.status) return 1'b1;
    foreach (job.alternatives[i]) if (job.alternatives[i] == status) return 1'b1;
    return 1'b0;
  endfunction

  function void record(hk_tb_ring ring, hk_cpl_rec rec, longint unsigned addr);
    hk_tb_job  job;
    hk_cpl_rec expected;
    records++;
    if (!ring.slots.exists(rec.ring_slot)) begin
      hk_tb_log::error($sformatf(
                       "ring %0d: record for entry %0d, which holds no job: %s",
                       ring.index,
                       rec.ring_slot,
                       rec.sprint()
                       ));
      return;
    end
    job = ring.slots[rec.ring_slot];
    ring.slots.delete(rec.ring_slot);
    job.done = 1'b1;
    job.seen = rec;
    if (job.window != null) monitor.remove(job.window);
    job.done_cycle = monitor.record_cycle.exists(addr) ? monitor.record_cycle[addr] :
        hk_tb_log::cycle;

    // a listed alternative status is judged against a record of that status
    expected = job.expected;
    if (rec.status != expected.status && status_allowed(job, rec.status)) begin
      expected = new();
      expected.status = rec.status;

      // a job killed before its descriptor read was presented gives TAG and ENCODE as 0
      expected.encode = job.fetch_issued ? job.expected.encode : 1'b0;
      expected.tag = job.fetch_issued ? job.expected.tag : 0;
      expected.ring_slot = job.expected.ring_slot;
    end
    hk_tb_log::checks++;
    if (!rec.same_as(expected) || rec.ecc_corr != expected.ecc_corr) begin
      mismatches++;
      hk_tb_log::error($sformatf("%s: record %s", job.name(), rec.sprint()));
      hk_tb_log::error($sformatf("%s: expected %s", job.name(), expected.sprint()));
    end else if (rec.status == ST_OK && job.is_decode()) begin
      check_output(job);
    end

    count(ring.index, job, expected);
    finished.push_back(job);
  endfunction

  function void check_output(hk_tb_job job);
    int wrong;
    int first;
    wrong = 0;
    first = -1;
    foreach (job.out_bytes[i]) begin
      byte unsigned value;
      value = mem.read_byte(longint'(job.cfg.data_addr) + longint'(i));
      if (value != job.out_bytes[i]) begin
        if (first < 0) first = i;
        wrong++;
      end
    end
    hk_tb_log::checks++;
    if (wrong != 0) begin
      mismatches++;
      hk_tb_log::error($sformatf(
                       "%s: %0d of %0d output bytes differ from the model, first %0d",
                       job.name(),
                       wrong,
                       job.out_bytes.size(),
                       first
                       ));
    end
  endfunction

  // Counts follow the expected record, so a wrong record does not move the
  // statistics check along with it.
  function void count(int ring, hk_tb_job job, hk_cpl_rec rec);
    stats[ring].ecc_corr += longint'(rec.ecc_corr);
    if (rec.status != ST_OK) begin
      stats[ring].jobs_err = saturate(stats[ring].jobs_err + 1);
      return;
    end
    stats[ring].jobs_ok = saturate(stats[ring].jobs_ok + 1);
    if (!job.is_decode()) return;
    if (job.cfg.crc_sel != 0 && !rec.crc_ok) stats[ring].crc_fail = saturate(stats[ring].crc_fail + 1);
    if (rec.nonconv) stats[ring].nonconv = saturate(stats[ring].nonconv + 1);
    stats[ring].half_iters = saturate(stats[ring].half_iters + longint'(rec.half_iters));
    stats[ring].bits = saturate(stats[ring].bits + longint'(job.cfg.k - job.cfg.filler));
  endfunction

  static function longint unsigned saturate(longint unsigned value);
    return value > 64'hffff_ffff ? 64'hffff_ffff : value;
  endfunction

  function longint unsigned ecc_corr_total();
    longint unsigned total;
    total = 0;
    foreach (stats[r]) total += stats[r].ecc_corr;
    return total;
  endfunction

endclass
