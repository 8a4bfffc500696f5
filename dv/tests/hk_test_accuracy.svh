// the accuracy target's code, as the FER runs of the bit-exact model use it
function hk_job_cfg hk_top_tests::target2_cfg();
  hk_job_cfg cfg;
  int qpsk[4] = '{0, 1, 3, 2};
  cfg = new();
  cfg.job_type = JOB_DECODE;
  cfg.k = 1024;
  cfg.p = 8;
  cfg.l = 128;
  cfg.win = 32;
  cfg.nu = 3;
  cfg.fb = 'b1011;
  cfg.ff = 'b1101;
  cfg.term = 1;
  cfg.f1 = 31;
  cfg.f2 = 64;
  cfg.filler = 0;
  cfg.crc_sel = 2;
  cfg.crc_poly = 'h864cfb;
  cfg.stop_crc = 1;
  cfg.stop_stab = 0;
  cfg.new_data = 1;
  cfg.max_half = 16;
  cfg.scale = 11;
  cfg.frac = 2;
  cfg.modulation = 0;
  cfg.amp = 512;
  foreach (qpsk[p]) cfg.labels[p] = qpsk[p];
  cfg.k0 = 0;
  cfg.e  = cfg.nonnull_count();
  return cfg;
endfunction

// The frames are those of the model's FER run with the same seed: payload
// and noise come from the same two generators in the same order.
task hk_top_tests::accuracy();
  hk_job_cfg base;
  hk_code_model code;
  hk_rng payload_rng;
  hk_channel_model channel;
  hk_tb_job batch[$];
  byte_q sent[$];
  real ebn0;
  real esn0;
  int frames;
  int ebn0_mdb;
  int frame_seed;
  int nv;
  int model_errors;
  int block_errors;
  int mismatches;
  int errors_before;

  if (!$value$plusargs("FRAMES=%d", frames)) frames = 200;
  if (!$value$plusargs("EBN0_MDB=%d", ebn0_mdb)) ebn0_mdb = 700;
  if (!$value$plusargs("FRAME_SEED=%d", frame_seed)) frame_seed = 1;
  if (env.num_map < 8)
    $fatal(1, "the accuracy code needs 8 engines, the build has %0d", env.num_map);
  hk_tb_log::error_limit = 1000000;

  env.power_up();
  env.setup_ring(0, 16, 16);
  env.setup_ring(1, 16, 16);

  base = target2_cfg();
  code = new();
  payload_rng = new(longint'(frame_seed) * 2 + 1);
  channel = new(longint'(frame_seed) * 2 + 2);
  ebn0 = real'(ebn0_mdb) / 1000.0;
  esn0 = hk_channel_model::esn0_from_ebn0(ebn0, base.k - base.filler, base.e, base.qm());
  nv = hk_channel_model::nv_from_esn0(base, esn0);
  $display("accuracy: %0d frames at Eb/N0 %0.2f dB (NV %0d), %s", frames, ebn0, nv, base.sprint());

  errors_before = hk_tb_log::errors;
  model_errors  = 0;
  for (int frame = 0; frame < frames; frame++) begin
    hk_job_cfg cfg;
    hk_tb_job job;
    bit_q payload;
    repeat (base.k - base.filler - base.crc_len()) payload.push_back(1'(payload_rng.next() >> 63));
    code.make_block(base, payload);
    sent.push_back(hk_code_model::pack_bytes(base, code.block(base)));

    cfg = base.copy();
    env.place(cfg);
    job = new(cfg);
    job.burst = env.burst_of(cfg, payload, esn0, channel);
    env.predict(job);
    if (job.out_bytes != sent[frame]) model_errors++;
    env.submit(job, frame % 2);
    batch.push_back(job);
  end
  env.wait_jobs(batch, 400 * 16 * frames + 100000, "accuracy frames");

  // frame errors as the block wrote them
  block_errors = 0;
  foreach (batch[frame]) begin
    bit wrong;
    wrong = !batch[frame].done || batch[frame].seen.status != ST_OK;
    for (int i = 0; i < sent[frame].size(); i++) begin
      if (env.mem.read_byte(longint'(batch[frame].cfg.data_addr) + longint'(i)) != sent[frame][i])
        wrong = 1'b1;
    end
    if (wrong) block_errors++;
  end
  mismatches = env.sb.mismatches;
  $display("ACCURACY frames %0d frame errors %0d (model %0d) mismatches %0d", frames, block_errors,
           model_errors, mismatches);
  hk_tb_log::check(
      mismatches == 0 && block_errors == model_errors && hk_tb_log::errors == errors_before,
      $sformatf("%0d of %0d frames differ from the model", mismatches, frames));
  env.finish();
endtask
