package hk_dma_env_pkg;

  import hk_pkg::*;
  import hk_axi_pkg::*;

  localparam int PAGE_BYTES = 4096;
  // cycles allowed between a cause on the bus and its effect
  localparam int KILL_SLACK = 1;
  localparam int ERROR_SLACK = 3;
  localparam int TIMEOUT_SLACK = AXI_RD_LIVE + 4;
  localparam int DONE_SLACK = AXI_RD_LIVE + 8;
  // cycles after the last response within which the idle output rises, as specified, and
  // after the last done
  localparam int IDLE_DELAY = 8;
  localparam int IDLE_SLACK = 8;

  typedef struct {
    longint unsigned addr;
    int beats;
  } burst_t;

  typedef class bus_txn;

  class dma_request;
    bit write;
    int client;
    longint unsigned addr;
    int beats;
    int ofs;
    int handle;
    int tag;
    bit spill;
    int proc;
    beat_t data[];
    strb_t strb[];
    burst_t bursts[$];
    int first_beat[$];
    int issued;
    bit seen[];
    bit bus_err[];
    int delivered;
    int deliver_min;
    int deliver_max;
    int pushed;
    longint pushed_cycle;
    bit accepted;
    bit finished;
    bit done_err;
    bit failed;
    longint fail_cycle;
    int fail_slack;
    bit killed;
    longint kill_cycle;
    longint accept_cycle;
    longint done_cycle;
    longint first_present;
    longint last_end;
    bus_txn txns[$];

    function new(bit write, int client, longint unsigned addr, int beats);
      longint unsigned next;
      int left;
      this.write = write;
      this.client = client;
      this.addr = addr;
      this.beats = beats;
      data = new[beats];
      strb = new[beats];
      seen = new[beats];
      bus_err = new[beats];
      first_present = -1;
      last_end = -1;
      fail_cycle = -1;
      kill_cycle = -1;
      // expected split: 16 beats at most, never across a 4 KB page
      next = addr;
      left = beats;
      while (left > 0) begin
        burst_t burst;
        int room;
        room = int'((PAGE_BYTES - (next % PAGE_BYTES)) / BEAT_BYTES);
        burst.addr = next;
        burst.beats = left < BURST_MAX ? left : BURST_MAX;
        if (room < burst.beats) begin
          burst.beats = room;
        end
        first_beat.push_back(beats - left);
        bursts.push_back(burst);
        next += longint'(burst.beats * BEAT_BYTES);
        left -= burst.beats;
      end
    endfunction

    function bit job_write();
      return write && client != int'(DMA_WR_CPL) && !spill;
    endfunction

    // reads of every client and job writes count against the per-job limits
    function bit counts_for_job();
      return write ? job_write() : 1'b1;
    endfunction

    function bit holds(longint unsigned byte_addr);
      return byte_addr >= addr && byte_addr < addr + longint'(beats * BEAT_BYTES);
    endfunction

    function void fail(longint at, int slack);
      if (!failed || at + slack < fail_cycle + fail_slack) begin
        fail_cycle = at;
        fail_slack = slack;
      end
      failed = 1'b1;
    endfunction

    function string describe();
      string head;
      head = $sformatf(
          "%s client %0d handle %0d tag %0d addr %h beats %0d",
          write ? "write" : "read",
          client,
          handle,
          tag,
          addr,
          beats
      );
      return $sformatf(
          "%s (%0d of %0d bursts, failed %0d at %0d, killed %0d)",
          head,
          issued,
          bursts.size(),
          failed,
          fail_cycle,
          killed
      );
    endfunction
  endclass

  class bus_txn;
    dma_request req;
    int burst;
    int id;
    int beats;
    int seen;
    longint start;
    bit ended;
    bit expired;
    bit err;
  endclass

  class hk_dma_env;
    virtual hk_dma_tb_if tb;
    virtual hk_dma_rd_if rd_vif[DMA_RD_CLIENTS];
    virtual hk_dma_wr_if wr_vif[DMA_WR_CLIENTS];
    virtual hk_kill_if kill_vif;
    virtual hk_csr_if csr_vif;
    virtual hk_axi_bus_if bus;

    hk_axi_mem mem;
    hk_axi_slave_cfg cfg;
    hk_axi_slave slave;
    hk_axi_rng rng;
    event stepped;
    int reset_left;
    longint reset_release;
    dma_request after_reset[$];

    longint cycle;
    int errors;
    int error_limit;
    int checks;
    int limit;
    logic [JOB_SLOTS-1:0] kill_bits;
    int request_gap_pct;
    int data_gap_pct;

    // requests by client
    dma_request rd_queue[DMA_RD_CLIENTS][$];
    dma_request wr_queue[DMA_WR_CLIENTS][$];
    dma_request rd_presented[DMA_RD_CLIENTS];
    dma_request wr_presented[DMA_WR_CLIENTS];
    dma_request rd_flight[DMA_RD_CLIENTS][$];
    dma_request wr_flight[DMA_WR_CLIENTS][$];
    dma_request wr_owing[DMA_WR_CLIENTS][$];
    bit wr_beat_shown[DMA_WR_CLIENTS];
    int finished;
    int finished_err;
    int abandoned;

    // bus view
    bus_txn rd_open[int];
    bus_txn wr_open[int];
    bus_txn w_order[$];
    int w_beat;
    bit ar_waiting;
    bit aw_waiting;
    int held_full_cycles;
    int max_rd_live;
    int max_rd_other;
    int max_rd_job;
    int max_wr_live;
    int max_wr_other;
    int max_wr_job;
    int max_spill_live;
    int rd_exhausted_cycles;
    int rd_pending_cycles[DMA_RD_CLIENTS];
    int wr_exhausted_cycles;
    int zombie_beats;
    bit debug = 0;
    bit rd_exhausted_q;
    bit wr_exhausted_q;
    bit ar_shown_q;
    bit aw_shown_q;
    int cpl_wait_max;
    bit owed_q;
    int quiet_run;
    int late_owed_cycles;
    bit idle_q;
    longint bus_seen;
    int idle_delay_max;

    function new(virtual hk_dma_tb_if tb, virtual hk_dma_rd_if rd_vif[DMA_RD_CLIENTS],
                 virtual hk_dma_wr_if wr_vif[DMA_WR_CLIENTS], virtual hk_kill_if kill_vif,
                 virtual hk_csr_if csr_vif, virtual hk_axi_bus_if bus, longint unsigned seed);
      this.tb = tb;
      this.rd_vif = rd_vif;
      this.wr_vif = wr_vif;
      this.kill_vif = kill_vif;
      this.csr_vif = csr_vif;
      this.bus = bus;
      mem = new();
      cfg = new();
      cfg.seed = seed;
      rng = new(seed * 7 + 3);
      limit = DMA_TIMEOUT_DEFAULT;
      error_limit = 1;
      void'($value$plusargs("ERROR_LIMIT=%d", error_limit));
      kill_bits = '0;
      request_gap_pct = 20;
      data_gap_pct = 20;
    endfunction

    // the slave is built once the test has set up its configuration
    function void build();
      slave = new(bus, cfg, mem);
    endfunction

    function void error(string text);
      errors++;
      $display("ERROR cycle %0d: %s", cycle, text);
      if (errors >= error_limit) $fatal(1, "stopping after %0d errors", errors);
    endfunction

    function void check(bit condition, string text);
      checks++;
      if (!condition) begin
        error(text);
      end
    endfunction

    // test controls
    function void set_timeout(int value);
      csr_vif.dma_timeout <= 16'(value);
      limit = value < 16 ? 16 : value;
    endfunction

    function void kill(int handle, bit on);
      kill_bits[handle] = on;
      kill_vif.kill <= kill_bits;
      if (on) begin
        for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
          foreach (rd_flight[c][i]) mark_killed(rd_flight[c][i]);
          if (rd_presented[c] != null) mark_killed(rd_presented[c]);
        end
        for (int c = 0; c < DMA_WR_CLIENTS; c++) begin
          foreach (wr_flight[c][i]) mark_killed(wr_flight[c][i]);
          if (wr_presented[c] != null) mark_killed(wr_presented[c]);
        end
      end
    endfunction

    local function void mark_killed(dma_request req);
      if (kill_bits[req.handle] && !req.killed && (!req.write || req.job_write())) begin
        req.killed = 1'b1;
        req.kill_cycle = cycle;
      end
    endfunction

    function dma_request read_request(int client, longint unsigned addr, int beats, int handle,
                                      bit later = 1'b0);
      dma_request req;
      req = new(1'b0, client, addr, beats);
      req.handle = handle;
      req.ofs = rng.range(0, (1 << DMA_OFS_W) - 1);
      for (int i = 0; i < beats; i++) begin
        req.data[i] = mem.read_beat(addr + longint'(i * BEAT_BYTES));
      end
      if (later) after_reset.push_back(req);
      else rd_queue[client].push_back(req);
      return req;
    endfunction

    function dma_request write_request(int client, longint unsigned addr, int beats, int handle,
                                       bit spill = 1'b0, int proc = 0, bit later = 1'b0);
      dma_request req;
      req = new(1'b1, client, addr, beats);
      req.handle = handle;
      req.spill = spill;
      req.proc = proc;
      for (int i = 0; i < beats; i++) begin
        for (int w = 0; w < AXI_DATA_W / 32; w++) begin
          req.data[i][32*w+:32] = rng.next();
        end
        req.strb[i] = '1;
        if (rng.chance(10)) begin
          req.strb[i] = strb_t'(rng.next());
        end
      end
      if (rng.chance(50)) begin
        req.strb[beats-1] = strb_t'((1 << rng.range(1, AXI_STRB_W)) - 1);
      end
      if (later) after_reset.push_back(req);
      else wr_queue[client].push_back(req);
      return req;
    endfunction

    function bit idle();
      for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
        if (rd_queue[c].size() != 0 || rd_presented[c] != null || rd_flight[c].size() != 0) begin
          return 1'b0;
        end
      end
      for (int c = 0; c < DMA_WR_CLIENTS; c++) begin
        if (wr_queue[c].size() != 0 || wr_presented[c] != null || wr_flight[c].size() != 0) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    task tick(int count = 1);
      repeat (count) @(stepped);
    endtask

    task wait_idle(int max_cycles, string what);
      longint deadline;
      deadline = cycle + max_cycles;
      while (!idle()) begin
        if (cycle > deadline) begin
          error($sformatf("%s: requests still open after %0d cycles", what, max_cycles));
          dump_open();
          return;
        end
        tick();
      end
    endtask

    function void dump_open();
      for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
        foreach (rd_flight[c][i]) begin
          $display("  open %s issued %0d of %0d", rd_flight[c][i].describe(),
                   rd_flight[c][i].issued, rd_flight[c][i].bursts.size());
        end
      end
      for (int c = 0; c < DMA_WR_CLIENTS; c++) begin
        foreach (wr_flight[c][i]) begin
          $display("  open %s issued %0d of %0d pushed %0d", wr_flight[c][i].describe(),
                   wr_flight[c][i].issued, wr_flight[c][i].bursts.size(), wr_flight[c][i].pushed);
        end
      end
    endfunction

    // requests in after_reset are presented in the first cycle after reset
    task reset(int length);
      reset_left = length;
      tb.rst_n <= 1'b0;
      while (reset_left > 0) tick();
    endtask

    // one step per clock edge: sample everything, then drive
    task run();
      drive_idle();
      forever begin
        @(posedge tb.clk);
        cycle++;
        if (!tb.rst_n) begin
          forget();
          reset_left--;
          if (reset_left > 0) begin
            drive_idle();
          end else begin
            tb.rst_n <= 1'b1;
            reset_release = cycle;
            release_reset();
          end
        end else begin
          monitor_bus();
          for (int c = 0; c < DMA_RD_CLIENTS; c++) sample_read(c);
          for (int c = 0; c < DMA_WR_CLIENTS; c++) sample_write(c);
          check_status();
          for (int c = 0; c < DMA_RD_CLIENTS; c++) drive_read(c);
          for (int c = 0; c < DMA_WR_CLIENTS; c++) drive_write(c);
        end
        ->stepped;
      end
    endtask

    // everything outstanding is abandoned in reset
    local function void forget();
      for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
        abandoned += rd_queue[c].size() + rd_flight[c].size() + (rd_presented[c] != null);
        rd_queue[c].delete();
        rd_flight[c].delete();
        rd_presented[c] = null;
      end
      for (int c = 0; c < DMA_WR_CLIENTS; c++) begin
        abandoned += wr_queue[c].size() + wr_flight[c].size() + (wr_presented[c] != null);
        wr_queue[c].delete();
        wr_flight[c].delete();
        wr_owing[c].delete();
        wr_presented[c]  = null;
        wr_beat_shown[c] = 1'b0;
      end
      rd_open.delete();
      wr_open.delete();
      w_order.delete();
      w_beat = 0;
      ar_waiting = 1'b0;
      aw_waiting = 1'b0;
      held_full_cycles = 0;
      owed_q = 1'b0;
      quiet_run = 0;
      idle_q = 1'b1;
      bus_seen = cycle;
    endfunction

    local function void release_reset();
      int gap;
      gap = request_gap_pct;
      request_gap_pct = 0;
      drive_idle();
      foreach (after_reset[i]) begin
        if (after_reset[i].write) wr_queue[after_reset[i].client].push_back(after_reset[i]);
        else rd_queue[after_reset[i].client].push_back(after_reset[i]);
      end
      after_reset.delete();
      for (int c = 0; c < DMA_RD_CLIENTS; c++) drive_read(c);
      for (int c = 0; c < DMA_WR_CLIENTS; c++) drive_write(c);
      request_gap_pct = gap;
    endfunction

    local function void drive_idle();
      for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
        rd_vif[c].req_valid <= 1'b0;
        rd_vif[c].req_addr <= '0;
        rd_vif[c].req_beats <= '0;
        rd_vif[c].req_ofs <= '0;
        rd_vif[c].req_handle <= '0;
        rd_vif[c].req_tag <= '0;
      end
      for (int c = 0; c < DMA_WR_CLIENTS; c++) begin
        wr_vif[c].req_valid <= 1'b0;
        wr_vif[c].req_addr <= '0;
        wr_vif[c].req_beats <= '0;
        wr_vif[c].req_handle <= '0;
        wr_vif[c].req_spill <= 1'b0;
        wr_vif[c].req_proc <= '0;
        wr_vif[c].req_tag <= '0;
        wr_vif[c].data_valid <= 1'b0;
        wr_vif[c].data <= '0;
        wr_vif[c].data_strb <= '0;
        wr_vif[c].data_last <= 1'b0;
      end
    endfunction

    // bus monitor
    local function dma_request owner(bit write, longint unsigned addr);
      dma_request found;
      found = null;
      if (write) begin
        for (int c = 0; c < DMA_WR_CLIENTS; c++) begin
          foreach (wr_flight[c][i]) begin
            if (wr_flight[c][i].holds(addr)) found = wr_flight[c][i];
          end
        end
      end else begin
        for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
          foreach (rd_flight[c][i]) begin
            if (rd_flight[c][i].holds(addr)) found = rd_flight[c][i];
          end
        end
      end
      return found;
    endfunction

    // a burst presented on an address channel must be the next one of an open request
    local function dma_request presented(bit write, longint unsigned addr, int beats);
      dma_request req;
      string kind;
      kind = write ? "AW" : "AR";
      req  = owner(write, addr);
      if (req == null) begin
        error($sformatf("%s at %h belongs to no open request", kind, addr));
        return null;
      end
      if (req.issued >= req.bursts.size()) begin
        error($sformatf("%s at %h beyond the split of %s", kind, addr, req.describe()));
        return null;
      end
      check(req.bursts[req.issued].addr == addr && req.bursts[req.issued].beats == beats, $sformatf(
            "%s %h/%0d differs from expected burst %h/%0d of %s",
            kind,
            addr,
            beats,
            req.bursts[req.issued].addr,
            req.bursts[req.issued].beats,
            req.describe()
            ));
      if (req.killed) begin
        check(cycle <= req.kill_cycle + KILL_SLACK, $sformatf(
              "%s of a killed job, killed at %0d: %s", kind, req.kill_cycle, req.describe()));
      end
      if (req.failed) begin
        check(cycle <= req.fail_cycle + req.fail_slack, $sformatf(
              "%s after a failure at %0d: %s", kind, req.fail_cycle, req.describe()));
      end
      if (req.first_present < 0) begin
        req.first_present = cycle;
        if (write && req.client == int'(DMA_WR_CPL) &&
            cycle - req.accept_cycle > cpl_wait_max) begin
          cpl_wait_max = int'(cycle - req.accept_cycle);
        end
      end
      return req;
    endfunction

    local function bus_txn open_txn(dma_request req, int id, int beats);
      bus_txn txn;
      txn = new();
      txn.req = req;
      txn.burst = req.issued;
      txn.id = id;
      txn.beats = beats;
      txn.start = cycle;
      req.issued++;
      req.txns.push_back(txn);
      return txn;
    endfunction

    local function void end_txn(bus_txn txn, bit err);
      txn.ended = 1'b1;
      if (txn.req.last_end < cycle) begin
        txn.req.last_end = cycle;
      end
      if (err) begin
        txn.req.fail(cycle, ERROR_SLACK);
      end
    endfunction

    local function void monitor_bus();
      // read address
      if (bus.arvalid && !ar_waiting) begin
        void'(presented(1'b0, longint'(bus.araddr), int'(bus.arlen) + 1));
      end
      ar_waiting = bus.arvalid && !bus.arready;
      if (bus.arvalid && bus.arready) begin
        dma_request req;
        req = owner(1'b0, longint'(bus.araddr));
        check(!rd_open.exists(int'(bus.arid)), $sformatf("AR reuses open ID %0d", bus.arid));
        if (req != null && req.issued < req.bursts.size()) begin
          rd_open[int'(bus.arid)] = open_txn(req, int'(bus.arid), int'(bus.arlen) + 1);
        end
      end

      // write address
      if (bus.awvalid && !aw_waiting) begin
        void'(presented(1'b1, longint'(bus.awaddr), int'(bus.awlen) + 1));
      end
      aw_waiting = bus.awvalid && !bus.awready;
      if (bus.awvalid && bus.awready) begin
        dma_request req;
        req = owner(1'b1, longint'(bus.awaddr));
        check(!wr_open.exists(int'(bus.awid)), $sformatf("AW reuses open ID %0d", bus.awid));
        if (req != null && req.issued < req.bursts.size()) begin
          bus_txn txn;
          txn = open_txn(req, int'(bus.awid), int'(bus.awlen) + 1);
          wr_open[int'(bus.awid)] = txn;
          w_order.push_back(txn);
        end
      end

      count_live();

      // read data
      if (bus.rvalid && bus.rready) begin
        if (!rd_open.exists(int'(bus.rid))) begin
          error($sformatf("R beat on ID %0d with nothing open", bus.rid));
        end else begin
          bus_txn txn;
          int index;
          int age;
          txn   = rd_open[int'(bus.rid)];
          index = txn.req.first_beat[txn.burst] + txn.seen;
          age   = int'(cycle - txn.start);
          txn.seen++;
          if (txn.expired) begin
            zombie_beats++;
          end else begin
            txn.req.bus_err[index] = bus.rresp[1];
            if (age < limit || (age == limit && bus.rlast)) begin
              txn.req.deliver_min++;
              txn.req.deliver_max++;
            end else if (age == limit) begin
              txn.req.deliver_max++;
            end
          end
          check(bus.rlast == (txn.seen == txn.beats), $sformatf(
                "RLAST on beat %0d of %0d", txn.seen, txn.beats));
          txn.err = txn.err || bus.rresp[1];
          if (bus.rlast) begin
            if (!txn.expired) begin
              end_txn(txn, txn.err);
            end
            rd_open.delete(int'(bus.rid));
          end
        end
      end

      // write data, in address order
      if (bus.wvalid && bus.wready) begin
        if (w_order.size() == 0) begin
          error("W beat with no address accepted");
        end else begin
          bus_txn txn;
          int index;
          txn   = w_order[0];
          index = txn.req.first_beat[txn.burst] + w_beat;
          check(bus.wdata == txn.req.data[index] && bus.wstrb == txn.req.strb[index], $sformatf(
                "W beat %0d of %s carries wrong data", index, txn.req.describe()));
          w_beat++;
          check(bus.wlast == (w_beat == txn.beats), "WLAST on the wrong beat");
          if (w_beat == txn.beats) begin
            void'(w_order.pop_front());
            w_beat = 0;
          end
        end
      end

      // write response
      if (bus.bvalid && bus.bready) begin
        if (!wr_open.exists(int'(bus.bid))) begin
          error($sformatf("B on ID %0d with nothing open", bus.bid));
        end else begin
          bus_txn txn;
          txn = wr_open[int'(bus.bid)];
          if (!txn.expired) begin
            end_txn(txn, bus.bresp[1]);
          end
          wr_open.delete(int'(bus.bid));
        end
      end

      expire(rd_open);
      expire(wr_open);
    endfunction

    // a transaction with no last response within the limit has failed
    local function void expire(ref bus_txn open[int]);
      foreach (open[id]) begin
        bus_txn txn;
        txn = open[id];
        if (!txn.ended && !txn.expired && cycle - txn.start >= longint'(limit)) begin
          txn.expired = 1'b1;
          if (debug) slave.dump();
          if (debug)
            $display(
                "DEBUG cycle %0d: expire id %0d start %0d seen %0d of %0d: %s",
                cycle,
                txn.id,
                txn.start,
                txn.seen,
                txn.beats,
                txn.req.describe()
            );
          if (txn.req.last_end < cycle) begin
            txn.req.last_end = cycle;
          end
          txn.req.fail(cycle, TIMEOUT_SLACK);
        end
      end
    endfunction

    local function void count_live();
      int rd_live;
      int rd_other;
      int wr_live;
      int wr_other;
      int spill_live;
      int job_reads  [int];
      int job_writes [int];
      rd_live = 0;
      rd_other = 0;
      wr_live = 0;
      wr_other = 0;
      spill_live = 0;
      foreach (rd_open[id]) begin
        bus_txn txn;
        txn = rd_open[id];
        if (!txn.ended && !txn.expired) begin
          rd_live++;
          if (txn.req.client != int'(DMA_RD_DESC)) rd_other++;
          if (job_reads.exists(txn.req.handle)) job_reads[txn.req.handle]++;
          else job_reads[txn.req.handle] = 1;
        end
      end
      foreach (wr_open[id]) begin
        bus_txn txn;
        txn = wr_open[id];
        if (!txn.ended && !txn.expired) begin
          wr_live++;
          if (txn.req.client != int'(DMA_WR_CPL)) wr_other++;
          if (txn.req.spill) spill_live++;
          if (txn.req.job_write()) begin
            if (job_writes.exists(txn.req.handle)) job_writes[txn.req.handle]++;
            else job_writes[txn.req.handle] = 1;
          end
        end
      end
      check(rd_live <= AXI_RD_LIVE, $sformatf("%0d reads live", rd_live));
      check(rd_other <= AXI_RD_LIVE - 1, $sformatf("%0d reads other than descriptors live", rd_other
            ));
      check(wr_live <= AXI_WR_LIVE, $sformatf("%0d writes live", wr_live));
      check(wr_other <= AXI_WR_LIVE - 1, $sformatf(
            "%0d writes other than completions live", wr_other));
      if (rd_live > max_rd_live) max_rd_live = rd_live;
      if (rd_other > max_rd_other) max_rd_other = rd_other;
      if (wr_live > max_wr_live) max_wr_live = wr_live;
      if (wr_other > max_wr_other) max_wr_other = wr_other;
      if (spill_live > max_spill_live) max_spill_live = spill_live;
      foreach (job_reads[h]) begin
        check(job_reads[h] <= JOB_RD_LIVE, $sformatf("job %0d has %0d reads live", h, job_reads[h]
              ));
        if (job_reads[h] > max_rd_job) max_rd_job = job_reads[h];
      end
      foreach (job_writes[h]) begin
        check(job_writes[h] <= JOB_WR_LIVE, $sformatf(
              "job %0d has %0d writes live", h, job_writes[h]));
        if (job_writes[h] > max_wr_job) max_wr_job = job_writes[h];
      end
    endfunction

    // read clients
    local function int find(ref dma_request list[$], input int handle, input int tag);
      foreach (list[i]) begin
        if (list[i].handle == handle && list[i].tag == tag) return i;
      end
      return -1;
    endfunction

    local function void check_done(dma_request req, bit err);
      bit dropped;
      longint ready;
      dropped = req.issued < req.bursts.size();
      ready   = req.accept_cycle;
      foreach (req.txns[i]) begin
        check(req.txns[i].ended || req.txns[i].expired, $sformatf(
              "done before burst %0d ended: %s", i, req.describe()));
      end
      if (req.last_end > ready) ready = req.last_end;
      if (req.write && req.pushed_cycle > ready) ready = req.pushed_cycle;
      if (dropped) begin
        check(req.killed || req.failed, $sformatf(
              "bursts dropped without a kill or failure: %s", req.describe()));
        if (req.killed && req.kill_cycle > ready) ready = req.kill_cycle;
      end
      check(err == (req.failed || dropped), $sformatf(
            "done_err %0d, expected %0d (failed %0d, %0d of %0d bursts): %s",
            err,
            req.failed || dropped,
            req.failed,
            req.issued,
            req.bursts.size(),
            req.describe()
            ));
      check(cycle - ready <= DONE_SLACK, $sformatf(
            "done %0d cycles after its last event: %s", cycle - ready, req.describe()));
      req.finished   = 1'b1;
      req.done_err   = err;
      req.done_cycle = cycle;
      finished++;
      if (err) finished_err++;
    endfunction

    local function void sample_read(int c);
      if (rd_vif[c].data_valid) begin
        int i;
        i = find(rd_flight[c], int'(rd_vif[c].data_handle), int'(rd_vif[c].data_tag));
        if (i < 0) begin
          error($sformatf(
                "read client %0d: beat for handle %0d tag %0d that is not open",
                c,
                rd_vif[c].data_handle,
                rd_vif[c].data_tag
                ));
        end else begin
          dma_request req;
          int index;
          req   = rd_flight[c][i];
          index = int'(DMA_OFS_W'(rd_vif[c].data_ofs - DMA_OFS_W'(req.ofs)));
          if (index >= req.beats || req.seen[index]) begin
            error($sformatf("beat %0d delivered twice or out of range: %s", index, req.describe()));
          end else begin
            req.seen[index] = 1'b1;
            req.delivered++;
            check(rd_vif[c].data_err == req.bus_err[index], $sformatf(
                  "data_err %0d on beat %0d of %s", rd_vif[c].data_err, index, req.describe()));
            if (!rd_vif[c].data_err) begin
              check(rd_vif[c].data == req.data[index], $sformatf(
                    "read data of beat %0d of %s: %h, expected %h",
                    index,
                    req.describe(),
                    rd_vif[c].data,
                    req.data[index]
                    ));
            end
          end
        end
      end
      if (rd_vif[c].done_valid) begin
        int i;
        i = find(rd_flight[c], int'(rd_vif[c].done_handle), int'(rd_vif[c].done_tag));
        if (i < 0) begin
          error($sformatf(
                "read client %0d: done for handle %0d tag %0d that is not open",
                c,
                rd_vif[c].done_handle,
                rd_vif[c].done_tag
                ));
        end else begin
          dma_request req;
          req = rd_flight[c][i];
          check_done(req, rd_vif[c].done_err);
          check(req.delivered >= req.deliver_min && req.delivered <= req.deliver_max, $sformatf(
                "%0d beats delivered, expected %0d to %0d: %s",
                req.delivered,
                req.deliver_min,
                req.deliver_max,
                req.describe()
                ));
          if (!rd_vif[c].done_err) begin
            check(req.delivered == req.beats, $sformatf(
                  "done without error but %0d of %0d beats: %s",
                  req.delivered,
                  req.beats,
                  req.describe()
                  ));
          end
          rd_flight[c].delete(i);
        end
      end
      if (rd_presented[c] != null && rd_vif[c].req_ready) begin
        dma_request req;
        req = rd_presented[c];
        req.accepted = 1'b1;
        req.accept_cycle = cycle;
        if (kill_bits[req.handle] && !req.killed) begin
          req.killed = 1'b1;
          req.kill_cycle = cycle;
        end
        rd_flight[c].push_back(req);
        rd_presented[c] = null;
      end
    endfunction

    local function void drive_read(int c);
      if (rd_presented[c] == null && rd_queue[c].size() != 0 && !rng.chance(request_gap_pct)) begin
        dma_request req;
        req = rd_queue[c][0];
        // a tag is reused only once its request is done
        for (int tag = 0; tag < 16; tag++) begin
          if (rd_presented[c] == null && find(rd_flight[c], req.handle, tag) < 0) begin
            req.tag = tag;
            rd_presented[c] = req;
            void'(rd_queue[c].pop_front());
          end
        end
      end
      if (rd_presented[c] != null) begin
        dma_request req;
        req = rd_presented[c];
        rd_vif[c].req_valid <= 1'b1;
        rd_vif[c].req_addr <= AXI_ADDR_W'(req.addr);
        rd_vif[c].req_beats <= DMA_LEN_W'(req.beats);
        rd_vif[c].req_ofs <= DMA_OFS_W'(req.ofs);
        rd_vif[c].req_handle <= HANDLE_W'(req.handle);
        rd_vif[c].req_tag <= 4'(req.tag);
      end else begin
        rd_vif[c].req_valid <= 1'b0;
      end
    endfunction

    // write clients
    local function void sample_write(int c);
      if (wr_vif[c].done_valid) begin
        int i;
        i = find(wr_flight[c], int'(wr_vif[c].done_handle), int'(wr_vif[c].done_tag));
        if (i < 0) begin
          error($sformatf(
                "write client %0d: done for handle %0d tag %0d that is not open",
                c,
                wr_vif[c].done_handle,
                wr_vif[c].done_tag
                ));
        end else begin
          dma_request req;
          req = wr_flight[c][i];
          check(wr_vif[c].done_spill == req.spill && int'(wr_vif[c].done_proc) == req.proc,
                $sformatf(
                "done spill %0d proc %0d: %s",
                wr_vif[c].done_spill,
                wr_vif[c].done_proc,
                req.describe()
                ));
          check(req.pushed == req.beats, $sformatf(
                "done after %0d of %0d beats: %s", req.pushed, req.beats, req.describe()));
          check_done(req, wr_vif[c].done_err);
          if (!wr_vif[c].done_err) begin
            check_memory(req);
          end
          wr_flight[c].delete(i);
        end
      end
      if (wr_beat_shown[c] && wr_vif[c].data_ready) begin
        dma_request req;
        req = wr_owing[c][0];
        req.pushed++;
        req.pushed_cycle = cycle;
        if (req.pushed == req.beats) begin
          void'(wr_owing[c].pop_front());
        end
      end
      if (wr_presented[c] != null && wr_vif[c].req_ready) begin
        dma_request req;
        req = wr_presented[c];
        req.accepted = 1'b1;
        req.accept_cycle = cycle;
        if (kill_bits[req.handle] && req.job_write() && !req.killed) begin
          req.killed = 1'b1;
          req.kill_cycle = cycle;
        end
        wr_flight[c].push_back(req);
        wr_owing[c].push_back(req);
        wr_presented[c] = null;
      end
    endfunction

    local function void check_memory(dma_request req);
      for (int i = 0; i < req.beats; i++) begin
        longint unsigned beat_addr;
        beat_t stored;
        beat_addr = req.addr + longint'(i * BEAT_BYTES);
        stored = mem.read_beat(beat_addr);
        for (int b = 0; b < BEAT_BYTES; b++) begin
          byte unsigned expected;
          expected = req.strb[i][b] ? req.data[i][8*b+:8] :
              hk_axi_mem::background(beat_addr + longint'(b));
          if (stored[8*b+:8] != expected) begin
            error($sformatf(
                  "memory byte %h is %h, expected %h after %s",
                  beat_addr + longint'(b),
                  stored[8*b+:8],
                  expected,
                  req.describe()
                  ));
            return;
          end
        end
      end
      checks++;
    endfunction

    local function void drive_write(int c);
      if (wr_presented[c] == null && wr_queue[c].size() != 0 && !rng.chance(request_gap_pct)) begin
        dma_request req;
        req = wr_queue[c][0];
        for (int tag = 0; tag < 16; tag++) begin
          if (wr_presented[c] == null && find(wr_flight[c], req.handle, tag) < 0) begin
            req.tag = tag;
            wr_presented[c] = req;
            void'(wr_queue[c].pop_front());
          end
        end
      end
      if (wr_presented[c] != null) begin
        dma_request req;
        req = wr_presented[c];
        wr_vif[c].req_valid <= 1'b1;
        wr_vif[c].req_addr <= AXI_ADDR_W'(req.addr);
        wr_vif[c].req_beats <= DMA_LEN_W'(req.beats);
        wr_vif[c].req_handle <= HANDLE_W'(req.handle);
        wr_vif[c].req_spill <= req.spill;
        wr_vif[c].req_proc <= PROC_W'(req.proc);
        wr_vif[c].req_tag <= 4'(req.tag);
      end else begin
        wr_vif[c].req_valid <= 1'b0;
      end

      // a beat stays presented until taken
      if (!(wr_beat_shown[c] && !wr_vif[c].data_ready)) begin
        wr_beat_shown[c] = wr_owing[c].size() != 0 && !rng.chance(data_gap_pct);
      end
      if (wr_beat_shown[c]) begin
        dma_request req;
        req = wr_owing[c][0];
        wr_vif[c].data_valid <= 1'b1;
        wr_vif[c].data <= req.data[req.pushed];
        wr_vif[c].data_strb <= req.strb[req.pushed];
        wr_vif[c].data_last <= req.pushed == req.beats - 1;
      end else begin
        wr_vif[c].data_valid <= 1'b0;
      end
    endfunction

    // status outputs
    local function void check_status();
      int held;
      bit expected;
      // pending writes per job, after this edge's dones and before its accepts
      for (int h = 0; h < JOB_SLOTS; h++) begin
        expected = 1'b0;
        for (int c = 0; c < DMA_WR_CLIENTS; c++) begin
          foreach (wr_flight[c][i]) begin
            if (wr_flight[c][i].handle == h && wr_flight[c][i].job_write() &&
                wr_flight[c][i].accept_cycle < cycle) begin
              expected = 1'b1;
            end
          end
        end
        if (csr_vif.job_wr_pending[h] != expected) begin
          error($sformatf(
                "job_wr_pending[%0d] is %0d, expected %0d", h, csr_vif.job_wr_pending[h], expected
                ));
        end
      end
      checks++;

      // pending reads per job, of every client, in the same cycles
      for (int h = 0; h < JOB_SLOTS; h++) begin
        expected = 1'b0;
        for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
          foreach (rd_flight[c][i]) begin
            if (rd_flight[c][i].handle == h && rd_flight[c][i].accept_cycle < cycle) begin
              expected = 1'b1;
              rd_pending_cycles[c]++;
            end
          end
        end
        if (csr_vif.job_rd_pending[h] != expected) begin
          error($sformatf(
                "job_rd_pending[%0d] is %0d, expected %0d", h, csr_vif.job_rd_pending[h], expected
                ));
        end
      end
      checks++;

      // ID exhaustion, counting the ID that the address register may hold
      held = rd_open.size() + int'(bus.arvalid);
      if (csr_vif.rd_ids_exhausted) begin
        rd_exhausted_cycles++;
        check(held >= AXI_RD_IDS - 2, $sformatf("rd_ids_exhausted with %0d IDs held", held));
      end
      check(!(rd_exhausted_q && bus.arvalid && !ar_shown_q),
            "read issued while every ID is reserved");
      rd_exhausted_q = csr_vif.rd_ids_exhausted;
      ar_shown_q = bus.arvalid;
      held_full_cycles = held >= AXI_RD_IDS ? held_full_cycles + 1 : 0;
      if (held_full_cycles > 2) begin
        check(csr_vif.rd_ids_exhausted, "every read ID held but rd_ids_exhausted is low");
      end
      if (csr_vif.wr_ids_exhausted) begin
        wr_exhausted_cycles++;
        check(wr_open.size() + int'(bus.awvalid) >= AXI_WR_IDS - 2, $sformatf(
              "wr_ids_exhausted with %0d IDs held", wr_open.size()));
      end
      check(!(wr_exhausted_q && bus.awvalid && !aw_shown_q),
            "write issued while every ID is reserved");
      wr_exhausted_q = csr_vif.wr_ids_exhausted;
      aw_shown_q = bus.awvalid;

      check_idle();
    endfunction

    // the idle output is low while the bus owes a response, late ones included, and high
    // soon after everything has ended
    local function void check_idle();
      bit owed;
      bit late_only;
      bit engaged;
      owed = rd_open.size() != 0 || wr_open.size() != 0 || bus.arvalid || bus.awvalid;
      late_only = rd_open.size() + wr_open.size() != 0;
      foreach (rd_open[id]) late_only = late_only && rd_open[id].expired;
      foreach (wr_open[id]) late_only = late_only && wr_open[id].expired;
      engaged = owed;
      for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
        engaged = engaged || rd_presented[c] != null || rd_flight[c].size() != 0;
      end
      for (int c = 0; c < DMA_WR_CLIENTS; c++) begin
        engaged = engaged || wr_presented[c] != null || wr_flight[c].size() != 0;
      end
      if (owed && owed_q) begin
        check(!csr_vif.dma_idle, $sformatf(
              "dma_idle high with %0d reads and %0d writes owing a response",
              rd_open.size(),
              wr_open.size()
              ));
        if (late_only) late_owed_cycles++;
      end
      if (csr_vif.dma_idle && !idle_q) begin
        if (cycle - bus_seen > longint'(idle_delay_max)) idle_delay_max = int'(cycle - bus_seen);
        check(cycle - bus_seen <= longint'(IDLE_DELAY), $sformatf(
              "dma_idle rose %0d cycles after the last response", cycle - bus_seen));
      end
      if (owed) bus_seen = cycle;
      for (int c = 0; c < DMA_RD_CLIENTS; c++) if (rd_presented[c] != null) bus_seen = cycle;
      for (int c = 0; c < DMA_WR_CLIENTS; c++) if (wr_presented[c] != null) bus_seen = cycle;
      idle_q = csr_vif.dma_idle;
      quiet_run = engaged ? 0 : quiet_run + 1;
      if (quiet_run > IDLE_SLACK) begin
        check(csr_vif.dma_idle, "dma_idle low with nothing requested or owed");
      end
      owed_q = owed;
    endfunction

    function void report(string name);
      check(slave.protocol_errors == 0, "the slave model saw protocol errors");
      $display(
          "%s: %0d requests done (%0d with error), %0d abandoned in reset, %0d checks, %0d errors",
          name, finished, finished_err, abandoned, checks, errors);
      $display("%s: live max reads %0d (other than descriptors %0d, one job %0d)", name,
               max_rd_live, max_rd_other, max_rd_job);
      $display("%s: live max writes %0d (other than completions %0d, one job %0d, spill %0d)",
               name, max_wr_live, max_wr_other, max_wr_job, max_spill_live);
      $display("%s: %0d cycles with only late responses owed, idle at most %0d cycles late", name,
               late_owed_cycles, idle_delay_max);
      slave.report(name);
    endfunction
  endclass

endpackage
