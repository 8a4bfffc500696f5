module hk_enc_tb;

  import hk_pkg::*;
  import hk_model_pkg::*;
  import hk_enc_tb_pkg::*;

  parameter int KMAX = 1024;

  // cycles from the kill to the release, from the last label taken to the done
  // event, and without any progress before the bench gives up
  localparam int RELEASE_LIMIT = 200;
  localparam int DONE_DELAY = 1;
  localparam int STALL_LIMIT = 40000;
  localparam int PAGE_BEATS = 256;

  logic clk;
  logic rst_n;
  longint cycle;

  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [LBL_TDATA_W-1:0] m_axis_tdata;
  logic m_axis_tuser;
  logic m_axis_tlast;

  hk_job_if job_bus ();
  hk_ctx_if ctx_bus ();
  hk_evt_if evt_bus ();
  hk_kill_if kill_bus ();
  hk_dma_rd_if rd_bus ();

  hk_enc #(
      .KMAX(KMAX)
  ) u_enc (
      .clk(clk),
      .rst_n(rst_n),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tuser(m_axis_tuser),
      .m_axis_tlast(m_axis_tlast),
      .job(job_bus),
      .ctx(ctx_bus),
      .evt(evt_bus),
      .kill(kill_bus),
      .payload(rd_bus)
  );

  // jobs
  enc_job pending[$];
  enc_job presenting;
  enc_job held[JOB_SLOTS];
  enc_job stream_jobs[$];
  enc_job all_jobs[$];
  bit handle_busy[JOB_SLOTS];
  longint free_after[JOB_SLOTS];
  int freed[$];
  logic [JOB_SLOTS-1:0] kill_vec;
  int job_ids;
  hk_job_model model;

  // context port
  int ctx_handle[$];
  longint ctx_due[$];

  // payload memory and reads
  byte unsigned mem[longint];
  dma_request current_request;
  dma_request requests[$];
  int request_ids;

  // stream
  bit prev_valid;
  bit prev_taken;
  enc_job beat_job;
  bit beat_closing;
  longint ready_low_until;
  longint last_progress;

  // results
  int errors;
  int error_limit = 1;
  int checks;
  int labels_checked;
  int closings_checked;
  int db_labels_checked;
  int db_closings_checked;
  int db_jobs_done;
  int left_releases;
  int left_takes;
  int left_beats;
  int stalled_kills;
  int done_kills;
  int jobs_done;
  int jobs_released;
  int jobs_failed;
  string test_name;
  string suite;

  // knobs
  int ready_pct;
  int job_gap_pct;
  int ctx_ready_pct;
  int ctx_delay_max;
  int dma_ready_pct;
  int dma_delay_max;
  int dma_gap_pct;
  int error_kill_max;
  int reuse_pct;
  int db_pct;

  assign kill_bus.kill = kill_vec;
  assign evt_bus.ready = 1'b1;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  function automatic void fail(string text);
    errors++;
    $display("ERROR cycle %0d [%s%s] %s", cycle, suite, test_name, text);
    if (errors >= error_limit) $fatal(1, "hk_enc_tb: stopping after %0d errors", errors);
  endfunction

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic void knobs(int ready, int gap, int stub_ready, int delay);
    ready_pct = ready;
    job_gap_pct = gap;
    ctx_ready_pct = stub_ready;
    ctx_delay_max = delay;
    dma_ready_pct = stub_ready;
    dma_delay_max = 8 * delay + 2;
    dma_gap_pct = 100 - stub_ready;
    error_kill_max = 4 * delay;
    reuse_pct = 50;
  endfunction

  // descriptor fields as validation decodes them
  function automatic job_ctx_t make_ctx(hk_job_cfg c);
    job_ctx_t ctx;
    ctx = '0;
    ctx.job_type = hk_pkg::JOB_ENCODE;
    ctx.tag = tag_t'(c.tag);
    ctx.term = c.term[0];
    ctx.k = K_W'(c.k);
    ctx.nu = 3'(c.nu);
    ctx.fb = 5'(c.fb);
    ctx.ff = 5'(c.ff);
    ctx.db = c.db[0];
    if (c.db != 0) begin
      ctx.swap = c.swap[0];
      ctx.fb2  = 5'(c.fb2);
      ctx.fy   = 6'(c.fy);
      ctx.fw   = 6'(c.fw);
    end
    ctx.f1 = (K_W - 1)'(c.f1);
    ctx.f2 = (K_W - 1)'(c.f2);
    ctx.filler = K_W'(c.filler);
    ctx.e = E_W'(c.e);
    ctx.k0 = K0_W'(c.k0);
    ctx.modulation = mod_e'(c.modulation);
    for (int p = 0; p < 16; p++) ctx.labels[p] = 4'(c.labels[p]);
    ctx.data_addr = AXI_ADDR_W'(c.data_addr);
    for (int col = 0; col < COLS; col++) ctx.col_perm[col] = COL_W'(c.perm[col]);
    ctx.rows = 9'(c.rows());
    ctx.ncb = K0_W'(c.ncb());
    ctx.stream_len = K_W'(c.stream_len());
    ctx.qm = 3'(c.qm());
    ctx.crc_len = '0;
    // fields an encode job ignores carry noise
    ctx.p = P_W'($urandom);
    ctx.l = K_W'($urandom);
    ctx.win = WIN_W'($urandom);
    ctx.crc_poly = $urandom;
    ctx.spill_addr = AXI_ADDR_W'({$urandom, $urandom});
    ctx.proc = proc_t'($urandom);
    if (c.db != 0) begin
      ctx.ff = 5'($urandom);
    end else begin
      ctx.swap = 1'($urandom);
      ctx.fb2  = 5'($urandom);
      ctx.fy   = 6'($urandom);
      ctx.fw   = 6'($urandom);
    end
    return ctx;
  endfunction

  // job generation

  // E is drawn below and above the non-null count of the circular buffer
  function automatic void pick_e(hk_job_cfg cfg, int shape);
    int qm;
    int nonnull;
    int symbols;
    qm = cfg.qm();
    nonnull = cfg.nonnull_count();
    case (shape)
      0: symbols = 1;
      1: symbols = rand_range(1, nonnull / qm);
      2: symbols = rand_range(nonnull / qm, 2 * nonnull / qm + 2);
      default: symbols = rand_range(2 * nonnull / qm, 4 * nonnull / qm + 4);
    endcase
    cfg.e = qm * symbols;
  endfunction

  // DB polynomials drawn as the model draws them
  function automatic void random_db(hk_job_cfg cfg);
    cfg.db   = 1;
    cfg.swap = $urandom_range(1);
    cfg.fb2  = (1 << cfg.nu) | 1 | (int'($urandom_range((1 << cfg.nu) - 1)) & ~1);
    cfg.fy   = $urandom_range((4 << cfg.nu) - 1, 1);
    cfg.fw   = $urandom_range((4 << cfg.nu) - 1, 1);
  endfunction

  function automatic hk_job_cfg random_cfg(int k_low, int k_high, bit db = 0);
    hk_job_cfg cfg;
    int fill_max;
    cfg = new();
    cfg.randomize_valid(KMAX, 1);
    cfg.job_type = hk_model_pkg::JOB_ENCODE;
    cfg.crc_sel = 0;
    cfg.stop_crc = 0;
    cfg.k = 8 * rand_range(k_low / 8, k_high / 8);
    if (db) random_db(cfg);
    cfg.random_qpp();
    fill_max = (cfg.k - 8) / 8;
    case ($urandom_range(
        3
    ))
      0: cfg.filler = 0;
      1: cfg.filler = 8 * fill_max;
      default: cfg.filler = 8 * rand_range(0, fill_max);
    endcase
    cfg.modulation = $urandom_range(2);
    cfg.random_labels();
    pick_e(cfg, chance(10) ? 0 : rand_range(1, 3));
    case ($urandom_range(
        5
    ))
      0: cfg.k0 = 0;
      1: cfg.k0 = cfg.ncb() - 1;
      default: cfg.k0 = rand_range(0, cfg.ncb() - 1);
    endcase
    return cfg;
  endfunction

  function automatic enc_job new_job(hk_job_cfg cfg);
    enc_job j;
    hk_cpl_rec cpl;
    int invalid;
    j = new(job_ids++);
    j.cfg = cfg;
    invalid = cfg.check(KMAX, 1);
    check(invalid == hk_model_pkg::INV_NONE, $sformatf(
          "bench made an invalid descriptor (%0d): %s", invalid, cfg.sprint()));
    repeat ((cfg.k - cfg.filler) / 8) j.payload.push_back(8'($urandom));
    model.encode_job(cfg, j.payload, 0, cpl);
    j.labels = model.out_labels;
    check(j.labels.size() == cfg.e / cfg.qm(), "model gave the wrong number of labels");
    return j;
  endfunction

  function automatic enc_job random_job(int fault_pct, int kill_pct);
    enc_job j;
    j = new_job(random_cfg(64, KMAX, chance(db_pct)));
    if (chance(fault_pct)) j.fault = chance(50) ? FAULT_SLVERR : FAULT_TIMEOUT;
    if (chance(kill_pct)) begin
      if (chance(50)) begin
        j.kill_mode = KILL_TIME;
        j.kill_after = chance(20) ? rand_range(0, 20) :
            rand_range(0, 4 * j.cfg.k + 2 * j.labels.size());
      end else begin
        j.kill_mode  = KILL_BEATS;
        j.kill_after = rand_range(1, j.labels.size());
        if (chance(50)) j.hold_ready = rand_range(1, 300);
      end
    end
    j.slow_dma = chance(10);
    return j;
  endfunction

  // handles and memory

  function automatic int pick_handle();
    int start;
    if (freed.size() > 0 && chance(reuse_pct)) begin
      int h;
      h = freed[$];
      if (!handle_busy[h] && !kill_vec[h]) return h;
    end
    start = $urandom_range(JOB_SLOTS - 1);
    for (int n = 0; n < JOB_SLOTS; n++) begin
      int h;
      h = (start + n) % JOB_SLOTS;
      if (!handle_busy[h] && !kill_vec[h]) return h;
    end
    return -1;
  endfunction

  function automatic void place_payload(enc_job j);
    longint base;
    base = j.cfg.data_addr;
    foreach (j.payload[i]) mem[base+i] = j.payload[i];
  endfunction

  function automatic byte unsigned mem_byte(longint addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'($urandom);
  endfunction

  function automatic void remove_stream(enc_job j);
    foreach (stream_jobs[i]) begin
      if (stream_jobs[i] == j) begin
        stream_jobs.delete(i);
        return;
      end
    end
  endfunction

  function automatic void end_job(enc_job j);
    j.ended = 1;
    held[j.handle] = null;
    last_progress = cycle;
  endfunction

  // payload reads

  function automatic void open_request(int handle, int tag, longint addr, int beats, int ofs);
    dma_request r;
    enc_job j;
    int beat;
    longint issue;
    j = held[handle];
    r = new();
    r.id = request_ids++;
    r.handle = handle;
    r.tag = tag;
    beat = 0;
    issue = cycle + rand_range(1, 3);
    while (beat < beats) begin
      dma_burst b;
      longint beat_addr;
      int page_left;
      b = new();
      beat_addr = addr + 16 * beat;
      page_left = PAGE_BEATS - int'((beat_addr >> 4) % PAGE_BEATS);
      b.request = r.id;
      b.job_id = j != null ? j.id : -1;
      b.handle = handle;
      b.tag = tag;
      b.addr = beat_addr;
      b.first_beat = ofs + beat;
      b.beats = beats - beat;
      if (b.beats > 16) b.beats = 16;
      if (b.beats > page_left) b.beats = page_left;
      b.issue_cycle = issue;
      b.start_cycle = issue + rand_range(2, dma_delay_max);
      if (j != null && j.slow_dma) b.start_cycle = issue + rand_range(100, 400);
      if (j != null && r.bursts.size() < j.answer_after.size()) begin
        b.start_cycle = issue + j.answer_after[r.bursts.size()];
      end
      b.gap_until = b.start_cycle;
      issue = issue + rand_range(0, 3);
      r.bursts.push_back(b);
      beat += b.beats;
    end
    if (j != null && j.fault != FAULT_NONE) begin
      dma_burst b;
      int index;
      index = j.fault_burst;
      if (index < 0) index = $urandom_range(r.bursts.size() - 1);
      b = r.bursts[index];
      b.slverr_first = j.slverr_first;
      if (j.fault == FAULT_SLVERR) b.slverr = 1;
      else b.timeout = 1;
    end
    r.open_bursts = r.bursts.size();
    requests.push_back(r);
    current_request = r;
    if (j != null) j.request = r;
  endfunction

  // one beat and one done per cycle, bursts of different requests interleaved
  task automatic drive_dma();
    dma_burst ready_bursts[$];
    rd_bus.data_valid = 1'b0;
    rd_bus.done_valid = 1'b0;
    rd_bus.data = {4{$urandom}};
    rd_bus.data_ofs = DMA_OFS_W'($urandom);
    rd_bus.data_handle = handle_t'($urandom);
    rd_bus.data_tag = 4'($urandom);
    rd_bus.data_err = 1'($urandom);
    rd_bus.done_handle = handle_t'($urandom);
    rd_bus.done_tag = 4'($urandom);
    rd_bus.done_err = 1'($urandom);
    if (!rst_n) return;

    // a kill drops bursts that have not been issued
    foreach (requests[i]) begin
      dma_request r;
      r = requests[i];
      if (kill_vec[r.handle] && !r.closed) begin
        r.closed = 1;
        r.failed = 1;
        foreach (r.bursts[n]) begin
          if (r.bursts[n].issue_cycle > cycle && r.bursts[n].sent == 0) begin
            r.bursts[n].beats = 0;
            r.open_bursts--;
          end
        end
      end
      if (!r.closed) begin
        bit issued;
        issued = 1;
        foreach (r.bursts[n]) if (r.bursts[n].issue_cycle > cycle) issued = 0;
        r.closed = issued;
      end
    end
    if (current_request != null && current_request.closed) current_request = null;

    // time-outs end without data
    foreach (requests[i]) begin
      foreach (requests[i].bursts[n]) begin
        dma_burst b;
        b = requests[i].bursts[n];
        if (b.timeout && b.beats > 0 && cycle >= b.start_cycle + 60) begin
          b.beats = 0;
          requests[i].failed = 1;
          requests[i].open_bursts--;
        end
      end
    end

    foreach (requests[i]) begin
      foreach (requests[i].bursts[n]) begin
        dma_burst b;
        b = requests[i].bursts[n];
        if (!b.timeout && b.sent < b.beats && cycle >= b.gap_until) ready_bursts.push_back(b);
      end
    end
    if (ready_bursts.size() > 0) begin
      dma_burst b;
      b = ready_bursts[$urandom_range(ready_bursts.size()-1)];
      rd_bus.data_valid = 1'b1;
      for (int i = 0; i < 16; i++) rd_bus.data[8*i+:8] = mem_byte(b.addr + 16 * b.sent + i);
      rd_bus.data_ofs = DMA_OFS_W'(b.first_beat + b.sent);
      rd_bus.data_handle = handle_t'(b.handle);
      rd_bus.data_tag = 4'(b.tag);
      rd_bus.data_err = b.slverr && (!b.slverr_first || b.sent == 0);
      // A beat may come after the release of its job, but the handle must not have gone to a
      // later job, which the job table prevents until the read has ended.
      check(held[b.handle] == null || held[b.handle].id == b.job_id, $sformatf(
            "beat of a read of job %0d on handle %0d, which job %0d holds",
            b.job_id,
            b.handle,
            held[b.handle] != null ? held[b.handle].id : -1
            ));
      if (held[b.handle] == null) left_beats++;
      if (b.slverr) begin
        foreach (requests[i]) if (requests[i].id == b.request) requests[i].failed = 1;
      end
      foreach (requests[i]) if (requests[i].id == b.request) requests[i].last_beat_cycle = cycle;
      b.sent++;
      if (chance(dma_gap_pct)) b.gap_until = cycle + rand_range(1, 4);
      if (b.sent == b.beats) begin
        foreach (requests[i]) if (requests[i].id == b.request) requests[i].open_bursts--;
        b.gap_until = cycle + 1;
      end
    end

    // a request is done once its bursts are, one cycle after its last beat at the earliest
    foreach (requests[i]) begin
      dma_request r;
      bit settled;
      r = requests[i];
      settled = r.closed && r.open_bursts == 0;
      foreach (r.bursts[n]) if (r.bursts[n].gap_until > cycle) settled = 0;
      if (settled) begin
        rd_bus.done_valid = 1'b1;
        rd_bus.done_handle = handle_t'(r.handle);
        rd_bus.done_tag = 4'(r.tag);
        rd_bus.done_err = r.failed;
        r.done_cycle = cycle;
        requests.delete(i);
        break;
      end
    end
  endtask

  // inputs, driven between edges

  always @(negedge clk) begin
    // handles of ended jobs are freed, as the job queue does after the completion
    for (int h = 0; h < JOB_SLOTS; h++) begin
      bit releasable;
      // a handle stays taken while a read of it is open, as in the job table
      releasable = held[h] == null && presenting_handle() != h && !reading(h);
      if (handle_busy[h] && releasable && cycle >= free_after[h]) begin
        kill_vec[h] = 1'b0;
        handle_busy[h] = 0;
        freed.push_back(h);
        if (freed.size() > 8) void'(freed.pop_front());
      end
    end

    // job source
    if (rst_n && presenting == null && pending.size() > 0 && !chance(
            job_gap_pct
        ) && (pending[0].after == null || pending[0].after.ended)) begin
      int h;
      h = pick_handle();
      if (h >= 0) begin
        enc_job j;
        j = pending.pop_front();
        j.handle = h;
        j.present_cycle = cycle;
        handle_busy[h] = 1;
        held[h] = j;
        presenting = j;
        stream_jobs.push_back(j);
        all_jobs.push_back(j);
        place_payload(j);
      end
    end
    job_bus.valid = presenting != null;
    job_bus.handle = presenting != null ? handle_t'(presenting.handle) : handle_t'($urandom);

    // context responses, in request order
    ctx_bus.req_ready = rst_n && chance(ctx_ready_pct);
    ctx_bus.rsp_valid = 1'b0;
    ctx_bus.rsp_ctx = '0;
    if (rst_n && ctx_due.size() > 0 && ctx_due[0] <= cycle) begin
      int h;
      h = ctx_handle.pop_front();
      void'(ctx_due.pop_front());
      ctx_bus.rsp_valid = 1'b1;
      if (held[h] != null) ctx_bus.rsp_ctx = make_ctx(held[h].cfg);
      else fail($sformatf("context response for handle %0d, which no job holds", h));
    end

    // kills
    for (int h = 0; h < JOB_SLOTS; h++) begin
      enc_job j;
      bit fire;
      j = held[h];
      if (j == null || j.killed || j.ended) continue;

      // a kill in the cycle after the done event, as for a job recorded ABORTED
      if (j.kill_mode == KILL_DONE) begin
        if (j.done_seen) begin
          kill_vec[h] = 1'b1;
          j.killed = 1;
          j.kill_cycle = cycle;
          j.closing_owed = 1;
          free_after[h] = cycle + rand_range(1, 20);
          done_kills++;
          end_job(j);
        end
        continue;
      end

      fire = 0;
      if (j.kill_mode == KILL_TIME && cycle >= j.present_cycle + j.kill_after) fire = 1;
      if (j.kill_mode == KILL_FETCH && j.request_cycle >= 0 && cycle >= j.request_cycle + j.kill_after)
        fire = 1;
      if (j.kill_mode == KILL_BEATS && j.presented >= j.kill_after) begin
        fire = 1;
        if (j.hold_ready > 0) ready_low_until = cycle + j.hold_ready;
      end
      if (j.error_seen && cycle >= j.error_cycle + j.error_delay) fire = 1;
      if (fire) begin
        kill_vec[h] = 1'b1;
        j.killed = 1;
        j.kill_cycle = cycle;
      end
    end

    // payload reads
    rd_bus.req_ready = rst_n && current_request == null && chance(dma_ready_pct);
    drive_dma();

    // label stream
    m_axis_tready = cycle >= ready_low_until && chance(ready_pct);
  end

  function automatic int presenting_handle();
    return presenting != null ? presenting.handle : -1;
  endfunction

  // a payload read of the handle has been accepted and has not given its done
  function automatic bit reading(int handle);
    foreach (requests[i]) if (requests[i].handle == handle) return 1;
    return 0;
  endfunction

  function automatic bit left_reading();
    foreach (requests[i]) if (held[requests[i].handle] == null) return 1;
    return 0;
  endfunction

  // monitors, on the edge

  always @(posedge clk) begin
    if (!rst_n) begin
      check(
          !m_axis_tvalid && !job_bus.ready && !ctx_bus.req_valid && !rd_bus.req_valid && !evt_bus.valid,
          "a port is active in reset");
      prev_valid = 0;
      prev_taken = 0;
    end else begin
      monitor_intake();
      monitor_stream();
      monitor_events();
    end
    cycle = cycle + 1;
  end

  task automatic monitor_intake();
    if (job_bus.valid && job_bus.ready) begin
      if (left_reading()) left_takes++;
      presenting.taken = 1;
      presenting.taken_cycle = cycle;
      presenting = null;
      last_progress = cycle;
    end
    if (ctx_bus.req_valid && ctx_bus.req_ready) begin
      longint due;
      due = cycle + 1 + $urandom_range(ctx_delay_max);
      if (ctx_due.size() > 0 && due <= ctx_due[$]) due = ctx_due[$] + 1;
      ctx_handle.push_back(int'(ctx_bus.req_handle));
      ctx_due.push_back(due);
      check(held[ctx_bus.req_handle] != null && held[ctx_bus.req_handle].taken,
            "context read for a job that was not taken");
      if (held[ctx_bus.req_handle] != null) begin
        check(!held[ctx_bus.req_handle].killed || held[ctx_bus.req_handle].kill_cycle > cycle,
              "context read after the kill");
      end
    end
    if (rd_bus.req_valid && rd_bus.req_ready) begin
      enc_job j;
      j = held[rd_bus.req_handle];
      if (j == null) begin
        fail($sformatf("payload read for handle %0d, which no job holds", rd_bus.req_handle));
      end else begin
        check(!j.killed || j.kill_cycle > cycle, $sformatf(
              "payload read after the kill of %s", j.describe()));
        check(rd_bus.req_addr == AXI_ADDR_W'(j.cfg.data_addr), "payload read at the wrong address");
        j.request_cycle = cycle;
        check(int'(rd_bus.req_beats) == (j.cfg.k - j.cfg.filler + 127) / 128, $sformatf(
              "payload read of %0d beats for %s", rd_bus.req_beats, j.describe()));
      end
      open_request(int'(rd_bus.req_handle), int'(rd_bus.req_tag), longint'(rd_bus.req_addr),
                   int'(rd_bus.req_beats), int'(rd_bus.req_ofs));
    end
  endtask

  task automatic monitor_stream();
    bit new_beat;
    bit taken;
    new_beat = m_axis_tvalid && (!prev_valid || prev_taken);
    taken = m_axis_tvalid && m_axis_tready;
    if (new_beat) begin
      last_progress = cycle;
      if (stream_jobs.size() == 0) begin
        fail("a beat with no job to carry it");
        beat_job = null;
      end else begin
        enc_job j;
        j = stream_jobs[0];
        beat_job = j;
        beat_closing = j.closing_owed;
        if (j.closing_owed) begin
          check(m_axis_tuser && m_axis_tlast && m_axis_tdata == '0, $sformatf(
                "closing beat %0h user %0d last %0d for %s",
                m_axis_tdata,
                m_axis_tuser,
                m_axis_tlast,
                j.describe()
                ));
        end else begin
          int index;
          index = j.presented;
          if (index == 0) j.first_beat_cycle = cycle;
          check(!j.killed || j.kill_cycle >= cycle, $sformatf(
                "label presented after the kill of %s", j.describe()));
          check(index < j.labels.size(), $sformatf(
                "label %0d beyond the block of %s", index, j.describe()));
          if (index < j.labels.size()) begin
            check(
                !m_axis_tuser && m_axis_tdata == LBL_TDATA_W'(j.labels[index])
                  && m_axis_tlast == (index == j.labels.size() - 1),
                $sformatf(
                "label %0d is %0h user %0d last %0d, model %0h of %0d, %s",
                index,
                m_axis_tdata,
                m_axis_tuser,
                m_axis_tlast,
                j.labels[index],
                j.labels.size(),
                j.describe()
                ));
            labels_checked++;
            if (j.cfg.db != 0) db_labels_checked++;
          end
          j.presented++;
        end
      end
    end
    if (taken && beat_job != null) begin
      if (beat_closing) begin
        closings_checked++;
        if (beat_job.cfg.db != 0) db_closings_checked++;
        beat_job.stream_done = 1;
        remove_stream(beat_job);
      end else begin
        beat_job.accepted++;
        if (m_axis_tlast) beat_job.last_taken_cycle = cycle;
      end
    end
    prev_valid = m_axis_tvalid;
    prev_taken = taken;
  endtask

  task automatic monitor_events();
    enc_job j;
    longint held_from;
    if (!evt_bus.valid) return;
    j = held[evt_bus.evt.handle];
    if (j == null || !j.taken) begin
      fail($sformatf(
           "event %0d for handle %0d, which the unit does not hold",
           evt_bus.evt.kind,
           evt_bus.evt.handle
           ));
      return;
    end
    case (evt_bus.evt.kind)
      EVT_DONE: begin
        check(!j.killed || j.kill_cycle > cycle, $sformatf("done after the kill of %s", j.describe()
              ));
        check(j.fault == FAULT_NONE, $sformatf("done for a failed read, %s", j.describe()));
        check(evt_bus.evt.status == hk_pkg::ST_OK, "done without status OK");
        check(j.accepted == j.labels.size(), $sformatf(
              "done after %0d of %0d labels, %s", j.accepted, j.labels.size(), j.describe()));
        check(cycle - j.last_taken_cycle == DONE_DELAY, $sformatf(
              "done %0d cycles after the last label", cycle - j.last_taken_cycle));
        j.done_seen = 1;
        jobs_done++;
        if (j.cfg.db != 0) db_jobs_done++;
        // a job killed after its done event keeps its handle and owes a closing beat
        if (j.kill_mode != KILL_DONE) begin
          j.stream_done = 1;
          remove_stream(j);
          end_job(j);
        end
      end
      EVT_ERROR: begin
        check(evt_bus.evt.status == hk_pkg::ST_AXI_ERR, "error without status AXI_ERR");
        check(j.fault != FAULT_NONE, $sformatf("error for a good read, %s", j.describe()));
        check(!j.error_seen, "second error");
        check(j.presented == 0, "error after labels");
        j.error_seen  = 1;
        j.error_cycle = cycle;
        j.error_delay = $urandom_range(error_kill_max);
        jobs_failed++;
      end
      EVT_RELEASED: begin
        check(j.killed && j.kill_cycle <= cycle, $sformatf(
              "release without a kill, %s", j.describe()));
        // the deadline runs from the kill, or from the take of a job killed while offered
        held_from = j.kill_cycle > j.taken_cycle ? j.kill_cycle : j.taken_cycle;
        if (j.request != null && j.request.done_cycle < 0) left_releases++;
        j.release_cycle = cycle;
        check(cycle - held_from <= RELEASE_LIMIT, $sformatf(
              "release %0d cycles after the kill, %s", cycle - held_from, j.describe()));
        j.closing_owed = j.presented > 0;
        if (j.closing_owed && m_axis_tvalid && !m_axis_tready) stalled_kills++;
        if (!j.closing_owed) begin
          j.stream_done = 1;
          remove_stream(j);
        end
        jobs_released++;
        end_job(j);
      end
      default: fail($sformatf("event kind %0d", evt_bus.evt.kind));
    endcase
  endtask

  // test control

  task automatic clear_bench();
    pending = {};
    presenting = null;
    stream_jobs = {};
    for (int h = 0; h < JOB_SLOTS; h++) begin
      held[h] = null;
      handle_busy[h] = 0;
      free_after[h] = 0;
    end
    freed = {};
    kill_vec = '0;
    ctx_handle = {};
    ctx_due = {};
    requests = {};
    current_request = null;
    ready_low_until = 0;
    beat_job = null;
    prev_valid = 0;
    prev_taken = 0;
  endtask

  // run until every job has ended and every block is closed
  task automatic drain();
    last_progress = cycle;
    forever begin
      bit busy;
      @(negedge clk);
      busy = pending.size() > 0 || presenting != null || stream_jobs.size() > 0;
      for (int h = 0; h < JOB_SLOTS; h++) if (held[h] != null) busy = 1;
      if (!busy && requests.size() == 0) break;
      if (cycle - last_progress > STALL_LIMIT) begin
        fail($sformatf("no progress for %0d cycles", STALL_LIMIT));
        for (int h = 0; h < JOB_SLOTS; h++) begin
          if (held[h] != null) $display("  held: %s", held[h].describe());
        end
        clear_bench();
        break;
      end
    end
    repeat (5) @(negedge clk);
  endtask

  task automatic run_jobs(int count, int fault_pct, int kill_pct);
    repeat (count) pending.push_back(random_job(fault_pct, kill_pct));
    drain();
  endtask

  task automatic test_random(int count);
    test_name = "random";
    knobs(70, 30, 70, 3);
    run_jobs(count, 8, 15);
  endtask

  // back-to-back jobs with the stream always ready, with the label rate taken over the cycles
  // in which a block is being sent and the overall rate including encoding
  task automatic test_stream(int count);
    longint start;
    longint sending;
    int labels;
    enc_job jobs[$];
    test_name = "stream";
    knobs(100, 0, 100, 0);
    labels  = 0;
    sending = 0;
    repeat (count) begin
      enc_job j;
      hk_job_cfg cfg;
      cfg = random_cfg(KMAX / 2, KMAX);
      pick_e(cfg, 2);
      j = new_job(cfg);
      labels += j.labels.size();
      pending.push_back(j);
      jobs.push_back(j);
    end
    start = cycle;
    drain();
    foreach (jobs[i]) sending += jobs[i].last_taken_cycle - jobs[i].first_beat_cycle + 1;
    $display("hk_enc_tb: stream of %0d labels, %0.3f labels per cycle while sending, %0.3f overall",
             labels, real'(labels) / real'(sending), real'(labels) / real'(cycle - start));
  endtask

  // shapes at the edges of the code definition
  task automatic test_corners();
    test_name = "corners";
    knobs(60, 20, 60, 2);
    for (int nu = 2; nu <= 4; nu++) begin
      for (int term = 0; term < 2; term++) begin
        for (int shape = 0; shape < 6; shape++) begin
          hk_job_cfg cfg;
          cfg = random_cfg(64, KMAX);
          cfg.nu = nu;
          cfg.term = term;
          cfg.fb = (1 << nu) | 1 | (int'($urandom_range((1 << nu) - 1)) & ~1);
          cfg.ff = $urandom_range((2 << nu) - 1, 1);
          case (shape)
            0: begin
              cfg.k = 64;
              cfg.random_qpp();
              cfg.filler = 56;
              pick_e(cfg, 3);
            end
            1: begin
              cfg.k = KMAX;
              cfg.random_qpp();
              cfg.filler = 0;
              pick_e(cfg, 2);
            end
            2: begin
              cfg.filler = 0;
              pick_e(cfg, 0);
            end
            3: begin
              cfg.k0 = 0;
              pick_e(cfg, 1);
            end
            4: begin
              cfg.k0 = cfg.ncb() - 1;
              pick_e(cfg, 3);
            end
            default: begin
              // the tutorial's 4-state code
              cfg.nu = 2;
              cfg.fb = 'b111;
              cfg.ff = 'b101;
            end
          endcase
          if (cfg.k0 >= cfg.ncb()) cfg.k0 = cfg.ncb() - 1;
          if (cfg.e < cfg.qm()) cfg.e = cfg.qm();
          pending.push_back(new_job(cfg));
        end
      end
    end
    for (int modulation = 0; modulation < 3; modulation++) begin
      hk_job_cfg cfg;
      cfg = random_cfg(64, KMAX);
      cfg.modulation = modulation;
      cfg.random_labels();
      pick_e(cfg, 2);
      pending.push_back(new_job(cfg));
    end
    drain();
  endtask

  task automatic test_faults(int count);
    test_name = "faults";
    knobs(70, 20, 70, 3);
    run_jobs(count, 100, 0);
    knobs(70, 20, 70, 3);
    run_jobs(count, 40, 0);
  endtask

  // kills at every stage, and kills of presenting blocks with the stream held off
  task automatic test_kill(int count);
    int stalled_before;
    test_name = "kill";
    stalled_before = stalled_kills;
    knobs(60, 20, 70, 3);
    repeat (count) begin
      enc_job j;
      j = random_job(0, 0);
      case ($urandom_range(
          3
      ))
        0: begin
          j.kill_mode  = KILL_TIME;
          j.kill_after = rand_range(0, 40);
        end
        1: begin
          j.kill_mode  = KILL_TIME;
          j.kill_after = rand_range(0, 3 * j.cfg.k);
        end
        default: begin
          j.kill_mode  = KILL_BEATS;
          j.kill_after = rand_range(1, j.labels.size());
          j.hold_ready = chance(70) ? rand_range(20, 400) : 0;
        end
      endcase
      pending.push_back(j);
    end
    drain();
    check(stalled_kills > stalled_before, "no kill met a stalled beat");
    $display("hk_enc_tb: %0d kills released a block with its beat stalled",
             stalled_kills - stalled_before);
  endtask

  // Jobs killed in the cycle after their done event, which the job table does when the event
  // comes after the abort write of the job's ring and records the job ABORTED. Each such block is
  // followed by one closing beat, ahead of the labels of the next job.
  task automatic test_done_kill(int count);
    int kills_before;
    test_name = "done_kill";
    knobs(90, 0, 100, 0);
    kills_before = done_kills;
    repeat (count) begin
      enc_job j;
      j = random_job(0, 0);
      if (chance(60)) j.kill_mode = KILL_DONE;
      pending.push_back(j);
    end
    drain();
    check(done_kills > kills_before, "no job was killed after its done event");
    $display("hk_enc_tb: %0d jobs killed in the cycle after their done event",
             done_kills - kills_before);
  endtask

  // killed reads whose beats arrive late, while the next job is taken and fetches
  task automatic test_stale(int count);
    int releases_before;
    int takes_before;
    int beats_before;
    test_name = "stale";
    knobs(80, 0, 90, 1);
    reuse_pct = 100;
    releases_before = left_releases;
    takes_before = left_takes;
    beats_before = left_beats;
    repeat (count) begin
      enc_job killed;
      enc_job j;
      killed = random_job(0, 0);
      killed.slow_dma = 1;
      killed.kill_mode = KILL_FETCH;
      killed.kill_after = rand_range(0, 30);
      pending.push_back(killed);
      j = random_job(0, 0);
      j.slow_dma = chance(50);
      j.after = killed;
      pending.push_back(j);
    end
    drain();
    check(left_releases > releases_before, "no job was released during its payload read");
    check(left_takes > takes_before, "no job was taken during the read of a released job");
    check(left_beats > beats_before, "no beat came after the release of its job");
    $display(
        "hk_enc_tb: %0d releases during a payload read, %0d takes and %0d beats after such a release",
        left_releases - releases_before, left_takes - takes_before, left_beats - beats_before);
  endtask

  // A read split at a 4 KB page whose first burst fails on beat 0 and whose second answers 100 to
  // 400 cycles later, and a read that is killed 20 to 80 cycles after its bursts are issued and
  // before they answer. Each job is released within the limit of its kill, before the last beat
  // of its read, and the next job is taken while the read still runs.
  task automatic test_read_end(int count);
    enc_job jobs[$];
    int overlaps;
    test_name = "read_end";
    knobs(90, 10, 100, 1);
    repeat (count) begin
      enc_job j;
      hk_job_cfg cfg;
      int first;
      cfg = random_cfg(64, KMAX);
      cfg.k = 1024;
      cfg.filler = 0;
      cfg.data_addr = 4096 * rand_range(1, 1000) - 64;
      reshape(cfg, rand_range(1, 3));
      j = new_job(cfg);
      j.fault = FAULT_SLVERR;
      j.fault_burst = 0;
      j.slverr_first = 1;
      first = rand_range(2, 8);
      j.answer_after = {first, first + rand_range(100, 400)};
      pending.push_back(j);
      jobs.push_back(j);

      j = random_job(0, 0);
      j.kill_mode = KILL_FETCH;
      j.kill_after = 3 + rand_range(20, 80);
      repeat (8) j.answer_after.push_back(j.kill_after + rand_range(20, 300));
      pending.push_back(j);
      jobs.push_back(j);
    end
    drain();
    overlaps = 0;
    foreach (jobs[i]) begin
      enc_job j;
      j = jobs[i];
      check(j.request != null && j.release_cycle >= 0, $sformatf(
            "no payload read or no release, %s", j.describe()));
      if (j.request == null || j.release_cycle < 0) continue;
      check(j.fault == FAULT_NONE || j.error_seen, $sformatf("no error event, %s", j.describe()));
      if (j.fault != FAULT_NONE) begin
        check(j.request.bursts.size() == 2, $sformatf(
              "read of %0d bursts, %s", j.request.bursts.size(), j.describe()));
      end
      check(j.request.last_beat_cycle > j.kill_cycle && j.release_cycle < j.request.last_beat_cycle,
            $sformatf(
            "kill %0d, release %0d, last beat %0d, %s",
            j.kill_cycle,
            j.release_cycle,
            j.request.last_beat_cycle,
            j.describe()
            ));
      if (i + 1 < jobs.size() && jobs[i+1].taken_cycle >= 0
          && jobs[i+1].taken_cycle < j.request.done_cycle) begin
        overlaps++;
      end
    end
    check(overlaps > 0, "no job was taken while the read of the job before it ran");
    $display("hk_enc_tb: %0d of %0d jobs taken while the read of the released job before them ran",
             overlaps, jobs.size() - 1);
  endtask

  // reset in mid-block, then a job offered in the first cycle after reset
  task automatic test_reset(int count);
    test_name = "reset";
    knobs(70, 10, 70, 2);
    repeat (count) begin
      enc_job j;
      longint release_cycle;
      repeat (3) pending.push_back(random_job(5, 5));
      repeat (rand_range(50, 3 * KMAX)) @(negedge clk);
      rst_n = 1'b0;
      // every job is forgotten without an event
      foreach (all_jobs[i]) all_jobs[i].ended = 1;
      clear_bench();
      j = new_job(random_cfg(64, KMAX, chance(db_pct)));
      j.handle = $urandom_range(JOB_SLOTS - 1);
      handle_busy[j.handle] = 1;
      held[j.handle] = j;
      stream_jobs.push_back(j);
      all_jobs.push_back(j);
      place_payload(j);
      repeat (rand_range(1, 4)) @(negedge clk);
      presenting = j;
      j.present_cycle = cycle;
      job_bus.valid = 1'b1;
      job_bus.handle = handle_t'(j.handle);
      rst_n = 1'b1;
      release_cycle = cycle;
      drain();
      check(j.taken_cycle == release_cycle, $sformatf(
            "job offered at reset taken %0d cycles late", j.taken_cycle - release_cycle));
      check(j.done_seen, "job after reset did not complete");
    end
  endtask

  // K0 and E drawn again once a shape has changed the circular buffer
  function automatic void reshape(hk_job_cfg cfg, int e_shape);
    cfg.random_qpp();
    cfg.random_labels();
    cfg.k0 = chance(25) ? cfg.ncb() - 1 : rand_range(0, cfg.ncb() - 1);
    pick_e(cfg, e_shape);
  endfunction

  // every memory with TERM and SWAP on and off, K = 64 and KMAX, every modulation
  task automatic test_db_corners();
    test_name = "corners";
    knobs(60, 20, 60, 2);
    for (int nu = 2; nu <= 4; nu++) begin
      for (int term = 0; term < 2; term++) begin
        for (int swap = 0; swap < 2; swap++) begin
          for (int shape = 0; shape < 5; shape++) begin
            hk_job_cfg cfg;
            cfg = random_cfg(64, KMAX, 1);
            cfg.nu = nu;
            cfg.fb = (1 << nu) | 1 | (int'($urandom_range((1 << nu) - 1)) & ~1);
            random_db(cfg);
            cfg.term = term;
            cfg.swap = swap;
            cfg.modulation = (nu + term + swap + shape) % 3;
            case (shape)
              0: begin
                cfg.k = 64;
                cfg.filler = chance(50) ? 56 : 0;
              end
              1: begin
                cfg.k = KMAX;
                cfg.filler = 8 * rand_range(0, 8);
              end
              2: begin
                // the binary code of FB and FF read two steps at a time
                cfg.ff  = $urandom_range((2 << nu) - 1, 1);
                cfg.fb2 = cfg.fb;
                cfg.fy  = cfg.ff;
                cfg.fw  = cfg.ff << 1;
              end
              3: begin
                cfg.fy = 0;
                cfg.fw = (4 << nu) - 1;
              end
              default: ;
            endcase
            reshape(cfg, shape == 1 ? 2 : rand_range(1, 3));
            pending.push_back(new_job(cfg));
          end
        end
      end
    end
    drain();
  endtask

  // a DB block killed after some of its labels, so that a DB closing beat is always compared
  task automatic test_db_kill();
    enc_job j;
    test_name = "db_kill";
    knobs(60, 0, 100, 0);
    j = new_job(random_cfg(64, KMAX, 1));
    j.kill_mode = KILL_BEATS;
    j.kill_after = rand_range(1, (j.labels.size() + 1) / 2);
    j.hold_ready = chance(50) ? rand_range(20, 400) : 0;
    pending.push_back(j);
    drain();
    check(j.closing_owed, $sformatf("no closing beat owed, %s", j.describe()));
  endtask

  // the same block shapes as binary and as DB jobs, back to back with the stream always ready
  task automatic test_db_stream(int count);
    enc_job jobs[2][$];
    int labels[2];
    longint sending[2];
    longint cycles[2];
    real rate[2];
    real overall[2];
    test_name = "stream";
    knobs(100, 0, 100, 0);
    for (int n = 0; n < count; n++) begin
      hk_job_cfg cfg;
      hk_job_cfg db_cfg;
      // at nu = 3 a DB tail is two positions longer than a binary one, which would change the
      // layout of the circular buffer, so only nu = 2 and 4 are compared
      cfg = random_cfg(KMAX / 2, KMAX);
      if (cfg.nu == 3) begin
        cfg.nu = chance(50) ? 2 : 4;
        cfg.fb = (1 << cfg.nu) | 1 | (int'($urandom_range((1 << cfg.nu) - 1)) & ~1);
        cfg.ff = $urandom_range((2 << cfg.nu) - 1, 1);
        cfg.k0 = rand_range(0, cfg.ncb() - 1);
      end
      pick_e(cfg, 2);
      db_cfg = cfg.copy();
      random_db(db_cfg);
      db_cfg.random_qpp();
      if (db_cfg.k0 >= db_cfg.ncb()) db_cfg.k0 = db_cfg.ncb() - 1;
      jobs[0].push_back(new_job(cfg));
      jobs[1].push_back(new_job(db_cfg));
    end
    for (int code = 0; code < 2; code++) begin
      longint start;
      labels[code]  = 0;
      sending[code] = 0;
      foreach (jobs[code][i]) begin
        labels[code] += jobs[code][i].labels.size();
        pending.push_back(jobs[code][i]);
      end
      start = cycle;
      drain();
      cycles[code] = cycle - start;
      foreach (jobs[code][i]) begin
        sending[code] += jobs[code][i].last_taken_cycle - jobs[code][i].first_beat_cycle + 1;
      end
      rate[code] = real'(labels[code]) / real'(sending[code]);
      overall[code] = real'(labels[code]) / real'(cycles[code]);
    end
    $display(
        "hk_enc_tb: %0d labels per code, binary %0.3f labels per cycle while sending and %0.3f overall, DB %0.3f and %0.3f",
        labels[0], rate[0], overall[0], rate[1], overall[1]);
    check(rate[1] >= rate[0], "DB labels are sent slower than binary ones");
    check(overall[1] >= overall[0], "DB blocks are encoded slower than binary ones");
  endtask

  // DB jobs among binary ones, through faults, kills, stale beats and resets
  task automatic test_db(int count);
    suite = "db ";
    test_db_corners();
    test_db_stream(count / 8 + 2);
    db_pct = 50;
    test_random(count);
    test_kill(count / 2 + 1);
    test_db_kill();
    test_stale(count / 4 + 1);
    test_reset(count / 8 + 1);
    db_pct = 0;
    suite  = "";
  endtask

  initial begin
    string tests;
    int count;
    model = new(6, KMAX, 1);
    errors = 0;
    checks = 0;
    cycle = 0;
    job_ids = 0;
    request_ids = 0;
    left_releases = 0;
    left_takes = 0;
    left_beats = 0;
    stalled_kills = 0;
    done_kills = 0;
    db_labels_checked = 0;
    db_closings_checked = 0;
    db_jobs_done = 0;
    db_pct = 0;
    suite = "";
    rst_n = 1'b0;
    job_bus.valid = 1'b0;
    job_bus.handle = '0;
    ctx_bus.req_ready = 1'b0;
    ctx_bus.rsp_valid = 1'b0;
    ctx_bus.rsp_ctx = '0;
    rd_bus.req_ready = 1'b0;
    rd_bus.data_valid = 1'b0;
    rd_bus.done_valid = 1'b0;
    m_axis_tready = 1'b0;
    clear_bench();
    knobs(70, 30, 70, 3);
    if (!$value$plusargs("tests=%s", tests)) tests = "all";
    void'($value$plusargs("error_limit=%d", error_limit));
    if (!$value$plusargs("count=%d", count)) count = 40;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    if (tests == "all" || tests == "corners") test_corners();
    if (tests == "all" || tests == "stream") test_stream(count / 4 + 1);
    if (tests == "all" || tests == "random") test_random(count * 2);
    if (tests == "all" || tests == "faults") test_faults(count / 2 + 1);
    if (tests == "all" || tests == "kill") test_kill(count);
    if (tests == "all" || tests == "done_kill") test_done_kill(count / 4 + 2);
    if (tests == "all" || tests == "stale") test_stale(count / 2 + 1);
    if (tests == "all" || tests == "read_end") test_read_end(count / 8 + 2);
    if (tests == "all" || tests == "reset") test_reset(count / 8 + 1);
    if (tests == "all" || tests == "db") test_db(count);

    foreach (all_jobs[i]) begin
      if (!all_jobs[i].ended && !all_jobs[i].stream_done) begin
        fail($sformatf("%s never ended", all_jobs[i].describe()));
      end
    end

    $display(
        "hk_enc_tb KMAX %0d: %0d jobs (%0d done, %0d failed reads, %0d released), %0d labels and %0d closing beats compared, %0d checks, %0d errors",
        KMAX, job_ids, jobs_done, jobs_failed, jobs_released, labels_checked, closings_checked,
        checks, errors);
    $display(
        "hk_enc_tb KMAX %0d: %0d DB jobs done, %0d DB labels and %0d DB closing beats compared",
        KMAX, db_jobs_done, db_labels_checked, db_closings_checked);
    if (errors != 0 || checks == 0 || labels_checked == 0 || closings_checked == 0)
      $fatal(1, "hk_enc_tb FAILED");
    if ((tests == "all" || tests == "db") && (db_labels_checked == 0 || db_closings_checked == 0))
      $fatal(1, "hk_enc_tb FAILED, no DB label or closing beat was compared");
    $display("hk_enc_tb PASSED");
    $finish;
  end

  // watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 20_000_000;
    wait (cycle > limit);
    $fatal(1, "hk_enc_tb: watchdog at %0d cycles", cycle);
  end

endmodule
