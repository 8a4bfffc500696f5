// Encode jobs checked on the label stream, then their labels sent through
// AWGN as decode bursts.
task hk_top_tests::encode_loop();
  hk_job_cfg decode_cfgs[$];
  hk_tb_job encodes[$];
  hk_tb_job decodes[$];
  int kmax_used;
  int count;

  env.power_up();
  env.sink.ready_pct = 50;
  env.source.gap_pct = 10;
  env.setup_ring(0, 16, 16);
  env.setup_ring(1, 16, 16);
  kmax_used = env.kmax < 2048 ? env.kmax : 2048;

  count = 4;
  for (int n = 0; n < count; n++) begin
    hk_job_cfg code;
    hk_job_cfg enc;
    bit payload[$];
    byte unsigned bytes[$];
    hk_tb_job job;

    // the CRC is software's, so the payload carries it
    code = new();
    code.randomize_valid(kmax_used, env.num_map);
    if (code.crc_sel == 0) code.crc_sel = 1;
    code.stop_crc = 1;
    code.max_half = 16;
    repeat (code.k - code.filler - code.crc_len()) payload.push_back(1'($urandom));
    env.model.code.make_block(code, payload);
    enc = code.copy();
    enc.job_type = JOB_ENCODE;
    env.place(enc);
    bytes = hk_code_model::pack_bytes(code, env.model.code.block(code));

    // the decode-only fields of an encode descriptor are ignored
    if (n == count - 1) begin
      enc.p = 0;
      enc.win = 0;
      enc.max_half = 0;
      enc.scale = 31;
      enc.spill_addr = enc.spill_addr + 4;
    end
    job = env.encode_job(enc, bytes);
    hk_tb_log::check(job.expected.status == ST_OK, $sformatf("bench: encode case %0d is invalid", n
                     ));
    env.submit(job, 0);
    encodes.push_back(job);
    decode_cfgs.push_back(code);
  end
  env.wait_jobs(encodes, 200000, "encode jobs");

  foreach (encodes[n]) begin
    hk_job_cfg cfg;
    hk_tb_job  job;
    if (!encodes[n].labels_done) continue;
    cfg = decode_cfgs[n].copy();
    env.place(cfg);
    job = env.decode_labels(cfg, encodes[n].labels_seen, env.esn0_for(cfg, 3.0));
    $display("loopback %0d: %s, model block %s the payload", n, cfg.sprint(),
             job.out_bytes == encodes[n].payload ? "equals" : "differs from");
    env.submit(job, 1);
    decodes.push_back(job);
  end
  hk_tb_log::check(decodes.size() == count, "encode jobs without label blocks to loop back");
  env.wait_jobs(decodes, 300000, "loopback decode jobs");
  env.finish();
endtask
