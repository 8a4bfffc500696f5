// K = 64 with F1 = 7 and F2 = 16 is valid, and the paired generators of a
// radix-4 engine leave the range on it if their two-step update adds three
// operands. K = 96 with F1 = 1 and F2 = 6 is valid. K = 96 with F1 = 1 and
// F2 = 2 is no permutation, because 3 does not divide F2.
task hk_top_tests::qpp_cases();
  int valid_k[2] = '{64, 96};
  int valid_f1[2] = '{7, 1};
  int valid_f2[2] = '{16, 6};
  hk_tb_job batch[$];
  hk_job_cfg cfg;
  hk_tb_job job;
  byte unsigned payload[$];

  env.power_up();
  env.source.gap_pct = 10;
  env.sink.ready_pct = 50;
  env.setup_ring(0, 32, 32);
  env.setup_ring(1, 32, 32);

  // valid pairs decoded at every engine count that splits the block, and encoded
  foreach (valid_k[b]) begin
    int k;
    k = valid_k[b];
    if (k > env.kmax) continue;
    for (int p = 1; p <= env.num_map; p++) begin
      if (k % p != 0 || (k / p) % 8 != 0 || k / p > segment_limit()) continue;
      cfg = env.decode_cfg(k, p, 3, 0, 0.5);
      cfg.f1 = valid_f1[b];
      cfg.f2 = valid_f2[b];
      hk_tb_log::check(permutes(cfg) && cfg.check(env.kmax, env.num_map) == INV_NONE, $sformatf(
                       "bench: K %0d P %0d f1 %0d f2 %0d is refused", k, p, cfg.f1, cfg.f2));
      job = env.decode_job(cfg, env.esn0_for(cfg, 2.5));
      hk_tb_log::note($sformatf(
                      "%s: decode K %0d P %0d f1 %0d f2 %0d, model status %0d HALF_ITERS %0d",
                      job.name(),
                      k,
                      p,
                      cfg.f1,
                      cfg.f2,
                      job.expected.status,
                      job.expected.half_iters
                      ));
      env.submit(job, batch.size() % 2);
      batch.push_back(job);
    end

    cfg = env.decode_cfg(k, 1, 3, 0, 0.5);
    cfg.job_type = JOB_ENCODE;
    cfg.f1 = valid_f1[b];
    cfg.f2 = valid_f2[b];
    env.place(cfg);
    payload = {};
    repeat ((cfg.k - cfg.filler) / 8) payload.push_back(8'($urandom));
    job = env.encode_job(cfg, payload);
    env.submit(job, batch.size() % 2);
    batch.push_back(job);
  end
  env.wait_jobs(batch, 400000, "valid QPP jobs");

  // A refused job must not stay posted and hold its ring, so the posting
  // limit is short while the invalid pair runs.
  env.apb.write(REG_POST_TIMEOUT, 32'h1);
  batch = {};
  for (int encode = 0; encode < 2; encode++) begin
    cfg = env.decode_cfg(96, 2, 3, 0, 0.5);
    if (encode != 0) cfg.job_type = JOB_ENCODE;
    env.place(cfg);
    cfg.f1 = 1;
    cfg.f2 = 2;
    hk_tb_log::check(!permutes(cfg), "bench: K 96 f1 1 f2 2 is a permutation");
    job = env.early_job(cfg, ST_INVALID);
    hk_tb_log::check(job.expected.status == ST_INVALID && job.expected.detail == INV_QPP, $sformatf(
                     "bench: the model gives status %0d detail %0d for K 96 f1 1 f2 2",
                     job.expected.status,
                     job.expected.detail
                     ));
    env.submit(job, encode);
    batch.push_back(job);
  end
  env.wait_jobs(batch, 100000, "invalid QPP jobs");
  env.apb.write(REG_POST_TIMEOUT, 32'(POST_TIMEOUT_DEFAULT));
  env.finish();
endtask
