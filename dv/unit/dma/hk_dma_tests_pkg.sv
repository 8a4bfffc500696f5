package hk_dma_tests_pkg;

  import hk_pkg::*;
  import hk_axi_pkg::*;
  import hk_dma_env_pkg::*;

  // address map of the slave model
  localparam longint unsigned NORMAL_BASE = 48'h0000_1000_0000;
  localparam longint unsigned SLVERR_BASE = 48'h0100_0000_0000;
  localparam longint unsigned DECERR_BASE = 48'h0200_0000_0000;
  localparam longint unsigned SILENT_BASE = 48'h0300_0000_0000;
  localparam longint unsigned LATE_BASE = 48'h0400_0000_0000;
  localparam longint unsigned EDGE_BASE = 48'h0500_0000_0000;
  localparam longint unsigned REGION_SIZE = 48'h0000_4000_0000;
  // an error region that ends inside normal memory, for requests that straddle it
  localparam longint unsigned MIXED_BASE = 48'h0000_8000_0000;
  localparam longint unsigned MIXED_SIZE = 48'h0000_0001_0000;

  class hk_dma_tests;
    hk_dma_env env;
    longint unsigned next_addr[longint unsigned];
    dma_request made[$];

    function new(hk_dma_env env);
      this.env = env;
    endfunction

    function longint unsigned alloc(longint unsigned base, int beats);
      longint unsigned addr;
      if (!next_addr.exists(base)) begin
        next_addr[base] = base;
      end
      // random offset in the page, so that splits fall everywhere
      addr = next_addr[base] + longint'(BEAT_BYTES * env.rng.range(0, 255));
      next_addr[base] = addr + longint'(BEAT_BYTES * beats);
      return addr;
    endfunction

    function dma_request read(int client, longint unsigned base, int beats, int handle,
                              bit later = 1'b0);
      dma_request req;
      req = env.read_request(client, alloc(base, beats), beats, handle, later);
      made.push_back(req);
      return req;
    endfunction

    function dma_request write(int client, longint unsigned base, int beats, int handle,
                               bit spill = 1'b0, bit later = 1'b0);
      dma_request req;
      req = env.write_request(client, alloc(base, beats), beats, handle, spill,
                              env.rng.range(0, NUM_PROC - 1), later);
      made.push_back(req);
      return req;
    endfunction

    function int pick_handle();
      return env.rng.range(0, JOB_SLOTS - 1);
    endfunction

    // one request for every client
    function void mixed_round(longint unsigned base);
      void'(read(int'(DMA_RD_DESC), base, DESC_BEATS, pick_handle()));
      void'(read(int'(DMA_RD_REFILL), base, env.rng.range(1, 300), pick_handle()));
      void'(read(int'(DMA_RD_PAYLOAD), base, env.rng.range(1, 64), pick_handle()));
      void'(write(int'(DMA_WR_CPL), base, 1, pick_handle()));
      void'(write(int'(DMA_WR_OUTPUT), base, env.rng.range(1, 64), pick_handle()));
      void'(write(int'(DMA_WR_SPILL), base, env.rng.range(1, 200), pick_handle(), 1'b1));
    endfunction

    function void add_region(longint unsigned base, longint unsigned size, region_kind_e kind,
                             int delay_min = 0, int delay_max = 0);
      hk_axi_region region;
      region = new(base, size, kind, delay_min, delay_max);
      env.slave.add_region(region);
    endfunction

    function void regions();
      add_region(SLVERR_BASE, REGION_SIZE, REGION_SLVERR);
      add_region(DECERR_BASE, REGION_SIZE, REGION_DECERR);
      add_region(SILENT_BASE, REGION_SIZE, REGION_SILENT);
      add_region(LATE_BASE, REGION_SIZE, REGION_LATE, 1000, 1400);
      add_region(MIXED_BASE, MIXED_SIZE, REGION_SLVERR);
    endfunction

    function bit region_fails(dma_request req);
      foreach (req.bursts[i]) begin
        region_kind_e kind;
        kind = env.slave.kind_of(req.bursts[i].addr);
        if (kind != REGION_OKAY) return 1'b1;
      end
      return 1'b0;
    endfunction

    // every request made ended once, with an error exactly when its region fails
    function void expect_outcomes(string name);
      int bad;
      bad = 0;
      foreach (made[i]) begin
        if (!made[i].finished) begin
          env.error($sformatf("%s: never done: %s", name, made[i].describe()));
        end else if (!made[i].killed && made[i].done_err != region_fails(made[i])) begin
          bad++;
          env.error($sformatf(
                    "%s: done_err %0d in a region that %s: %s",
                    name,
                    made[i].done_err,
                    region_fails(
                        made[i]
                    ) ? "fails" : "answers",
                    made[i].describe()
                    ));
        end
      end
      env.checks += made.size();
    endfunction

    task run(string name);
      case (name)
        "random": test_random();
        "errors": test_errors();
        "timeout": test_timeout();
        "exhaust": test_exhaust();
        "limits": test_limits();
        "kill": test_kill();
        "reset": test_reset();
        "hung": test_hung();
        default: env.error($sformatf("no test named %s", name));
      endcase
      env.report(name);
    endtask

    task start();
      env.build();
      regions();
      fork
        env.slave.run();
        env.run();
      join_none
      env.reset(4);
    endtask

    // random latency, reordering, interleaving and backpressure, with 4 KB splits
    task test_random();
      env.cfg.latency_min = 1;
      env.cfg.latency_max = 60;
      start();
      for (int round = 0; round < 40; round++) begin
        mixed_round(NORMAL_BASE);
      end
      // requests that start just below a page end
      for (int i = 1; i <= 16; i++) begin
        dma_request req;
        longint unsigned addr;
        addr = alloc(NORMAL_BASE, 4096 / BEAT_BYTES);
        addr = (addr | 64'hFFF) + 1 - longint'(i * BEAT_BYTES);
        req = env.read_request(int'(DMA_RD_PAYLOAD), addr, i + env.rng.range(1, 40), pick_handle());
        made.push_back(req);
        req = env.write_request(int'(DMA_WR_OUTPUT), addr + 64'h0010_0000, i + env.rng.range(1, 40),
                                pick_handle());
        made.push_back(req);
      end
      env.wait_idle(200000, "random");
      expect_outcomes("random");
      env.check(env.finished == made.size(), "random: requests lost");
      env.check(env.slave.interleaved > 0, "random: no interleaved read data");
      env.check(env.slave.reordered > 0, "random: no response out of order");
      env.check(env.max_rd_live > 8 && env.max_wr_live > 4, "random: little concurrency");
      for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
        env.check(env.rd_pending_cycles[c] > 0, $sformatf(
                  "random: no pending read of client %0d was checked", c));
      end
    endtask

    // SLVERR and DECERR, including requests that run from good memory into an error region
    task test_errors();
      start();
      for (int round = 0; round < 20; round++) begin
        mixed_round(NORMAL_BASE);
        mixed_round(round % 2 == 0 ? SLVERR_BASE : DECERR_BASE);
      end
      for (int i = 0; i < 8; i++) begin
        longint unsigned addr;
        addr = MIXED_BASE - longint'(BEAT_BYTES * env.rng.range(1, 60));
        made.push_back(env.read_request(int'(DMA_RD_REFILL), addr, 100, pick_handle()));
        addr = MIXED_BASE + MIXED_SIZE - longint'(BEAT_BYTES * env.rng.range(1, 60));
        made.push_back(env.read_request(int'(DMA_RD_PAYLOAD), addr, 100, pick_handle()));
        env.wait_idle(20000, "errors straddle");
      end
      env.wait_idle(200000, "errors");
      expect_outcomes("errors");
      env.check(env.slave.slverr > 0 && env.slave.decerr > 0, "errors: no error responses");
    endtask

    // silent and late regions, and the limit at its edge
    task test_timeout();
      int answered;
      int failed;
      int late_before;
      start();
      for (int round = 0; round < 6; round++) begin
        mixed_round(NORMAL_BASE);
        // silent IDs never return, so one round of them leaves enough write IDs for the rest
        mixed_round(round == 0 ? SILENT_BASE : LATE_BASE);
        mixed_round(NORMAL_BASE);
      end
      env.wait_idle(100000, "timeout");
      expect_outcomes("timeout");

      // late answers arrive and are dropped; silent IDs never come back, so the block and
      // the slave are reset before the edge cases
      env.tick(1600);
      env.check(env.zombie_beats > 0, "timeout: no late response seen");
      env.check(env.late_owed_cycles > 0,
                "timeout: idle output never checked against late responses");
      env.reset(4);
      made.delete();

      // the register floor is 16 cycles; latencies around it must split into both outcomes
      env.set_timeout(5);
      env.cfg.latency_min = 1;
      env.cfg.latency_max = 4;
      env.cfg.r_valid_pct = 100;
      env.cfg.w_ready_pct = 100;
      env.cfg.b_valid_pct = 100;
      env.cfg.interleave  = 1'b0;
      add_region(EDGE_BASE, REGION_SIZE, REGION_LATE, 6, 22);
      env.tick(4);
      for (int i = 0; i < 60; i++) begin
        void'(read(int'(DMA_RD_PAYLOAD), EDGE_BASE, env.rng.range(1, 3), pick_handle()));
        void'(read(int'(DMA_RD_DESC), EDGE_BASE, 1, pick_handle()));
        void'(write(int'(DMA_WR_CPL), EDGE_BASE, 1, pick_handle()));
      end
      env.wait_idle(50000, "timeout edge");
      answered = 0;
      failed   = 0;
      foreach (made[i]) begin
        if (made[i].done_err) failed++;
        else answered++;
      end
      $display("timeout: near the 16-cycle floor %0d requests answered in time, %0d timed out",
               answered, failed);
      env.check(answered > 10 && failed > 10, "timeout: limit edge not exercised");
      env.tick(200);
      env.set_timeout(DMA_TIMEOUT_DEFAULT);

      // a late read alone, then a late write alone, so that only one late response is owed
      late_before = env.late_owed_cycles;
      void'(read(int'(DMA_RD_DESC), LATE_BASE, DESC_BEATS, pick_handle()));
      env.wait_idle(5000, "timeout lone read");
      env.tick(1000);
      env.check(env.late_owed_cycles > late_before + 100, "timeout: lone late read not seen");
      late_before = env.late_owed_cycles;
      void'(write(int'(DMA_WR_SPILL), LATE_BASE, 4, pick_handle(), 1'b1));
      env.wait_idle(5000, "timeout lone write");
      env.tick(1000);
      env.check(env.late_owed_cycles > late_before + 100, "timeout: lone late write not seen");
    endtask

    // late responses hold every ID, so requests wait until they return
    task test_exhaust();
      env.cfg.latency_min = 1;
      env.cfg.latency_max = 3;
      env.cfg.w_ready_pct = 100;
      env.cfg.r_valid_pct = 100;
      env.cfg.b_valid_pct = 100;
      env.cfg.interleave  = 1'b0;
      start();
      env.set_timeout(16);
      env.tick(4);
      add_region(EDGE_BASE, REGION_SIZE, REGION_LATE, 400, 600);
      for (int i = 0; i < AXI_RD_IDS + 16; i++) begin
        void'(read(i % 2 == 0 ? int'(DMA_RD_REFILL) : int'(DMA_RD_PAYLOAD), EDGE_BASE, 1,
                   i % JOB_SLOTS));
      end
      for (int i = 0; i < AXI_WR_IDS + 8; i++) begin
        void'(write(
            i % 2 == 0 ? int'(DMA_WR_OUTPUT) : int'(DMA_WR_SPILL),
            EDGE_BASE,
            1,
            i % JOB_SLOTS,
            i % 2 == 1
        ));
      end
      env.tick(100);
      for (int i = 0; i < 8; i++) begin
        void'(read(int'(DMA_RD_DESC), NORMAL_BASE, 2, pick_handle()));
        void'(write(int'(DMA_WR_CPL), NORMAL_BASE, 1, pick_handle()));
      end
      env.wait_idle(20000, "exhaust");
      expect_outcomes("exhaust");
      $display("exhaust: read IDs exhausted for %0d cycles, write IDs for %0d cycles",
               env.rd_exhausted_cycles, env.wr_exhausted_cycles);
      env.check(env.rd_exhausted_cycles > 0 && env.wr_exhausted_cycles > 0,
                "exhaust: IDs never exhausted");
      env.set_timeout(DMA_TIMEOUT_DEFAULT);
    endtask

    // live limits, per job limits, and the slots kept for descriptors and completions
    task test_limits();
      dma_request desc[$];
      env.cfg.latency_min = 150;
      env.cfg.latency_max = 200;
      env.cfg.ar_ready_pct = 100;
      env.cfg.aw_ready_pct = 100;
      env.cfg.w_ready_pct = 100;
      env.cfg.r_valid_pct = 100;
      env.cfg.b_valid_pct = 100;
      env.data_gap_pct = 0;
      start();

      // two jobs want 16 reads between them; a descriptor read still goes out at once
      // when no other descriptor read is live
      void'(read(int'(DMA_RD_REFILL), NORMAL_BASE, 1600, 1));
      void'(read(int'(DMA_RD_PAYLOAD), NORMAL_BASE, 1600, 2));
      env.tick(120);
      env.check(env.max_rd_job == JOB_RD_LIVE, $sformatf(
                "limits: %0d reads of one job", env.max_rd_job));
      env.check(env.max_rd_other == AXI_RD_LIVE - 1, $sformatf(
                "limits: %0d reads other than descriptors", env.max_rd_other));
      for (int i = 0; i < 3; i++) begin
        desc.push_back(read(int'(DMA_RD_DESC), NORMAL_BASE, DESC_BEATS, 10 + i));
        env.tick(400);
      end
      foreach (desc[i]) begin
        env.check(desc[i].first_present >= 0 && desc[i].first_present - desc[i].accept_cycle <= 4,
                  $sformatf(
                  "limits: descriptor read presented %0d cycles after it was taken: %s",
                  desc[i].first_present - desc[i].accept_cycle,
                  desc[i].describe()
                  ));
      end
      env.check(env.max_rd_live == AXI_RD_LIVE, $sformatf("limits: %0d reads live", env.max_rd_live
                ));
      env.wait_idle(20000, "limits reads");

      // spill is not held to the per-job limit, output is
      for (int i = 0; i < 16; i++) begin
        void'(write(int'(DMA_WR_SPILL), NORMAL_BASE, 16, 3, 1'b1));
      end
      env.tick(300);
      env.check(env.max_spill_live == AXI_WR_LIVE - 1, $sformatf(
                "limits: %0d spill writes live", env.max_spill_live));
      env.wait_idle(20000, "limits spill");
      for (int i = 0; i < 10; i++) begin
        void'(write(int'(DMA_WR_OUTPUT), NORMAL_BASE, 16, 3));
        void'(write(int'(DMA_WR_SPILL), NORMAL_BASE, 16, 3, 1'b1));
      end
      env.tick(300);
      // one completion at a time gets the kept slot at once
      for (int i = 0; i < 3; i++) begin
        void'(write(int'(DMA_WR_CPL), NORMAL_BASE, 1, 20 + i));
        env.tick(250);
      end
      env.wait_idle(20000, "limits writes");
      expect_outcomes("limits");
      env.check(env.max_wr_job == JOB_WR_LIVE, $sformatf(
                "limits: %0d writes of one job", env.max_wr_job));
      env.check(env.max_wr_other == AXI_WR_LIVE - 1, $sformatf(
                "limits: %0d writes other than completions", env.max_wr_other));
      env.check(env.max_wr_live == AXI_WR_LIVE, $sformatf("limits: %0d writes live", env.max_wr_live
                ));
      env.check(env.cpl_wait_max <= 6, $sformatf(
                "limits: completion write waited %0d cycles", env.cpl_wait_max));
    endtask

    // a killed job loses its unissued requests at once and the rest finish
    task test_kill();
      localparam int JOB = 10;
      localparam int OTHER = 11;
      dma_request victim[$];
      dma_request stuck[$];
      dma_request late;
      longint kill_at;
      longint pending_end;
      longint read_end;
      env.cfg.latency_min = 100;
      env.cfg.latency_max = 200;
      env.data_gap_pct = 60;
      start();
      victim.push_back(read(int'(DMA_RD_REFILL), NORMAL_BASE, 600, JOB));
      victim.push_back(read(int'(DMA_RD_PAYLOAD), NORMAL_BASE, 200, JOB));
      for (int i = 0; i < 4; i++) begin
        victim.push_back(write(int'(DMA_WR_OUTPUT), NORMAL_BASE, 64, JOB));
      end
      void'(write(int'(DMA_WR_SPILL), NORMAL_BASE, 100, JOB, 1'b1));
      void'(read(int'(DMA_RD_REFILL), NORMAL_BASE, 100, OTHER));
      void'(write(int'(DMA_WR_OUTPUT), NORMAL_BASE, 32, OTHER));
      env.tick(400);
      kill_at = env.cycle;
      env.kill(JOB, 1'b1);
      // a request made after the kill is dropped without reaching the bus
      late = read(int'(DMA_RD_DESC), NORMAL_BASE, DESC_BEATS, JOB);
      pending_end = -1;
      read_end = -1;
      env.check(env.csr_vif.job_rd_pending[JOB], "kill: no read of the job pending at the kill");
      while (!env.idle()) begin
        env.tick();
        if (pending_end < 0 && !env.csr_vif.job_wr_pending[JOB]) begin
          pending_end = env.cycle;
        end
        if (read_end < 0 && !env.csr_vif.job_rd_pending[JOB]) begin
          read_end = env.cycle;
        end
        if (env.cycle - kill_at > 10000) begin
          env.error("kill: requests still open");
          break;
        end
      end
      $display("kill: writes of the killed job pending for %0d cycles after the kill",
               pending_end - kill_at);
      env.check(pending_end - kill_at <= longint'(env.limit + DONE_SLACK),
                "kill: writes pending too long");
      $display("kill: reads of the killed job pending for %0d cycles after the kill",
               read_end - kill_at);
      env.check(read_end > kill_at && read_end - kill_at <= longint'(env.limit + DONE_SLACK),
                "kill: reads pending too long");
      env.check(!env.csr_vif.job_rd_pending[JOB], "kill: read still pending when idle");
      foreach (victim[i]) begin
        env.check(victim[i].finished, "kill: request of the killed job not done");
      end
      env.check(victim[0].done_err && victim[0].issued < victim[0].bursts.size(),
                "kill: long read of the killed job was not cut short");
      env.check(late.done_err && late.issued == 0, "kill: request after the kill reached the bus");

      // complete bursts that wait for the job's write limit are dropped by the kill
      env.data_gap_pct = 0;
      for (int i = 0; i < JOB_WR_LIVE + 2; i++) begin
        longint unsigned addr;
        // one burst each, so that the limit is reached by the first four
        addr = (alloc(LATE_BASE, 2 * BURST_MAX) + 255) & ~64'd255;
        stuck.push_back(env.write_request(int'(DMA_WR_OUTPUT), addr, BURST_MAX, OTHER + 1));
      end
      env.tick(300);
      env.check(
          stuck[JOB_WR_LIVE].pushed == BURST_MAX && stuck[JOB_WR_LIVE + 1].pushed == BURST_MAX &&
                stuck[JOB_WR_LIVE].issued == 0,
          "kill: no complete burst waits at the job limit");
      env.kill(OTHER + 1, 1'b1);
      env.wait_idle(5000, "kill waiting bursts");
      env.check(
          stuck[JOB_WR_LIVE].done_err && stuck[JOB_WR_LIVE].issued == 0 &&
                stuck[JOB_WR_LIVE+1].done_err && stuck[JOB_WR_LIVE+1].issued == 0,
          "kill: waiting bursts of the killed job were not dropped");
      env.kill(OTHER + 1, 1'b0);

      // the handle is freed and used again
      env.kill(JOB, 1'b0);
      env.tick(2);
      made.delete();
      for (int i = 0; i < 4; i++) begin
        void'(read(int'(DMA_RD_REFILL), NORMAL_BASE, 50, JOB));
        void'(write(int'(DMA_WR_OUTPUT), NORMAL_BASE, 20, JOB));
      end
      env.wait_idle(20000, "kill reuse");
      expect_outcomes("kill");
    endtask

    // reset in mid-traffic, then requests in the first cycle after it
    task test_reset();
      start();
      for (int pass = 0; pass < 3; pass++) begin
        dma_request first[$];
        made.delete();
        for (int round = 0; round < 10; round++) begin
          mixed_round(NORMAL_BASE);
        end
        env.tick(env.rng.range(200, 900));
        first.push_back(read(int'(DMA_RD_DESC), NORMAL_BASE, DESC_BEATS, 1, 1'b1));
        first.push_back(read(int'(DMA_RD_REFILL), NORMAL_BASE, 40, 2, 1'b1));
        first.push_back(write(int'(DMA_WR_CPL), NORMAL_BASE, 1, 3, 1'b0, 1'b1));
        first.push_back(write(int'(DMA_WR_OUTPUT), NORMAL_BASE, 20, 4, 1'b0, 1'b1));
        env.reset(env.rng.range(1, 8));
        env.wait_idle(20000, "reset");
        foreach (first[i]) begin
          env.check(
              first[i].accept_cycle == env.reset_release + 1, $sformatf(
              "reset: request not taken in the first cycle after reset: %s", first[i].describe()));
          env.check(first[i].finished && !first[i].done_err, "reset: request after reset failed");
        end
      end
      env.check(env.abandoned > 0, "reset: no traffic was in flight at reset");
    endtask

    // one job's region never answers; the others go on and the kill is measured
    task test_hung();
      localparam int JOB = 20;
      dma_request cpl[$];
      dma_request stuck[$];
      longint kill_at;
      longint pending_end;
      int zombies;
      int others;
      env.cfg.aw_ready_pct = 100;
      env.data_gap_pct = 0;
      start();
      for (int i = 0; i < 3; i++) begin
        void'(read(int'(DMA_RD_REFILL), SILENT_BASE, 160, JOB));
      end
      for (int i = 0; i < 6; i++) begin
        stuck.push_back(write(int'(DMA_WR_OUTPUT), SILENT_BASE, 16, JOB));
      end
      env.tick(100);

      // other jobs run on; the kill comes just after the job's last write is issued,
      // which is the worst case for the time its writes stay pending
      kill_at = -1;
      pending_end = -1;
      for (int step = 0; step < 1600; step++) begin
        if (step % 20 == 0) begin
          int handle;
          handle = 30 + (step / 20) % 16;
          void'(read(int'(DMA_RD_DESC), NORMAL_BASE, DESC_BEATS, handle));
          void'(read(int'(DMA_RD_PAYLOAD), NORMAL_BASE, env.rng.range(1, 16), handle));
          void'(write(int'(DMA_WR_SPILL), NORMAL_BASE, env.rng.range(1, 16), 30, 1'b1));
          cpl.push_back(write(int'(DMA_WR_CPL), NORMAL_BASE, 1, handle));
        end
        if (kill_at < 0 && stuck[stuck.size()-1].issued == 1) begin
          kill_at = env.cycle;
          env.kill(JOB, 1'b1);
        end
        env.tick();
        if (kill_at >= 0 && pending_end < 0 && !env.csr_vif.job_wr_pending[JOB]) begin
          pending_end = env.cycle;
        end
      end
      env.check(kill_at >= 0, "hung: the job's writes were never issued");
      while (!env.idle()) begin
        env.tick();
        if (pending_end < 0 && !env.csr_vif.job_wr_pending[JOB]) begin
          pending_end = env.cycle;
        end
        if (env.cycle - kill_at > 20000) begin
          env.error("hung: requests still open");
          break;
        end
      end

      // other jobs finished while the first silent writes were still waiting
      others = 0;
      foreach (made[i]) begin
        if (made[i].handle != JOB && made[i].accepted &&
            made[i].accept_cycle + 200 < stuck[0].last_end) begin
          others++;
          env.check(made[i].done_cycle < stuck[0].last_end, $sformatf(
                    "hung: request of another job waited for the silent one: %s", made[i].describe()
                    ));
        end
      end
      $display("hung: %0d requests of other jobs finished while the job's first writes hung",
               others);
      env.check(others > 50, "hung: too little other traffic");
      $display("hung: kill to the end of the job's last outstanding write: %0d cycles (limit %0d)",
               pending_end - kill_at, env.limit);
      env.check(pending_end >= 0 && pending_end - kill_at <= longint'(env.limit + DONE_SLACK),
                "hung: job writes outlive the time limit");
      // completions may wait for ordinary traffic, never for the silent job's time limit
      foreach (cpl[i]) begin
        env.check(cpl[i].finished && !cpl[i].done_err, $sformatf(
                  "hung: completion write failed: %s", cpl[i].describe()));
        env.check(
            cpl[i].first_present - cpl[i].accept_cycle <= longint'(env.cfg.latency_max + 20),
            $sformatf(
            "hung: completion write waited %0d cycles", cpl[i].first_present - cpl[i].accept_cycle
            ));
      end

      // the silent IDs stay reserved, but the live counts are free again
      zombies = env.rd_open.size() + env.wr_open.size();
      $display("hung: %0d IDs still reserved by transactions that never answered", zombies);
      $display("hung: completion write wait max %0d cycles", env.cpl_wait_max);
      env.check(zombies > 0, "hung: no reserved IDs left by the silent region");
      env.max_rd_other = 0;
      env.cfg.latency_min = 100;
      env.cfg.latency_max = 150;
      env.cfg.ar_ready_pct = 100;
      void'(read(int'(DMA_RD_REFILL), NORMAL_BASE, 400, 40));
      void'(read(int'(DMA_RD_PAYLOAD), NORMAL_BASE, 400, 41));
      env.wait_idle(20000, "hung recovery");
      env.check(env.max_rd_other == AXI_RD_LIVE - 1, $sformatf(
                "hung: live reads recover only to %0d", env.max_rd_other));
      expect_outcomes("hung");
    endtask

  endclass

endpackage
