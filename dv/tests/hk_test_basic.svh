task hk_top_tests::directed();
  hk_job_cfg cfg;
  hk_tb_job job;
  hk_tb_job batch[$];
  bit [31:0] value;
  int waited;
  int k;
  int nu;

  // the gate-level run takes the tutorial's 4-state code at a small K
  if (!$value$plusargs("DIRECTED_K=%d", k)) k = 1024;
  if (!$value$plusargs("DIRECTED_NU=%d", nu)) nu = 3;

  env.power_up();
  env.setup_ring(0, 8, 8, CAP_MAX, 3'b001);

  // QPSK, rate 1/3, on one engine where the bank depth allows
  cfg = env.decode_cfg(k, fewest_engines(k), nu, 0, 1.0 / 3.0);
  job = env.decode_job(cfg, env.esn0_for(cfg, 1.5));
  hk_tb_log::note($sformatf(
                  "model: status %0d crc_ok %0d half_iters %0d nonconv %0d",
                  job.expected.status,
                  job.expected.crc_ok,
                  job.expected.half_iters,
                  job.expected.nonconv
                  ));

  // the bench takes the interrupt itself here, so the service loop stays off
  env.rings[0].hold_cq = 1'b1;
  env.submit(job, 0);
  batch.push_back(job);

  waited = 0;
  while (!env.ctl.irq[0] && waited < 200000) begin
    env.wait_cycles(1);
    waited++;
  end
  hk_tb_log::check(env.ctl.irq[0], "no interrupt on ring 0 after the job");
  env.apb.read_check(REG_IRQ_PENDING, 32'h1, '1, "IRQ_PENDING");
  env.apb.read_check(env.rings[0].reg_addr(RING_IRQ_STATUS), 32'h1, '1, "IRQ_STATUS");
  env.apb.read_check(env.rings[0].reg_addr(RING_CQ_TAIL), 32'h1, '1, "CQ_TAIL");

  // W1C clears the cause and the line drops
  env.apb.write(env.rings[0].reg_addr(RING_IRQ_STATUS), 32'h1);
  env.wait_cycles(2);
  hk_tb_log::check(!env.ctl.irq[0], "ring 0 interrupt still high after IRQ_STATUS was cleared");
  env.apb.read_check(env.rings[0].reg_addr(RING_IRQ_STATUS), 32'h0, '1, "IRQ_STATUS");
  env.apb.read_check(REG_IRQ_PENDING, 32'h0, '1, "IRQ_PENDING");

  // the record and the block go to the scoreboard
  env.rings[0].drain(1);
  env.apb.write(env.rings[0].reg_addr(RING_CQ_HEAD), env.rings[0].cq_head);
  env.rings[0].hold_cq = 1'b0;
  env.wait_jobs(batch, 20000);
  env.apb.read(env.rings[0].reg_addr(RING_STATUS), value);
  hk_tb_log::check(value[3] == 1'b0 && value[14:8] == 0, $sformatf(
                   "RING_STATUS reads %08h after the job", value));
  env.finish();
endtask

task hk_top_tests::random();
  hk_tb_job batch[$];
  int count;
  int ring_size;
  int cq_size;
  int kmax_used;

  env.power_up();
  env.source.gap_pct = 30;
  env.sink.ready_pct = 60;
  ring_size = int'($urandom_range(12, 4));
  cq_size = int'($urandom_range(12, 4));
  env.setup_ring(0, ring_size, cq_size, int'($urandom_range(CAP_MAX, 1)));
  hk_tb_log::note($sformatf(
                  "ring size %0d, queue size %0d, cap %0d", ring_size, cq_size, env.rings[0].cap));

  // blocks up to 1,536 bits keep the run short
  kmax_used = env.kmax < 1536 ? env.kmax : 1536;
  count = 10;
  for (int n = 0; n < count; n++) begin
    hk_job_cfg cfg;
    hk_tb_job job;
    real ebn0;
    cfg = new();
    cfg.randomize_valid(kmax_used, env.num_map);
    if (cfg.max_half > 12) cfg.max_half = 12;
    ebn0 = uniform(-1.0, 4.0);
    job  = env.decode_job(cfg, env.esn0_for(cfg, ebn0));
    env.submit(job, 0);
    hk_tb_log::note($sformatf("%s: %s Eb/N0 %0.2f", job.name(), cfg.sprint(), ebn0));
    batch.push_back(job);
  end
  env.wait_jobs(batch, 600000);
  env.finish();
endtask
