// spill area of one process, as seen on the bus
class hk_spill_area;

  int proc;
  longint unsigned base;
  longint unsigned size;
  longint unsigned image_bytes;

  int writes;
  int writes_open;
  int write_errors;
  int reads;
  int read_errors;
  bit silent;
  longint unsigned first_write_cycle;
  longint unsigned last_write_cycle;
  longint unsigned last_response_cycle;
  longint unsigned first_read_cycle;
  longint unsigned response_before_read;
  longint unsigned first_read_error_cycle;
  longint unsigned last_read_beat_cycle;
  longint unsigned last_read_cycle;
  int reads_ended;

  longint unsigned beats_written[$];
  longint unsigned beat_read_cycle[longint unsigned];

  // beats written since the last reset
  bit written[longint unsigned];
  int beats_since_reset;

  function new(int proc, longint unsigned base, longint unsigned size);
    this.proc = proc;
    this.base = base;
    this.size = size;
  endfunction

  function bit holds(longint unsigned addr);
    return addr >= base && addr < base + size;
  endfunction

  // the range of the image, or the whole area while its size is unknown
  function bit in_image(longint unsigned addr, int beats);
    longint unsigned limit;
    limit = image_bytes != 0 ? image_bytes : size;
    return addr >= base && addr + longint'(16 * beats) <= base + limit;
  endfunction

  // Every complete spill writes each beat of the image once.
  function void check_whole();
    int image_beats;
    int missing;
    if (image_bytes == 0 || silent || write_errors != 0 || beats_since_reset == 0) return;
    image_beats = int'(image_bytes / 16);
    missing = 0;
    for (int beat = 0; beat < image_beats; beat++) begin
      if (!written.exists(base + longint'(16 * beat))) missing++;
    end
    hk_tb_log::check(missing == 0 && beats_since_reset % image_beats == 0, $sformatf(
                     "process %0d: %0d beats spilled since reset, %0d of the %0d image beats never",
                     proc,
                     beats_since_reset,
                     missing,
                     image_beats
                     ));
  endfunction

  // every write issued so far has answered without error
  function bit spilled();
    return writes > 0 && writes_open == 0 && write_errors == 0;
  endfunction

endclass

class hk_spill_write;
  hk_spill_area area;
  longint unsigned addr;
  int beats;
  int sent;
endclass

// Follows every transfer to the spill areas. A read of an area while a write
// to it is open would refill an image that is still being written.
class hk_spill_watch;

  virtual hk_axi_bus_if vif;
  hk_spill_area areas[NUM_PROC];
  bit may_spill[NUM_PROC];

  // spill transfers open in the first cycle of the last reset
  int resets;
  int writes_open_at_reset;
  int reads_open_at_reset;
  int reads_in_data_at_reset;

  local hk_spill_area write_area[int];
  local hk_spill_area read_area[int];
  local longint unsigned read_next[int];
  local int read_beats[int];
  local int read_length[int];
  local hk_spill_write owed[$];

  function new(virtual hk_axi_bus_if vif, int kmax, int llr_w);
    longint unsigned size;
    this.vif = vif;
    size = hk_softbuf_model::spill_max(kmax, llr_w);
    foreach (areas[proc]) begin
      areas[proc] =
          new(proc, hk_tb_env::SPILL_AREA + hk_tb_env::SPILL_STRIDE * longint'(proc), size);
      may_spill[proc] = 1'b0;
    end
  endfunction

  function hk_spill_area find(longint unsigned addr);
    longint unsigned index;
    if (addr < hk_tb_env::SPILL_AREA) return null;
    index = (addr - hk_tb_env::SPILL_AREA) / hk_tb_env::SPILL_STRIDE;
    if (index >= NUM_PROC) return null;
    return areas[index];
  endfunction

  // writes to memory that never answers are left to time out
  function int writes_open();
    int open;
    open = 0;
    foreach (areas[proc]) if (!areas[proc].silent) open += areas[proc].writes_open;
    return open;
  endfunction

  function bit timed_out(int limit);
    foreach (areas[proc]) begin
      if (areas[proc].silent && areas[proc].writes > 0 &&
          hk_tb_log::cycle <= areas[proc].last_write_cycle + longint'(limit))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function int areas_written();
    int count;
    count = 0;
    foreach (areas[proc]) if (areas[proc].writes > 0) count++;
    return count;
  endfunction

  function int areas_read();
    int count;
    count = 0;
    foreach (areas[proc]) if (areas[proc].reads > 0) count++;
    return count;
  endfunction

  // completed spills of the processes given, earliest first
  function void spilled(int procs[$], output int found[$]);
    int order[$];
    found = {};
    foreach (procs[n]) if (areas[procs[n]].spilled()) order.push_back(procs[n]);
    order.sort(proc) with (areas[proc].first_write_cycle);
    found = order;
  endfunction

  // reads of one area that have delivered some beats and owe at least remaining more
  function int reads_in_data(hk_spill_area area, int remaining = 1);
    int count;
    count = 0;
    foreach (read_area[id]) begin
      if (read_area[id] == area && read_beats[id] > 0 &&
          read_length[id] - read_beats[id] >= remaining)
        count++;
    end
    return count;
  endfunction

  // a read of the area presented on the bus and not yet accepted
  function bit read_presented(hk_spill_area area);
    return vif.arvalid && !vif.arready && find(longint'(vif.araddr)) == area;
  endfunction

  function int writes_open_total();
    int open;
    open = 0;
    foreach (areas[proc]) open += areas[proc].writes_open;
    return open;
  endfunction

  // Reset abandons every transfer and leaves no process with an image.
  function void clear();
    write_area.delete();
    read_area.delete();
    read_next.delete();
    read_beats.delete();
    read_length.delete();
    owed.delete();
    foreach (areas[proc]) begin
      areas[proc].writes_open = 0;
      areas[proc].written.delete();
      areas[proc].beats_since_reset = 0;
      may_spill[proc] = 1'b0;
    end
  endfunction

  local function void snapshot();
    resets++;
    writes_open_at_reset = writes_open_total();
    reads_open_at_reset = read_area.size();
    reads_in_data_at_reset = 0;
    foreach (areas[proc]) reads_in_data_at_reset += reads_in_data(areas[proc]);
  endfunction

  task run();
    bit in_reset;
    in_reset = 1'b1;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        if (!in_reset) snapshot();
        in_reset = 1'b1;
        clear();
      end else begin
        in_reset = 1'b0;
        sample ();
      end
    end
  endtask

  local function void sample ();
    if (vif.arvalid && vif.arready) address_read();
    if (vif.awvalid && vif.awready) address_write();
    if (vif.wvalid && vif.wready) data_write();
    if (vif.rvalid && vif.rready) data_read();
    if (vif.bvalid && vif.bready) response_write();
  endfunction

  local function void address_write();
    hk_spill_write write;
    write = new();
    write.addr = longint'(vif.awaddr);
    write.beats = int'(vif.awlen) + 1;
    write.area = find(write.addr);
    owed.push_back(write);
    if (write.area == null) return;

    if (!may_spill[write.area.proc]) begin
      hk_tb_log::error($sformatf(
                       "spill write to %h in the area of process %0d, which holds no image",
                       write.addr,
                       write.area.proc
                       ));
    end
    hk_tb_log::checks++;
    if (!write.area.in_image(write.addr, write.beats)) begin
      hk_tb_log::error($sformatf(
                       "spill write to %h, %0d beats, outside the %0d-byte image of process %0d",
                       write.addr,
                       write.beats,
                       write.area.image_bytes,
                       write.area.proc
                       ));
    end
    if (write.area.writes == 0) write.area.first_write_cycle = hk_tb_log::cycle;
    write.area.last_write_cycle = hk_tb_log::cycle;
    write.area.writes++;
    write.area.writes_open++;
    write_area[int'(vif.awid)] = write.area;
  endfunction

  local function void data_write();
    hk_spill_write   write;
    longint unsigned beat_addr;
    if (owed.size() == 0) return;
    write = owed[0];
    beat_addr = write.addr + longint'(16 * write.sent);
    if (write.area != null) begin
      if (vif.wstrb != '1) begin
        hk_tb_log::error($sformatf(
                         "spill write beat %h of process %0d with strobes %h",
                         beat_addr,
                         write.area.proc,
                         vif.wstrb
                         ));
      end
      write.area.beats_written.push_back(beat_addr);
      write.area.written[beat_addr] = 1'b1;
      write.area.beats_since_reset++;
    end
    write.sent++;
    if (write.sent == write.beats) void'(owed.pop_front());
  endfunction

  local function void response_write();
    hk_spill_area area;
    int id;
    id = int'(vif.bid);
    if (!write_area.exists(id)) return;
    area = write_area[id];
    write_area.delete(id);
    area.writes_open--;
    area.last_response_cycle = hk_tb_log::cycle;
    if (vif.bresp != RESP_OKAY) area.write_errors++;
  endfunction

  local function void address_read();
    hk_spill_area area;
    longint unsigned addr;
    addr = longint'(vif.araddr);
    area = find(addr);
    if (area == null) return;

    if (!area.in_image(addr, int'(vif.arlen) + 1)) begin
      hk_tb_log::error($sformatf(
                       "refill read of %h, %0d beats, outside the %0d-byte image of process %0d",
                       addr,
                       int'(vif.arlen) + 1,
                       area.image_bytes,
                       area.proc
                       ));
    end
    if (area.reads == 0) begin
      area.first_read_cycle = hk_tb_log::cycle;
      area.response_before_read = area.last_response_cycle;
    end
    area.reads++;
    area.last_read_cycle = hk_tb_log::cycle;
    hk_tb_log::checks++;
    if (area.writes_open > 0) begin
      hk_tb_log::error($sformatf(
                       "read of %h in the spill area of process %0d while %0d of its spill writes are open",
                       addr,
                       area.proc,
                       area.writes_open
                       ));
    end
    for (int beat = 0; beat <= int'(vif.arlen); beat++) begin
      longint unsigned beat_addr;
      beat_addr = addr + longint'(16 * beat);
      if (!area.written.exists(beat_addr)) begin
        hk_tb_log::error($sformatf(
                         "refill read of %h in the spill area of process %0d, which no spill wrote since reset",
                         beat_addr,
                         area.proc
                         ));
        break;
      end
    end
    read_area[int'(vif.arid)]   = area;
    read_next[int'(vif.arid)]   = addr;
    read_beats[int'(vif.arid)]  = 0;
    read_length[int'(vif.arid)] = int'(vif.arlen) + 1;
  endfunction

  local function void data_read();
    hk_spill_area area;
    longint unsigned addr;
    int id;
    id = int'(vif.rid);
    if (!read_area.exists(id)) return;
    area = read_area[id];
    addr = read_next[id];
    if (!area.beat_read_cycle.exists(addr)) area.beat_read_cycle[addr] = hk_tb_log::cycle;
    area.last_read_beat_cycle = hk_tb_log::cycle;
    if (vif.rresp != RESP_OKAY) begin
      if (area.read_errors == 0) area.first_read_error_cycle = hk_tb_log::cycle;
      area.read_errors++;
    end
    read_next[id] = addr + 16;
    read_beats[id]++;
    if (vif.rlast) begin
      area.reads_ended++;
      read_area.delete(id);
      read_next.delete(id);
      read_beats.delete(id);
      read_length.delete(id);
    end
  endfunction

endclass

// one codeword of a combining process, kept for its retransmissions
class hk_codeword;
  hk_job_cfg cfg;
  bit payload[$];
endclass

class hk_spill_bench;

  hk_tb_env env;
  hk_spill_watch watch;
  bit need_idle = 1'b1;

  function new(hk_tb_env env);
    this.env = env;
    watch = new(env.bus, env.kmax, env.llr_w);
  endfunction

  task start();
    fork
      watch.run();
    join_none
  endtask

  function int pick_proc();
    int proc;
    do proc = int'($urandom_range(NUM_PROC - 1)); while (watch.may_spill[proc]);
    watch.may_spill[proc] = 1'b1;
    return proc;
  endfunction

  function hk_codeword codeword(hk_job_cfg cfg);
    hk_codeword word;
    word = new();
    env.place(cfg);
    cfg.proc = pick_proc();
    cfg.spill_addr = longint'(watch.areas[cfg.proc].base);
    watch.areas[cfg.proc].image_bytes = hk_softbuf_model::image_bytes(cfg.ncb(), env.llr_w);
    word.cfg = cfg;
    repeat (cfg.k - cfg.filler - cfg.crc_len()) word.payload.push_back(1'($urandom));
    return word;
  endfunction

  // the codeword sent with the rate matching of cfg
  function hk_tb_job transmission(hk_codeword word, hk_job_cfg cfg, real esn0_db);
    return env.decode_payload(cfg, word.payload, esn0_db);
  endfunction

  // New data that the model does not decode, so that its image stays with the
  // process. The noise is drawn again, 1 dB lower each time, until it fails.
  function hk_tb_job first_job(hk_codeword word, real esn0_db);
    hk_tb_job job;
    for (int attempt = 0; attempt < 8; attempt++) begin
      job = transmission(word, word.cfg, esn0_db - real'(attempt));
      if (!job.expected.crc_ok) return job;
      env.monitor.remove(job.window);
    end
    hk_tb_log::error($sformatf("process %0d: no first transmission fails its CRC", word.cfg.proc));
    return job;
  endfunction

  function void describe(hk_tb_job round[$]);
    foreach (round[n]) begin
      hk_tb_log::note($sformatf(
                      "process %0d %s K0 %0d E %0d: model gives %s",
                      round[n].cfg.proc,
                      round[n].cfg.new_data ? "new data" : "retransmission",
                      round[n].cfg.k0,
                      round[n].cfg.e,
                      round[n].expected.sprint()
                      ));
    end
  endfunction

  function hk_job_cfg retx_cfg(hk_codeword word, int k0, int e, int modulation = -1);
    hk_job_cfg cfg;
    cfg = word.cfg.copy();
    cfg.new_data = 0;
    cfg.tag = env.new_tag();
    cfg.data_addr = longint'(env.new_buffer((cfg.k - cfg.filler) / 8));
    cfg.k0 = k0;
    if (modulation >= 0 && modulation != cfg.modulation) begin
      cfg.modulation = modulation;
      hk_tb_env::gray_labels(cfg);
    end
    cfg.e = cfg.qm() * ((e + cfg.qm() - 1) / cfg.qm());
    return cfg;
  endfunction

  function hk_tb_job retransmission(hk_codeword word, int k0, int e, real esn0_db,
                                    int modulation = -1);
    return transmission(word, retx_cfg(word, k0, e, modulation), esn0_db);
  endfunction

  // The model decodes the job from another image, as a block that kept it would.
  function bit decodes_apart(hk_tb_job job, int image[$]);
    hk_job_model other;
    hk_cpl_rec   cpl;
    other = new(env.llr_w, env.kmax, env.num_map);
    other.image[job.cfg.proc] = image;
    other.image_held[job.cfg.proc] = 1'b1;
    void'(other.decode_job(job.cfg, job.burst.nv, job.burst.sym_i, job.burst.sym_q, 0, cpl));
    if (!cpl.same_as(job.expected) || other.out_bytes.size() != job.out_bytes.size()) return 1'b1;
    foreach (other.out_bytes[i]) if (other.out_bytes[i] != job.out_bytes[i]) return 1'b1;
    return 1'b0;
  endfunction

  // A retransmission whose record or block from the image given would differ
  // from the model's, drawn again with less energy until it does.
  function hk_tb_job unlike_image(hk_codeword word, int image[$], real esn0_db);
    hk_tb_job job;
    int saved[$];
    bit state[3];
    save(word.cfg.proc, saved, state);
    for (int attempt = 0; attempt < 8; attempt++) begin
      job = retransmission(word, int'($urandom_range(word.cfg.ncb() - 1)), 1800,
                           esn0_db - 0.5 * real'(attempt));
      if (decodes_apart(job, image)) return job;
      if (attempt == 7) break;
      env.monitor.remove(job.window);
      restore(word.cfg.proc, saved, state);
    end
    hk_tb_log::error(
        $sformatf("process %0d: no retransmission tells its old image from zeros", word.cfg.proc));
    return job;
  endfunction

  // model state of one process, to undo a prediction
  function void save(int proc, output int image[$], output bit state[3]);
    image = env.model.image[proc];
    state[0] = env.model.image_held[proc];
    state[1] = env.model.image_known[proc];
    state[2] = env.model.image_lost[proc];
  endfunction

  function void restore(int proc, int image[$], bit state[3]);
    env.model.image[proc] = image;
    env.model.image_held[proc] = state[0];
    env.model.image_known[proc] = state[1];
    env.model.image_lost[proc] = state[2];
  endfunction

  // No job in the block and nothing open on the bus. A write that never
  // answers holds its ID, so the block need not read as idle after one.
  task settle(int limit = 4000);
    bit [31:0] value;
    bit quiet;
    int waited;
    waited = 0;
    do begin
      env.wait_cycles(20);
      env.apb.read(REG_STATUS, value);
      waited += 20;
      quiet = (value[2] || !need_idle) && watch.writes_open() == 0 &&
          watch.timed_out(DMA_TIMEOUT_DEFAULT + 20);
    end while (!quiet && waited < limit);
    hk_tb_log::check(quiet, $sformatf("block not idle %0d cycles after its jobs ended", limit));
    if (quiet && need_idle) foreach (watch.areas[proc]) watch.areas[proc].check_whole();
  endtask

  // Sends the burst of a job whose refill may fail before the burst binds.
  // A job that has already ended is no longer posted, so its burst is dropped.
  task send_held(hk_tb_job job, int limit, output bit early);
    int waited;
    env.wait_fetched(job);
    waited = 0;
    while (!job.done && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
    early = job.done;
    if (early) begin
      hk_tb_log::note($sformatf("%s ended before its burst was sent", job.name()));
      env.send_stray(job.burst);
    end else begin
      env.source.push(job.burst);
    end
  endtask

  function int saturated(int proc, hk_job_cfg cfg, output int nonnull);
    int count;
    int llr_max;
    llr_max = (1 << (env.llr_w - 1)) - 1;
    count   = 0;
    nonnull = 0;
    for (int s = 0; s < 3; s++) begin
      for (int n = 0; n < cfg.stream_len(); n++) begin
        int value;
        if (cfg.is_null(s, n)) continue;
        nonnull++;
        value = env.model.image[proc][cfg.w_index(s, n)];
        if (value == llr_max || value == -llr_max) count++;
      end
    end
    return count;
  endfunction

endclass

// Bus and register port of one refill kill, sampled in one process so that
// the kill and the refill's read addresses are counted in the same cycles.
class hk_refill_watch;

  virtual hk_axi_bus_if bus;
  virtual hk_tb_apb_if apb;
  hk_spill_area area;
  longint unsigned desc_base;
  longint unsigned desc_end_addr;
  longint unsigned cq_base;
  longint unsigned cq_end_addr;
  int ctrl_addr;
  int dma_timeout;

  longint unsigned cycle;

  // one run, cycles counted here
  longint unsigned desc_end;
  longint unsigned first_ar;
  longint unsigned kill;
  // a killed job's unissued transfers are dropped within the release time of the specification
  localparam int RELEASE_LIMIT = 200;
  longint unsigned record_aw;
  longint unsigned ended_latest;
  int record_writes;
  int refill_issued;
  int refill_ended;
  int issued_after_kill;
  int presented_after_kill;

  local bit armed;
  local int desc_id;
  local bit desc_open;
  local bit ar_held;
  local bit aw_held;
  local longint unsigned issue_cycle[int];

  function new(virtual hk_axi_bus_if bus, virtual hk_tb_apb_if apb);
    this.bus = bus;
    this.apb = apb;
  endfunction

  function void arm(hk_spill_area area, hk_tb_ring ring, int timeout);
    this.area = area;
    desc_base = ring.base;
    desc_end_addr = ring.base + longint'(DESC_BYTES * ring.size);
    cq_base = ring.cq_base;
    cq_end_addr = ring.cq_base + longint'(CPL_BYTES * ring.cq_size);
    ctrl_addr = ring.reg_addr(RING_CTRL);
    dma_timeout = timeout;
    desc_end = 0;
    first_ar = 0;
    kill = 0;
    record_aw = 0;
    ended_latest = 0;
    record_writes = 0;
    refill_issued = 0;
    refill_ended = 0;
    issued_after_kill = 0;
    presented_after_kill = 0;
    desc_open = 1'b0;
    ar_held = 1'b0;
    aw_held = 1'b0;
    issue_cycle.delete();
    armed = 1'b1;
  endfunction

  function void disarm();
    armed = 1'b0;
  endfunction

  function bit refill_open();
    return issue_cycle.size() != 0;
  endfunction

  task run();
    forever begin
      @(posedge bus.clk);
      cycle++;
      if (armed && bus.rst_n) sample ();
    end
  endtask

  local function bit in_area(longint unsigned addr);
    return area != null && area.holds(addr);
  endfunction

  // a refill burst has ended with its last beat, or at its time limit
  local function longint unsigned ended(int id);
    return issue_cycle[id] + longint'(dma_timeout);
  endfunction

  local function void sample ();
    bit ar_refill;
    bit aw_record;

    // read addresses
    ar_refill = bus.arvalid && in_area(longint'(bus.araddr));
    if (ar_refill && !ar_held) begin
      if (first_ar == 0) first_ar = cycle;
      if (kill != 0) presented_after_kill++;
      if (kill != 0 && cycle > kill + RELEASE_LIMIT) begin
        hk_tb_log::error($sformatf("refill read of %h presented %0d cycles after the abort",
                                   longint'(bus.araddr), cycle - kill));
      end
      if (record_aw != 0) begin
        hk_tb_log::error(
            $sformatf(
            "refill read of %h presented after the record's write address", longint'(bus.araddr)));
      end
    end
    ar_held = ar_refill && !bus.arready;
    if (bus.arvalid && bus.arready) begin
      longint unsigned addr;
      addr = longint'(bus.araddr);
      if (in_area(addr)) begin
        issue_cycle[int'(bus.arid)] = cycle;
        refill_issued++;
        if (kill != 0) issued_after_kill++;
      end else if (addr >= desc_base && addr < desc_end_addr) begin
        desc_id   = int'(bus.arid);
        desc_open = 1'b1;
      end
    end

    // read data
    if (bus.rvalid && bus.rready && bus.rlast) begin
      int id;
      id = int'(bus.rid);
      if (desc_open && id == desc_id) begin
        desc_end  = cycle;
        desc_open = 1'b0;
      end
      if (issue_cycle.exists(id)) begin
        longint unsigned end_cycle;
        end_cycle = cycle < ended(id) ? cycle : ended(id);
        if (end_cycle > ended_latest) ended_latest = end_cycle;
        issue_cycle.delete(id);
        refill_ended++;
      end
    end

    // kill on the register port
    if (apb.psel && apb.penable && apb.pready && apb.pwrite && int'(apb.paddr) == ctrl_addr &&
        apb.pwdata[1] && kill == 0)
      kill = cycle;

    // The record's write address must follow the end of every refill burst
    // issued, which is its last beat or its time limit, whichever is first.
    aw_record = bus.awvalid && longint'(bus.awaddr) >= cq_base &&
        longint'(bus.awaddr) < cq_end_addr;
    if (aw_record && !aw_held) begin
      if (record_aw == 0) record_aw = cycle;
      foreach (issue_cycle[id]) begin
        if (cycle <= ended(id)) begin
          hk_tb_log::error($sformatf(
                           "record address in cycle %0d while refill read ID %0d, issued in cycle %0d, has neither ended nor reached its limit",
                           cycle,
                           id,
                           issue_cycle[id]
                           ));
        end
      end
      if (ended_latest != 0 && cycle <= ended_latest) begin
        hk_tb_log::error(
            $sformatf(
            "record address in cycle %0d, a refill read ended in cycle %0d", cycle, ended_latest));
      end
    end
    aw_held = aw_record && !bus.awready;
    if (aw_record && bus.awready) record_writes++;
  endfunction

endclass

// New data and retransmissions at other redundancy versions, combined into
// one process each: K = 1,024 over three versions, K = 64, a transmission
// that wraps the circular buffer, and saturating sums.
task hk_top_tests::retx_combining();
  hk_spill_bench bench;
  hk_codeword words[4];
  hk_tb_job round[$];
  hk_job_cfg cfg;
  int ncb[4];
  int held;
  int nonnull;
  int at_max;

  env.power_up();
  bench = new(env);
  bench.start();
  env.source.gap_pct = 10;
  env.setup_ring(0, 8, 8);
  env.setup_ring(1, 8, 8);

  cfg = env.decode_cfg(1024, engines(), 3, 0, 0.85);
  words[0] = bench.codeword(cfg);

  cfg = env.decode_cfg(64, engines() >= 2 ? 2 : 1, 2, 0, 0.8);
  cfg.k0 = int'($urandom_range(cfg.ncb() - 1));
  words[1] = bench.codeword(cfg);

  cfg = env.decode_cfg(256, engines(), 4, 0, 1.0);
  cfg.k0 = cfg.ncb() - 7;
  cfg.e = 2 * ((5 * cfg.nonnull_count() / 2) / 2);
  words[2] = bench.codeword(cfg);

  // without a CRC the image is never released
  cfg = env.decode_cfg(512, engines(), 3, 0, 1.0);
  cfg.crc_sel = 0;
  cfg.stop_crc = 0;
  cfg.stop_stab = 1;
  cfg.max_half = 8;
  cfg.e = 2 * cfg.nonnull_count();
  words[3] = bench.codeword(cfg);
  foreach (words[n]) ncb[n] = words[n].cfg.ncb();

  // new data
  round.push_back(bench.first_job(words[0], env.esn0_for(words[0].cfg, 2.0)));
  round.push_back(bench.first_job(words[1], env.esn0_for(words[1].cfg, 1.0)));
  round.push_back(bench.first_job(words[2], env.esn0_for(words[2].cfg, -3.0)));
  round.push_back(bench.transmission(words[3], words[3].cfg, 20.0));
  at_max = bench.saturated(words[3].cfg.proc, words[3].cfg, nonnull);
  hk_tb_log::check(
      at_max == nonnull, $sformatf(
      "%0d of %0d positions at LLR_MAX after the saturating transmission", at_max, nonnull));
  bench.describe(round);
  foreach (round[n]) env.submit(round[n], n % 2);
  env.wait_jobs(round, 200000, "new data");

  // first retransmission at another version, 8PSK for K = 1,024
  round = {};
  held  = 0;
  foreach (words[n]) held += env.model.image_held[words[n].cfg.proc];
  hk_tb_log::check(held == 4, $sformatf("%0d of 4 processes hold an image", held));
  round.push_back(bench.retransmission(
                  words[0], 2 * ncb[0] / 3, 1200, env.esn0_for(words[0].cfg, 2.0), 1));
  round.push_back(
      bench.retransmission(
      words[1], (words[1].cfg.k0 + ncb[1] / 2) % ncb[1], 90, env.esn0_for(words[1].cfg, 1.0)));
  round.push_back(
      bench.retransmission(
      words[2], ncb[2] / 2, 3 * words[2].cfg.nonnull_count() / 2, env.esn0_for(words[2].cfg, -2.0)
      ));
  round.push_back(bench.retransmission(words[3], ncb[3] / 3, words[3].cfg.e, 20.0));
  bench.describe(round);
  foreach (round[n]) env.submit(round[n], n % 2);
  env.wait_jobs(round, 200000, "first retransmissions");

  // Second retransmission. Low SNR on the saturated image gives sums of
  // opposite sign, where saturating after every addition matters.
  round = {};
  round.push_back(bench.retransmission(words[0], ncb[0] / 3, 900, env.esn0_for(words[0].cfg, 2.0)));
  round.push_back(bench.retransmission(words[1], 0, 128, env.esn0_for(words[1].cfg, 2.0), 2));
  round.push_back(bench.retransmission(
                  words[2], 5, words[2].cfg.nonnull_count(), env.esn0_for(words[2].cfg, 0.0)));
  round.push_back(bench.retransmission(words[3], 0, words[3].cfg.e, -2.0));
  bench.describe(round);
  foreach (round[n]) env.submit(round[n], (n + 1) % 2);
  env.wait_jobs(round, 200000, "second retransmissions");
  env.finish();
endtask

// Twice as many processes as soft buffer slots hold images, spread over four
// rings, and every one is retransmitted.
task hk_top_tests::spill_refill();
  hk_spill_bench bench;
  hk_codeword words[$];
  hk_tb_job round[$];
  int order[$];
  int count;

  env.power_up();
  bench = new(env);
  bench.start();
  env.source.gap_pct = 5;
  for (int r = 0; r < 4; r++) env.setup_ring(r, 8, 8);

  count = 2 * SB_SLOTS;
  for (int n = 0; n < count; n++) begin
    hk_job_cfg cfg;
    cfg = env.decode_cfg(1024, engines(), 3, 0, 0.8);
    words.push_back(bench.codeword(cfg));
    round.push_back(bench.first_job(words[n], env.esn0_for(cfg, 2.0)));
    env.submit(round[n], n % 4);
  end
  env.wait_jobs(round, 300000, "new data");
  bench.settle();

  // only SB_SLOTS images fit on chip
  hk_tb_log::check(bench.watch.areas_written() >= count - SB_SLOTS, $sformatf(
                   "%0d of %0d images were spilled, at least %0d must be",
                   bench.watch.areas_written(),
                   count,
                   count - SB_SLOTS
                   ));

  // retransmissions in another order and on other rings, half of them in 8PSK
  hk_tb_log::note("retransmissions");
  for (int n = 0; n < count; n++) order.push_back(n);
  order.shuffle();
  round = {};
  foreach (order[i]) begin
    hk_codeword word;
    word = words[order[i]];
    round.push_back(
        bench.retransmission(
        word, 2 * word.cfg.ncb() / 3, 1536, env.esn0_for(word.cfg, uniform(1.5, 3.0)), i % 2));
    env.submit(round[i], (i + 1) % 4);
  end
  env.wait_jobs(round, 400000, "retransmissions");
  bench.settle();

  hk_tb_log::check(bench.watch.areas_read() >= count - SB_SLOTS, $sformatf(
                   "%0d spill areas were read back, at least %0d images had to be",
                   bench.watch.areas_read(),
                   count - SB_SLOTS
                   ));
  hk_tb_log::note(
      $sformatf("%0d areas written, %0d read", bench.watch.areas_written(), bench.watch.areas_read()
      ));

  // new data once more, then every retransmission posted before any of its
  // bursts, which arrive in the reverse of posting order
  round = {};
  foreach (words[n]) begin
    words[n].cfg.tag = env.new_tag();
    words[n].cfg.data_addr = longint'(env.new_buffer((words[n].cfg.k - words[n].cfg.filler) / 8));
    round.push_back(bench.first_job(words[n], env.esn0_for(words[n].cfg, 2.0)));
    env.submit(round[n], n % 4);
  end
  env.wait_jobs(round, 300000, "second new data");
  bench.settle();

  round = {};
  foreach (words[n]) begin
    round.push_back(bench.retransmission(
                    words[n], words[n].cfg.ncb() / 3, 1536, env.esn0_for(words[n].cfg, 2.0)));
    round[n].auto_burst = 1'b0;
    env.submit(round[n], n % 4);
  end
  foreach (round[n]) env.wait_fetched(round[n]);
  hk_tb_log::note("every retransmission posted, bursts follow in reverse order");
  for (int n = round.size() - 1; n >= 0; n--) env.source.push(round[n].burst);
  env.wait_jobs(round, 400000, "retransmissions with reversed bursts");
  bench.settle();
  env.finish();
endtask

// A retransmission posted as soon as its process is being spilled, with write
// responses 250 to 450 cycles late, so that its refill must wait for them.
task hk_top_tests::spill_race();
  hk_spill_bench bench;
  hk_codeword words[$];
  hk_tb_job round[$];
  hk_tb_job retx;
  hk_axi_region slow;
  hk_spill_area victim;
  int procs[$];
  int waited;

  env.power_up();
  bench = new(env);
  bench.start();
  slow = new(env.SPILL_AREA, env.SPILL_STRIDE * NUM_PROC, REGION_SLOW_B, 250, 450);
  env.slave.add_region(slow);
  env.setup_ring(0, 8, 8);
  env.setup_ring(1, 8, 8);

  // every slot holds an image
  for (int n = 0; n < SB_SLOTS; n++) begin
    hk_job_cfg cfg;
    cfg = env.decode_cfg(1024, engines(), 3, 0, 0.8);
    words.push_back(bench.codeword(cfg));
    procs.push_back(words[n].cfg.proc);
    round.push_back(bench.first_job(words[n], env.esn0_for(cfg, 2.0)));
    env.submit(round[n], n % 2);
  end
  env.wait_jobs(round, 200000, "new data");
  bench.settle();

  // one more image makes room for itself
  begin
    hk_job_cfg cfg;
    cfg = env.decode_cfg(1024, engines(), 3, 0, 0.8);
    words.push_back(bench.codeword(cfg));
    round.push_back(bench.first_job(words[SB_SLOTS], env.esn0_for(cfg, 2.0)));
    env.submit(round[SB_SLOTS], 0);
  end

  waited = 0;
  victim = null;
  while (victim == null && waited < 30000) begin
    env.wait_cycles(1);
    waited++;
    foreach (procs[n]) begin
      if (bench.watch.areas[procs[n]].writes > 0) victim = bench.watch.areas[procs[n]];
    end
  end
  if (victim == null) begin
    hk_tb_log::error("no image was spilled for a fifth process");
    env.wait_jobs(round, 200000, "new data");
    env.finish();
    return;
  end

  foreach (words[n]) begin
    if (words[n].cfg.proc == victim.proc) begin
      retx = bench.retransmission(words[n], words[n].cfg.ncb() / 2, 1800,
                                  env.esn0_for(words[n].cfg, 2.0));
    end
  end
  hk_tb_log::note($sformatf("process %0d chosen for spill, retransmission posted", victim.proc));
  env.submit(retx, 1);
  round.push_back(retx);
  env.wait_jobs(round, 200000, "retransmission during the spill");
  bench.settle();

  // the race was reached when the descriptor arrived before the last spill response
  if (victim.reads == 0) begin
    hk_tb_log::note("the image was not read back, so no refill followed the spill");
  end else begin
    hk_tb_log::note($sformatf(
                    "spill from %0d, retransmission fetched at %0d, last response %0d, refill from %0d",
                    victim.first_write_cycle,
                    retx.fetch_cycle,
                    victim.response_before_read,
                    victim.first_read_cycle
                    ));
    hk_tb_log::check(retx.fetch_cycle < victim.response_before_read, $sformatf(
                     "retransmission fetched at %0d, after the last spill response at %0d",
                     retx.fetch_cycle,
                     victim.response_before_read
                     ));
    hk_tb_log::check(victim.first_read_cycle > victim.response_before_read, $sformatf(
                     "refill read at %0d, spill response at %0d",
                     victim.first_read_cycle,
                     victim.response_before_read
                     ));
  end
  env.finish();
endtask

// A spilled image is corrupted in memory before its refill: two bits of one
// beat for one process, one bit for another.
task hk_top_tests::refill_ecc();
  hk_spill_bench bench;
  hk_codeword words[$];
  hk_tb_job round[$];
  hk_tb_job others[$];
  hk_tb_job broken;
  hk_tb_job mended;
  hk_tb_job after;
  hk_spill_area double_area;
  hk_spill_area single_area;
  hk_codeword double_word;
  hk_codeword single_word;
  longint unsigned double_beat;
  longint unsigned single_beat;
  longint unsigned read_at;
  int procs[$];
  int spilled[$];
  bit [31:0] corr_before;
  bit [31:0] uncorr_before;
  bit [31:0] value;
  bit early;

  env.power_up();
  bench = new(env);
  bench.start();
  env.setup_ring(0, 8, 8);
  env.setup_ring(1, 8, 8);
  env.setup_ring(2, 8, 8);

  for (int n = 0; n < SB_SLOTS + 2; n++) begin
    hk_job_cfg cfg;
    cfg = env.decode_cfg(1024, engines(), 3, 0, 0.8);
    words.push_back(bench.codeword(cfg));
    procs.push_back(words[n].cfg.proc);
    round.push_back(bench.first_job(words[n], env.esn0_for(cfg, 2.0)));
    env.submit(round[n], n % 2);
  end
  env.wait_jobs(round, 300000, "new data");
  bench.settle();

  bench.watch.spilled(procs, spilled);
  if (spilled.size() < 2) begin
    hk_tb_log::error($sformatf(
                     "%0d of %0d images were spilled, 2 are needed", spilled.size(), procs.size()));
    env.finish();
    return;
  end
  foreach (words[n]) begin
    if (words[n].cfg.proc == spilled[0]) double_word = words[n];
    if (words[n].cfg.proc == spilled[1]) single_word = words[n];
  end
  double_area = bench.watch.areas[spilled[0]];
  single_area = bench.watch.areas[spilled[1]];

  // bits 1:0 of every beat lie in one protected word
  double_beat = double_area.beats_written[double_area.beats_written.size()/2];
  single_beat = single_area.beats_written[single_area.beats_written.size()/3];
  env.mem.write_byte(double_beat, env.mem.read_byte(double_beat) ^ 8'h03);
  env.mem.write_byte(single_beat, env.mem.read_byte(single_beat) ^ 8'h01);
  hk_tb_log::note($sformatf(
                  "process %0d: two bits flipped at %h, process %0d: one bit at %h",
                  double_area.proc,
                  double_beat,
                  single_area.proc,
                  single_beat
                  ));
  env.apb.read(REG_ECC_SB_CORR, corr_before);
  env.apb.read(REG_ECC_SB_UNCORR, uncorr_before);

  // the double error, with another ring busy
  broken = bench.retransmission(double_word, double_word.cfg.ncb() / 2, 1800,
                                env.esn0_for(double_word.cfg, 2.0));
  broken.expected = env.model.record(broken.cfg, 0, ST_ECC_ERR);
  env.model.invalidate(double_area.proc);
  broken.auto_burst = 1'b0;
  env.submit(broken, 0);
  for (int n = 0; n < 2; n++) begin
    hk_job_cfg cfg;
    hk_tb_job  job;
    cfg = env.decode_cfg(512, engines(), 3, 0, 0.5);
    job = bench.transmission(bench.codeword(cfg), cfg, env.esn0_for(cfg, 3.0));
    env.submit(job, 2);
    others.push_back(job);
  end
  bench.send_held(broken, 6000, early);
  round = {broken};
  env.wait_jobs(round, 100000, "retransmission with a double error");

  hk_tb_log::check(double_area.beat_read_cycle.exists(double_beat), $sformatf(
                   "the beat at %h with two flipped bits was never read back", double_beat));
  if (double_area.beat_read_cycle.exists(double_beat)) begin
    read_at = double_area.beat_read_cycle[double_beat];
    hk_tb_log::note($sformatf(
                    "ECC_ERR record %0d cycles after the corrupted beat was read",
                    longint'(broken.done_cycle) - longint'(read_at)
                    ));
    hk_tb_log::check(broken.done_cycle <= read_at + 2000, $sformatf(
                     "ECC_ERR record %0d cycles after the corrupted beat was read",
                     longint'(broken.done_cycle) - longint'(read_at)
                     ));
  end
  env.apb.read(REG_ECC_SB_UNCORR, value);
  hk_tb_log::check(
      value > uncorr_before, $sformatf(
      "ECC_SB_UNCORR reads %0d after the double error, %0d before", value, uncorr_before));

  // the single error is corrected and counted once
  mended = bench.retransmission(single_word, single_word.cfg.ncb() / 2, 1800,
                                env.esn0_for(single_word.cfg, 2.0));
  mended.expected.ecc_corr = 1;
  env.submit(mended, 1);
  round = {mended};
  env.wait_jobs(round, 100000, "retransmission with a single error");
  hk_tb_log::check(single_area.beat_read_cycle.exists(single_beat), $sformatf(
                   "the beat at %h with one flipped bit was never read back", single_beat));
  env.apb.read_check(REG_ECC_SB_CORR, corr_before + 1, '1, "ECC_SB_CORR after the single error");

  // the invalidated process starts again from zeros, and the other ring went on
  after = bench.retransmission(double_word, 0, 1800, env.esn0_for(double_word.cfg, 2.0));
  env.submit(after, 0);
  round = {after};
  env.wait_jobs(round, 100000, "retransmission after the double error");
  env.wait_jobs(others, 100000, "jobs on another ring");
  env.finish();
endtask

// One process spills into memory that answers SLVERR, another into memory
// that never answers.
task hk_top_tests::spill_error();
  hk_spill_bench bench;
  hk_codeword words[$];
  hk_codeword lost_words[2];
  hk_codeword retx_order[$];
  hk_tb_job round[$];
  hk_tb_job job;
  hk_spill_area lost_areas[2];
  region_kind_e kinds[2] = '{REGION_SLVERR, REGION_SILENT};
  int procs[$];

  env.power_up();
  bench = new(env);
  bench.start();
  bench.need_idle = 1'b0;
  env.check_idle = 1'b0;
  env.monitor.live_limits = 1'b0;
  env.setup_ring(0, 8, 8);
  env.setup_ring(1, 8, 8);
  env.setup_ring(2, 8, 8);

  foreach (lost_words[m]) begin
    hk_job_cfg cfg;
    hk_axi_region failing;
    cfg = env.decode_cfg(1024, engines(), 3, 0, 0.8);
    lost_words[m] = bench.codeword(cfg);
    lost_areas[m] = bench.watch.areas[cfg.proc];
    lost_areas[m].silent = kinds[m] == REGION_SILENT;
    failing = new(lost_areas[m].base, lost_areas[m].size, kinds[m]);
    env.slave.add_region(failing);
    job = bench.first_job(lost_words[m], env.esn0_for(cfg, 2.0));
    env.submit(job, m);
    round.push_back(job);
    env.wait_jobs(round, 100000, "new data on the failing processes");
  end

  // more images until both are spilled
  for (
      int n = 0; n < 3 * SB_SLOTS && (lost_areas[0].writes == 0 || lost_areas[1].writes == 0); n++
  ) begin
    hk_job_cfg cfg;
    cfg = env.decode_cfg(1024, engines(), 3, 0, 0.8);
    words.push_back(bench.codeword(cfg));
    procs.push_back(words[n].cfg.proc);
    job = bench.first_job(words[n], env.esn0_for(cfg, 2.0));
    env.submit(job, n % 3);
    round.push_back(job);
    if (n >= SB_SLOTS - 3) begin
      env.wait_jobs(round, 200000, "new data");
      bench.settle();
    end
  end
  env.wait_jobs(round, 200000, "new data");
  bench.settle();
  foreach (lost_areas[m]) begin
    if (lost_areas[m].writes == 0) begin
      hk_tb_log::error($sformatf("process %0d was never spilled", lost_areas[m].proc));
      env.finish();
      return;
    end
    env.model.lose(lost_areas[m].proc);
  end
  hk_tb_log::check(lost_areas[0].write_errors > 0, $sformatf(
                   "no spill write of process %0d failed", lost_areas[0].proc));
  hk_tb_log::check(lost_areas[1].writes_open == lost_areas[1].writes, $sformatf(
                   "a spill write of process %0d was answered", lost_areas[1].proc));
  foreach (procs[n]) begin
    hk_tb_log::check(bench.watch.areas[procs[n]].write_errors == 0, $sformatf(
                     "spill of process %0d failed outside the error regions", procs[n]));
  end

  // One at a time, so that every spill has ended before the next prediction.
  // The lost processes come second and last.
  retx_order = words;
  retx_order.insert(1, lost_words[0]);
  retx_order.push_back(lost_words[1]);
  foreach (retx_order[n]) begin
    job = bench.retransmission(retx_order[n], retx_order[n].cfg.ncb() / 2, 1800,
                               env.esn0_for(retx_order[n].cfg, 2.0));
    if (retx_order[n] == lost_words[0] || retx_order[n] == lost_words[1]) begin
      hk_tb_log::check(job.expected.status == ST_BUF_LOST, "the model does not give BUF_LOST");
    end
    env.submit(job, n % 3);
    round = {job};
    env.wait_jobs(round, 100000, "retransmission");
    bench.settle();
  end

  // the lost marks are gone, and the next retransmissions start from zeros
  round = {};
  foreach (lost_words[m]) begin
    job = bench.retransmission(lost_words[m], 0, 2400, env.esn0_for(lost_words[m].cfg, 2.0));
    env.submit(job, m);
    round.push_back(job);
  end
  env.wait_jobs(round, 100000, "retransmissions after BUF_LOST");
  env.finish();
endtask

// A refill read that answers SLVERR.
task hk_top_tests::refill_error();
  hk_spill_bench bench;
  hk_codeword words[$];
  hk_codeword target;
  hk_tb_job round[$];
  hk_tb_job others[$];
  hk_tb_job failed;
  hk_tb_job job;
  hk_axi_region failing;
  hk_spill_area area;
  int procs[$];
  int spilled[$];
  int image[$];
  bit state[3];
  bit early;

  env.power_up();
  bench = new(env);
  bench.start();
  env.setup_ring(0, 8, 8);
  env.setup_ring(1, 8, 8);

  for (int n = 0; n < SB_SLOTS + 2; n++) begin
    hk_job_cfg cfg;
    cfg = env.decode_cfg(1024, engines(), 3, 0, 0.8);
    words.push_back(bench.codeword(cfg));
    procs.push_back(words[n].cfg.proc);
    round.push_back(bench.first_job(words[n], env.esn0_for(cfg, 2.0)));
    env.submit(round[n], n % 2);
  end
  env.wait_jobs(round, 300000, "new data");
  bench.settle();

  bench.watch.spilled(procs, spilled);
  if (spilled.size() == 0) begin
    hk_tb_log::error($sformatf("none of %0d images was spilled", procs.size()));
    env.finish();
    return;
  end
  foreach (words[n]) if (words[n].cfg.proc == spilled[0]) target = words[n];
  area = bench.watch.areas[spilled[0]];
  failing = new(area.base, area.size, REGION_READ_SLVERR);
  env.slave.add_region(failing);

  bench.save(area.proc, image, state);
  failed = bench.retransmission(target, target.cfg.ncb() / 2, 1800, env.esn0_for(target.cfg, 2.0));
  failed.expected = env.model.record(failed.cfg, 0, ST_AXI_ERR);
  failed.auto_burst = 1'b0;
  env.submit(failed, 0);
  for (int n = 0; n < 2; n++) begin
    hk_job_cfg cfg;
    cfg = env.decode_cfg(512, engines(), 3, 0, 0.5);
    job = bench.transmission(bench.codeword(cfg), cfg, env.esn0_for(cfg, 3.0));
    env.submit(job, 1);
    others.push_back(job);
  end
  bench.send_held(failed, 6000, early);
  round = {failed};
  env.wait_jobs(round, 100000, "retransmission with a failing refill");

  hk_tb_log::check(area.read_errors > 0, $sformatf(
                   "no read of the spill area of process %0d failed", area.proc));
  if (area.read_errors > 0) begin
    hk_tb_log::note($sformatf(
                    "AXI_ERR record %0d cycles after the failed read",
                    longint'(failed.done_cycle) - longint'(area.first_read_error_cycle)
                    ));
    hk_tb_log::check(failed.done_cycle <= area.first_read_error_cycle + 2000, $sformatf(
                     "AXI_ERR record %0d cycles after the failed read",
                     longint'(failed.done_cycle) - longint'(area.first_read_error_cycle)
                     ));
  end

  // A job that ended before its burst bound leaves the image as it was, and
  // a bound one invalidates it. The region stays only in the second case, so
  // that a refill of an image that is gone would fail.
  if (early) begin
    bench.restore(area.proc, image, state);
    env.slave.regions.delete();
  end else begin
    env.model.invalidate(area.proc);
  end
  job = bench.retransmission(target, 0, 1800, env.esn0_for(target.cfg, 2.0));
  env.submit(job, 0);
  round = {job};
  env.wait_jobs(round, 100000, "retransmission after the failed refill");
  env.wait_jobs(others, 100000, "jobs on another ring");
  env.finish();
endtask

// A ring is aborted while the image of another ring's process is being spilled
// to make room for the aborted ring's job. The spill belongs to the process,
// so it must run to its end and the retransmission must find the image.
task hk_top_tests::spill_abort();
  hk_spill_bench bench;
  hk_codeword words[$];
  hk_codeword cause_word;
  hk_tb_job round[$];
  hk_tb_job cause;
  hk_tb_job retx;
  hk_axi_region slow;
  hk_spill_area victim;
  longint unsigned abort_cycle;
  int writes_at_abort;
  int procs[$];
  int waited;
  bit [31:0] value;

  env.power_up();
  bench = new(env);
  bench.start();
  slow = new(env.SPILL_AREA, env.SPILL_STRIDE * NUM_PROC, REGION_SLOW_B, 150, 300);
  env.slave.add_region(slow);
  env.setup_ring(0, 8, 8);
  env.setup_ring(1, 8, 8);

  for (int n = 0; n < SB_SLOTS; n++) begin
    hk_job_cfg cfg;
    cfg = env.decode_cfg(1024, engines(), 3, 0, 0.8);
    words.push_back(bench.codeword(cfg));
    procs.push_back(words[n].cfg.proc);
    round.push_back(bench.first_job(words[n], env.esn0_for(cfg, 2.0)));
    env.submit(round[n], 0);
  end
  env.wait_jobs(round, 200000, "new data");
  bench.settle();

  // new data on ring 1 needs a slot
  begin
    hk_job_cfg cfg;
    cfg = env.decode_cfg(1024, engines(), 3, 0, 0.8);
    cause_word = bench.codeword(cfg);
    cause = bench.first_job(cause_word, env.esn0_for(cfg, 2.0));
    cause.expected = env.model.record(cfg, 0, ST_ABORTED);
    env.model.invalidate(cfg.proc);
    cause.auto_burst = 1'b0;
    env.submit(cause, 1);
  end

  // The spill may start when the job is posted or when its burst binds. A job
  // killed before its burst arrives is no longer posted, so the burst is then
  // dropped and counted.
  env.wait_fetched(cause);
  waited = 0;
  victim = null;
  while (victim == null && waited < 30000) begin
    env.wait_cycles(1);
    waited++;
    if (waited == 3000) env.source.push(cause.burst);
    foreach (procs[n]) begin
      if (bench.watch.areas[procs[n]].writes > 0) victim = bench.watch.areas[procs[n]];
    end
  end
  if (victim == null) begin
    hk_tb_log::error("no image was spilled for the job of ring 1");
    env.finish();
    return;
  end

  env.apb.write(env.rings[1].reg_addr(RING_CTRL), 32'((env.rings[1].cap << 8) | 2));
  abort_cycle = hk_tb_log::cycle;
  writes_at_abort = victim.writes;
  hk_tb_log::note(
      $sformatf(
      "process %0d spilling, ring 1 aborted after %0d spill writes", victim.proc, writes_at_abort));
  if (waited < 3000) begin
    hk_tb_log::note("the job was killed before its burst, which is sent and dropped");
    env.send_stray(cause.burst);
  end
  round = {cause};
  env.wait_jobs(round, 20000, "aborted job");
  hk_tb_log::check(cause.done_cycle <= abort_cycle + 2000, $sformatf(
                   "ABORTED record %0d cycles after the abort", cause.done_cycle - abort_cycle));
  bench.settle();

  hk_tb_log::check(victim.spilled() && victim.writes > writes_at_abort, $sformatf(
                   "spill of process %0d: %0d writes before the abort, %0d in all, %0d failed",
                   victim.proc,
                   writes_at_abort,
                   victim.writes,
                   victim.write_errors
                   ));
  env.apb.read(env.rings[1].reg_addr(RING_STATUS), value);
  hk_tb_log::check(value[0] == 1'b1, $sformatf(
                   "ring 1 RING_STATUS reads %08h after the abort", value));
  env.apb.write(env.rings[1].reg_addr(RING_STATUS), 32'h1);

  // the spilled process is whole
  foreach (words[n]) begin
    if (words[n].cfg.proc == victim.proc) begin
      retx = bench.retransmission(words[n], words[n].cfg.ncb() / 2, 1800,
                                  env.esn0_for(words[n].cfg, 2.0));
    end
  end
  hk_tb_log::check(retx.expected.status == ST_OK, "the model does not decode the retransmission");
  env.submit(retx, 0);
  round = {retx};
  env.wait_jobs(round, 100000, "retransmission after the abort");
  env.finish();
endtask

// A retransmission is aborted while its refill read waits on a read address
// channel that the memory holds off, and the read then fails. The read belongs
// to the killed job alone, so the job ends ABORTED once the read has ended, the
// jobs another ring posts meanwhile decode as the model gives, and the image
// stays in memory unless the burst had bound.
task hk_top_tests::refill_kill();
  hk_spill_bench bench;
  hk_codeword words[$];
  hk_codeword word;
  hk_tb_job round[$];
  hk_tb_job others[$];
  hk_tb_job killed;
  hk_tb_job job;
  hk_job_cfg cfg;
  hk_axi_region failing;
  hk_spill_area area;
  longint unsigned abort_cycle;
  int procs[$];
  int spilled[$];
  int image[$];
  int zeros[$];
  bit state[3];
  bit presented;
  bit bound;
  int ready_pct;
  int waited;
  bit [31:0] value;

  env.power_up();
  bench = new(env);
  bench.start();
  for (int r = 0; r < 3; r++) env.setup_ring(r, 8, 8);

  for (int n = 0; n <= SB_SLOTS; n++) begin
    cfg = env.decode_cfg(1024, engines(), 3, 0, 0.8);
    words.push_back(bench.codeword(cfg));
    procs.push_back(words[n].cfg.proc);
    round.push_back(bench.first_job(words[n], env.esn0_for(cfg, 2.0)));
    env.submit(round[n], n % 2);
  end
  env.wait_jobs(round, 300000, "new data");
  bench.settle();
  bench.watch.spilled(procs, spilled);
  if (spilled.size() == 0) begin
    hk_tb_log::error($sformatf("none of %0d images was spilled", procs.size()));
    env.finish();
    return;
  end
  area = bench.watch.areas[spilled[0]];

  // new data that passes its CRC releases a slot on chip, for the refill
  foreach (words[n]) begin
    if (bench.watch.areas[words[n].cfg.proc].writes == 0) word = words[n];
  end
  cfg = word.cfg.copy();
  cfg.tag = env.new_tag();
  cfg.data_addr = longint'(env.new_buffer((cfg.k - cfg.filler) / 8));
  job = bench.transmission(word, cfg, env.esn0_for(cfg, 6.0));
  hk_tb_log::check(job.expected.crc_ok, "the model does not pass the new data that frees a slot");
  env.submit(job, 1);
  round = {job};
  env.wait_jobs(round, 100000, "new data that frees a slot");
  bench.settle();

  // the retransmission of the spilled process, with the read address channel
  // held off from its descriptor read on
  foreach (words[n]) if (words[n].cfg.proc == area.proc) word = words[n];
  bench.save(area.proc, image, state);
  killed = bench.retransmission(word, word.cfg.ncb() / 2, 1800, env.esn0_for(word.cfg, 2.0));
  killed.auto_burst = 1'b0;
  env.submit(killed, 0);
  waited = 0;
  while (!killed.fetch_issued && waited < 20000) begin
    env.wait_cycles(1);
    waited++;
  end
  ready_pct = env.slave_cfg.ar_ready_pct;
  env.slave_cfg.ar_ready_pct = 0;
  failing = new(area.base, area.size, REGION_READ_SLVERR);
  env.slave.add_region(failing);

  // The refill is made while the job is posted or when its burst binds.
  presented = 1'b0;
  for (waited = 0; !presented && waited < 30000; waited++) begin
    if (waited == 6000) env.source.push(killed.burst);
    env.wait_cycles(1);
    presented = bench.watch.read_presented(area);
  end
  if (!presented) begin
    hk_tb_log::error($sformatf("no refill read of process %0d was presented", area.proc));
    env.slave_cfg.ar_ready_pct = ready_pct;
    env.finish();
    return;
  end
  env.wait_cycles(int'($urandom_range(50)));
  bound = killed.burst.header_cycle != 0;
  hk_tb_log::note($sformatf(
                  "refill of process %0d held on the read address channel, burst %s, ring 0 aborted",
                  area.proc,
                  bound ? "bound" : "not sent"
                  ));
  env.apb.write(env.rings[0].reg_addr(RING_CTRL), 32'((env.rings[0].cap << 8) | 2));
  abort_cycle = hk_tb_log::cycle;
  killed.expected = env.model.record(killed.cfg, killed.slot, ST_ABORTED);
  if (bound) env.model.invalidate(area.proc);
  else bench.restore(area.proc, image, state);

  // new jobs on another ring while the killed job's read is held
  for (int n = 0; n < CAP_MAX; n++) begin
    cfg = env.decode_cfg(512, engines(), 3, 0, 0.5);
    job = bench.transmission(bench.codeword(cfg), cfg, env.esn0_for(cfg, 3.0));
    env.submit(job, 1);
    others.push_back(job);
  end
  env.wait_cycles(400);
  hk_tb_log::check(!killed.done,
                   "the ABORTED record was written while its refill read waited on the bus");
  env.slave_cfg.ar_ready_pct = ready_pct;

  round = {killed};
  env.wait_jobs(round, 20000, "aborted retransmission");
  hk_tb_log::note($sformatf(
                  "ABORTED record %0d cycles after the abort, %0d after the last refill beat",
                  killed.done_cycle - abort_cycle,
                  longint'(killed.done_cycle) - longint'(area.last_read_beat_cycle)
                  ));
  hk_tb_log::check(area.read_errors > 0, "the held refill read did not fail");
  hk_tb_log::check(killed.done_cycle > area.last_read_beat_cycle,
                   "the ABORTED record came before the last beat of its refill read");
  env.wait_jobs(others, 100000, "jobs of ring 1");
  env.apb.read(env.rings[0].reg_addr(RING_STATUS), value);
  hk_tb_log::check(value[0] == 1'b1, $sformatf(
                   "ring 0 RING_STATUS reads %08h after the abort", value));
  env.apb.write(env.rings[0].reg_addr(RING_STATUS), 32'h1);
  bench.settle();

  // The image is refilled again, and the draw makes a start from zeros give
  // another record or block. After a bound burst there is no image.
  env.slave.regions.delete();
  if (bound) begin
    job = bench.retransmission(word, 0, 1800, env.esn0_for(word.cfg, 2.0));
  end else begin
    repeat (word.cfg.ncb()) zeros.push_back(0);
    job = bench.unlike_image(word, zeros, env.esn0_for(word.cfg, 1.0));
  end
  env.submit(job, 2);
  round = {job};
  env.wait_jobs(round, 100000, "retransmission after the abort");
  env.finish();
endtask

// Retransmissions of spilled processes are posted with no burst under a short
// posting limit, and the read address channel is held from their refill read
// until well past the expiry. The expired job keeps NO_BURST, its record waits
// for the end of the read, the jobs that other rings post meanwhile decode as
// the model gives, and the image stays in memory for the next retransmission.
// Every second round answers the held read with SLVERR.
task hk_top_tests::refill_expire();
  localparam int ROUNDS = 4;
  localparam int POST_LIMIT = 4;
  hk_spill_bench bench;
  hk_codeword words[$];
  hk_codeword word;
  hk_tb_job round[$];
  hk_tb_job others[$];
  hk_tb_job expired;
  hk_tb_job job;
  hk_job_cfg cfg;
  hk_axi_region failing;
  hk_spill_area area;
  longint unsigned posted_at;
  longint unsigned release_cycle;
  int procs[$];
  int spilled[$];
  int image[$];
  int zeros[$];
  bit state[3];
  bit presented;
  bit fails;
  string response;
  int ready_pct;
  int reads_held;
  int waited;

  env.power_up();
  bench = new(env);
  bench.start();
  for (int r = 0; r < 4; r++) env.setup_ring(r, 8, 8);

  // more images than slots, so that at least one per round is spilled
  for (int n = 0; n < SB_SLOTS + ROUNDS; n++) begin
    cfg = env.decode_cfg(1024, engines(), 3, 0, 0.8);
    words.push_back(bench.codeword(cfg));
    procs.push_back(words[n].cfg.proc);
    round.push_back(bench.first_job(words[n], env.esn0_for(cfg, 2.0)));
    env.submit(round[n], n % 2);
  end
  env.wait_jobs(round, 400000, "new data");
  bench.settle();
  bench.watch.spilled(procs, spilled);
  hk_tb_log::check(spilled.size() >= ROUNDS, $sformatf(
                   "%0d of %0d images were spilled, at least %0d must be",
                   spilled.size(),
                   procs.size(),
                   ROUNDS
                   ));
  if (spilled.size() == 0) begin
    env.finish();
    return;
  end
  ready_pct = env.slave_cfg.ar_ready_pct;

  for (int turn = 0; turn < ROUNDS && turn < spilled.size(); turn++) begin
    area  = bench.watch.areas[spilled[turn]];
    fails = turn % 2 == 1;
    response = fails ? "SLVERR" : "OKAY";
    others = {};

    // new data that passes its CRC leaves a slot free for the refill
    cfg = env.decode_cfg(1024, engines(), 3, 0, 0.8);
    word = bench.codeword(cfg);
    for (int attempt = 0; attempt < 4; attempt++) begin
      job = bench.transmission(word, cfg, env.esn0_for(cfg, 6.0 + real'(attempt)));
      if (job.expected.crc_ok || attempt == 3) break;
      env.monitor.remove(job.window);
    end
    hk_tb_log::check(job.expected.crc_ok, "the model does not pass the new data that frees a slot");
    env.submit(job, 1);
    round = {job};
    env.wait_jobs(round, 100000, "new data that frees a slot");
    bench.settle();

    // the retransmission, which never gets its burst
    foreach (words[n]) if (words[n].cfg.proc == area.proc) word = words[n];
    env.apb.write(REG_POST_TIMEOUT, 32'(POST_LIMIT));
    bench.save(area.proc, image, state);
    expired = bench.retransmission(word, word.cfg.ncb() / 2, 1800, env.esn0_for(word.cfg, 2.0));
    expired.auto_burst = 1'b0;
    expired.expected = env.model.record(expired.cfg, 0, ST_NO_BURST);
    bench.restore(area.proc, image, state);
    env.submit(expired, 0);
    waited = 0;
    while (!expired.fetch_issued && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    env.slave_cfg.ar_ready_pct = 0;

    presented = 1'b0;
    for (waited = 0; !presented && !expired.done && waited < POST_LIMIT * 1024 + 4000; waited++) begin
      env.wait_cycles(1);
      presented = bench.watch.read_presented(area);
    end
    if (!presented) begin
      hk_tb_log::error($sformatf(
                       "round %0d: no refill read of process %0d was presented while its job was posted",
                       turn,
                       area.proc
                       ));
      env.slave_cfg.ar_ready_pct = ready_pct;
      env.apb.write(REG_POST_TIMEOUT, 32'(POST_TIMEOUT_DEFAULT));
      break;
    end
    reads_held = area.reads;
    posted_at = expired.fetch_cycle + 15;
    hk_tb_log::note($sformatf(
                    "round %0d: refill of process %0d held %0d cycles after posting, %s to follow",
                    turn,
                    area.proc,
                    hk_tb_log::cycle - posted_at,
                    response
                    ));

    // Other rings post meanwhile. Their limit is set back before the read
    // address channel is released, so they fetch and bind with the default.
    for (int r = 1; r < 4; r++) begin
      for (int n = 0; n < CAP_MAX; n++) begin
        cfg = env.decode_cfg(512, engines(), 3, 0, 0.5);
        job = bench.transmission(bench.codeword(cfg), cfg, env.esn0_for(cfg, 3.0));
        env.submit(job, r);
        others.push_back(job);
      end
    end

    // hold past the last cycle in which the job may expire
    while (hk_tb_log::cycle < posted_at + longint'(POST_LIMIT * 1024 + 64 + 200) +
           longint'($urandom_range(400)))
      env.wait_cycles(1);
    hk_tb_log::check(!expired.done, $sformatf(
                     "round %0d: the NO_BURST record was written while its refill read waited on the bus",
                     turn));
    hk_tb_log::check(bench.watch.read_presented(area), $sformatf(
                     "round %0d: the held refill read of process %0d was withdrawn", turn, area.proc));
    env.apb.write(REG_POST_TIMEOUT, 32'(POST_TIMEOUT_DEFAULT));
    if (fails) begin
      failing = new(area.base, area.size, REGION_READ_SLVERR);
      env.slave.add_region(failing);
    end
    env.slave_cfg.ar_ready_pct = ready_pct;
    release_cycle = hk_tb_log::cycle;

    round = {expired};
    env.wait_jobs(round, 20000, "expired retransmission");
    hk_tb_log::note($sformatf(
                    "round %0d: NO_BURST record %0d cycles after the release, %0d after the last refill beat",
                    turn,
                    longint'(expired.done_cycle) - longint'(release_cycle),
                    longint'(expired.done_cycle) - longint'(area.last_read_beat_cycle)
                    ));
    hk_tb_log::check(area.reads == reads_held + 1, $sformatf(
                     "round %0d: %0d refill bursts issued after the expiry, only the held one may be",
                     turn,
                     area.reads - reads_held
                     ));
    hk_tb_log::check(area.reads_ended == area.reads &&
                     expired.done_cycle > area.last_read_beat_cycle, $sformatf(
                     "round %0d: record in cycle %0d, %0d of %0d refill bursts ended, last beat in cycle %0d",
                     turn,
                     expired.done_cycle,
                     area.reads_ended,
                     area.reads,
                     area.last_read_beat_cycle
                     ));
    if (fails) hk_tb_log::check(area.read_errors > 0, "the held refill read did not fail");
    env.wait_jobs(others, 200000, "jobs of other rings");
    bench.settle();
    env.slave.regions.delete();

    // the image was never bound, so the next retransmission refills it again
    zeros = {};
    repeat (word.cfg.ncb()) zeros.push_back(0);
    job = bench.unlike_image(word, zeros, env.esn0_for(word.cfg, 1.0));
    env.submit(job, 2);
    round = {job};
    env.wait_jobs(round, 100000, "retransmission after the expiry");
    hk_tb_log::check(area.reads > reads_held + 1, $sformatf(
                     "round %0d: the retransmission after the expiry did not refill process %0d",
                     turn,
                     area.proc
                     ));
    bench.settle();
  end
  env.slave_cfg.ar_ready_pct = ready_pct;
  env.finish();
endtask

// A posted retransmission whose image was spilled is aborted in every cycle
// from 4 before to 12 after the first read address of its prefetch refill,
// one job per cycle. The refill is read in time in one pass and runs past its
// limit in the other. Every job ends ABORTED with one record, whose write
// address follows the end of every refill burst issued for it, and the image
// stays whole in memory for the retransmission that decodes at the end.
task hk_top_tests::refill_window();
  localparam int FIRST_OFFSET = -4;
  localparam int LAST_OFFSET = 12;
  localparam int TRIES = 3;
  localparam int LATE_TIMEOUT = 150;
  hk_spill_bench bench;
  hk_refill_watch watch;
  hk_codeword words[$];
  hk_codeword word;
  hk_tb_job round[$];
  hk_tb_job killed;
  hk_tb_job job;
  hk_job_cfg cfg;
  hk_axi_region late;
  hk_spill_area area;
  int procs[$];
  int spilled[$];
  int image[$];
  int zeros[$];
  bit state[3];
  int lead;
  int port_delay;
  bit [31:0] value;
  int waited;

  env.power_up();
  bench = new(env);
  bench.start();
  watch = new(env.bus, env.apb_vif);
  fork
    watch.run();
  join_none
  for (int r = 0; r < 2; r++) env.setup_ring(r, 8, 8);

  // one image more than the slots, so that one is spilled
  for (int n = 0; n <= SB_SLOTS; n++) begin
    cfg = env.decode_cfg(1024, engines(), 3, 0, 0.8);
    words.push_back(bench.codeword(cfg));
    procs.push_back(words[n].cfg.proc);
    round.push_back(bench.first_job(words[n], env.esn0_for(cfg, 2.0)));
    env.submit(round[n], n % 2);
  end
  env.wait_jobs(round, 300000, "new data");
  bench.settle();
  bench.watch.spilled(procs, spilled);
  if (spilled.size() == 0) begin
    hk_tb_log::error($sformatf("none of %0d images was spilled", procs.size()));
    env.finish();
    return;
  end
  area = bench.watch.areas[spilled[0]];

  // new data that passes its CRC frees a slot on chip for the refill
  foreach (words[n]) begin
    if (bench.watch.areas[words[n].cfg.proc].writes == 0) word = words[n];
  end
  cfg = word.cfg.copy();
  cfg.tag = env.new_tag();
  cfg.data_addr = longint'(env.new_buffer((cfg.k - cfg.filler) / 8));
  job = bench.transmission(word, cfg, env.esn0_for(cfg, 6.0));
  hk_tb_log::check(job.expected.crc_ok, "the model does not pass the new data that frees a slot");
  env.submit(job, 1);
  round = {job};
  env.wait_jobs(round, 100000, "new data that frees a slot");
  bench.settle();
  foreach (words[n]) if (words[n].cfg.proc == area.proc) word = words[n];

  // Cycles from the descriptor's last beat to the first refill address, as
  // the last kill after it measured, and from the call of the abort write to
  // its access phase, corrected by the offset each run hits.
  lead = -1;
  port_delay = 3;

  for (int pass = 0; pass < 2; pass++) begin
    bit covered [int];
    int timeout;
    int runs;
    timeout = DMA_TIMEOUT_DEFAULT;
    if (pass == 1) begin
      timeout = LATE_TIMEOUT;
      env.apb.write(REG_DMA_TIMEOUT, 32'(timeout));
      late = new(area.base, area.size, REGION_LATE, 2 * LATE_TIMEOUT, 3 * LATE_TIMEOUT);
      env.slave.add_region(late);
    end

    runs = 0;
    while (covered.size() < LAST_OFFSET - FIRST_OFFSET + 1 &&
           runs < TRIES * (LAST_OFFSET - FIRST_OFFSET + 1)) begin
      int offset;
      int seen;
      bit calibrating;
      longint unsigned launch;

      // the lowest offset not yet hit, or a late one while the lead is unknown
      offset = FIRST_OFFSET;
      while (covered.exists(offset)) offset++;

      bench.save(area.proc, image, state);
      killed = bench.retransmission(word, word.cfg.ncb() / 2, 1800, env.esn0_for(word.cfg, 2.0));
      bench.restore(area.proc, image, state);
      killed.auto_burst = 1'b0;
      killed.expected   = env.model.record(killed.cfg, 0, ST_ABORTED);
      watch.arm(area, env.rings[0], timeout);
      env.submit(killed, 0);

      waited = 0;
      while (watch.desc_end == 0 && waited < 20000) begin
        env.wait_cycles(1);
        waited++;
      end
      calibrating = lead < 0;
      if (calibrating) begin
        while (watch.first_ar == 0 && waited < 20000) begin
          env.wait_cycles(1);
          waited++;
        end
        if (watch.first_ar == 0) begin
          hk_tb_log::error(
              $sformatf(
              "pass %0d: no refill read of process %0d while its job was posted", pass, area.proc));
          break;
        end
        launch = watch.first_ar + longint'(LAST_OFFSET / 2);
      end else begin
        launch = watch.desc_end + longint'(lead + offset - port_delay);
      end
      while (watch.cycle < launch && waited < 20000) begin
        env.wait_cycles(1);
        waited++;
      end
      env.apb.write(env.rings[0].reg_addr(RING_CTRL), 32'((env.rings[0].cap << 8) | 2));

      round = {killed};
      env.wait_jobs(round, 20000, "aborted retransmission");
      waited = 0;
      do begin
        env.wait_cycles(20);
        env.apb.read(env.rings[0].reg_addr(RING_STATUS), value);
        waited += 20;
      end while (!value[0] && waited < 4000);
      hk_tb_log::check(value[0] == 1'b1, $sformatf(
                       "ring 0 RING_STATUS reads %08h after the abort", value));
      env.apb.write(env.rings[0].reg_addr(RING_STATUS), 32'h1);
      waited = 0;
      while ((watch.refill_open() || watch.record_writes == 0) && waited < 4000) begin
        env.wait_cycles(1);
        waited++;
      end
      env.wait_cycles(50);
      env.apb.write(env.rings[0].reg_addr(RING_CTRL), env.rings[0].ctrl_value(1'b1));

      // a kill before the first address may move it, so only a later kill measures the lead
      if (watch.first_ar != 0 && watch.first_ar <= watch.kill)
        lead = int'(watch.first_ar - watch.desc_end);
      if (watch.first_ar != 0) begin
        seen = int'(longint'(watch.kill) - longint'(watch.first_ar));
      end else begin
        seen = int'(longint'(watch.kill) - longint'(watch.desc_end) - longint'(lead));
      end
      watch.disarm();
      if (!calibrating) port_delay += seen - offset;
      if (port_delay < 1) port_delay = 1;
      hk_tb_log::note($sformatf(
                      "pass %0d run %0d: kill at %0d from the first refill address (lead %0d), %0d bursts issued, %0d presented and %0d issued after the kill, record %0d cycles after the kill",
                      pass,
                      runs,
                      seen,
                      lead,
                      watch.refill_issued,
                      watch.presented_after_kill,
                      watch.issued_after_kill,
                      longint'(watch.record_aw) - longint'(watch.kill)
                      ));
      hk_tb_log::check(watch.kill != 0 && watch.record_aw > watch.kill, $sformatf(
                       "pass %0d run %0d: kill in cycle %0d, record address in cycle %0d",
                       pass,
                       runs,
                       watch.kill,
                       watch.record_aw
                       ));
      hk_tb_log::check(
          watch.record_writes == 1, $sformatf(
          "pass %0d run %0d: %0d record writes for the aborted job", pass, runs, watch.record_writes
          ));
      hk_tb_log::check(!watch.refill_open() && watch.refill_ended == watch.refill_issued, $sformatf(
                       "pass %0d run %0d: %0d of %0d refill bursts ended",
                       pass,
                       runs,
                       watch.refill_ended,
                       watch.refill_issued
                       ));
      if (seen >= FIRST_OFFSET && seen <= LAST_OFFSET) covered[seen] = 1'b1;
      runs++;
    end

    hk_tb_log::check(covered.size() == LAST_OFFSET - FIRST_OFFSET + 1, $sformatf(
                     "pass %0d: kills hit %0d of the %0d offsets in %0d runs",
                     pass,
                     covered.size(),
                     LAST_OFFSET - FIRST_OFFSET + 1,
                     runs
                     ));
    bench.settle();
  end
  env.slave.regions.delete();
  env.apb.write(REG_DMA_TIMEOUT, 32'(DMA_TIMEOUT_DEFAULT));
  bench.settle();

  // the image was never bound, so the retransmission refills it whole
  repeat (word.cfg.ncb()) zeros.push_back(0);
  job = bench.unlike_image(word, zeros, env.esn0_for(word.cfg, 1.0));
  env.submit(job, 1);
  round = {job};
  env.wait_jobs(round, 100000, "retransmission after the kills");
  env.finish();
endtask

// More images than soft buffer slots at this build's LLR_W, so that some are
// spilled, and a retransmission of every process that refills its image. Each
// retransmission is drawn so that a start from zeros would decode differently.
task hk_top_tests::spill_width();
  hk_spill_bench bench;
  hk_codeword words[$];
  hk_tb_job round[$];
  int count;
  int p;

  env.power_up();
  bench = new(env);
  bench.start();
  env.source.gap_pct = 5;
  env.setup_ring(0, 16, 16);
  env.setup_ring(1, 16, 16);

  // without a CRC an image is never released
  p = engines() < 4 ? engines() : 4;
  count = SB_SLOTS + 2;
  for (int n = 0; n < count; n++) begin
    hk_job_cfg cfg;
    cfg = env.decode_cfg(512, p, 3, 0, 0.5);
    cfg.crc_sel = 0;
    cfg.stop_crc = 0;
    cfg.stop_stab = 0;
    cfg.max_half = 2;
    words.push_back(bench.codeword(cfg));
    round.push_back(bench.transmission(words[n], words[n].cfg, env.esn0_for(cfg, 1.0)));
    env.submit(round[n], n % 2);
  end
  env.wait_jobs(round, 200000, "new data");
  bench.settle();
  hk_tb_log::check(bench.watch.areas_written() >= count - SB_SLOTS, $sformatf(
                   "%0d of %0d images spilled at LLR_W %0d, at least %0d must be",
                   bench.watch.areas_written(),
                   count,
                   env.llr_w,
                   count - SB_SLOTS
                   ));

  round = {};
  foreach (words[n]) begin
    int zeros[$];
    repeat (words[n].cfg.ncb()) zeros.push_back(0);
    round.push_back(bench.unlike_image(words[n], zeros, env.esn0_for(words[n].cfg, 1.0)));
    env.submit(round[n], (n + 1) % 2);
  end
  env.wait_jobs(round, 200000, "retransmissions");
  bench.settle();
  hk_tb_log::check(bench.watch.areas_read() >= count - SB_SLOTS, $sformatf(
                   "%0d spill areas read back at LLR_W %0d, at least %0d must be",
                   bench.watch.areas_read(),
                   env.llr_w,
                   count - SB_SLOTS
                   ));
  hk_tb_log::note($sformatf(
                  "LLR_W %0d: %0d areas written, %0d read",
                  env.llr_w,
                  bench.watch.areas_written(),
                  bench.watch.areas_read()
                  ));
  env.finish();
endtask
