// reset lengths and traffic around them
localparam int RESET_PORTS_ROUNDS = 2;
localparam int RESET_PORTS_TRAFFIC_LIMIT = 40000;
localparam int RESET_PORTS_SETTLE = 64;
localparam int RESET_PORTS_STRAY_SYMBOLS = 9;
localparam int RESET_PORTS_DMA_TIMEOUT = 3000;
localparam int RESET_PORTS_WRITTEN = 1234;
localparam int RESET_PORTS_JOB_LIMIT = 60000;
localparam logic [31:0] RING_CTRL_RESET = 32'h0000_0400;
localparam logic [31:0] STATUS_RESET = 32'h0000_0004;

// Handshake ports, APB phases and symbol beats at every edge, with edges
// counted from the first edge of each reset at which rst_n is low (edge 0)
// and n the number of edges with rst_n low.
class hk_reset_watch;

  hk_tb_env env;
  longint unsigned now;
  int resets;

  // the latest reset
  longint unsigned edge0;
  int length;
  bit in_reset;

  // first APB access and symbol beat after the latest reset, as edges of it
  int setup_edge;
  int done_edge;
  bit [31:0] done_data;
  bit done_error;
  int beat_edge;
  bit beat_at_n;
  int write_edge;

  // accesses judged for their wait states
  int accesses;

  local longint unsigned setup_at;
  local bit setup_valid;
  local bit failed[string];

  function new(hk_tb_env env);
    this.env = env;
  endfunction

  task start();
    fork
      run();
      run_falling();
    join_none
  endtask

  // The ports follow rst_n itself, so they are low at the falling edge after rst_n falls, before
  // edge 0 samples it, and still in the first cycle after it rises.
  local task run_falling();
    forever begin
      @(negedge env.ctl.clk);
      if (!env.ctl.rst_n || in_reset) begin
        rule(all_low(), "falling", {"a handshake port is high between edges: ", ports()});
      end
    end
  endtask

  local task run();
    forever begin
      @(posedge env.ctl.clk);
      sample ();
      now++;
    end
  endtask

  // one message per rule and reset, so that a stuck port does not flood the log
  local function void rule(bit ok, string name, string text);
    string key;
    key = $sformatf("%s %0d", name, resets);
    hk_tb_log::checks++;
    if (ok || failed.exists(key)) return;
    failed[key] = 1'b1;
    hk_tb_log::error(
        $sformatf("reset %0d of %0d cycles, edge %0d: %s", resets, length, int'(now - edge0), text
        ));
  endfunction

  local function string ports();
    return $sformatf(
        {
          "pready %0d s_axis_tready %0d m_axi_rready %0d m_axi_bready %0d m_axis_tvalid %0d ",
          "m_axi_arvalid %0d m_axi_awvalid %0d m_axi_wvalid %0d irq %02h"
        },
        env.apb_vif.pready,
        env.sym_vif.tready,
        env.bus.rready,
        env.bus.bready,
        env.lbl_vif.tvalid,
        env.bus.arvalid,
        env.bus.awvalid,
        env.bus.wvalid,
        env.ctl.irq
    );
  endfunction

  local function bit all_low();
    return !env.apb_vif.pready && !env.sym_vif.tready && !env.bus.rready && !env.bus.bready &&
        !env.lbl_vif.tvalid && !env.bus.arvalid && !env.bus.awvalid && !env.bus.wvalid &&
        env.ctl.irq == 0;
  endfunction

  local function bit job_outputs_low();
    return !env.lbl_vif.tvalid && !env.bus.arvalid && !env.bus.awvalid && !env.bus.wvalid &&
        env.ctl.irq == 0;
  endfunction

  local function void sample ();
    int k;

    // edge 0 of a reset
    if (!env.ctl.rst_n && !in_reset) begin
      in_reset = 1'b1;
      edge0 = now;
      length = -1;
      resets++;
      setup_valid = 1'b0;
      setup_edge  = -1;
      done_edge   = -1;
      beat_edge   = -1;
      beat_at_n   = 1'b0;
      write_edge  = -1;
    end
    if (resets == 0) return;
    k = int'(now - edge0);
    if (env.ctl.rst_n && in_reset) begin
      in_reset = 1'b0;
      length   = k;
    end

    // handshake ports
    if (in_reset || k == length) begin
      rule(all_low(), "quiet", {"a handshake port is high: ", ports()});
    end else begin
      if (k == length + 1) begin
        rule(!env.apb_vif.pready, "pready", "pready high in the cycle after the first after reset");
        rule(env.sym_vif.tready, "tready", "s_axis_tready low at edge n + 1");
      end else begin
        rule(env.apb_vif.pready, "pready", "pready low from edge n + 2 on");
      end
      rule(env.bus.rready && env.bus.bready, "ready", {
           "m_axi_rready or m_axi_bready low from edge n + 1 on: ", ports()});
      if (write_edge < 0) begin
        rule(job_outputs_low(), "jobs", {"a job output is high before any register write: ", ports()
             });
      end
    end
    if (k == length) beat_at_n = env.sym_vif.tvalid;

    if (in_reset) return;

    // APB phases
    if (env.apb_vif.psel && !env.apb_vif.penable) begin
      setup_at = now;
      setup_valid = 1'b1;
      if (setup_edge < 0) setup_edge = k;
    end
    if (env.apb_vif.psel && env.apb_vif.penable && env.apb_vif.pready) begin
      if (setup_valid && setup_at >= edge0 + longint'(length)) begin
        int waits;
        int setup_k;
        setup_k = int'(setup_at - edge0);
        waits   = int'(now - setup_at) - 1;
        accesses++;
        rule(waits == (setup_k == length ? 1 : 0), $sformatf("waits %0d", accesses), $sformatf(
             "APB access with its setup phase at edge %0d has %0d wait states", setup_k, waits));
      end
      if (done_edge < 0 && setup_valid) begin
        done_edge  = k;
        done_data  = env.apb_vif.prdata;
        done_error = env.apb_vif.pslverr;
      end
      if (env.apb_vif.pwrite && write_edge < 0) write_edge = k;
      setup_valid = 1'b0;
    end

    // symbol beats
    if (env.sym_vif.tvalid && env.sym_vif.tready && beat_edge < 0) beat_edge = k;
  endfunction

endclass

// Called at the last edge with rst_n low. An APB access and the header of a
// stray burst go out in the first cycle after rst_n rises, at the falling edge,
// so that nothing of the run before the reset is still driving. The access
// must take exactly one wait state and the header must be taken at edge n + 1.
task hk_top_tests::reset_first_cycle(hk_reset_watch watch, int n, bit write, string what);
  hk_tb_burst stray;
  bit [31:0] value;
  bit [31:0] expected;
  bit err;
  int gap_pct;

  stray = env.stray_burst(env.new_stray_tag(), RESET_PORTS_STRAY_SYMBOLS);
  gap_pct = env.source.gap_pct;
  env.source.gap_pct = 0;
  env.release_reset();
  @(negedge env.ctl.clk);
  fork
    env.apb.access(write, REG_DMA_TIMEOUT, RESET_PORTS_WRITTEN, 4'hF, value, err, 1'b1);
    env.source.send(stray, 1'b1);
  join
  env.source.gap_pct = gap_pct;
  env.dropped_expected++;
  expected = write ? 32'(RESET_PORTS_WRITTEN) : 32'(DMA_TIMEOUT_DEFAULT);

  hk_tb_log::check(watch.length == n, $sformatf(
                   "%s: bench: reset of %0d edges, %0d intended", what, watch.length, n));
  hk_tb_log::check(watch.setup_edge == n && watch.done_edge == n + 2, $sformatf(
                   "%s: APB %s with its setup phase at edge %0d completed at edge %0d, n = %0d",
                   what,
                   write ? "write" : "read",
                   watch.setup_edge,
                   watch.done_edge,
                   n
                   ));
  hk_tb_log::check(!err && (write || value == expected), $sformatf(
                   "%s: APB %s of DMA_TIMEOUT in the first cycle: %08h, PSLVERR %0d",
                   what,
                   write ? "write" : "read",
                   value,
                   err
                   ));
  hk_tb_log::check(watch.beat_at_n && watch.beat_edge == n + 1, $sformatf(
                   "%s: header presented at edge n = %0d (%0d) taken at edge %0d",
                   what,
                   n,
                   watch.beat_at_n,
                   watch.beat_edge
                   ));
  hk_tb_log::check(stray.done && !stray.cut, $sformatf(
                   "%s: the stray burst after reset was not taken whole", what));
  env.start_run();

  env.apb.read_check(REG_DMA_TIMEOUT, expected, '1, {what, ": DMA_TIMEOUT"});
  env.apb.write(REG_DMA_TIMEOUT, DMA_TIMEOUT_DEFAULT);
  env.apb.read_check(REG_DROPPED, 32'h1, '1, {what, ": DROPPED after the stray burst"});
  env.apb.read_check(REG_STATUS, STATUS_RESET, '1, {what, ": STATUS"});
  for (int r = 0; r < 2; r++) begin
    env.apb.read_check(env.rings[r].reg_addr(RING_CTRL), RING_CTRL_RESET, '1, $sformatf(
                       "%s: ring %0d RING_CTRL", what, r));
    env.apb.read_check(env.rings[r].reg_addr(RING_HEAD), 32'h0, '1, $sformatf(
                       "%s: ring %0d RING_HEAD", what, r));
  end
endtask

// one decode and one encode job, each to its record
task hk_top_tests::reset_jobs(string what);
  hk_job_cfg cfg;
  hk_tb_job  batch[$];
  env.setup_ring(0, 8, 8);
  env.setup_ring(1, 8, 8);
  cfg = fixed_decode_cfg();
  batch.push_back(env.decode_job(cfg, env.esn0_for(cfg, 2.0)));
  batch.push_back(slot_job(256, 384));
  env.submit(batch[0], 0);
  env.submit(batch[1], 1);
  env.wait_jobs(batch, RESET_PORTS_JOB_LIMIT, what);
  hk_tb_log::check(batch[1].labels_done && !batch[1].labels_closed, $sformatf(
                   "%s: encode block %s", what, batch[1].labels_done ? "closed" : "not sent"));
endtask

// Rings 0 and 1 as reset_jobs left them, decode bursts and encode labels in
// flight, a DMA_TIMEOUT other than its reset value, an APB read whose access
// phase falls on edge 0 and, from edge 1 when the reset is long enough, a
// burst header offered through the reset.
task hk_top_tests::reset_in_traffic(hk_reset_watch watch, int cycles, int round);
  hk_tb_job batch[$];
  hk_tb_burst offered;
  int waited;
  string what;

  what = $sformatf("round %0d", round);
  env.source.gap_pct = 20;
  env.sink.ready_pct = 50;
  env.apb.write(REG_DMA_TIMEOUT, RESET_PORTS_DMA_TIMEOUT);
  for (int n = 0; n < 2; n++) begin
    hk_job_cfg cfg;
    cfg = env.decode_cfg(512, engines(), 3, 0, 1.0 / 3.0);
    batch.push_back(env.decode_job(cfg, env.esn0_for(cfg, 2.0)));
    env.submit(batch[batch.size()-1], 0);
    batch.push_back(slot_job(512, 1536));
    env.submit(batch[batch.size()-1], 1);
  end

  waited = 0;
  while (!(batch[0].burst.started && env.sink.beats > 0) && waited < RESET_PORTS_TRAFFIC_LIMIT) begin
    env.wait_cycles(1);
    waited++;
  end
  env.wait_cycles(int'($urandom_range(40)));
  hk_tb_log::check(env.sink.beats > 0 && !batch[0].done && !batch[1].done, $sformatf(
                   "%s: bench: the first decode and encode jobs are not both running", what));

  // only the test drives the register port from here
  foreach (env.rings[r]) env.rings[r].hold_cq = 1'b1;
  env.wait_cycles(RESET_PORTS_SETTLE);
  hk_tb_log::note($sformatf(
                  "%s: reset of %0d cycles, %0d symbol beats and %0d labels taken, %0d records",
                  what,
                  cycles,
                  env.source.beats_sent,
                  env.sink.beats,
                  env.sb.records
                  ));

  offered = env.stray_burst(env.new_stray_tag(), 0);
  fork
    begin
      bit [31:0] unused;
      env.apb.read(REG_STATUS, unused);
    end
  join_none
  env.wait_cycles(1);
  fork
    env.enter_reset(cycles);
    if (cycles >= 2) begin
      env.wait_cycles(2);
      @(negedge env.ctl.clk);
      env.sym_vif.tvalid <= 1'b1;
      env.sym_vif.tuser  <= 1'b1;
      env.sym_vif.tlast  <= 1'b0;
      env.sym_vif.tdata  <= hk_tb_sym_source::header_beat(offered);
    end
  join
  foreach (env.rings[r]) env.rings[r].hold_cq = 1'b0;
  reset_first_cycle(watch, cycles, round % 2 == 1, what);
endtask

// Resets of RESET_CYCLES cycles from random power-up state and twice in
// traffic, each followed by an APB access and a symbol beat in the first
// cycle after rst_n rises and by jobs that must end with their records.
task hk_top_tests::reset_ports();
  hk_reset_watch watch;
  int cycles;

  if (!$value$plusargs("RESET_CYCLES=%d", cycles)) cycles = 1;
  watch = new(env);
  watch.start();
  env.ctl.rst_n <= 1'b0;
  env.start();
  env.wait_cycles(cycles);
  reset_first_cycle(watch, cycles, 1'b1, "power-up");
  reset_jobs("jobs after power-up");

  for (int round = 0; round < RESET_PORTS_ROUNDS; round++) begin
    reset_in_traffic(watch, cycles, round);
    reset_jobs($sformatf("jobs after round %0d", round));
  end
  hk_tb_log::check(watch.accesses > 0, "no APB access was judged for its wait states");
  hk_tb_log::note($sformatf("%0d APB accesses judged for wait states", watch.accesses));
  env.finish();
endtask
