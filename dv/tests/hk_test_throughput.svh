// Target 1: 8PSK, K = 6,144, rate 1/3, six full iterations, back-to-back
// jobs. The rate is taken between the first and the last completion record,
// so the pipeline fill of the first job is left out.
task hk_top_tests::throughput();
  hk_job_cfg cfg;
  hk_tb_job batch[$];
  longint unsigned done_at[$];
  int count;
  int k;
  real rate;

  env.power_up();
  env.slave_cfg.ar_ready_pct = 100;
  env.slave_cfg.aw_ready_pct = 100;
  env.slave_cfg.w_ready_pct  = 100;
  env.slave_cfg.r_valid_pct  = 100;
  env.slave_cfg.b_valid_pct  = 100;
  env.slave_cfg.latency_max  = 20;
  env.setup_ring(0, 16, 16);

  k = env.kmax < 6144 ? env.kmax : 6144;
  count = 6;
  for (int n = 0; n < count; n++) begin
    hk_tb_job job;
    cfg = env.decode_cfg(k, engines(), 3, 1, 1.0 / 3.0);
    cfg.stop_crc = 0;
    cfg.stop_stab = 0;
    cfg.max_half = 12;
    job = env.decode_job(cfg, env.esn0_for(cfg, 2.5));
    env.submit(job, 0);
    batch.push_back(job);
  end
  env.wait_jobs(batch, 40000 * count, "throughput jobs");

  foreach (batch[n]) done_at.push_back(batch[n].done_cycle);
  done_at.sort();
  if (done_at.size() == count && done_at[count-1] > done_at[0]) begin
    rate = real'((count - 1) * k) / real'(done_at[count-1] - done_at[0]);
  end else begin
    rate = 0.0;
  end
  $display("throughput: %0.3f decoded bits per clock over %0d jobs of K = %0d (target %0.2f)",
           rate, count, k, THROUGHPUT_TARGET);
  hk_tb_log::check(rate >= THROUGHPUT_TARGET, $sformatf(
                   "throughput %0.3f bits per clock is below %0.2f", rate, THROUGHPUT_TARGET));
  env.finish();
endtask
