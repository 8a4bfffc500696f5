// Encode jobs checked on the label stream, then their labels sent through
// AWGN as decode bursts. The even cases are sent as a link would send them,
// and the decoder must write back their payloads with the CRC passing, so that
// an encoder and model that agree on a broken code do not pass.
task hk_top_tests::encode_loop();
  hk_job_cfg decode_cfgs[$];
  hk_tb_job encodes[$];
  hk_tb_job decodes[$];
  hk_tb_job link_decodes[$];
  hk_tb_job link_encodes[$];
  real ebn0[$];
  int kmax_used;
  int count;
  int engine_steps;
  int recovered_count;

  env.power_up();
  env.sink.ready_pct = 50;
  env.source.gap_pct = 10;
  env.setup_ring(0, 16, 16);
  env.setup_ring(1, 16, 16);
  kmax_used = env.kmax < 2048 ? env.kmax : 2048;
  engine_steps = 0;
  while ((2 << engine_steps) <= env.num_map) engine_steps++;

  count = 4;
  for (int n = 0; n < count; n++) begin
    hk_job_cfg code;
    hk_job_cfg enc;
    bit payload[$];
    byte unsigned bytes[$];
    hk_tb_job job;
    int engines;
    int nu;

    // K = 1,024 with the QPP of the accuracy target on a power-of-two count
    // of engines, rate 1/3, QPSK at 3.5 dB or 8PSK at 4 dB. The bit-exact
    // model loses no frame at either point with the weakest of these codes.
    if (n % 2 == 0) begin
      engines = 1 << $urandom_range(engine_steps);
      nu = int'($urandom_range(4, 2));
      code = env.decode_cfg(1024, engines, nu, (n / 2) % 2, 1.0 / 3.0);
      code.f1 = 31;
      code.f2 = 64;
      code.win = 8 * int'($urandom_range(8, 4));
      ebn0.push_back(code.modulation == 0 ? 3.5 : 4.0);
    end else begin
      code = new();
      code.randomize_valid(kmax_used, env.num_map);
      ebn0.push_back(3.0);
    end

    // the CRC is software's, so the payload carries it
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
    bit        recovered;
    string     verdict;
    if (!encodes[n].labels_done) continue;
    cfg = decode_cfgs[n].copy();
    env.place(cfg);
    job = env.decode_labels(cfg, encodes[n].labels_seen, env.esn0_for(cfg, ebn0[n]));
    recovered = job.out_bytes == encodes[n].payload && job.expected.crc_ok;
    verdict = "differs from";
    if (recovered) verdict = "equals";
    $display("loopback %0d: %s, Eb/N0 %0.1f, model block %s the payload", n, cfg.sprint(), ebn0[n],
             verdict);
    if (n % 2 == 0) begin
      hk_tb_log::check(recovered, $sformatf(
                       "bench: the model does not decode loopback %0d to its payload", n));
      link_decodes.push_back(job);
      link_encodes.push_back(encodes[n]);
    end
    env.submit(job, 1);
    decodes.push_back(job);
  end
  hk_tb_log::check(decodes.size() == count, "encode jobs without label blocks to loop back");
  env.wait_jobs(decodes, 300000, "loopback decode jobs");

  // the decoder's own block against the payload, apart from the model
  recovered_count = 0;
  foreach (link_decodes[i]) begin
    hk_tb_job job;
    byte unsigned payload[$];
    int wrong;
    bit recovered;
    job = link_decodes[i];
    if (!job.done) continue;
    payload = link_encodes[i].payload;
    wrong   = 0;
    foreach (payload[b]) begin
      if (env.mem.read_byte(longint'(job.cfg.data_addr) + longint'(b)) != payload[b]) wrong++;
    end
    recovered = job.seen.status == ST_OK && job.seen.crc_ok && wrong == 0;
    hk_tb_log::check(recovered, $sformatf(
                     "%s: loopback of %s ends with status %0d CRC %0d and %0d of %0d bytes wrong",
                     job.name(),
                     link_encodes[i].name(),
                     job.seen.status,
                     job.seen.crc_ok,
                     wrong,
                     payload.size()
                     ));
    if (recovered) recovered_count++;
  end
  $display("loopback: %0d of %0d link blocks decoded to their payloads", recovered_count,
           link_decodes.size());
  env.finish();
endtask

