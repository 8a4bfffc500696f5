module hk_rx_tb;

  import hk_pkg::*;
  import hk_model_pkg::*;
  import hk_ctx_tb_pkg::*;
  import hk_rx_tb_pkg::*;

  parameter int LLR_W = 6;
  parameter int KMAX = 8192;

  localparam int NUM_MAP = 8;
  localparam int BANK_W = 4;
  localparam int WORD_W = 10;
  localparam int ADDR_W = $clog2(ncb_max(KMAX) / 8);
  localparam int LLR_MAX = (1 << (LLR_W - 1)) - 1;
  localparam int EMPTY = 9999;
  localparam int RELEASE_LIMIT = 200;

  logic   clk;
  logic   rst_n;
  longint cycle;

  hk_llr_if #(.LLR_W(LLR_W)) llr_bus ();
  hk_cmb_if #(
      .LLR_W (LLR_W),
      .ADDR_W(ADDR_W)
  ) cmb_bus ();
  hk_sbrd_if #(
      .LLR_W (LLR_W),
      .ADDR_W(ADDR_W)
  ) sbrd_bus ();
  hk_load_if #(
      .LLR_W (LLR_W),
      .BANK_W(BANK_W),
      .WORD_W(WORD_W)
  ) load_bus ();
  hk_bind_if bind_bus ();
  hk_post_if post_bus ();
  hk_ctx_if ctx_bus ();
  hk_evt_if rm_evt_bus ();
  hk_evt_if sb_evt_bus ();
  hk_kill_if kill_bus ();
  hk_csr_if csr_bus ();
  hk_ctx_if sb_ctx_bus ();
  hk_dma_rd_if refill_bus ();
  hk_dma_wr_if spill_bus ();

  logic  release_valid;
  proc_t release_proc;

  assign post_bus.rel_valid = release_valid;
  assign post_bus.rel_proc  = release_proc;

  hk_ratematch #(
      .LLR_W (LLR_W),
      .KMAX  (KMAX),
      .BANK_W(BANK_W),
      .WORD_W(WORD_W)
  ) u_ratematch (
      .clk  (clk),
      .rst_n(rst_n),
      .llr  (llr_bus),
      .cmb  (cmb_bus),
      .sbrd (sbrd_bus),
      .load (load_bus),
      .ctx  (ctx_bus),
      .evt  (rm_evt_bus),
      .kill (kill_bus)
  );

  hk_softbuf #(
      .LLR_W(LLR_W),
      .KMAX (KMAX)
  ) u_softbuf (
      .clk(clk),
      .rst_n(rst_n),
      .binding(bind_bus),
      .post(post_bus),
      .cmb(cmb_bus),
      .sbrd(sbrd_bus),
      .evt(sb_evt_bus),
      .kill(kill_bus),
      .csr(csr_bus),
      .ctx(sb_ctx_bus),
      .refill(refill_bus),
      .spill(spill_bus)
  );

  // test state
  rx_job by_handle[JOB_SLOTS];
  rx_job burst_q[$];
  rx_job all_jobs[$];
  hk_softbuf_model image[NUM_PROC];
  bit image_valid[NUM_PROC];
  bit image_known[NUM_PROC];
  logic [JOB_SLOTS-1:0] kill_vec;
  logic [JOB_SLOTS-1:0] kill_seen;
  int errors;
  int error_limit = 1;
  int checks;
  int job_count;
  string test_name;

  // knobs
  int gap_pct;
  int start_pct;
  int word_pct;
  bit hold_last;
  int ctx_delay_max;
  int rm_ctx_delay;
  int next_handle = -1;
  bit llr_busy;
  bit free_mask[JOB_SLOTS];
  int free_seq;

  // spill memory and where each process's image is, as the bench expects it
  logic [AXI_DATA_W-1:0] spill_mem[longint];
  bit spilling[NUM_PROC];
  bit in_memory[NUM_PROC];
  bit lost[NUM_PROC];
  longint spilled_at[NUM_PROC];
  longint spill_addr_of[NUM_PROC];
  int spill_gen[NUM_PROC];
  int spill_gen_at_start[NUM_PROC];
  longint spill_end_time[NUM_PROC];
  int resident_q[$];
  int spill_log[$];
  int refill_log[$];
  bit check_lru;
  int spill_ready_pct;
  int dma_ready_pct;
  int refill_gap_pct;
  int refill_latency_max;
  int spill_delay_next;
  bit spill_fail_next;
  bit refill_fail_next;
  bit odd_images;
  int image_words[NUM_PROC];
  int spilled_words[NUM_PROC];
  int flip_proc;
  logic [AXI_DATA_W-1:0] flip_mask[longint];
  int spills_done;
  refill_read refill_reads[$];
  refill_read refill_dones[$];

  // spill and refill times of the last image
  longint spill_start_time;
  longint spill_last_time;
  longint fill_start_time;
  longint fill_done_time;

  // decoder stub
  rx_job loading;
  int loads_started;

  // csr
  int inject_pulses;
  int corr_pulses;
  int uncorr_pulses;

  // counters of interface activity
  longint llr_stall_cycles;
  longint overlap_cycles;
  bit count_overlap;
  int load_error_waits;

  // the demapper offers no beat of a job whose kill is high
  logic llr_offer;

  assign llr_bus.valid = llr_offer && !kill_vec[llr_bus.handle];
  assign kill_bus.kill = kill_vec;
  assign rm_evt_bus.ready = 1'b1;
  assign sb_evt_bus.ready = 1'b1;
  assign csr_bus.dma_timeout = '0;
  assign csr_bus.ext_ecc_armed = 1'b0;
  assign csr_bus.ext_ecc_corr = 1'b0;
  assign csr_bus.ext_ecc_uncorr = 1'b0;
  assign csr_bus.rd_ids_exhausted = 1'b0;
  assign csr_bus.wr_ids_exhausted = 1'b0;
  assign csr_bus.job_wr_pending = '0;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // kills as the rate matcher sees them, a cycle late
  always @(posedge clk) kill_seen <= rst_n ? kill_vec : '0;

  function automatic void fail(string text);
    errors++;
    $display("ERROR %0t [%s] %s", $time, test_name, text);
    if (errors >= error_limit) $fatal(1, "hk_rx_tb: stopping after %0d errors", errors);
  endfunction

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  function automatic int rand_range(int low, int high);
    return low + $urandom_range(high - low);
  endfunction

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  // configurations
  function automatic hk_job_cfg make_cfg(int k, int p, int modulation, int nu, int term, int filler,
                                         int e, int k0, int proc, int new_data);
    hk_job_cfg c;
    c = new();
    c.k = k;
    c.p = p;
    c.l = k / p;
    c.nu = nu;
    c.term = term;
    c.filler = filler;
    c.modulation = modulation;
    c.e = e;
    c.k0 = k0;
    c.proc = proc;
    c.new_data = new_data;
    c.spill_addr = spill_base(proc);
    c.random_perm();
    return c;
  endfunction

  function automatic hk_job_cfg random_cfg(int proc, int new_data);
    hk_job_cfg c;
    c = new();
    c.randomize_valid(KMAX, NUM_MAP);
    c.proc = proc;
    c.new_data = new_data;
    c.spill_addr = spill_base(proc);
    return c;
  endfunction

  // every process has its own 64 KB of spill memory
  function automatic longint spill_base(int proc);
    return 64'h0000_4000_0000 + longint'(proc) * 64'h1_0000;
  endfunction

  // a retransmission keeps the code of the process's first job
  function automatic hk_job_cfg retx_cfg(hk_job_cfg first, int e, int k0, int modulation);
    hk_job_cfg c;
    c = first.copy();
    c.new_data = 0;
    c.modulation = modulation;
    c.e = e;
    c.k0 = k0;
    return c;
  endfunction

  // E from just above K / 2 up to the given number of stream lengths, and K0 anywhere
  function automatic void random_e_k0(hk_job_cfg c, int streams);
    c.e  = c.qm() * rand_range(c.k / 2 / c.qm() + 1, streams * c.stream_len() / c.qm());
    c.k0 = $urandom_range(c.ncb() - 1);
  endfunction

  function automatic hk_job_cfg random_retx(hk_job_cfg first, int streams);
    hk_job_cfg c;
    c = retx_cfg(first, 0, 0, $urandom_range(2));
    random_e_k0(c, streams);
    return c;
  endfunction

  function automatic rx_job make_job(hk_job_cfg c, int llr_mode);
    rx_job j;
    j = new(job_count++, c);
    for (int i = 0; i < c.e; i++) begin
      case (llr_mode)
        1: j.llr.push_back(LLR_MAX);
        2: j.llr.push_back(-LLR_MAX);
        3: j.llr.push_back(chance(50) ? LLR_MAX : -LLR_MAX);
        4: j.llr.push_back(rand_range(-2, 2));
        default: j.llr.push_back(rand_range(-LLR_MAX, LLR_MAX));
      endcase
    end
    all_jobs.push_back(j);
    return j;
  endfunction

  // a kill at a random symbol, or failing that at a random loaded word
  function automatic void plan_kill(rx_job j, int symbol_pct, int word_pct, int word_max);
    if (chance(symbol_pct)) j.kill_at_symbol = rand_range(1, j.symbols());
    else if (chance(word_pct)) j.kill_at_word = rand_range(1, word_max);
  endfunction

  function automatic int free_handle();
    int h;
    int tries;
    tries = 0;
    do begin
      h = $urandom_range(JOB_SLOTS - 1);
      tries++;
    end while ((by_handle[h] != null || kill_vec[h]) && tries < 1000);
    if (by_handle[h] != null || kill_vec[h]) begin
      for (h = 0; h < JOB_SLOTS; h++) if (by_handle[h] == null && !kill_vec[h]) break;
    end
    return h;
  endfunction

  // circular buffer positions of the transmission, from the model
  function automatic void expected(rx_job j);
    hk_code_model code;
    hk_softbuf_model model;
    int d[3][$];
    int w[$];
    int bits[$];
    int pos[$];
    int p;
    code = new();
    model = new(LLR_W);
    p = j.cfg.proc;
    for (int s = 0; s < 3; s++) begin
      for (int n = 0; n < j.cfg.stream_len(); n++) d[s].push_back(j.cfg.is_null(s, n) ? -1 : 0);
    end
    code.circular(j.cfg, d[0], d[1], d[2], w);
    code.transmit(j.cfg, w, bits, pos);
    if (!j.cfg.new_data && image_valid[p]) begin
      if (!image_known[p])
        fail($sformatf("job %0d retransmits process %0d whose image is unknown", j.id, p));
      model.image = image[p].image;
      if (model.image.size() != j.cfg.ncb()) fail($sformatf("job %0d image size", j.id));
    end else begin
      model.clear(j.cfg.ncb());
    end
    model.combine(pos, j.llr);
    model.load(j.cfg, j.exp_ls, j.exp_lp1, j.exp_lp2, j.exp_lt);
    j.next_image = model.image;
    for (int s = 0; s < 3; s++) begin
      j.got[s] = {};
      repeat (j.cfg.k) j.got[s].push_back(EMPTY);
    end
    j.got_lt = {};
    repeat (j.exp_lt.size()) j.got_lt.push_back(EMPTY);
  endfunction

  // Kill as the job queue does, from the next negative edge or, when called at one with now
  // set, from that edge, and make every holder release in time. The job is marked killed at
  // that edge too, never at a positive edge, where the job end would race with it.
  task automatic kill_job(rx_job j, bit now = 0);
    int p;
    bit loaded;
    if (j.killed || j.finished) return;
    if (!now) @(negedge clk);
    if (j.killed || j.finished) return;
    j.killed = 1;
    j.kill_time = cycle;
    p = j.cfg.proc;
    loaded = j.loaded;

    // a job that bound and ends before its load pass has ended leaves no image, one that never
    // bound leaves the image as it was
    if (loaded) begin
      keep_image(j);
    end else if (j.binding) begin
      image_valid[p] = 0;
      image_known[p] = 1;
      forget_resident(p);
    end else if (j.refilled) begin
      in_memory[p] = 1;
    end
    kill_vec[j.handle] = 1'b1;
    j.rm_held_at_kill  = j.rm_holds;
    j.sb_held_at_kill  = j.sb_holds;

    // the rate matcher takes the kill a cycle late, so its last word can still pass that edge
    fork
      begin
        @(negedge clk);
        if (j.loaded && !loaded) keep_image(j);
      end
    join_none
  endtask

  // kill seen from the cycle that starts the given number of cycles after the next clock edge
  task automatic kill_later(rx_job j, int cycles);
    fork
      begin
        repeat (cycles) @(negedge clk);
        kill_job(j);
      end
    join_none
  endtask

  // Kill raised in the cycle in which the soft buffer writes the job's handle into a slot, by a
  // prefetch, a bind or a bind that orders a refill. The kill reaches the soft buffer's decisions
  // only a cycle later, so the write still happens.
  typedef enum int {
    AT_PREFETCH,
    AT_BIND,
    AT_BIND_FILL
  } slot_write_e;

  function automatic bit slot_write(slot_write_e kind, int h);
    case (kind)
      AT_PREFETCH:
      return u_softbuf.u_ctrl.op_post && u_softbuf.u_ctrl.post_found
          && u_softbuf.u_ctrl.post_handle_q == handle_t'(h);
      AT_BIND:
      return u_softbuf.u_ctrl.op_bind && !u_softbuf.u_ctrl.bind_lost
          && u_softbuf.u_ctrl.bind_handle_q == handle_t'(h);
      default: return u_softbuf.u_ctrl.op_bind_fill && u_softbuf.u_ctrl.bind_handle_q == handle_t'(h);
    endcase
  endfunction

  task automatic kill_at_slot_write(rx_job j, slot_write_e kind);
    fork
      begin
        do @(negedge clk);
        while (!j.killed && !j.finished && !(j.handle >= 0 && slot_write(kind, j.handle)));
        kill_job(j, 1);
      end
    join_none
  endtask

  function automatic void keep_image(rx_job j);
    int p;
    p = j.cfg.proc;
    image[p] = new(LLR_W);
    image[p].image = j.next_image;
    image_valid[p] = 1;
    image_known[p] = 1;
    use_resident(p);
  endfunction

  // job queue side
  task automatic post(rx_job j);
    j.handle = next_handle >= 0 ? next_handle : free_handle();
    next_handle = -1;
    by_handle[j.handle] = j;
    spill_addr_of[j.cfg.proc] = j.cfg.spill_addr;
    @(negedge clk);
    post_bus.valid = 1'b1;
    post_bus.handle = handle_t'(j.handle);
    post_bus.proc = proc_t'(j.cfg.proc);
    post_bus.new_data = j.cfg.new_data[0];
    do @(posedge clk); while (!post_bus.ready);
    @(negedge clk);
    post_bus.valid = 1'b0;
  endtask

  task automatic release_image(int p);
    @(negedge clk);
    release_valid = 1'b1;
    release_proc  = proc_t'(p);
    @(negedge clk);
    release_valid = 1'b0;
    image_valid[p] = 0;
    image_known[p] = 1;
    lost[p] = 0;
    in_memory[p] = 0;
    forget_resident(p);
  endtask

  // a context port, answered in order after a random delay
  task automatic serve_context(virtual hk_ctx_if bus, string port);
    bus.req_ready = 1'b0;
    bus.rsp_valid = 1'b0;
    bus.rsp_ctx   = '0;
    forever begin
      @(negedge clk);
      bus.rsp_valid = 1'b0;
      bus.req_ready = rst_n && chance(70);
      @(posedge clk);
      if (rst_n && bus.req_valid && bus.req_ready) begin
        rx_job j;
        int delay;
        j = by_handle[bus.req_handle];
        if (j == null) begin
          fail($sformatf("%s context read of free handle %0d", port, bus.req_handle));
        end else begin
          bit reset_seen;
          delay = port == "rate matcher" && rm_ctx_delay > 0 ? rm_ctx_delay :
              rand_range(1, ctx_delay_max);
          @(negedge clk);
          bus.req_ready = 1'b0;
          reset_seen = !rst_n;
          repeat (delay - 1) begin
            @(negedge clk);
            if (!rst_n) reset_seen = 1;
          end
          // a read outstanding at a reset is never answered
          if (!reset_seen) begin
            bus.rsp_valid = 1'b1;
            bus.rsp_ctx   = make_ctx(j.cfg);
            if (port == "soft buffer") bus.rsp_ctx.ncb = K0_W'(8 * sb_words(j.cfg));
          end
        end
      end
    end
  endtask

  initial serve_context(ctx_bus, "rate matcher");
  initial serve_context(sb_ctx_bus, "soft buffer");

  // least recently used order of the images the bench expects on chip
  function automatic void forget_resident(int p);
    foreach (resident_q[i]) begin
      if (resident_q[i] == p) begin
        resident_q.delete(i);
        break;
      end
    end
  endfunction

  function automatic void use_resident(int p);
    forget_resident(p);
    resident_q.push_back(p);
  endfunction

  // Odd processes can be given one word more than their circular buffer on the soft buffer's
  // context port, so that their spill ends in a half beat. The word past the image is zero.
  function automatic int sb_words(hk_job_cfg c);
    if (odd_images && c.proc % 2 == 1 && c.ncb() + 8 <= ncb_max(KMAX)) return c.ncb() / 8 + 1;
    return c.ncb() / 8;
  endfunction

  // beats of a spilled image, two code words to a beat where they fit
  function automatic int image_beats(int words);
    return LLR_W == 8 ? words : (words + 1) / 2;
  endfunction

  // invert the low bits of one code word of the next spilled image of flip_proc
  function automatic void flip_word(int word, int bits);
    int code_w;
    int beat;
    int offset;
    code_w = LLR_W == 8 ? 72 : 8 * LLR_W + 7;
    beat   = LLR_W == 8 ? word : word / 2;
    offset = LLR_W == 8 ? 0 : (word % 2) * code_w;
    if (!flip_mask.exists(beat)) flip_mask[beat] = '0;
    for (int b = 0; b < bits; b++) flip_mask[beat][offset+b] = 1'b1;
  endfunction

  // a spill takes the process's whole image to the address of its latest job
  function automatic void spill_begin(int p, longint base, int beats);
    spill_log.push_back(p);
    check(!spilling[p], $sformatf("spill of process %0d while its last spill runs", p));
    check(image_valid[p] && image_known[p], $sformatf("spill of process %0d, which has no image", p
          ));
    check(base == spill_addr_of[p] >> 4, $sformatf(
          "spill of process %0d to beat %0h, its address is %0h", p, base, spill_addr_of[p]));
    if (image_valid[p]) begin
      check(beats == image_beats(image_words[p]), $sformatf(
            "spill of process %0d: %0d beats for %0d words", p, beats, image_words[p]));
    end
    spilled_words[p] = image_words[p];
    if (check_lru) begin
      check(resident_q.size() != 0 && resident_q[0] == p, $sformatf(
            "spill of process %0d, the least recently used image is process %0d",
            p,
            resident_q.size() != 0 ? resident_q[0] : -1
            ));
    end
    forget_resident(p);
    spilling[p] = 1;
    spill_gen_at_start[p] = spill_gen[p];
  endfunction

  function automatic void spill_end(int p, longint base, int beats, bit failed);
    spilling[p] = 0;
    spill_end_time[p] = cycle;
    spills_done++;
    if (spill_gen[p] != spill_gen_at_start[p]) return;
    if (failed) begin
      lost[p] = image_valid[p];
      in_memory[p] = 0;
    end else begin
      in_memory[p]  = 1;
      spilled_at[p] = base;
      if (flip_proc == p) begin
        foreach (flip_mask[beat]) spill_mem[base+beat] ^= flip_mask[beat];
        flip_mask.delete();
        flip_proc = -1;
      end
    end
  endfunction

  // a refill reads the image back from where it was spilled, never before the spill ended
  function automatic void refill_begin(rx_job j, longint base);
    int p;
    p = j.cfg.proc;
    refill_log.push_back(p);
    j.refilled = 1;
    j.refill_base = base;
    j.refill_beats = {};
    repeat (image_beats(spilled_words[p])) j.refill_beats.push_back(1'b0);
    j.refill_beats_read = 0;
    j.refill_bad_beat = refill_fail_next ? $urandom_range(j.refill_beats.size() - 1) : -1;
    refill_fail_next = 0;
    check(in_memory[p] && !spilling[p], $sformatf(
          "refill of process %0d, whose image is not in memory (spilling %0d)", p, spilling[p]));
    check(base == spilled_at[p], $sformatf(
          "refill of process %0d from beat %0h, spilled to %0h", p, base, spilled_at[p]));

    // a request made before the kill can be taken after it, and the image then stays in memory
    if (!j.killed) in_memory[p] = 0;
  endfunction

  // every read of a refill stays inside the image and reads each beat once
  function automatic void refill_request(refill_read r);
    rx_job j;
    j = r.job;
    if (r.ofs == 0) refill_begin(j, r.base);
    check(j.refilled && r.base == j.refill_base + longint'(r.ofs), $sformatf(
          "refill read of process %0d at beat %0h for offset %0d of the image at %0h",
          j.cfg.proc,
          r.base,
          r.ofs,
          j.refill_base
          ));
    check(r.beats > 0 && r.ofs + r.beats <= j.refill_beats.size(), $sformatf(
          "refill read of process %0d: beats %0d to %0d of %0d",
          j.cfg.proc,
          r.ofs,
          r.ofs + r.beats - 1,
          j.refill_beats.size()
          ));
    for (int b = r.ofs; b < r.ofs + r.beats && b < j.refill_beats.size(); b++) begin
      if (j.refill_beats[b])
        fail($sformatf("refill of process %0d reads beat %0d twice", j.cfg.proc, b));
      j.refill_beats[b] = 1'b1;
    end
    j.refill_beats_read += r.beats;
    r.failed = j.refill_bad_beat >= r.ofs && j.refill_bad_beat < r.ofs + r.beats;
    if (r.failed) j.refill_err = 1;
  endfunction

  // dma write client of the spill: request, data with random backpressure, then the response
  initial begin
    spill_bus.req_ready   = 1'b0;
    spill_bus.data_ready  = 1'b0;
    spill_bus.done_valid  = 1'b0;
    spill_bus.done_handle = '0;
    spill_bus.done_spill  = 1'b0;
    spill_bus.done_proc   = '0;
    spill_bus.done_tag    = '0;
    spill_bus.done_err    = 1'b0;
    forever begin
      longint base;
      int beats;
      int p;
      int sent;
      int delay;
      bit failed;
      @(negedge clk);
      spill_bus.req_ready = rst_n && chance(dma_ready_pct);
      @(posedge clk);
      if (!(rst_n && spill_bus.req_valid && spill_bus.req_ready)) continue;
      base  = longint'(spill_bus.req_addr >> 4);
      beats = int'(spill_bus.req_beats);
      p     = int'(spill_bus.req_proc);
      check(spill_bus.req_spill && spill_bus.req_addr[3:0] == 4'h0, "spill request form");
      spill_begin(p, base, beats);
      @(negedge clk);
      spill_bus.req_ready = 1'b0;
      sent = 0;
      while (sent < beats && rst_n) begin
        spill_bus.data_ready = chance(spill_ready_pct);
        @(posedge clk);
        if (rst_n && spill_bus.data_valid && spill_bus.data_ready) begin
          spill_mem[base+sent] = spill_bus.data;
          spill_last_time = cycle;
          check(spill_bus.data_last == (sent == beats - 1), $sformatf(
                "spill of process %0d: last flag on beat %0d of %0d", p, sent, beats));
          check(spill_bus.data_strb == '1, "spill beats write every byte");
          sent++;
        end
        @(negedge clk);
      end
      spill_bus.data_ready = 1'b0;
      delay = spill_delay_next > 0 ? spill_delay_next : rand_range(1, 60);
      spill_delay_next = 0;
      repeat (delay) if (rst_n) @(negedge clk);
      if (!rst_n) begin
        spilling[p] = 0;
        continue;
      end
      failed = spill_fail_next;
      spill_fail_next = 0;
      spill_bus.done_valid = 1'b1;
      spill_bus.done_spill = 1'b1;
      spill_bus.done_proc = proc_t'(p);
      spill_bus.done_err = failed;
      spill_end(p, base, beats, failed);
      @(negedge clk);
      spill_bus.done_valid = 1'b0;
    end
  end

  // dma read client of the refill: every read is taken after a latency, in bursts of up to 16
  // beats, with the bursts of all open reads in random order, and one status per read
  initial begin
    refill_bus.req_ready = 1'b0;
    forever begin
      refill_read r;
      @(negedge clk);
      refill_bus.req_ready = rst_n && chance(dma_ready_pct);
      @(posedge clk);
      if (!(rst_n && refill_bus.req_valid && refill_bus.req_ready)) continue;
      r = new();
      r.handle = int'(refill_bus.req_handle);
      r.base = longint'(refill_bus.req_addr >> 4);
      r.ofs = int'(refill_bus.req_ofs);
      r.beats = int'(refill_bus.req_beats);
      r.due = cycle + longint'(rand_range(1, refill_latency_max));
      r.job = by_handle[r.handle];
      check(refill_bus.req_addr[3:0] == 4'h0, "refill read on a beat boundary");

      // A read for a handle that holds no job is an error, but it is answered all the same, so
      // that the refill engine does not wait for ever and the jobs after it still run.
      if (r.job == null) fail($sformatf("refill for free handle %0d", r.handle));
      else refill_request(r);
      refill_reads.push_back(r);
    end
  end

  initial begin
    refill_bus.data_valid  = 1'b0;
    refill_bus.data        = '0;
    refill_bus.data_ofs    = '0;
    refill_bus.data_handle = '0;
    refill_bus.data_tag    = '0;
    refill_bus.data_err    = 1'b0;
    @(negedge clk);
    forever begin
      refill_read ready[$];
      refill_read r;
      if (!rst_n) begin
        refill_reads = {};
        refill_dones = {};
        @(negedge clk);
        continue;
      end
      ready = refill_reads.find(read) with (read.due <= cycle);
      if (ready.size() == 0) begin
        @(negedge clk);
        continue;
      end
      r = ready[$urandom_range(ready.size()-1)];

      // a killed job's reads are not carried on
      if (kill_vec[r.handle]) begin
        r.dropped = 1;
        r.sent = r.beats;
      end
      for (int n = 0; n < 16 && r.sent < r.beats && rst_n; n++) begin
        longint beat;
        while (chance(refill_gap_pct)) @(negedge clk);
        beat = r.base + longint'(r.sent);
        if (r.job != null && !spill_mem.exists(beat))
          fail($sformatf("refill reads beat %0h never written", beat));
        refill_bus.data_valid = 1'b1;
        refill_bus.data = spill_mem.exists(beat) ? spill_mem[beat] : '0;
        refill_bus.data_ofs = DMA_OFS_W'(r.ofs + r.sent);
        refill_bus.data_handle = handle_t'(r.handle);
        refill_bus.data_err = r.job != null && r.ofs + r.sent == r.job.refill_bad_beat;
        r.sent++;
        @(negedge clk);
        refill_bus.data_valid = 1'b0;
        refill_bus.data_err   = 1'b0;
      end
      if (r.sent == r.beats) begin
        foreach (refill_reads[i]) begin
          if (refill_reads[i] == r) begin
            refill_reads.delete(i);
            break;
          end
        end
        r.due = cycle + longint'(rand_range(1, 8));
        refill_dones.push_back(r);
      end
    end
  end

  initial begin
    refill_bus.done_valid  = 1'b0;
    refill_bus.done_handle = '0;
    refill_bus.done_tag    = '0;
    refill_bus.done_err    = 1'b0;
    forever begin
      @(negedge clk);
      refill_bus.done_valid = 1'b0;
      if (rst_n && refill_dones.size() != 0 && refill_dones[0].due <= cycle) begin
        refill_read r;
        r = refill_dones.pop_front();
        refill_bus.done_valid = 1'b1;
        refill_bus.done_handle = handle_t'(r.handle);
        refill_bus.done_err = r.failed || r.dropped;
      end
    end
  end

  // a refill read of the handle is waiting at the port, or taken and not yet answered
  function automatic bit refill_open(int h);
    if (refill_bus.req_valid && int'(refill_bus.req_handle) == h) return 1;
    foreach (refill_reads[i]) if (refill_reads[i].handle == h) return 1;
    foreach (refill_dones[i]) if (refill_dones[i].handle == h) return 1;
    return 0;
  endfunction

  // spill and refill times, from the start order to the last beat and to the end of the refill
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_softbuf.spill_start) spill_start_time <= cycle;
      if (u_softbuf.fill_start) fill_start_time <= cycle;
      if (u_softbuf.fill_done) fill_done_time <= cycle;
    end
  end

  // killed at an earlier negative edge than the present one
  function automatic bit killed_before(rx_job j);
    return j.killed && j.kill_time < cycle;
  endfunction

  // demapper side: bind, then one beat per symbol
  task automatic run_burst(rx_job j);
    bit killed_now;
    bit answered;
    int qm;
    if (j.killed) begin
      j.demap_done = 1;
      return;
    end

    // The bind is decided at a positive edge, where kills are settled, so that a kill raised
    // at the negative edge that presents the request always finds the job binding.
    @(posedge clk);
    if (j.killed) begin
      j.demap_done = 1;
      return;
    end
    j.binding = 1;
    @(negedge clk);
    bind_bus.req_valid = 1'b1;
    bind_bus.req_handle = handle_t'(j.handle);
    bind_bus.req_proc = proc_t'(j.cfg.proc);
    bind_bus.req_new_data = j.cfg.new_data[0];
    j.bound = 1;
    do @(posedge clk); while (!bind_bus.req_ready && rst_n);
    @(negedge clk);
    bind_bus.req_valid = 1'b0;
    if (j.kill_at_bind) kill_job(j);
    if (j.kill_after_bind >= 0) kill_later(j, j.kill_after_bind);

    // The request ends with its answer, also when the soft buffer drops it, and only then does
    // the demapper let the job go.
    answered = 0;
    while (rst_n && !answered) begin
      @(posedge clk);
      answered = bind_bus.ack_valid && bind_bus.ack_handle == handle_t'(j.handle);
    end
    if (answered && bind_bus.ack_dropped) begin
      check(j.killed && !bind_bus.ack_err, $sformatf(
            "job %0d: slot request dropped, killed %0d, error %0d", j.id, j.killed,
            bind_bus.ack_err));
      j.ack_dropped = 1;
    end
    if (!rst_n || j.killed) begin
      @(negedge clk);
      j.demap_done = 1;
      return;
    end
    j.acked = 1;
    j.ack_err = bind_bus.ack_err;
    j.slot = int'(bind_bus.ack_slot);
    image_words[j.cfg.proc] = sb_words(j.cfg);
    spill_gen[j.cfg.proc]++;
    if (j.ack_err) begin
      j.status = int'(bind_bus.ack_status);
      j.demap_done = 1;
      if (j.refill_err) begin
        check(j.status == int'(ST_AXI_ERR), $sformatf(
              "job %0d: failed refill ends with %0d", j.id, j.status));
      end else begin
        check(!j.cfg.new_data && lost[j.cfg.proc] && j.status == int'(ST_BUF_LOST), $sformatf(
              "job %0d: bind error %0d, process lost %0d", j.id, j.status, lost[j.cfg.proc]));
      end
      lost[j.cfg.proc] = 0;
      in_memory[j.cfg.proc] = 0;
      return;
    end
    check(j.cfg.new_data || !lost[j.cfg.proc], $sformatf(
          "job %0d: retransmission of a lost process was not refused", j.id));
    lost[j.cfg.proc] = 0;
    in_memory[j.cfg.proc] = 0;
    use_resident(j.cfg.proc);
    expected(j);
    qm = j.cfg.qm();
    llr_busy = 1;
    for (int i = 0; i < j.symbols(); i++) begin
      @(negedge clk);
      while (chance(
          gap_pct
      )) begin
        llr_offer = 1'b0;
        @(negedge clk);
      end
      if (killed_before(j) || !rst_n) break;
      llr_offer = 1'b1;
      llr_bus.handle = handle_t'(j.handle);
      llr_bus.slot = SB_SLOT_W'(j.slot);
      llr_bus.count = 3'(qm);
      llr_bus.last = i == j.symbols() - 1;
      llr_bus.llr = '0;
      for (int q = 0; q < qm; q++) llr_bus.llr[q] = LLR_W'(j.llr[qm*i+q]);
      killed_now = 0;
      forever begin
        @(posedge clk);
        if (kill_vec[j.handle] || !rst_n) begin
          killed_now = 1;
          break;
        end
        if (llr_bus.ready) break;
        llr_stall_cycles++;
      end
      if (killed_now) break;
      if (j.first_beat_time < 0) j.first_beat_time = cycle;
      j.last_beat_time = cycle;
      j.symbols_sent++;
      if (j.symbols_sent == j.kill_at_symbol) begin
        @(negedge clk);
        llr_offer = 1'b0;
        kill_job(j);
        break;
      end
    end
    @(negedge clk);
    llr_offer = 1'b0;
    llr_busy = 0;
    j.demap_done = 1;
  endtask

  initial begin
    bind_bus.req_valid = 1'b0;
    llr_offer = 1'b0;
    forever begin
      rx_job j;
      wait (burst_q.size() != 0);
      j = burst_q.pop_front();
      run_burst(j);
    end
  end

  // decoder side
  always @(negedge clk) begin
    load_bus.start_ready <= rst_n && loading == null && chance(start_pct);
    load_bus.word_ready  <= rst_n && chance(word_pct)
        && !(hold_last && load_bus.word_valid && load_bus.word_last);
  end

  function automatic void decoder_seen();
    if (load_bus.start_valid && load_bus.start_ready) begin
      loading = by_handle[load_bus.start_handle];
      loads_started++;
      if (loading == null) fail($sformatf("load of free handle %0d", load_bus.start_handle));
      else loading.start_time = cycle;
    end
    if (load_bus.word_valid && load_bus.word_ready) load_word();
    if (load_bus.abort) begin
      if (loading == null || !loading.killed) fail("abort of a job that is not killed");
      loading = null;
    end
  endfunction

  function automatic void load_word();
    int s;
    int n;
    rx_job j;
    j = loading;
    if (j == null) begin
      fail("load word outside a pass");
      return;
    end
    if (kill_seen[j.handle]) fail($sformatf("job %0d: load word after kill", j.id));
    s = int'(load_bus.word_stream);
    j.words_loaded++;
    if (load_bus.word_tail) begin
      n = int'(load_bus.word_addr);
      if (n >= j.got_lt.size()) begin
        fail($sformatf("job %0d: tail index %0d", j.id, n));
      end else begin
        if (j.got_lt[n] != EMPTY) fail($sformatf("job %0d: tail %0d twice", j.id, n));
        j.got_lt[n] = int'($signed(load_bus.word_llr[0]));
      end
    end else begin
      if (int'(load_bus.word_bank) >= j.cfg.p || 8 * int'(load_bus.word_addr) >= j.cfg.l || s > 2) begin
        fail($sformatf(
             "job %0d: word at bank %0d address %0d stream %0d",
             j.id,
             load_bus.word_bank,
             load_bus.word_addr,
             s
             ));
      end else begin
        n = int'(load_bus.word_bank) * j.cfg.l + 8 * int'(load_bus.word_addr);
        for (int lane = 0; lane < 8; lane++) begin
          if (j.got[s][n+lane] != EMPTY)
            fail($sformatf("job %0d: stream %0d position %0d twice", j.id, s, n + lane));
          j.got[s][n+lane] = int'($signed(load_bus.word_llr[lane]));
        end
      end
    end
    if (j.words_loaded == j.kill_at_word) begin
      fork
        kill_job(j);
      join_none
    end
    if (load_bus.word_last) begin
      compare_load(j);
      j.loaded = 1;
      j.end_time = cycle;
      loading = null;
    end
  endfunction

  function automatic void compare_load(rx_job j);
    int bad;
    bad = 0;
    for (int n = 0; n < j.cfg.k; n++) begin
      int want[3];
      want = '{j.exp_ls[n], j.exp_lp1[n], j.exp_lp2[n]};
      for (int s = 0; s < 3; s++) begin
        checks++;
        if (j.got[s][n] != want[s]) begin
          bad++;
          if (bad <= 5)
            fail($sformatf(
                 "job %0d: stream %0d position %0d got %0d want %0d",
                 j.id,
                 s,
                 n,
                 j.got[s][n],
                 want[s]
                 ));
        end
      end
    end
    foreach (j.exp_lt[m]) begin
      checks++;
      if (j.got_lt[m] != j.exp_lt[m]) begin
        bad++;
        if (bad <= 5)
          fail($sformatf("job %0d: tail %0d got %0d want %0d", j.id, m, j.got_lt[m], j.exp_lt[m]));
      end
    end
    if (bad > 5) fail($sformatf("job %0d: %0d mismatches in all", j.id, bad));
  endfunction

  // job events
  function automatic void event_seen(bit from_softbuf, job_evt_t e);
    rx_job j;
    string unit;
    bit killed;
    unit = from_softbuf ? "softbuf" : "ratematch";
    killed = from_softbuf ? kill_vec[e.handle] : kill_seen[e.handle];
    j = by_handle[e.handle];
    if (j == null) begin
      fail($sformatf("%s: event %s for free handle %0d", unit, e.kind.name(), e.handle));
      return;
    end
    case (e.kind)
      EVT_TAKE: begin
        check(!(from_softbuf ? j.sb_holds : j.rm_holds), $sformatf(
              "%s: second take of job %0d", unit, j.id));
        // Only a prefetch order must see the kill in the cycle it rises. Once a burst has asked
        // for its slot, the soft buffer acts on the kill a cycle late, as the rate matcher does.
        check(!(from_softbuf && j.bound ? kill_seen[e.handle] : killed), $sformatf(
              "%s: take of killed job %0d", unit, j.id));
        if (from_softbuf) begin
          j.sb_holds  = 1;
          j.sb_passed = 0;
        end else begin
          j.rm_holds = 1;
        end
      end
      EVT_PASS: begin
        check(from_softbuf ? j.sb_holds : j.rm_holds, $sformatf(
              "%s: pass of job %0d not held", unit, j.id));
        // both units take the kill a cycle late, so a pass in the cycle it rises is allowed
        check(!kill_seen[e.handle], $sformatf("%s: pass of killed job %0d", unit, j.id));
        if (from_softbuf) begin
          j.sb_holds  = 0;
          j.sb_passed = 1;
        end else begin
          j.rm_holds  = 0;
          j.rm_passed = 1;
          check(j.loaded, $sformatf("ratematch: pass of job %0d before its last word", j.id));
        end
      end
      EVT_RELEASED: begin
        check(from_softbuf ? j.sb_holds : j.rm_holds, $sformatf(
              "%s: release of job %0d not held", unit, j.id));
        check(kill_vec[e.handle], $sformatf("%s: release of job %0d not killed", unit, j.id));
        check(cycle - j.kill_time <= RELEASE_LIMIT, $sformatf(
              "%s: job %0d released %0d cycles after kill", unit, j.id, cycle - j.kill_time));
        if (from_softbuf) begin
          j.sb_holds = 0;
          j.sb_released = 1;
        end else begin
          j.rm_holds = 0;
          j.rm_released = 1;
        end
      end
      EVT_ERROR: begin
        check(from_softbuf, "ratematch: error event");
        check(!kill_vec[e.handle], $sformatf("error event for killed job %0d", j.id));
        if (j.status == 0) j.status = int'(e.status);
        fork
          kill_job(j);
        join_none
      end
      EVT_ECC_CORR: begin
        check(from_softbuf && j.sb_holds, $sformatf(
              "%s: corrected word of job %0d not held", unit, j.id));
        j.ecc_corr++;
      end
      default: fail($sformatf("%s: event kind %0d", unit, e.kind));
    endcase
  endfunction

  // jobs end: normally after both passes, or when every holder released a kill
  function automatic void end_jobs();
    for (int h = 0; h < JOB_SLOTS; h++) begin
      rx_job j;
      j = by_handle[h];
      if (j != null) begin
        if (j.killed && kill_vec[h]) begin
          if ((j.rm_holds || j.sb_holds) && cycle - j.kill_time > RELEASE_LIMIT) begin
            fail($sformatf(
                 "job %0d still held %0d cycles after kill (ratematch %0d softbuf %0d)",
                 j.id,
                 cycle - j.kill_time,
                 j.rm_holds,
                 j.sb_holds
                 ));
            j.rm_holds = 0;
            j.sb_holds = 0;
          end
          if (!j.rm_holds && !j.sb_holds && (j.demap_done || !j.bound) && loading != j) begin
            check(!refill_open(h), $sformatf(
                  "job %0d ends with its refill read open, %0d cycles after its kill",
                  j.id,
                  cycle - j.kill_time
                  ));
            j.finished   = 1;
            free_mask[h] = 1'b1;
            free_seq <= free_seq + 1;
            kill_vec[h] <= 1'b0;
          end
        end else if (!j.killed && j.rm_passed && j.sb_passed) begin
          j.finished   = 1;
          free_mask[h] = 1'b1;
          free_seq <= free_seq + 1;
          keep_image(j);
        end
      end
    end
  endfunction

  // One process takes the decoder's words, then the events of both units, then the job ends,
  // so that an event in the cycle of a kill is always counted before the job is let go.
  always @(posedge clk) begin
    if (!rst_n) begin
      loading = null;
    end else begin
      decoder_seen();
      if (rm_evt_bus.valid) event_seen(0, rm_evt_bus.evt);
      if (sb_evt_bus.valid) event_seen(1, sb_evt_bus.evt);
      end_jobs();
    end
  end

  // Ended handles are freed only once every process of the edge has run, after the
  // nonblocking update of free_seq, so that a request taken at that edge still finds its job.
  always @(free_seq) begin
    for (int h = 0; h < JOB_SLOTS; h++) begin
      if (free_mask[h]) by_handle[h] = null;
      free_mask[h] = 1'b0;
    end
  end

  // register block side of the ecc counters
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_softbuf.u_data.inject_taken) inject_pulses++;
      if (csr_bus.sb_ecc_corr) corr_pulses++;
      if (csr_bus.sb_ecc_uncorr) uncorr_pulses++;
    end
  end

  // uncorrectable load responses that meet a read waiting at the port
  always @(posedge clk) begin
    if (rst_n && sbrd_bus.rsp_valid && sbrd_bus.rsp_err && sbrd_bus.req_valid
        && !sbrd_bus.req_ready)
      load_error_waits++;
  end

  // one request, as the register block sends it for a write of ECC_INJECT
  task automatic arm_injection(bit double);
    @(negedge clk);
    csr_bus.ecc_inject_mem = ECC_MEM_SOFTBUF;
    csr_bus.ecc_inject_double = double;
    csr_bus.ecc_inject_arm = 1'b1;
    csr_bus.ecc_inject_write = 1'b1;
    @(negedge clk);
    csr_bus.ecc_inject_write = 1'b0;
    check(csr_bus.sb_ecc_armed, "soft buffer not armed by the request");
  endtask

  task automatic wait_done(rx_job jobs[$], int limit);
    longint start;
    bit all_done;
    start = cycle;

    // read after the job ends of the positive edge
    do begin
      @(negedge clk);
      all_done = 1;
      foreach (jobs[i]) if (!jobs[i].finished) all_done = 0;
    end while (!all_done && cycle - start < limit);
    if (!all_done) begin
      foreach (jobs[i]) begin
        if (!jobs[i].finished) begin
          fail($sformatf(
               "job %0d (handle %0d) not finished: bound %0d acked %0d sent %0d/%0d loaded %0d rm %0d/%0d sb %0d/%0d killed %0d",
               jobs[i].id,
               jobs[i].handle,
               jobs[i].bound,
               jobs[i].acked,
               jobs[i].symbols_sent,
               jobs[i].symbols(),
               jobs[i].loaded,
               jobs[i].rm_holds,
               jobs[i].rm_passed,
               jobs[i].sb_holds,
               jobs[i].sb_passed,
               jobs[i].killed
               ));
        end
      end
    end
  endtask

  // a finished job was decoded unless it was killed
  function automatic void expect_loaded(rx_job j);
    check(j.finished && !j.killed && j.loaded, $sformatf("job %0d was not loaded", j.id));
    if (j.refilled) begin
      check(j.refill_beats_read == j.refill_beats.size(), $sformatf(
            "job %0d loaded after a refill of %0d of %0d beats",
            j.id,
            j.refill_beats_read,
            j.refill_beats.size()
            ));
    end
  endfunction

  task automatic run_jobs(rx_job jobs[$], int limit);
    foreach (jobs[i]) post(jobs[i]);
    foreach (jobs[i]) burst_q.push_back(jobs[i]);
    wait_done(jobs, limit);
  endtask

  // posts and bursts each in a random order, and every job that was not killed is loaded
  task automatic run_shuffled(rx_job jobs[$]);
    rx_job order[$];
    order = jobs;
    order.shuffle();
    foreach (order[i]) post(order[i]);
    order.shuffle();
    foreach (order[i]) burst_q.push_back(order[i]);
    wait_done(jobs, 600000);
    foreach (jobs[i]) if (!jobs[i].killed) expect_loaded(jobs[i]);
  endtask

  task automatic run_one(rx_job j);
    rx_job jobs[$];
    jobs.push_back(j);
    run_jobs(jobs, 200000);
    expect_loaded(j);
  endtask

  task automatic run_one_killed(rx_job j);
    rx_job jobs[$];
    jobs.push_back(j);
    run_jobs(jobs, 200000);
  endtask

  task automatic release_all();
    for (int p = 0; p < NUM_PROC; p++) if (image_valid[p] || !image_known[p]) release_image(p);
  endtask

  task automatic settle();
    repeat (20) @(posedge clk);
  endtask

  task automatic knobs(int gap, int start, int word);
    gap_pct   = gap;
    start_pct = start;
    word_pct  = word;
  endtask

  // block sizes of the directed tests, within the build's KMAX
  function automatic int kcap(int k);
    return k > KMAX ? KMAX : k;
  endfunction

  // tests

  // new data, then a retransmission of the same process at another start
  task automatic test_retx();
    hk_job_cfg c;
    rx_job a;
    rx_job b;
    test_name = "retx";
    c = make_cfg(1024, 4, 0, 3, 1, 64, 2 * 1028, 0, 5, 1);
    a = make_job(c, 0);
    run_one(a);
    b = make_job(retx_cfg(c, 2 * 1100, c.ncb() / 3 + 5, 0), 0);
    run_one(b);
    b = make_job(retx_cfg(c, 3 * 900, 2 * c.ncb() / 3 + 17, 1), 0);
    run_one(b);
    b = make_job(retx_cfg(c, 4 * 700, 13, 2), 0);
    run_one(b);
    release_all();
  endtask

  // each modulation over random codes
  task automatic test_modulations();
    test_name = "modulations";
    for (int m = 0; m < 3; m++) begin
      for (int i = 0; i < 4; i++) begin
        hk_job_cfg c;
        c = random_cfg(10 + i, 1);
        c.modulation = m;
        c.e = c.qm() * rand_range(c.k / 2 / c.qm() + 1, 3 * c.stream_len() / c.qm());
        run_one(make_job(c, 0));
      end
    end
    release_all();
  endtask

  // short columns and the single port: K = 64 QPSK and 16APSK K = 1024
  task automatic test_short();
    hk_job_cfg c;
    rx_job j;
    test_name = "short";
    for (int nu = 2; nu <= 4; nu++) begin
      c = make_cfg(64, 1, 0, nu, 1, 0, 2 * 102, 0, 20, 1);
      j = make_job(c, 0);
      run_one(j);
      show_combine("QPSK K = 64", j);
    end
    c = make_cfg(64, 1, 0, 2, 1, 48, 2 * 102, 37, 20, 1);
    run_one(make_job(c, 0));
    c = make_cfg(64, 1, 2, 4, 1, 40, 4 * 60, 100, 20, 1);
    run_one(make_job(c, 0));
    c = make_cfg(1024, 2, 2, 4, 1, 0, 4 * 771, 0, 21, 1);
    j = make_job(c, 0);
    run_one(j);
    show_combine("16APSK K = 1024", j);
    c = make_cfg(1024, 8, 2, 3, 0, 512, 4 * 771, 999, 21, 1);
    run_one(make_job(c, 0));
    release_all();
  endtask

  // double-binary tails of 8 and 16 bits, with the null tail positions of d1 and d2 that a
  // binary code of memory 3 does not have; every transmission reaches each tail position
  task automatic test_db_tail();
    hk_job_cfg c;
    test_name = "db_tail";
    for (int nu = 2; nu <= 4; nu++) begin
      c = make_cfg(64, 1, 0, nu, 1, 0, 2 * 210, 5 * nu, 24, 1);
      c.db = 1;
      c.swap = nu % 2;
      c.fb2 = (1 << nu) | 1;
      c.fy = (4 << nu) - 1;
      c.fw = 1 << nu;
      run_one(make_job(c, 0));
    end
    c = make_cfg(kcap(1024), 2, 1, 3, 1, 16, 3 * 2200, 101, 24, 1);
    c.db = 1;
    run_one(make_job(c, 0));
    c = make_cfg(256, 1, 2, 3, 0, 0, 4 * 200, 0, 24, 1);
    c.db = 1;
    run_one(make_job(c, 0));
    release_all();
  endtask

  function automatic void show_combine(string label, rx_job j);
    $display("%s nu %0d: %0d symbols combined in %0d cycles", label, j.cfg.nu, j.symbols(),
             j.last_beat_time - j.first_beat_time + 1);
  endfunction

  // transmissions that wrap the circular buffer several times
  task automatic test_wrap();
    hk_job_cfg c;
    test_name = "wrap";
    c = make_cfg(64, 1, 1, 4, 1, 16, 3 * 400, 500, 22, 1);
    run_one(make_job(c, 0));
    c = make_cfg(256, 2, 0, 2, 0, 8, 2 * 1200, 767, 22, 1);
    run_one(make_job(c, 0));
    c = make_cfg(512, 4, 2, 3, 1, 0, 4 * 600, 1533, 22, 1);
    run_one(make_job(c, 0));
    release_all();
  endtask

  // retransmissions drive values to the limits, never past them
  task automatic test_saturate();
    hk_job_cfg c;
    test_name = "saturate";
    c = make_cfg(512, 2, 0, 3, 1, 0, 2 * 600, 0, 23, 1);
    run_one(make_job(c, 1));
    run_one(make_job(retx_cfg(c, 2 * 700, 300, 0), 1));
    run_one(make_job(retx_cfg(c, 3 * 500, 900, 1), 2));
    run_one(make_job(retx_cfg(c, 3 * 500, 900, 1), 2));
    run_one(make_job(retx_cfg(c, 4 * 600, 40, 2), 3));
    run_one(make_job(retx_cfg(c, 4 * 600, 40, 2), 0));
    release_all();
  endtask

  // bursts bound in the reverse of posting order, more jobs than slots
  task automatic test_reverse_bind();
    rx_job jobs[$];
    test_name = "reverse_bind";
    knobs(0, 3, 15);
    for (int i = 0; i < 7; i++) begin
      hk_job_cfg c;
      c = make_cfg(
          8 * rand_range(
              8, 64
          ),
          1,
          $urandom_range(
              2
          ),
          rand_range(
              2, 4
          ),
          $urandom_range(
              1
          ),
          0,
          0,
          0,
          30 + i,
          1
      );
      c.e = c.qm() * rand_range(c.stream_len() / c.qm(), 3 * c.stream_len() / c.qm());
      c.k0 = $urandom_range(c.ncb() - 1);
      jobs.push_back(make_job(c, 0));
    end
    foreach (jobs[i]) post(jobs[i]);
    for (int i = jobs.size() - 1; i >= 0; i--) burst_q.push_back(jobs[i]);
    wait_done(jobs, 400000);
    foreach (jobs[i]) expect_loaded(jobs[i]);
    knobs(gap_pct, 100, 100);
    release_all();
  endtask

  // kills in every phase
  task automatic test_kill();
    rx_job jobs[$];
    hk_job_cfg c;
    rx_job j;
    int word;
    bit kill_at_table_done;
    test_name = "kill";

    // mid-combine, then a retransmission that finds no image
    c = make_cfg(1024, 4, 1, 3, 1, 0, 3 * 1028, 77, 40, 1);
    run_one(make_job(c, 0));
    j = make_job(retx_cfg(c, 3 * 1028, 600, 1), 0);
    j.kill_at_symbol = 300;
    jobs.push_back(j);
    run_jobs(jobs, 100000);
    check(j.killed && j.finished && !j.loaded, "mid-combine kill");
    check(j.rm_released && j.sb_released, "mid-combine kill released by both units");
    jobs = {};
    run_one(make_job(retx_cfg(c, 3 * 1028, 5, 1), 0));

    // mid-load, then a retransmission
    c = make_cfg(kcap(2048), 8, 0, 4, 1, 0, 2 * (kcap(2048) + 6), 0, 41, 1);
    j = make_job(c, 0);
    j.kill_at_word = 200;
    jobs.push_back(j);
    run_jobs(jobs, 100000);
    check(j.killed && j.finished && !j.loaded && j.rm_released && j.sb_released, "mid-load kill");
    jobs = {};
    run_one(make_job(retx_cfg(c, 2 * 1000, 333, 0), 0));

    // the kill is raised while the last word waits and the decoder takes the word in the next
    // cycle, which the rate matcher still sees live, so the word passes and the image stays
    c = make_cfg(512, 4, 0, 3, 1, 0, 2 * 516, 0, 48, 1);
    j = make_job(c, 0);
    jobs.push_back(j);
    word = word_pct;
    knobs(gap_pct, start_pct, 100);
    hold_last = 1;
    post(j);
    burst_q.push_back(j);
    for (int t = 0; t < 100000 && !(loading == j && load_bus.word_valid && load_bus.word_last); t++)
      @(negedge clk);
    @(posedge clk);
    hold_last = 0;
    fork
      kill_job(j);
    join_none
    wait_done(jobs, 10000);
    check(j.killed && j.loaded && j.rm_released && j.sb_released,
          "kill with the last word waiting");
    jobs = {};
    knobs(gap_pct, start_pct, word);
    run_one(make_job(retx_cfg(c, 2 * 400, 100, 0), 0));

    // while queued for the decoder, with the next job combining
    knobs(gap_pct, 0, 100);
    for (int i = 0; i < 3; i++) begin
      c = make_cfg(512, 2, 0, 2, 1, 0, 2 * 515, 0, 42 + i, 1);
      jobs.push_back(make_job(c, 0));
    end
    foreach (jobs[i]) post(jobs[i]);
    foreach (jobs[i]) burst_q.push_back(jobs[i]);
    while (jobs[1].symbols_sent != jobs[1].symbols()) @(posedge clk);
    repeat (50) @(posedge clk);
    kill_job(jobs[0]);
    kill_job(jobs[1]);
    repeat (300) @(posedge clk);
    knobs(gap_pct, 100, 100);
    wait_done(jobs, 100000);
    check(jobs[0].killed && jobs[1].killed && jobs[2].loaded, "kill while queued");
    check(jobs[0].rm_released && jobs[1].rm_released, "queued jobs released by ratematch");
    jobs = {};

    // a retransmission posted and prefetched, killed before its burst, leaves the image
    c = make_cfg(256, 1, 0, 3, 0, 0, 2 * 300, 0, 47, 1);
    run_one(make_job(c, 0));
    j = make_job(retx_cfg(c, 2 * 300, 100, 0), 0);
    post(j);
    repeat (10) @(posedge clk);
    kill_job(j);
    jobs.push_back(j);
    wait_done(jobs, 1000);
    check(j.finished && !j.sb_released && !j.rm_released, "killed posted job held by nobody");
    jobs = {};
    run_one(make_job(retx_cfg(c, 2 * 300, 200, 0), 0));

    // a retransmission killed at bind, before the first beat, leaves no image
    c = make_cfg(256, 1, 0, 3, 0, 0, 2 * 300, 0, 45, 1);
    run_one(make_job(c, 0));
    j = make_job(retx_cfg(c, 2 * 300, 50, 0), 0);
    j.kill_at_bind = 1;
    jobs.push_back(j);
    run_jobs(jobs, 10000);
    check(j.killed && j.finished && !j.rm_passed && !j.rm_released && j.ack_dropped,
          "kill at bind");
    jobs = {};
    run_one(make_job(retx_cfg(c, 2 * 300, 70, 0), 0));

    // after the first beat, while the column table is built
    c = make_cfg(256, 1, 0, 3, 0, 0, 2 * 300, 0, 46, 1);
    j = make_job(c, 0);
    j.kill_at_symbol = 1;
    jobs.push_back(j);
    run_jobs(jobs, 10000);
    check(j.killed && j.finished, "kill after the first beat");
    jobs = {};
    run_one(make_job(retx_cfg(c, 2 * 300, 0, 0), 0));

    // Kill taken in the cycle in which the column table is done, so the walk may be started for
    // a job that leaves setup at the same edge. The next job must come out whole.
    c = make_cfg(256, 1, 0, 3, 0, 0, 2 * 300, 0, 49, 1);
    j = make_job(c, 0);
    jobs.push_back(j);
    kill_at_table_done = 0;
    fork
      begin
        do @(negedge clk);
        while (!j.finished && !(u_ratematch.u_cmb.u_cols.scan_q
            && u_ratematch.u_cmb.u_cols.scan_col_q == '0));
        kill_job(j, 1);
        @(negedge clk);
        kill_at_table_done = u_ratematch.u_cmb.state_q == 3'd3 && u_ratematch.u_cmb.cols_done
            && u_ratematch.u_cmb.killed;
      end
    join_none
    run_jobs(jobs, 10000);
    check(kill_at_table_done, "kill taken with the column table done");
    check(j.killed && j.finished, "kill with the column table done");
    jobs = {};
    run_one(make_job(make_cfg(512, 4, 0, 3, 1, 0, 2 * 516, 300, 49, 1), 0));
    release_all();
  endtask

  // single-bit errors are corrected and counted, double-bit errors end the job
  task automatic test_ecc();
    hk_job_cfg c;
    rx_job j;
    int corr_before;
    int uncorr_before;
    int inject_before;
    test_name = "ecc";

    c = make_cfg(512, 4, 0, 3, 1, 0, 2 * 516, 0, 50, 1);
    run_one(make_job(c, 0));
    corr_before   = corr_pulses;
    inject_before = inject_pulses;
    arm_injection(0);
    j = make_job(retx_cfg(c, 2 * 400, 100, 0), 0);
    run_one(j);
    check(inject_pulses == inject_before + 1, "one single-bit injection");
    check(!csr_bus.sb_ecc_armed, "ARM left set after the corrupted word");
    check(j.ecc_corr == 1, $sformatf("single-bit error: %0d corrected-word events", j.ecc_corr));
    check(corr_pulses == corr_before + 1, "single-bit error counted once");
    j = make_job(retx_cfg(c, 2 * 400, 900, 0), 0);
    run_one(j);
    check(j.ecc_corr == 0, "corrected word was written back");

    uncorr_before = uncorr_pulses;
    arm_injection(1);
    j = make_job(retx_cfg(c, 2 * 400, 200, 0), 0);
    run_one_killed(j);
    check(j.killed && j.status == int'(ST_ECC_ERR), $sformatf(
          "double-bit error ends the job (status %0d)", j.status));
    check(uncorr_pulses > uncorr_before, "double-bit error counted");
    check(j.sb_released, "failed job released by softbuf");
    image_valid[50] = 0;
    image_known[50] = 1;
    j = make_job(retx_cfg(c, 2 * 400, 300, 0), 0);
    run_one(j);

    // a transmission that wraps meets the corrupted word again while combining
    c = make_cfg(64, 1, 0, 2, 0, 0, 2 * 300, 0, 51, 1);
    corr_before = corr_pulses;
    arm_injection(0);
    j = make_job(c, 0);
    run_one(j);
    check(j.ecc_corr == 1 && corr_pulses == corr_before + 1,
          "single-bit error found by a combine read");
    uncorr_before = uncorr_pulses;
    arm_injection(1);
    j = make_job(retx_cfg(c, 2 * 300, 50, 0), 0);
    run_one_killed(j);
    check(j.killed && j.status == int'(ST_ECC_ERR), "double-bit error found by a combine read");
    check(uncorr_pulses > uncorr_before, "double-bit error of a combine read counted");
    image_valid[51] = 0;
    image_known[51] = 1;
    run_one(make_job(retx_cfg(c, 2 * 200, 7, 0), 0));
    release_all();
  endtask

  // cycle of the last corrected load response
  longint ld_corr_cycle;

  always @(posedge clk) begin
    if (rst_n && u_softbuf.u_data.ld_corr) ld_corr_cycle <= cycle;
  end

  // A new job's first combine write takes a single-bit error, which its load pass reads back.
  // The job is killed one cycle later per run, across that read, and every corrected word that
  // the counter saw must be reported for the job before the soft buffer releases it.
  task automatic test_ecc_kill();
    hk_job_cfg c;
    rx_job j;
    int corr_before;
    int read_at;
    int counted;
    int missed;
    bit near[int];
    int start;
    int word;
    test_name = "ecc_kill";

    // offset of the corrected read from the load start, in a run without a kill
    start = start_pct;
    word = word_pct;
    knobs(gap_pct, 100, 100);
    c = make_cfg(512, 4, 0, 3, 1, 0, 2 * 516, 0, 52, 1);
    arm_injection(0);
    corr_before = corr_pulses;
    j = make_job(c, 0);
    run_one(j);
    read_at = int'(ld_corr_cycle - j.start_time);
    check(j.ecc_corr == 1 && corr_pulses == corr_before + 1, $sformatf(
          "corrected load read without a kill: %0d events, %0d counted",
          j.ecc_corr,
          corr_pulses - corr_before
          ));

    counted = 0;
    missed  = 0;
    for (int delay = read_at > 8 ? read_at - 8 : 0; delay <= read_at + 6; delay++) begin
      arm_injection(0);
      corr_before = corr_pulses;
      j = make_job(c, 0);
      fork
        begin
          while (loading != j && !j.finished) @(negedge clk);
          repeat (delay) @(negedge clk);
          kill_job(j, 1);
        end
      join_none
      run_one_killed(j);
      settle();
      check(j.killed && j.sb_released, $sformatf(
            "kill %0d cycles into the load: killed %0d, released by the soft buffer %0d",
            delay,
            j.killed,
            j.sb_released
            ));
      check(j.ecc_corr == corr_pulses - corr_before, $sformatf(
            "kill %0d cycles into the load: %0d corrected words counted, %0d reported for the job",
            delay,
            corr_pulses - corr_before,
            j.ecc_corr
            ));
      if (corr_pulses != corr_before) begin
        int distance;
        distance = int'(j.kill_time - ld_corr_cycle);
        counted++;
        if (distance >= -4 && distance <= 4) near[distance] = 1'b1;
      end else begin
        missed++;
      end
      check(!csr_bus.sb_ecc_armed, "arming taken by the combine write");
    end
    check(counted > 0 && missed > 0 && near.size() >= 3, $sformatf(
          "kills before the corrected read %0d, after it %0d, %0d cycles next to its response",
          missed,
          counted,
          near.size()
          ));
    knobs(gap_pct, start, word);
    release_all();
  endtask

  // a crc pass releases the image, so the next retransmission starts from zeros
  task automatic test_release();
    hk_job_cfg c;
    test_name = "release";
    c = make_cfg(256, 1, 1, 2, 1, 0, 3 * 259, 0, 55, 1);
    run_one(make_job(c, 0));
    release_image(55);
    run_one(make_job(retx_cfg(c, 3 * 259, 0, 1), 0));
    release_all();
  endtask

  // 8PSK at K = 6144, rate 1/3, with the decoder always ready
  task automatic test_throughput();
    hk_job_cfg c;
    rx_job j;
    rx_job a;
    rx_job b;
    rx_job pair[$];
    longint combine_cycles;
    longint load_cycles;
    test_name = "throughput";
    if (KMAX < 6144) return;
    knobs(0, 100, 100);
    c = make_cfg(6144, 8, 1, 3, 1, 0, 3 * 6148, 0, 60, 1);
    j = make_job(c, 0);
    run_one(j);
    combine_cycles = j.last_beat_time - j.first_beat_time + 1;
    load_cycles = j.end_time - j.start_time;
    $display("throughput: %0d symbols combined in %0d cycles, load pass %0d cycles", j.symbols(),
             combine_cycles, load_cycles);
    check(combine_cycles == longint'(j.symbols()), "8PSK K = 6144 combines one symbol per cycle");
    check(load_cycles <= 12 * c.rows() + 200, "load pass within 12 R words");

    // two bursts back to back, the second combining while the first loads
    a = make_job(make_cfg(6144, 8, 1, 3, 1, 0, 3 * 6148, 0, 61, 1), 0);
    b = make_job(make_cfg(6144, 8, 1, 3, 1, 0, 3 * 6148, 0, 62, 1), 0);
    pair = '{a, b};
    overlap_cycles = 0;
    count_overlap = 1;
    run_jobs(pair, 200000);
    count_overlap = 0;
    expect_loaded(a);
    expect_loaded(b);
    combine_cycles = b.last_beat_time - b.first_beat_time + 1;
    load_cycles = a.end_time - a.start_time;
    $display("throughput: second burst combined in cycles %0d to %0d, first load pass in %0d to %0d",
             b.first_beat_time, b.last_beat_time, a.start_time, a.end_time);
    $display("throughput: %0d cycles with a combine and a load access of different slots",
             overlap_cycles);
    check(combine_cycles == longint'(b.symbols()), "second burst combines one symbol per cycle");
    check(load_cycles <= 12 * c.rows() + 200, "first load pass within 12 R words");
    check(a.end_time > b.first_beat_time && a.end_time < b.last_beat_time,
          "first load pass ends while the second burst combines");
    check(overlap_cycles != 0, "combine and load accesses of different slots in one cycle");
    release_all();
  endtask

  // cycles in which the soft buffer takes a combine request and a load read of another slot
  always @(posedge clk) begin
    if (rst_n && count_overlap && cmb_bus.valid && cmb_bus.ready && sbrd_bus.req_valid
        && sbrd_bus.req_ready && cmb_bus.slot != sbrd_bus.req_slot)
      overlap_cycles++;
  end

  // reset in the middle of traffic, then a bind in the first cycle after it
  task automatic test_reset();
    hk_job_cfg c;
    rx_job jobs[$];
    test_name = "reset";
    for (int i = 0; i < 3; i++) begin
      c = make_cfg(1024, 2, i, 3, 1, 0, (i + 2) * 1100, 0, 61 + i, 1);
      jobs.push_back(make_job(c, 0));
    end
    foreach (jobs[i]) post(jobs[i]);
    foreach (jobs[i]) burst_q.push_back(jobs[i]);
    while (jobs[1].symbols_sent <= 100) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    burst_q = {};
    for (int h = 0; h < JOB_SLOTS; h++) by_handle[h] = null;
    kill_vec = '0;
    for (int p = 0; p < NUM_PROC; p++) begin
      image_valid[p] = 0;
      image_known[p] = 1;
      spilling[p] = 0;
      in_memory[p] = 0;
      lost[p] = 0;
    end
    resident_q = {};
    foreach (jobs[i]) jobs[i].finished = 1;
    wait (!llr_busy);
    c = make_cfg(512, 1, 0, 2, 1, 0, 2 * 515, 0, 61, 1);
    jobs = {};
    jobs.push_back(make_job(c, 0));
    jobs[0].handle = free_handle();
    by_handle[jobs[0].handle] = jobs[0];
    @(negedge clk);
    rst_n = 1'b1;
    burst_q.push_back(jobs[0]);
    wait_done(jobs, 50000);
    expect_loaded(jobs[0]);
    release_all();
  endtask

  // random codes, retransmissions on a few processes, kills and backpressure
  task automatic test_random(int count);
    rx_job jobs[$];
    hk_job_cfg first[4];
    test_name = "random";
    for (int i = 0; i < count; i++) begin
      hk_job_cfg c;
      rx_job j;
      int p;
      p = $urandom_range(3);
      if (first[p] != null && image_known[p] && chance(60)) begin
        c = random_retx(first[p], 3);
      end else begin
        c = random_cfg(p, 1);
        first[p] = c;
      end
      j = make_job(c, chance(10) ? 3 : 0);
      plan_kill(j, 8, 6, 40);
      knobs(chance(50) ? 0 : rand_range(1, 40), rand_range(20, 100), rand_range(30, 100));
      jobs = {};
      jobs.push_back(j);
      run_jobs(jobs, 400000);
      if (!j.killed) expect_loaded(j);
    end
    knobs(0, 100, 100);
    release_all();
  endtask

  // spill and refill

  hk_job_cfg first_of[int];

  // The burst's first beat waits for the rate matcher's context, and the job is killed in the
  // cycle after that context request is taken. Every holder releases it, so the kill is lifted a
  // few cycles later, before the context answer arrives. With reuse set, a new job is posted on
  // the same handle and its burst follows before the answer. The answer of the killed job must
  // set up nothing, and the bursts that follow must be combined and loaded.
  task automatic ctx_lift_case(bit reuse);
    localparam int ANSWER_DELAY = 40;
    longint taken_at;
    longint lifted_at;
    longint answer_at;
    longint reused_at;
    longint limit;
    rx_job j;
    rx_job again;
    rx_job jobs[$];
    j = make_job(small_cfg(58, 0), 0);
    taken_at = -1;
    lifted_at = -1;
    answer_at = -1;
    reused_at = -1;
    rm_ctx_delay = ANSWER_DELAY;
    fork
      begin
        do @(posedge clk);
        while (!(rst_n && j.handle >= 0 && ctx_bus.req_valid && ctx_bus.req_ready
            && ctx_bus.req_handle == handle_t'(j.handle)));
        taken_at = cycle;
        kill_job(j);
        fork
          begin
            do @(negedge clk); while (!j.finished);
            lifted_at = cycle;
          end
          begin
            do @(posedge clk); while (!ctx_bus.rsp_valid);
            answer_at = cycle;
          end
        join
      end
    join_none
    post(j);
    burst_q.push_back(j);
    limit = cycle + 20000;
    while (lifted_at < 0 && cycle < limit) @(posedge clk);
    check(lifted_at >= 0, "killed job released while its context read is out");

    if (reuse && lifted_at >= 0) begin
      next_handle = j.handle;
      again = make_job(small_cfg(59, 0), 0);
      post(again);
      reused_at = cycle;
      check(again.handle == j.handle, "new job posted on the released handle");
      burst_q.push_back(again);
    end

    while (answer_at < 0 && cycle < limit) @(posedge clk);
    rm_ctx_delay = 0;
    $display("ctx_lift: context request taken in cycle %0d, kill lifted in %0d, answer in %0d",
             taken_at, lifted_at, answer_at);
    check(answer_at >= 0, "context answer of the killed job");
    check(taken_at >= 0 && lifted_at > taken_at && answer_at > lifted_at, $sformatf(
          "kill lifted before the context answer (taken %0d lifted %0d answer %0d)",
          taken_at,
          lifted_at,
          answer_at
          ));
    if (reuse && again != null) begin
      check(reused_at >= 0 && reused_at < answer_at, $sformatf(
            "handle reused before the context answer (reused %0d answer %0d)",
            reused_at,
            answer_at
            ));
      jobs = '{again};
      wait_done(jobs, 20000);
      expect_loaded(again);
    end

    jobs = {};
    for (int p = 60; p < 63; p++) jobs.push_back(make_job(small_cfg(p, 0), 0));
    run_jobs(jobs, 40000);
    foreach (jobs[i]) expect_loaded(jobs[i]);
    release_all();
  endtask

  task automatic test_ctx_lift();
    test_name = "ctx_lift";
    knobs(0, 100, 100);
    release_all();
    ctx_lift_case(0);
    ctx_lift_case(1);
  endtask

  function automatic hk_job_cfg small_cfg(int proc, int modulation);
    hk_job_cfg c;
    int k;
    k = 8 * rand_range(8, 96);
    c = make_cfg(k, 1, modulation, rand_range(2, 4), $urandom_range(1), 0, 0, 0, proc, 1);
    c.e = c.qm() * rand_range(c.stream_len() / c.qm(), 2 * c.stream_len() / c.qm());
    c.k0 = $urandom_range(c.ncb() - 1);
    first_of[proc] = c;
    return c;
  endfunction

  function automatic hk_job_cfg small_retx(int proc);
    return random_retx(first_of[proc], 2);
  endfunction

  // a new process takes a slot, which spills the least recently used image
  task automatic new_process(int proc);
    int earlier;
    earlier = spill_log.size();
    run_one(make_job(small_cfg(proc, $urandom_range(2)), 0));
    check(spill_log.size() == earlier + 1, $sformatf(
          "process %0d made %0d spills", proc, spill_log.size() - earlier));
  endtask

  task automatic test_spill();
    int victim;
    int earlier;
    rx_job j;
    rx_job r;
    rx_job jobs[$];
    test_name = "spill";
    knobs(0, 100, 100);
    release_all();
    check_lru = 1;

    // four images take every slot, then each new process spills the oldest
    earlier   = spill_log.size();
    for (int p = 24; p < 28; p++) run_one(make_job(small_cfg(p, p % 3), 0));
    check(spill_log.size() == earlier, "no spill while a slot is free");
    for (int p = 28; p < 32; p++) begin
      new_process(p);
      check(spill_log[$] == p - 4, $sformatf(
            "process %0d spilled, expected %0d", spill_log[$], p - 4));
    end

    // the spilled images come back bit-exact, and each refill spills the oldest image again
    for (int p = 24; p < 28; p++) begin
      earlier = refill_log.size();
      run_one(make_job(small_retx(p), 0));
      check(refill_log.size() == earlier + 1 && refill_log[$] == p, $sformatf(
            "retransmission of process %0d refilled it", p));
    end

    // a refill waits for the last response of the spill of its own process
    victim = resident_q[0];
    spill_delay_next = 3000;
    j = make_job(small_cfg(32, 0), 0);
    post(j);
    while (!spilling[victim]) @(posedge clk);
    r = make_job(small_retx(victim), 0);
    post(r);
    jobs = '{r, j};
    burst_q.push_back(r);
    burst_q.push_back(j);
    wait_done(jobs, 200000);
    expect_loaded(r);
    expect_loaded(j);
    check(r.start_time > spill_end_time[victim], "refill after the last spill response");

    // the same with a write port that accepts a beat only now and then
    spill_ready_pct = 15;
    for (int p = 28; p < 32; p++) begin
      if (image_valid[p] && in_memory[p]) run_one(make_job(small_retx(p), 0));
    end
    spill_ready_pct = 80;
    check_lru = 0;
    release_all();
  endtask

  task automatic test_spill_errors();
    int p;
    int row_words;
    int waits_before;
    int corr_before;
    int uncorr_before;
    hk_job_cfg c;
    longint found;
    rx_job j;
    rx_job jobs[$];
    test_name = "spill_errors";
    knobs(0, 100, 100);
    release_all();
    for (int q = 33; q < 37; q++) run_one(make_job(small_cfg(q, 1), 0));

    // a refill that fails after the burst bound ends the job with AXI_ERR and leaves no image
    p = resident_q[0];
    new_process(37);
    refill_fail_next = 1;
    j = make_job(small_retx(p), 0);
    run_one_killed(j);
    check(j.killed && j.bound && j.status == int'(ST_AXI_ERR), $sformatf(
          "failed refill at bind (status %0d)", j.status));
    check(!image_valid[p], "a failed refill of a bound job leaves no image");
    run_one(make_job(small_retx(p), 0));

    // a failed prefetch refill ends the posted job, and the image stays in memory
    p = resident_q[0];
    new_process(38);
    release_image(resident_q[0]);
    refill_fail_next = 1;
    j = make_job(small_retx(p), 0);
    post(j);
    jobs = '{j};
    wait_done(jobs, 20000);
    check(j.killed && !j.bound && j.refilled && j.status == int'(ST_AXI_ERR), $sformatf(
          "failed prefetch refill (status %0d)", j.status));
    check(in_memory[p] && image_valid[p], "the image of a job that never bound stays spilled");
    refill_again(p);

    // one flipped bit in a spilled word is corrected once and counted
    p = resident_q[0];
    flip_proc = p;
    flip_word($urandom_range(first_of[p].ncb() / 8 - 1), 1);
    new_process(39);
    corr_before = corr_pulses;
    j = make_job(small_retx(p), 0);
    run_one(j);
    check(j.ecc_corr == 1 && corr_pulses == corr_before + 1, $sformatf(
          "single-bit error in a refilled word: %0d job events, %0d counts",
          j.ecc_corr,
          corr_pulses - corr_before
          ));

    // two flipped bits end the job with ECC_ERR soon after the word is read
    p = resident_q[0];
    flip_proc = p;
    flip_word($urandom_range(first_of[p].ncb() / 8 - 1), 2);
    new_process(40);
    uncorr_before = uncorr_pulses;
    j = make_job(small_retx(p), 0);
    found = -1;
    fork
      begin
        do @(posedge clk); while (!(u_softbuf.cmb_uncorr || u_softbuf.ld_uncorr));
        found = cycle;
      end
    join_none
    run_one_killed(j);
    check(j.killed && j.status == int'(ST_ECC_ERR), $sformatf(
          "double-bit error in a refilled word (status %0d)", j.status));
    check(uncorr_pulses > uncorr_before, "double-bit error counted");
    check(found >= 0 && j.kill_time - found < 2000, $sformatf(
          "error reported %0d cycles after the read", j.kill_time - found));
    run_one(make_job(small_retx(p), 0));

    // The load pass reads a single-bit word and then a double-bit word in the next column. The
    // scrub write of the first takes the bank port as the second returns its error, so the read
    // that follows waits then. The transmission starts in stream 1 and never reaches stream 0.
    p = resident_q[0];
    row_words = first_of[p].rows() / 8;
    flip_proc = p;
    flip_word(2 * row_words, 1);
    flip_word(3 * row_words, 2);
    new_process(42);
    corr_before = corr_pulses;
    uncorr_before = uncorr_pulses;
    waits_before = load_error_waits;
    c = retx_cfg(first_of[p], 0, 40 * first_of[p].rows(), 0);
    c.e = 2 * (c.k / 4 + 1);
    j = make_job(c, 0);
    run_one_killed(j);
    check(j.killed && j.status == int'(ST_ECC_ERR), $sformatf(
          "double-bit word after a single-bit word in the load pass (status %0d)", j.status));
    check(uncorr_pulses > uncorr_before, "double-bit error of the load pass counted");
    check(j.ecc_corr == 1 && corr_pulses == corr_before + 1, $sformatf(
          "single-bit word before it: %0d job events, %0d counts",
          j.ecc_corr,
          corr_pulses - corr_before
          ));
    check(load_error_waits > waits_before, "a read waited when the double-bit word returned");
    run_one(make_job(small_retx(p), 0));

    // a failed spill loses the image, and the next retransmission ends with BUF_LOST
    p = resident_q[0];
    spill_fail_next = 1;
    new_process(41);
    check(lost[p], "failed spill marks the process lost");
    j = make_job(small_retx(p), 0);
    run_one_killed(j);
    check(j.killed && j.status == int'(ST_BUF_LOST), $sformatf(
          "retransmission of a lost image (status %0d)", j.status));
    run_one(make_job(small_retx(p), 0));
    release_all();
  endtask

  // A retransmission is posted while its image is spilled, so its prefetch refill is ordered in
  // the cycle after the post, and the job is killed in one cycle of a window around that order,
  // one run per cycle. The job ends here as soon as no unit holds it, with no delay at all, so
  // the soft buffer must hold it from the order until the read has ended.
  task automatic test_refill_kill();
    localparam int WINDOW = 40;
    int p;
    int before_order;
    int reads_open;
    int after[int];
    longint posted_at;
    longint order_at;
    rx_job j;
    rx_job jobs[$];
    test_name = "refill_kill";
    knobs(0, 100, 100);
    release_all();
    for (int q = 33; q < 37; q++) run_one(make_job(small_cfg(q, 1), 0));
    p = resident_q[0];
    new_process(37);
    release_image(resident_q[0]);
    check(in_memory[p], $sformatf("process %0d spilled", p));
    before_order = 0;
    reads_open = 0;

    for (int t = 0; t <= WINDOW; t++) begin
      j = make_job(small_retx(p), 0);
      j.handle = free_handle();
      by_handle[j.handle] = j;
      spill_addr_of[p] = j.cfg.spill_addr;
      order_at = fill_start_time;

      // kill in cycle posted_at + t, the post handshake being at the end of cycle posted_at
      @(negedge clk);
      fork
        begin
          repeat (t) @(negedge clk);
          kill_job(j);
          if (refill_open(j.handle)) reads_open++;
        end
      join_none
      @(negedge clk);
      posted_at = cycle;
      post_bus.valid = 1'b1;
      post_bus.handle = handle_t'(j.handle);
      post_bus.proc = proc_t'(p);
      post_bus.new_data = 1'b0;
      @(posedge clk);
      check(post_bus.ready, "the post is taken at once");
      @(negedge clk);
      post_bus.valid = 1'b0;

      jobs = '{j};
      wait_done(jobs, 5000);
      check(j.killed && j.finished && !j.bound, $sformatf("kill %0d cycles after the post", t));
      check(in_memory[p], $sformatf("image of process %0d left in memory by the kill", p));
      if (fill_start_time == order_at || fill_start_time < posted_at) begin
        check(!j.refilled && !j.sb_released, $sformatf(
              "kill %0d cycles after the post, no refill ordered, no hold", t));
        before_order++;
      end else begin
        check(j.sb_released, $sformatf(
              "kill %0d cycles after the refill order, released by the soft buffer",
              j.kill_time - fill_start_time));
        after[int'(j.kill_time - fill_start_time)] = 1;
      end
    end

    // every cycle from the one after the order is met, some with reads open
    $display("refill_kill: %0d runs before the order, %0d after it, %0d with reads open",
             before_order, after.size(), reads_open);
    check(before_order != 0 && reads_open != 0, "kills before the order and with reads open");
    for (int d = 1; d <= WINDOW - 2; d++) begin
      check(after.exists(d), $sformatf("kill %0d cycles after the refill order", d));
    end
    refill_again(p);
    release_all();
  endtask

  // With every slot holding an image, a post spills one and prefetches nothing. The burst starts
  // once that spill has ended, so that the bind finds the slot free and writes the job's handle
  // over that of the slot's last job. The job is killed in the cycle of that write.
  task automatic kill_in_spilled_slot(bit retx);
    int earlier;
    longint limit;
    rx_job j;
    rx_job jobs[$];
    for (int p = 50; p < 54; p++) run_one(make_job(small_cfg(p, 0), 0));
    new_process(54);
    check(in_memory[50], "process 50 spilled");
    j = make_job(retx ? small_retx(50) : small_cfg(55, 0), 0);
    earlier = spill_log.size();
    post(j);
    limit = cycle + 100000;
    while ((spill_log.size() == earlier || spilling[spill_log[$]]) && cycle < limit) @(posedge clk);
    check(spill_log.size() > earlier, "the post spilled an image");
    kill_at_slot_write(j, retx ? AT_BIND_FILL : AT_BIND);
    jobs = '{j};
    burst_q.push_back(j);
    wait_done(jobs, 200000);
    check(j.killed && j.finished, retx ? "kill at the bind that orders the refill" :
                                         "kill at the bind into a spilled slot");
    release_all();
  endtask

  // A job is killed in the cycle in which the soft buffer writes its handle into a slot: a
  // prefetch, a bind into the prefetched slot, a bind into a slot that held another job, and a
  // bind that orders a refill.
  task automatic test_slot_kill();
    int at_prefetch;
    int at_bind;
    int at_bind_fill;
    longint limit;
    rx_job j;
    rx_job jobs[$];
    test_name = "slot_kill";
    knobs(0, 100, 100);
    release_all();
    at_prefetch  = reach[REACH_KILL_AT_PREFETCH];
    at_bind      = reach[REACH_KILL_AT_BIND];
    at_bind_fill = reach[REACH_KILL_AT_BIND_FILL];

    // The burst is sent once the kill has come, because a prefetch is decided two cycles after
    // its post and a bind that arrives first takes the slot instead.
    j = make_job(small_cfg(48, 0), 0);
    kill_at_slot_write(j, AT_PREFETCH);
    post(j);
    limit = cycle + 1000;
    while (!j.killed && cycle < limit) @(posedge clk);
    check(j.killed, "the prefetch is ordered");
    burst_q.push_back(j);
    jobs = '{j};
    wait_done(jobs, 200000);
    check(j.killed && j.finished && !j.bound, "kill at the prefetch");
    release_all();

    j = make_job(small_cfg(49, 0), 0);
    kill_at_slot_write(j, AT_BIND);
    run_one_killed(j);
    check(j.killed && j.finished, "kill at the bind into the prefetched slot");
    release_all();

    // a new job may draw the handle that the slot held before, which is no change, so that case
    // is tried again
    for (int attempt = 0; attempt < 3 && reach[REACH_KILL_AT_BIND] == at_bind; attempt++) begin
      kill_in_spilled_slot(0);
    end
    kill_in_spilled_slot(1);

    check(reach[REACH_KILL_AT_PREFETCH] > at_prefetch, "a kill in the cycle of a prefetch");
    check(reach[REACH_KILL_AT_BIND] > at_bind, "a kill in the cycle of a bind into another slot");
    check(reach[REACH_KILL_AT_BIND_FILL] > at_bind_fill, "a kill in the cycle of a refill bind");
  endtask

  // A burst is killed while the rate matcher waits for the job's context, and the kill is
  // lifted as soon as no unit holds the job, which may be before the context arrives. The job
  // that follows must still be combined and loaded.
  task automatic test_ctx_kill();
    localparam int WINDOW = 40;
    int delay_max;
    int at_ctx_kill;
    rx_job j;
    rx_job next;
    rx_job jobs[$];
    test_name = "ctx_kill";
    knobs(0, 100, 100);
    release_all();
    delay_max = ctx_delay_max;
    ctx_delay_max = 24;
    at_ctx_kill = ctx_kills;
    for (int t = 0; t <= WINDOW; t++) begin
      j = make_job(small_cfg(56, 0), 0);
      j.kill_after_bind = t;
      jobs = '{j};
      run_jobs(jobs, 20000);
      check(j.finished, $sformatf("kill %0d cycles after the bind request", t));
      next = make_job(small_cfg(57, 0), 0);
      jobs = '{next};
      run_jobs(jobs, 20000);
      expect_loaded(next);
      release_all();
    end
    ctx_delay_max = delay_max;
    check(ctx_kills > at_ctx_kill, "a kill while the rate matcher waits for a context");
  endtask

  // request acceptance, refill beat gaps and refill read latency of the memory
  task automatic memory_pace(int ready_pct, int gap_pct, int latency_max);
    dma_ready_pct = ready_pct;
    refill_gap_pct = gap_pct;
    refill_latency_max = latency_max;
  endtask

  // A maximum image is spilled and refilled with a memory that takes every beat at once and
  // answers a read in the next cycle. Both run at one word per cycle, with 32 cycles allowed
  // for the pipeline and the read status.
  task automatic test_spill_time();
    hk_job_cfg c;
    rx_job r;
    int p;
    int words;
    longint spill_cycles;
    longint refill_cycles;
    test_name = "spill_time";
    knobs(0, 100, 100);
    release_all();
    memory_pace(100, 0, 1);
    spill_ready_pct = 100;

    p = 42;
    c = make_cfg(KMAX, 8, 0, 3, 1, 0, 0, 0, p, 1);
    c.e = c.qm() * (c.stream_len() / c.qm());
    first_of[p] = c;
    words = c.ncb() / 8;
    check(c.ncb() == ncb_max(KMAX), $sformatf("K = %0d gives Ncb %0d", KMAX, c.ncb()));
    run_one(make_job(c, 0));
    for (int q = 43; q < 46; q++) run_one(make_job(small_cfg(q, 1), 0));
    new_process(46);
    check(spill_log[$] == p, $sformatf("process %0d spilled, expected %0d", spill_log[$], p));
    spill_cycles = spill_last_time - spill_start_time + 1;

    r = make_job(small_retx(p), 0);
    run_one(r);
    check(r.refilled, $sformatf("retransmission of process %0d refilled it", p));
    refill_cycles = fill_done_time - fill_start_time + 1;
    $display("spill_time: %0d words in %0d beats, spill %0d cycles, refill %0d cycles", words,
             image_beats(words), spill_cycles, refill_cycles);
    check(spill_cycles <= longint'(words + 32), $sformatf(
          "spill of %0d words took %0d cycles", words, spill_cycles));
    check(refill_cycles <= longint'(words + 32), $sformatf(
          "refill of %0d words took %0d cycles", words, refill_cycles));

    memory_pace(60, 20, 30);
    spill_ready_pct = 80;
    release_all();
  endtask

  // a process whose prefetch failed refills at its next retransmission
  task automatic refill_again(int p);
    int earlier;
    earlier = refill_log.size();
    run_one(make_job(small_retx(p), 0));
    check(refill_log.size() == earlier + 1, $sformatf("process %0d refilled again", p));
  endtask

  // more processes than slots, so images move out and back while jobs overlap
  task automatic test_spill_random(int batches);
    test_name  = "spill_random";
    odd_images = 1;
    for (int b = 0; b < batches; b++) begin
      rx_job jobs[$];
      int procs[$];
      int count;
      count = rand_range(1, 3);
      procs = '{52, 53, 54, 55, 56, 57, 58, 59};
      procs.shuffle();
      for (int i = 0; i < count; i++) begin
        hk_job_cfg c;
        rx_job j;
        int q;
        q = procs[i];
        if (first_of.exists(q) && image_known[q] && chance(70)) c = small_retx(q);
        else c = small_cfg(q, $urandom_range(2));
        j = make_job(c, chance(10) ? 3 : 0);
        plan_kill(j, 6, 5, 40);
        jobs.push_back(j);
      end
      spill_ready_pct = rand_range(20, 100);
      knobs(chance(50) ? 0 : rand_range(1, 30), rand_range(20, 100), rand_range(30, 100));
      run_shuffled(jobs);
    end
    spill_ready_pct = 80;
    knobs(0, 100, 100);
    release_all();
    odd_images = 0;
  endtask

  // cases the tests are meant to reach, counted from inside the units
  typedef enum int {
    REACH_PREFETCH,
    REACH_PREFETCH_EVICT,
    REACH_TAKEOVER,
    REACH_BIND_EVICT,
    REACH_BIND_WAIT,
    REACH_PREP_KILLED,
    REACH_PORT_STALL,
    REACH_CMB_CORR,
    REACH_LD_CORR,
    REACH_LD_UNCORR,
    REACH_CMB_UNCORR,
    REACH_TWO_WORDS,
    REACH_SPLIT_BEAT,
    REACH_COLUMN_JUMP,
    REACH_LOAD_HALT,
    REACH_OFFER_KILLED,
    REACH_QUEUE_KILLED,
    REACH_LOAD_DRAIN,
    REACH_WORD_STALL,
    REACH_SPILL,
    REACH_SPILL_STALL,
    REACH_REFILL_PREFETCH,
    REACH_REFILL_BIND,
    REACH_REFILL_WAIT,
    REACH_ODD_SPILL,
    REACH_KILL_AT_PREFETCH,
    REACH_KILL_AT_BIND,
    REACH_KILL_AT_BIND_FILL,
    REACH_BIND_DROP,
    REACH_COUNT
  } reach_e;

  int reach[REACH_COUNT];

  // cycles in which the rate matcher waits for the context of a killed job, for ctx_kill alone
  int ctx_kills;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_softbuf.u_ctrl.op_post && u_softbuf.u_ctrl.post_found) reach[REACH_PREFETCH]++;
      if (u_softbuf.u_ctrl.op_post && u_softbuf.u_ctrl.post_spill) reach[REACH_PREFETCH_EVICT]++;
      if (u_softbuf.u_ctrl.op_bind && u_softbuf.u_ctrl.is_prep[u_softbuf.u_ctrl.bind_slot]
          && !u_softbuf.u_ctrl.prep_hit[u_softbuf.u_ctrl.bind_slot])
        reach[REACH_TAKEOVER]++;
      if (u_softbuf.u_ctrl.op_spill) reach[REACH_BIND_EVICT]++;
      if (u_softbuf.u_ctrl.bind_busy_q && !u_softbuf.u_ctrl.u_bind.bind_found) reach[REACH_BIND_WAIT]++;
      if (|u_softbuf.u_ctrl.prep_killed) reach[REACH_PREP_KILLED]++;
      if (cmb_bus.valid && !cmb_bus.ready) reach[REACH_PORT_STALL]++;
      if (u_softbuf.cmb_corr) reach[REACH_CMB_CORR]++;
      if (u_softbuf.ld_corr) reach[REACH_LD_CORR]++;
      if (u_softbuf.ld_uncorr) reach[REACH_LD_UNCORR]++;
      if (u_softbuf.cmb_uncorr) reach[REACH_CMB_UNCORR]++;
      if (u_ratematch.u_cmb.u_walk.emit_count == 2'd2) reach[REACH_TWO_WORDS]++;
      if (u_ratematch.u_cmb.u_walk.taken != '0 && !u_ratematch.u_cmb.u_walk.beat_ready)
        reach[REACH_SPLIT_BEAT]++;
      if (u_ratematch.u_cmb.u_walk.crossing && u_ratematch.u_cmb.u_walk.nxt_stream_q
          != u_ratematch.u_cmb.u_cols.next_stream)
        reach[REACH_COLUMN_JUMP]++;
      if (u_ratematch.u_load.state_q == 3'd3) reach[REACH_LOAD_HALT]++;
      if (u_ratematch.u_load.state_q == 3'd1 && u_ratematch.u_load.killed)
        reach[REACH_OFFER_KILLED]++;
      if (|(u_ratematch.leaving & ~(u_ratematch.pick ? (4'b1 << u_ratematch.pick_slot) : 4'b0)))
        reach[REACH_QUEUE_KILLED]++;
      if (u_ratematch.u_load.state_q == 3'd4) reach[REACH_LOAD_DRAIN]++;
      if (load_bus.word_valid && !load_bus.word_ready) reach[REACH_WORD_STALL]++;
      if (u_softbuf.spill_start) reach[REACH_SPILL]++;
      if (spill_bus.data_valid && !spill_bus.data_ready) reach[REACH_SPILL_STALL]++;
      if (u_softbuf.u_ctrl.op_post && u_softbuf.u_ctrl.post_refill) reach[REACH_REFILL_PREFETCH]++;
      if (u_softbuf.u_ctrl.op_bind_fill) reach[REACH_REFILL_BIND]++;
      if (u_softbuf.u_ctrl.bind_busy_q && u_softbuf.u_ctrl.u_bind.bind_hold
          && u_softbuf.u_ctrl.table_rd_state[0] == hk_softbuf_pkg::PROC_SPILLING)
        reach[REACH_REFILL_WAIT]++;
      if (u_softbuf.spill_start && u_softbuf.spill_words[0]) reach[REACH_ODD_SPILL]++;
      if (u_softbuf.u_ctrl.op_post && u_softbuf.u_ctrl.post_found
          && kill_vec[u_softbuf.u_ctrl.post_handle_q])
        reach[REACH_KILL_AT_PREFETCH]++;
      if (u_softbuf.u_ctrl.op_bind && !u_softbuf.u_ctrl.bind_lost
          && kill_vec[u_softbuf.u_ctrl.bind_handle_q] && u_softbuf.u_ctrl.bind_handle_q
          != u_softbuf.u_ctrl.slot_handle_q[u_softbuf.u_ctrl.bind_slot])
        reach[REACH_KILL_AT_BIND]++;
      if (u_softbuf.u_ctrl.op_bind_fill && kill_vec[u_softbuf.u_ctrl.bind_handle_q])
        reach[REACH_KILL_AT_BIND_FILL]++;
      if (bind_bus.ack_valid && bind_bus.ack_dropped) reach[REACH_BIND_DROP]++;
      if (u_ratematch.u_cmb.state_q == 3'd2 && u_ratematch.u_cmb.killed) ctx_kills++;
    end
  end

  function automatic void report_reach(bit required);
    for (int r = 0; r < REACH_COUNT; r++) begin
      reach_e kind;
      kind = reach_e'(r);
      $display("reached %-22s %0d", kind.name(), reach[r]);
      if (required) check(reach[r] != 0, $sformatf("case %s never reached", kind.name()));
    end
  endfunction

  // several jobs in flight, posted and bound in random orders, one job per process at a time
  task automatic test_concurrent(int batches);
    hk_job_cfg first[4];
    test_name = "concurrent";
    for (int b = 0; b < batches; b++) begin
      rx_job jobs[$];
      int procs[$];
      int count;
      count = rand_range(2, 4);
      procs = '{0, 1, 2, 3};
      procs.shuffle();
      for (int i = 0; i < count; i++) begin
        hk_job_cfg c;
        rx_job j;
        int p;
        p = procs[i];
        if (first[p] != null && image_known[p] && chance(50)) begin
          c = random_retx(first[p], 2);
        end else begin
          c = random_cfg(p, 1);
          if (c.k > 2048) begin
            c.k = 8 * rand_range(8, 256);
            c.p = 1;
            c.l = c.k;
            c.filler = 0;
            random_e_k0(c, 2);
          end
          first[p] = c;
        end
        j = make_job(c, chance(10) ? 3 : 0);
        plan_kill(j, 10, 8, 60);
        jobs.push_back(j);
      end
      knobs(chance(50) ? 0 : rand_range(1, 30), rand_range(10, 100), rand_range(20, 100));
      run_shuffled(jobs);
    end
    knobs(0, 100, 100);
    release_all();
  endtask

  // main

  initial begin
    string tests;
    int random_count;
    errors = 0;
    checks = 0;
    cycle = 0;
    rst_n = 1'b0;
    kill_vec = '0;
    release_valid = 1'b0;
    release_proc = '0;
    post_bus.valid = 1'b0;
    csr_bus.ecc_inject_mem = ECC_MEM_EXT_A;
    csr_bus.ecc_inject_double = 1'b0;
    csr_bus.ecc_inject_arm = 1'b0;
    csr_bus.ecc_inject_write = 1'b0;
    ctx_delay_max = 6;
    spill_ready_pct = 80;
    memory_pace(60, 20, 30);
    flip_proc = -1;
    knobs(0, 100, 100);
    for (int p = 0; p < NUM_PROC; p++) begin
      image_valid[p] = 0;
      image_known[p] = 1;
    end
    if (!$value$plusargs("tests=%s", tests)) tests = "all";
    void'($value$plusargs("error_limit=%d", error_limit));
    if (!$value$plusargs("random=%d", random_count)) random_count = 30;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    if (tests == "all" || tests == "throughput") test_throughput();
    if (tests == "all" || tests == "retx") test_retx();
    if (tests == "all" || tests == "short") test_short();
    if (tests == "all" || tests == "db_tail") test_db_tail();
    if (tests == "all" || tests == "wrap") test_wrap();
    if (tests == "all" || tests == "saturate") test_saturate();
    knobs(20, 60, 70);
    if ($test$plusargs("calm")) knobs(0, 100, 100);
    void'($value$plusargs("gap=%d", gap_pct));
    void'($value$plusargs("start=%d", start_pct));
    void'($value$plusargs("word=%d", word_pct));
    if (tests == "all" || tests == "modulations") test_modulations();
    if (tests == "all" || tests == "reverse_bind") test_reverse_bind();
    if (tests == "all" || tests == "kill") test_kill();
    if (tests == "all" || tests == "ecc") test_ecc();
    if (tests == "all" || tests == "ecc_kill") test_ecc_kill();
    if (tests == "all" || tests == "release") test_release();
    if (tests == "all" || tests == "reset") test_reset();
    if (tests == "all" || tests == "random") test_random(random_count);
    if (tests == "all" || tests == "concurrent") test_concurrent(random_count / 2);
    if (tests == "all" || tests == "spill") test_spill();
    if (tests == "all" || tests == "spill_errors") test_spill_errors();
    if (tests == "all" || tests == "refill_kill") test_refill_kill();
    if (tests == "all" || tests == "slot_kill") test_slot_kill();
    if (tests == "ctx_kill") test_ctx_kill();
    if (tests == "all" || tests == "ctx_lift") test_ctx_lift();
    if (tests == "all" || tests == "spill_random") test_spill_random(random_count);
    if (tests == "all" || tests == "spill_time") test_spill_time();
    settle();
    report_reach(tests == "all");

    $display("hk_rx_tb LLR_W %0d KMAX %0d: %0d jobs, %0d checks, %0d errors", LLR_W, KMAX,
             job_count, checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "hk_rx_tb FAILED");
    $display("hk_rx_tb PASSED");
    $finish;
  end

  // watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 20_000_000;
    wait (cycle > limit);
    $fatal(1, "hk_rx_tb: watchdog at %0d cycles", cycle);
  end

endmodule