// an encode job with a random payload and its labels from the model
function hk_tb_job hk_top_tests::label_job(int k);
  hk_job_cfg cfg;
  byte unsigned payload[$];
  cfg = env.decode_cfg(k, 1, 3, int'($urandom_range(2)), 1.0 / 3.0);
  cfg.job_type = JOB_ENCODE;
  env.place(cfg);
  repeat ((cfg.k - cfg.filler) / 8) payload.push_back(8'($urandom));
  return env.encode_job(cfg, payload);
endfunction

// Ring 0 is aborted while the sink holds label held_index of an encode job's
// block. The sink fails any change of the held beat before it is taken.
task hk_top_tests::enc_kill(int k, bit on_last, ref longint worst);
  hk_tb_ring ring;
  hk_tb_job killed;
  hk_tb_job next_job;
  hk_tb_job batch[$];
  longint unsigned abort_cycle;
  bit [31:0] value;
  int held_index;
  int waited;

  ring = env.rings[0];
  env.sink.ready_pct = 100;
  killed = label_job(k);
  killed.expected = env.model.record(killed.cfg, 0, ST_ABORTED);
  held_index = on_last ? killed.labels.size() - 1 :
      int'($urandom_range(killed.labels.size() - 2, 1));
  env.sink.hold_at = held_index;
  env.submit(killed, 0);
  batch.push_back(killed);

  // the label is presented and stays unaccepted for a while
  waited = 0;
  while (!(env.sink.holding && env.lbl_vif.tvalid) && waited < 20000) begin
    env.wait_cycles(1);
    waited++;
  end
  hk_tb_log::check(env.sink.holding && env.lbl_vif.tvalid, $sformatf(
                   "%s: label %0d was never presented", killed.name(), held_index));
  env.wait_cycles(int'($urandom_range(60, 5)));
  hk_tb_log::note($sformatf(
                  "%s: abort with label %0d of %0d held, data %02h last %0d user %0d",
                  killed.name(),
                  held_index,
                  killed.labels.size(),
                  env.lbl_vif.tdata,
                  env.lbl_vif.tlast,
                  env.lbl_vif.tuser
                  ));
  env.apb.write(ring.reg_addr(RING_CTRL), 32'((ring.cap << 8) | 2));
  abort_cycle = hk_tb_log::cycle;

  // the record may not wait for the modulator
  env.wait_jobs(batch, RECOVERY_LIMIT + 2000, "encode job killed with a label held");
  recovery_measure(on_last ? "abort on the tlast beat" : "abort in mid-block", abort_cycle, killed,
                   worst);
  env.wait_cycles(100);
  hk_tb_log::check(env.lbl_vif.tvalid && !env.lbl_vif.tuser, $sformatf(
                   "%s: held label withdrawn while tready was low", killed.name()));
  hk_tb_log::check(!killed.labels_done, $sformatf(
                   "%s: block closed while tready was low", killed.name()));
  env.sink.holding = 1'b0;

  // the held beat, then the closing beat
  waited = 0;
  while (!(killed.labels_done && killed.labels_closed) && waited < 200) begin
    env.wait_cycles(1);
    waited++;
  end
  hk_tb_log::check(killed.labels_done && killed.labels_closed, $sformatf(
                   "%s: no closing beat after the abort", killed.name()));
  hk_tb_log::check(killed.labels_seen.size() == held_index + 1, $sformatf(
                   "%s: %0d labels before the closing beat, %0d expected",
                   killed.name(),
                   killed.labels_seen.size(),
                   held_index + 1
                   ));

  waited = 0;
  do begin
    env.apb.read(ring.reg_addr(RING_STATUS), value);
    waited++;
  end while (!value[0] && waited < 100);
  hk_tb_log::check(value[0] == 1'b1, $sformatf(
                   "ring 0 RING_STATUS reads %08h after the abort", value));
  env.apb.write(ring.reg_addr(RING_STATUS), 32'h1);
  env.apb.read_check(ring.reg_addr(RING_CTRL), 32'(ring.cap << 8), '1, "RING_CTRL after the abort");

  // the next block is whole and framed
  env.apb.write(ring.reg_addr(RING_CTRL), ring.ctrl_value(1'b1));
  env.sink.ready_pct = 50;
  next_job = label_job(k);
  env.submit(next_job, 0);
  batch.delete();
  batch.push_back(next_job);
  env.wait_jobs(batch, 40000, "encode job after the abort");
  env.wait_cycles(64);
  hk_tb_log::check(next_job.labels_done && !next_job.labels_closed, $sformatf(
                   "%s: block after the abort %s",
                   next_job.name(),
                   next_job.labels_done ? "ended with a closing beat" : "not sent"
                   ));
endtask

// killed block framing at the top level
task hk_top_tests::enc_abort();
  longint worst;

  env.power_up();
  env.setup_ring(0, 8, 8);
  worst = -1;
  first_event = 0;
  enc_kill(1024, 1'b0, worst);
  enc_kill(256, 1'b1, worst);
  $display("RECOVERY enc_abort %0d", worst);
  env.finish();
endtask
