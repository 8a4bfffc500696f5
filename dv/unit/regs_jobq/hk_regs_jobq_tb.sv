module hk_regs_jobq_tb;

  import hk_pkg::*;
  import hk_jobq_tb_pkg::*;

  localparam int NUM_MAP = 8;
  localparam int KMAX = 8192;
  localparam int LLR_W = 6;
  localparam int RADIX = 2;
  // CONFIG.DB as the specification gives it
  localparam bit CONFIG_DB = RADIX == 4;
  localparam int DECODE_STAGES = 5;
  localparam int ENC_STAGE = 5;
  localparam int RELEASE_LIMIT = 200;
  // a timed-out descriptor read whose response comes this many cycles after its done
  localparam int LATE_RESPONSE = 200;

  typedef struct {
    evt_kind_e kind;
    int        handle;
    status_e   status;
    bit        crc_ok;
    bit        nonconv;
    int        half_iters;
    int        pass_port;
  } tb_evt_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
    int                    ofs;
    int                    tag;
    int                    handle;
    int                    sent;
    int                    send_beats;
    longint                due;
    int                    fault;
    bit                    finished;
    longint                done_due;
    logic [127:0]          beat_data[DESC_BEATS];
  } tb_read_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    handle;
    int                    tag;
    logic [127:0]          data;
    longint                due;
    bit                    fail;
  } tb_write_t;

  // fetch faults
  localparam int FAULT_NONE = 0;
  localparam int FAULT_DATA = 1;
  localparam int FAULT_TIMEOUT = 2;
  localparam int FAULT_SLOW = 3;

  logic   clk;
  logic   rst_n;
  longint cycle;
  string  test_name;
  int     seed;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // dut ports
  hk_jobq_tb_apb_if apb_bus (.clk(clk));
  logic [NUM_RINGS-1:0] irq;
  hk_jobq_tb_apb apb;
  hk_jobq_tb_log log;

  hk_ctx_if ctx[NUM_UNITS] ();
  hk_evt_if events[NUM_UNITS] ();
  hk_kill_if kill_if ();
  hk_tag_if tag_if ();
  hk_post_if post_if ();
  hk_job_if job_if ();
  hk_dma_rd_if rd_if ();
  hk_dma_wr_if wr_if ();
  hk_csr_if csr_if ();
  hk_stat_if stat_if ();

  hk_regs_jobq #(
      .NUM_MAP(NUM_MAP),
      .KMAX(KMAX),
      .LLR_W(LLR_W),
      .RADIX(RADIX)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(apb_bus.paddr),
      .psel(apb_bus.psel),
      .penable(apb_bus.penable),
      .pwrite(apb_bus.pwrite),
      .pwdata(apb_bus.pwdata),
      .pstrb(apb_bus.pstrb),
      .pprot(apb_bus.pprot),
      .pready(apb_bus.pready),
      .prdata(apb_bus.prdata),
      .pslverr(apb_bus.pslverr),
      .irq(irq),
      .ctx(ctx),
      .events(events),
      .kill(kill_if),
      .tag(tag_if),
      .post(post_if),
      .enc_job(job_if),
      .desc_rd(rd_if),
      .cpl_wr(wr_if),
      .csr(csr_if),
      .stat(stat_if)
  );

  // unit side of the interface arrays
  logic     [NUM_UNITS-1:0] evt_valid_tb;
  job_evt_t                 evt_tb           [NUM_UNITS];
  logic     [NUM_UNITS-1:0] evt_ready_tb;
  logic     [NUM_UNITS-1:0] ctx_req_valid_tb;
  handle_t                  ctx_req_handle_tb[NUM_UNITS];
  logic     [NUM_UNITS-1:0] ctx_req_ready_tb;
  logic     [NUM_UNITS-1:0] ctx_rsp_valid_tb;
  job_ctx_t                 ctx_rsp_tb       [NUM_UNITS];

  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    assign events[u].valid = evt_valid_tb[u];
    assign events[u].evt = evt_tb[u];
    assign evt_ready_tb[u] = events[u].ready;
    assign ctx[u].req_valid = ctx_req_valid_tb[u];
    assign ctx[u].req_handle = ctx_req_handle_tb[u];
    assign ctx_req_ready_tb[u] = ctx[u].req_ready;
    assign ctx_rsp_valid_tb[u] = ctx[u].rsp_valid;
    assign ctx_rsp_tb[u] = ctx[u].rsp_ctx;
  end

  // lookups from the demapper model and from the expiry race
  logic model_lookup_valid;
  tag_t model_lookup_tag;
  logic race_lookup_valid;
  tag_t race_lookup_tag;
  logic dropped_tb;
  logic test_dropped;

  assign tag_if.lookup_valid = model_lookup_valid || race_lookup_valid;
  assign tag_if.lookup_tag = race_lookup_valid ? race_lookup_tag : model_lookup_tag;
  assign tag_if.dropped = dropped_tb || test_dropped;

  function automatic int urange(int low, int high);
    return desc_lib::urange(low, high);
  endfunction

  function automatic desc_t random_desc(bit decode, int num_map, int kmax, int tag, int proc,
                                        bit db = 1'b0);
    return desc_lib::random_desc(decode, num_map, kmax, tag, proc, db);
  endfunction

  function automatic desc_t break_desc(desc_t d, int code, int num_map, int kmax);
    return desc_lib::break_desc(d, code, num_map, kmax);
  endfunction

  function automatic void fail(string msg);
    log.fail(msg, cycle);
  endfunction

  function automatic void check(bit ok, string msg);
    log.check(ok, msg, cycle);
  endfunction

  // ------------------------------------------------------------------
  // test knobs
  int rd_ready_pct;
  int rd_latency_min;
  int rd_latency_max;
  int wr_req_ready_pct;
  int wr_data_ready_pct;
  int wr_latency_min;
  int wr_latency_max;
  int job_ready_pct;
  int post_ready_pct;
  int release_max;
  bit model_enable;
  bit proc_used         [64];
  bit cpl_err_clearing;
  bit traffic_stop;
  bit traffic_running;
  int abort_limit;

  task automatic default_knobs();
    rd_ready_pct = 70;
    rd_latency_min = 4;
    rd_latency_max = 40;
    wr_req_ready_pct = 70;
    wr_data_ready_pct = 70;
    wr_latency_min = 2;
    wr_latency_max = 30;
    job_ready_pct = 60;
    post_ready_pct = 60;
    release_max = 150;
  endtask

  // ------------------------------------------------------------------
  // memory and software view of the rings
  hk_jobq_tb_mem        memory;
  logic          [47:0] sw_ring_base      [NUM_RINGS];
  int                   sw_ring_size      [NUM_RINGS];
  int                   sw_tail           [NUM_RINGS];
  int                   sw_head           [NUM_RINGS];
  logic          [47:0] sw_cq_base        [NUM_RINGS];
  int                   sw_cq_size        [NUM_RINGS];
  int                   exp_cq_tail       [NUM_RINGS];
  bit                   exp_phase         [NUM_RINGS];
  bit                   cq_auto           [NUM_RINGS];
  longint               abort_at          [NUM_RINGS];
  hk_jobq_tb_job        fetch_queue       [NUM_RINGS] [$];
  hk_jobq_tb_job        job_of_handle     [JOB_SLOTS];
  hk_jobq_tb_job        last_job_of_handle[JOB_SLOTS];
  hk_jobq_tb_job        all_jobs          [        $];
  hk_jobq_tb_job        cpl_order         [NUM_RINGS] [$];
  int                   job_count;
  longint               fetch_count;
  longint               last_dispatch_seq;
  int                   exp_dropped;
  int                   records_ok        [NUM_RINGS];
  int                   records_lost      [NUM_RINGS];
  longint               exp_stat          [NUM_RINGS] [6];
  int                   status_count      [       16];
  int                   release_due       [        $];

  // ------------------------------------------------------------------
  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    apb.cycles = cycle;
    apb.write(addr, data);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    apb.cycles = cycle;
    apb.read(addr, data);
  endtask

  function automatic logic [11:0] ring_reg(int ring, logic [11:0] offset);
    return 12'h100 + 12'(ring * 'h40) + offset;
  endfunction

  function automatic logic [11:0] stat_reg(int ring, logic [11:0] offset);
    return 12'h400 + 12'(ring * 'h20) + offset;
  endfunction

  // ------------------------------------------------------------------
  // reset and setup
  task automatic drive_idle();
    apb.idle();
  endtask

  task automatic apply_reset(int cycles);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  task automatic clear_model();
    for (int r = 0; r < NUM_RINGS; r++) begin
      fetch_queue[r].delete();
      cpl_order[r].delete();
      sw_tail[r] = 0;
      sw_head[r] = 0;
      exp_cq_tail[r] = 0;
      exp_phase[r] = 1'b1;
      cq_auto[r] = 1'b1;
      records_ok[r] = 0;
      records_lost[r] = 0;
      for (int i = 0; i < 6; i++) exp_stat[r][i] = 0;
    end
    for (int h = 0; h < JOB_SLOTS; h++) begin
      job_of_handle[h] = null;
    end
    all_jobs.delete();
    last_dispatch_seq = -1;
    exp_dropped = 0;
    for (int i = 0; i < 16; i++) status_count[i] = 0;
    release_due.delete();
  endtask

  task automatic setup_ring(int ring, int size, int cq_size, int cap);
    logic [47:0] base;
    logic [47:0] cq_base;
    base = {16'(ring + 1), 25'($urandom), 7'h0};
    cq_base = {16'(ring + 'h100), 28'($urandom), 4'h0};
    sw_ring_base[ring] = base;
    sw_ring_size[ring] = size;
    sw_cq_base[ring] = cq_base;
    sw_cq_size[ring] = cq_size;
    sw_tail[ring] = 0;
    sw_head[ring] = 0;
    exp_cq_tail[ring] = 0;
    exp_phase[ring] = 1'b1;
    apb_write(ring_reg(ring, RING_BASE_LO), base[31:0]);
    apb_write(ring_reg(ring, RING_BASE_HI), {16'h0, base[47:32]});
    apb_write(ring_reg(ring, RING_SIZE), 32'(size));
    apb_write(ring_reg(ring, RING_CQ_BASE_LO), cq_base[31:0]);
    apb_write(ring_reg(ring, RING_CQ_BASE_HI), {16'h0, cq_base[47:32]});
    apb_write(ring_reg(ring, RING_CQ_SIZE), 32'(cq_size));
    apb_write(ring_reg(ring, RING_IRQ_ENABLE), 32'h7);
    apb_write(ring_reg(ring, RING_CTRL), {21'h0, 3'(cap), 8'h01});
  endtask

  // software places a descriptor and moves the tail
  function automatic hk_jobq_tb_job new_job(int ring, desc_t d);
    hk_jobq_tb_job job;
    job = new(job_count++);
    job.ring = ring;
    job.desc = d;
    job.words = desc_lib::pack(d);
    job.code = desc_lib::check_code(d, NUM_MAP, KMAX, CONFIG_DB);
    job.decode = d.job_type == 1;
    job.burst_delay = urange(0, 40);
    for (int s = 0; s < 6; s++) job.stage_cycles[s] = urange(3, 30);
    job.crc_ok = 1'($urandom);
    job.nonconv = 1'($urandom);
    job.half_iters = urange(1, 63);
    job.pending_tail = urange(0, 20);
    job.read_tail = urange(0, 20);
    return job;
  endfunction

  // software waits for room, one entry of the ring stays unused
  task automatic submit(hk_jobq_tb_job job, bit move_tail = 1'b1);
    int ring;
    ring = job.ring;
    while ((sw_tail[ring] + 1) % sw_ring_size[ring] == sw_head[ring]) begin
      logic [31:0] head;
      if (!move_tail) apb_write(ring_reg(ring, RING_TAIL), 32'(sw_tail[ring]));
      apb_read(ring_reg(ring, RING_HEAD), head);
      sw_head[ring] = int'(head);
      if ((sw_tail[ring] + 1) % sw_ring_size[ring] == sw_head[ring]) wait_cycles(50);
    end
    job.slot = sw_tail[ring];
    job.written_at = cycle;
    memory.write_desc(sw_ring_base[ring] + 48'(128 * job.slot), job.words);
    sw_tail[ring] = (sw_tail[ring] + 1) % sw_ring_size[ring];
    fetch_queue[ring].push_back(job);
    all_jobs.push_back(job);
    if (move_tail) begin
      apb_write(ring_reg(ring, RING_TAIL), 32'(sw_tail[ring]));
    end
  endtask

  task automatic move_tail(int ring);
    apb_write(ring_reg(ring, RING_TAIL), 32'(sw_tail[ring]));
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // ------------------------------------------------------------------
  // descriptor reads
  tb_read_t reads[$];
  longint late_until;
  // a test may hold the read ends and let one go in a chosen cycle
  bit rd_done_hold;
  bit rd_done_release_now;
  // descriptor reads from the cycle after their handshake to the cycle of their done
  logic [JOB_SLOTS-1:0] desc_rd_pending_tb;

  initial begin
    rd_if.req_ready = 1'b0;
    rd_if.data_valid = 1'b0;
    rd_if.done_valid = 1'b0;
    desc_rd_pending_tb = '0;
    forever begin
      @(posedge clk);
      #1;
      rd_if.req_ready  = rst_n && urange(1, 100) <= rd_ready_pct;
      rd_if.data_valid = 1'b0;
      rd_if.data_err   = 1'b0;
      rd_if.done_valid = 1'b0;
      rd_if.done_err   = 1'b0;
      if (rst_n) begin
        automatic int ready_beats[$];
        automatic int ready_done [$];
        for (int i = 0; i < reads.size(); i++) begin
          if (!reads[i].finished && reads[i].due <= cycle && reads[i].sent < reads[i].send_beats) begin
            ready_beats.push_back(i);
          end
          if (!reads[i].finished && reads[i].sent >= reads[i].send_beats
              && reads[i].done_due <= cycle) begin
            ready_done.push_back(i);
          end
        end
        if (ready_beats.size() > 0) begin
          automatic int i;
          automatic int beat;
          i = ready_beats[urange(0, ready_beats.size()-1)];
          beat = reads[i].sent;
          rd_if.data_valid = 1'b1;
          rd_if.data = reads[i].beat_data[beat];
          rd_if.data_ofs = DMA_OFS_W'(reads[i].ofs + beat);
          rd_if.data_handle = handle_t'(reads[i].handle);
          rd_if.data_tag = 4'(reads[i].tag);
          rd_if.data_err = reads[i].fault == FAULT_DATA && beat == 2;
          reads[i].sent++;
          if (reads[i].sent == reads[i].send_beats) begin
            reads[i].done_due = cycle + urange(0, 3) + (reads[i].fault == FAULT_TIMEOUT ? 120 : 0);
          end
        end
        if (ready_done.size() > 0 && (!rd_done_hold || rd_done_release_now)) begin
          automatic int i;
          rd_done_release_now = 1'b0;
          i = ready_done[0];
          rd_if.done_valid = 1'b1;
          rd_if.done_handle = handle_t'(reads[i].handle);
          rd_if.done_tag = 4'(reads[i].tag);
          rd_if.done_err = reads[i].fault == FAULT_DATA || reads[i].fault == FAULT_TIMEOUT;
          reads[i].finished = 1'b1;
          if (reads[i].fault == FAULT_TIMEOUT && cycle + LATE_RESPONSE > late_until) begin
            late_until = cycle + LATE_RESPONSE;
          end
          if (job_of_handle[reads[i].handle] != null) begin
            job_of_handle[reads[i].handle].read_done = 1'b1;
            job_of_handle[reads[i].handle].read_done_at = cycle;
          end
        end
        while (reads.size() > 0 && reads[0].finished) void'(reads.pop_front());
      end
      desc_rd_pending_tb = '0;
      if (rst_n) begin
        foreach (reads[i]) begin
          if (!reads[i].finished) desc_rd_pending_tb[reads[i].handle] = 1'b1;
        end
      end
      @(negedge clk);
      if (rst_n && rd_if.req_valid && rd_if.req_ready) begin
        accept_read();
      end
    end
  end

  function automatic void accept_read();
    tb_read_t rd;
    hk_jobq_tb_job job;
    int ring;
    ring = -1;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (fetch_queue[r].size() > 0 && rd_if.req_addr >= sw_ring_base[r]
          && rd_if.req_addr < sw_ring_base[r] + 48'(128 * sw_ring_size[r])) begin
        ring = r;
      end
    end
    if (ring < 0) begin
      fail($sformatf("descriptor read of 0x%012x matches no written descriptor", rd_if.req_addr));
      return;
    end
    job = fetch_queue[ring].pop_front();
    check(rd_if.req_addr == sw_ring_base[ring] + 48'(128 * job.slot), $sformatf(
          "ring %0d read 0x%012x, expected slot %0d", ring, rd_if.req_addr, job.slot));
    check(rd_if.req_beats == 16'(DESC_BEATS), "descriptor read is not 8 beats");
    check(job_of_handle[rd_if.req_handle] == null, $sformatf(
          "handle %0d fetched while still in use", rd_if.req_handle));
    job.handle = int'(rd_if.req_handle);
    if (job.aborted && cycle > job.abort_at + 5) begin
      job.aborted = 1'b0;
    end
    job.fetched = 1'b1;
    job.fetched_at = cycle;
    job.fetch_seq = fetch_count++;
    job_of_handle[rd_if.req_handle] = job;
    last_job_of_handle[rd_if.req_handle] = job;
    rd.addr = rd_if.req_addr;
    rd.beats = int'(rd_if.req_beats);
    rd.ofs = int'(rd_if.req_ofs);
    rd.tag = int'(rd_if.req_tag);
    rd.handle = int'(rd_if.req_handle);
    rd.sent = 0;
    rd.fault = job.fetch_fault;
    rd.send_beats = job.fetch_fault == FAULT_TIMEOUT ? urange(0, rd.beats - 1) : rd.beats;
    rd.due = cycle + urange(rd_latency_min, rd_latency_max) +
        (job.fetch_fault == FAULT_SLOW ? 400 : 0);
    rd.finished = 1'b0;
    rd.done_due = 0;
    // the memory is read when the request is taken, so software may reuse the entry at once
    for (int b = 0; b < DESC_BEATS; b++) rd.beat_data[b] = memory.read(rd.addr + 48'(16 * b));
    reads.push_back(rd);
  endfunction

  // ------------------------------------------------------------------
  // completion writes
  tb_write_t writes          [$];
  bit        write_data_owed;
  tb_write_t write_accepted;
  // a test may hold the responses and let one go in a chosen cycle
  bit        wr_hold;
  bit        wr_release_now;

  initial begin
    wr_if.req_ready  = 1'b0;
    wr_if.data_ready = 1'b0;
    wr_if.done_valid = 1'b0;
    write_data_owed  = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      wr_if.req_ready  = rst_n && !write_data_owed && urange(1, 100) <= wr_req_ready_pct;
      wr_if.data_ready = rst_n && write_data_owed && urange(1, 100) <= wr_data_ready_pct;
      wr_if.done_valid = 1'b0;
      wr_if.done_err   = 1'b0;
      wr_if.done_spill = 1'b0;
      wr_if.done_proc  = '0;
      if (rst_n) begin
        automatic int ready[$];
        for (int i = 0; i < writes.size(); i++) begin
          if (writes[i].due <= cycle) ready.push_back(i);
        end
        if (ready.size() > 0 && (!wr_hold || wr_release_now)) begin
          automatic int i;
          automatic tb_write_t wr;
          wr_release_now = 1'b0;
          i = ready[urange(0, ready.size()-1)];
          wr = writes[i];
          writes.delete(i);
          wr_if.done_valid = 1'b1;
          wr_if.done_handle = handle_t'(wr.handle);
          wr_if.done_tag = 4'(wr.tag);
          wr_if.done_err = wr.fail;
          record_written(wr);
        end
      end
      @(negedge clk);
      if (rst_n && wr_if.req_valid && wr_if.req_ready) begin
        automatic hk_jobq_tb_job job;
        job = job_of_handle[wr_if.req_handle];
        check(wr_if.req_beats == 16'd1, "completion write is not one beat");
        check(!wr_if.req_spill, "completion write marked as spill");
        write_accepted.addr = wr_if.req_addr;
        write_accepted.handle = int'(wr_if.req_handle);
        write_accepted.tag = int'(wr_if.req_tag);
        write_accepted.fail = job != null && job.cpl_fault;
        write_data_owed = 1'b1;
        if (job == null) begin
          fail($sformatf("completion write for handle %0d with no job", wr_if.req_handle));
        end
      end else if (rst_n && wr_if.data_valid && wr_if.data_ready) begin
        check(write_data_owed, "completion data without a request");
        check(wr_if.data_strb == 16'hFFFF && wr_if.data_last, "completion beat strobes or last");
        write_accepted.data = wr_if.data;
        write_accepted.due  = cycle + urange(wr_latency_min, wr_latency_max);
        writes.push_back(write_accepted);
        write_data_owed = 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // scoreboard of completion records

  // Descriptors are validated in fetch order, so a descriptor waits for the reads of those
  // fetched before it. Its validation end is at least 12 cycles after the last of them.
  function automatic longint validation_end(hk_jobq_tb_job job);
    longint ready;
    ready = job.read_done_at;
    foreach (all_jobs[i]) begin
      if (all_jobs[i].fetched && all_jobs[i].fetch_seq < job.fetch_seq && all_jobs[i].read_done
          && all_jobs[i].read_done_at > ready) begin
        ready = all_jobs[i].read_done_at;
      end
    end
    return ready + 12;
  endfunction

  function automatic bit status_allowed(hk_jobq_tb_job job, status_e status);
    status_e normal;
    bit normal_known;
    bit exact;
    longint ended;
    normal_known = 1'b1;
    exact = 1'b0;
    ended = -1;
    if (job.fetch_fault == FAULT_DATA || job.fetch_fault == FAULT_TIMEOUT) begin
      normal = ST_FETCH_ERR;
      ended  = validation_end(job);
    end else if (job.code != 0) begin
      normal = ST_INVALID;
      ended  = validation_end(job);
    end else if (job.has_override) begin
      normal = job.override_status;
      ended  = job.end_known ? job.ended_at : validation_end(job);
    end else if (job.end_known) begin
      normal = job.end_status;
      ended  = job.ended_at;
      exact  = 1'b1;
    end else begin
      normal_known = 1'b0;
    end
    // a unit end is seen in its own cycle, and abort_at is the cycle after the write
    if (job.aborted && exact) begin
      return status == (ended >= job.abort_at ? ST_ABORTED : normal);
    end
    if (job.aborted) begin
      if (status == ST_ABORTED) begin
        return !normal_known || ended < 0 || ended >= job.abort_at - 3;
      end
      return normal_known && status == normal && ended <= job.abort_at + 80;
    end
    return normal_known && status == normal;
  endfunction

  function automatic void record_written(tb_write_t wr);
    hk_jobq_tb_job job;
    cpl_t rec;
    int ring;
    bit ok;
    bit decode;
    job = job_of_handle[wr.handle];
    if (job == null) return;
    ring = job.ring;
    rec = cpl_t'(wr.data);
    job_of_handle[wr.handle] = null;
    if (job.proc_slot >= 0) proc_used[job.proc_slot] = 1'b0;
    check(!job.completed, $sformatf("job %0d completed twice", job.id));
    job.completed = 1'b1;
    job.record_status = rec.status;
    check(wr.tag == ring, $sformatf("completion tag %0d for ring %0d", wr.tag, ring));
    check(wr.addr == sw_cq_base[ring] + 48'(16 * exp_cq_tail[ring]), $sformatf(
          "ring %0d record at 0x%012x, expected entry %0d", ring, wr.addr, exp_cq_tail[ring]));
    check(status_allowed(job, rec.status), $sformatf(
          "job %0d ring %0d slot %0d: status %0d not expected (code %0d fault %0d ovr %0d end %0d/%0d aborted %0d)",
          job.id,
          ring,
          job.slot,
          rec.status,
          job.code,
          job.fetch_fault,
          job.has_override ? int'(job.override_status) : -1,
          job.end_known,
          int'(job.end_status),
          job.aborted
          ));
    ok = rec.status == ST_OK;
    decode = job.decode;
    check(rec.detail == (rec.status == ST_INVALID ? 8'(job.code) : 8'h0), $sformatf(
          "job %0d detail %0d, code %0d", job.id, rec.detail, job.code));
    check(rec.ring_slot == 16'(job.slot), $sformatf("job %0d ring slot %0d", job.id, rec.ring_slot
          ));
    if (job.fetch_fault == FAULT_DATA || job.fetch_fault == FAULT_TIMEOUT) begin
      check(rec.tag == '0 && !rec.encode, $sformatf("job %0d fetch error shows tag or type", job.id
            ));
    end else begin
      check(rec.tag == 16'(job.desc.tag), $sformatf("job %0d tag %0h", job.id, rec.tag));
      check(rec.encode == (job.desc.job_type == 2), $sformatf("job %0d encode flag", job.id));
    end
    if (ok && decode) begin
      check(
          rec.crc_ok == job.crc_ok && rec.nonconv == job.nonconv
            && rec.half_iters == 8'(job.half_iters),
          $sformatf("job %0d result fields", job.id));
    end else begin
      check(!rec.crc_ok && !rec.nonconv && rec.half_iters == '0, $sformatf(
            "job %0d result fields not zero", job.id));
    end
    check(rec.ecc_corrected == 16'(job.ecc_sent > 65535 ? 65535 : job.ecc_sent), $sformatf(
          "job %0d ecc %0d, sent %0d", job.id, rec.ecc_corrected, job.ecc_sent));
    check(rec.phase == exp_phase[ring], $sformatf("job %0d phase %0d", job.id, rec.phase));
    check(rec.rsvd0 == '0 && rec.rsvd2 == '0 && rec.rsvd3 == '0, "reserved record bits");
    if (wr.fail) begin
      job.record_lost = 1'b1;
      records_lost[ring]++;
    end else begin
      records_ok[ring]++;
      exp_cq_tail[ring] = (exp_cq_tail[ring] + 1) % sw_cq_size[ring];
      if (exp_cq_tail[ring] == 0) exp_phase[ring] = !exp_phase[ring];
      memory.write(wr.addr, wr.data);
      if (ok) begin
        exp_stat[ring][0]++;
      end else begin
        exp_stat[ring][1]++;
      end
      if (ok && decode) begin
        if (job.desc.crc != 0 && !job.crc_ok) exp_stat[ring][2]++;
        if (job.nonconv) exp_stat[ring][3]++;
        exp_stat[ring][4] += job.half_iters;
        exp_stat[ring][5] += job.desc.k - job.desc.filler;
      end
    end
    cpl_order[ring].push_back(job);
    status_count[rec.status[3:0]]++;
    if (rec.status == ST_OK && job.decode && rec.crc_ok) release_due.push_back(job.desc.proc);
  endfunction

  // ------------------------------------------------------------------
  // unit models
  tb_evt_t                       evq                [NUM_UNITS] [        $];
  bit                            um_active          [JOB_SLOTS];
  hk_jobq_tb_job                 um_job             [JOB_SLOTS];
  int                            um_stage           [JOB_SLOTS];
  int                            um_timer           [JOB_SLOTS];
  bit                            um_held            [JOB_SLOTS] [NUM_UNITS];
  bit                            um_stalled         [JOB_SLOTS];
  bit                            um_finished        [JOB_SLOTS];
  bit                            um_killed          [JOB_SLOTS];
  longint                        um_killed_at       [JOB_SLOTS];
  longint                        um_release_at      [JOB_SLOTS] [NUM_UNITS];
  longint                        pending_until      [JOB_SLOTS];
  bit                            pending_held       [JOB_SLOTS];
  logic          [JOB_SLOTS-1:0] wr_pending_tb;
  longint                        read_until         [JOB_SLOTS];
  bit                            read_held          [JOB_SLOTS];
  logic          [JOB_SLOTS-1:0] unit_rd_pending_tb;
  // context reads
  int                            ctx_todo           [NUM_UNITS] [        $];
  hk_jobq_tb_job                 ctx_todo_job       [NUM_UNITS] [        $];
  hk_jobq_tb_job                 ctx_owed           [NUM_UNITS] [        $];
  // bursts
  int                            burst_tags         [        $];
  longint                        burst_due          [        $];
  hk_jobq_tb_job                 burst_job          [        $];
  bit                            lookup_busy;
  int                            lookup_stage;
  tag_t                          lookup_tag_q;
  bit                            drop_pulse;
  int                            post_seen          [JOB_SLOTS];

  assign csr_if.job_wr_pending = wr_pending_tb;
  assign csr_if.job_rd_pending = desc_rd_pending_tb | unit_rd_pending_tb;

  function automatic void clear_units();
    for (int u = 0; u < NUM_UNITS; u++) begin
      evq[u].delete();
      ctx_todo[u].delete();
      ctx_todo_job[u].delete();
      ctx_owed[u].delete();
    end
    for (int h = 0; h < JOB_SLOTS; h++) begin
      um_active[h] = 1'b0;
      um_job[h] = null;
      um_stalled[h] = 1'b0;
      um_finished[h] = 1'b0;
      um_killed[h] = 1'b0;
      pending_held[h] = 1'b0;
      pending_until[h] = -1;
      read_held[h] = 1'b0;
      read_until[h] = -1;
      for (int u = 0; u < NUM_UNITS; u++) begin
        um_held[h][u] = 1'b0;
        um_release_at[h][u] = -1;
      end
    end
    wr_pending_tb = '0;
    unit_rd_pending_tb = '0;
    burst_tags.delete();
    burst_due.delete();
    burst_job.delete();
    lookup_busy = 1'b0;
    drop_pulse  = 1'b0;
    reads.delete();
    writes.delete();
    write_data_owed = 1'b0;
  endfunction

  function automatic void queue_ctx_read(int unit, hk_jobq_tb_job job);
    ctx_todo[unit].push_back(job.handle);
    ctx_todo_job[unit].push_back(job);
  endfunction

  function automatic void start_stage(int h, int stage);
    um_stage[h] = stage;
    um_timer[h] = um_job[h].stage_cycles[stage];
  endfunction

  function automatic void schedule_burst(hk_jobq_tb_job job, int delay);
    burst_tags.push_back(job.desc.tag);
    burst_due.push_back(cycle + delay);
    burst_job.push_back(job);
  endfunction

  function automatic void take_over(int h, int unit, hk_jobq_tb_job job);
    um_active[h] = 1'b1;
    um_job[h] = job;
    um_stalled[h] = 1'b0;
    um_finished[h] = 1'b0;
    um_killed[h] = 1'b0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      um_held[h][u] = 1'b0;
      um_release_at[h][u] = -1;
    end
    um_held[h][unit] = 1'b1;
    start_stage(h, unit);
    queue_ctx_read(unit, job);
    if (unit == UNIT_ENC) begin
      read_held[h]  = 1'b1;
      read_until[h] = -1;
    end
  endfunction

  // stage progress, run once per cycle before events go out
  function automatic void advance_jobs();
    for (int h = 0; h < JOB_SLOTS; h++) begin
      hk_jobq_tb_job job;
      int stage;
      if (!um_active[h] || um_killed[h] || um_stalled[h] || um_finished[h]) continue;
      job   = um_job[h];
      stage = um_stage[h];
      if ((stage == UNIT_SOFTBUF || stage == UNIT_ITER) && urange(1, 100) <= job.ecc_percent) begin
        tb_evt_t e;
        e.kind = EVT_ECC_CORR;
        e.handle = h;
        e.pass_port = -1;
        evq[stage].push_back(e);
      end
      if (um_timer[h] > 0) begin
        um_timer[h]--;
        continue;
      end
      if (job.hold_stage == stage) continue;
      if (job.error_stage == stage) begin
        tb_evt_t e;
        e.kind = EVT_ERROR;
        e.handle = h;
        e.status = job.error_status;
        e.pass_port = -1;
        evq[stage].push_back(e);
        um_stalled[h] = 1'b1;
      end else if (stage == UNIT_CRC_OUT || stage == ENC_STAGE) begin
        tb_evt_t e;
        e.kind = EVT_DONE;
        e.handle = h;
        e.crc_ok = job.crc_ok;
        e.nonconv = job.nonconv;
        e.half_iters = job.half_iters;
        e.pass_port = -1;
        evq[stage].push_back(e);
        um_finished[h] = 1'b1;
      end else begin
        tb_evt_t e;
        e.kind = EVT_TAKE;
        e.handle = h;
        e.pass_port = stage;
        evq[stage+1].push_back(e);
        um_stalled[h] = 1'b1;
      end
    end
  endfunction

  // kill seen: every holder releases within the limit
  function automatic void watch_kills();
    for (int h = 0; h < JOB_SLOTS; h++) begin
      if (!um_active[h]) continue;
      if (kill_if.kill[h] && !um_killed[h]) begin
        um_killed[h] = 1'b1;
        um_killed_at[h] = cycle;
      end
      if (um_killed[h]) begin
        for (int u = 0; u < NUM_UNITS; u++) begin
          if (um_held[h][u] && um_release_at[h][u] < 0) begin
            um_release_at[h][u] = cycle + urange(1, release_max);
          end
        end
      end
    end
  endfunction

  function automatic void emit(int u, tb_evt_t e);
    int h;
    h = e.handle;
    evt_valid_tb[u] = 1'b1;
    evt_tb[u].kind = e.kind;
    evt_tb[u].handle = handle_t'(h);
    evt_tb[u].status = e.kind == EVT_ERROR ? e.status : status_e'($urandom_range(11, 0));
    evt_tb[u].crc_ok = e.kind == EVT_DONE ? e.crc_ok : 1'($urandom);
    evt_tb[u].nonconv = e.kind == EVT_DONE ? e.nonconv : 1'($urandom);
    evt_tb[u].half_iters = e.kind == EVT_DONE ? 6'(e.half_iters) : 6'($urandom);
    case (e.kind)
      EVT_TAKE: begin
        tb_evt_t pass;
        um_held[h][u] = 1'b1;
        pass.kind = EVT_PASS;
        pass.handle = h;
        pass.pass_port = -1;
        evq[e.pass_port].push_front(pass);
        start_stage(h, u);
        um_stalled[h] = 1'b0;
        queue_ctx_read(u, um_job[h]);
        if (u == UNIT_CRC_OUT) begin
          pending_held[h]  = 1'b1;
          pending_until[h] = -1;
        end
      end
      EVT_PASS: um_held[h][u] = 1'b0;
      EVT_DONE: begin
        um_held[h][u] = 1'b0;
        um_job[h].end_known = 1'b1;
        um_job[h].end_status = ST_OK;
        um_job[h].ended_at = cycle;
        if (pending_held[h]) begin
          pending_until[h] = cycle + um_job[h].pending_tail;
        end
        if (u == UNIT_ENC && read_held[h]) begin
          read_until[h] = cycle;
        end
      end
      EVT_ERROR: begin
        if (!um_job[h].end_known) begin
          um_job[h].end_known  = 1'b1;
          um_job[h].end_status = e.status;
          um_job[h].ended_at   = cycle;
        end
      end
      EVT_RELEASED: begin
        um_held[h][u] = 1'b0;
        if (u == UNIT_CRC_OUT && pending_held[h]) begin
          pending_until[h] = cycle + um_job[h].pending_tail;
        end
        // the payload read of a released encode job runs on for its tail
        if (u == UNIT_ENC && read_held[h]) begin
          read_until[h] = cycle + um_job[h].read_tail;
        end
      end
      default:  um_job[h].ecc_sent++;
    endcase
  endfunction

  function automatic void drive_events();
    for (int u = NUM_UNITS - 1; u >= 0; u--) begin
      bit sent;
      evt_valid_tb[u] = 1'b0;
      sent = 1'b0;
      for (int h = 0; h < JOB_SLOTS && !sent; h++) begin
        if (um_active[h] && um_held[h][u] && um_release_at[h][u] >= 0
            && um_release_at[h][u] <= cycle) begin
          tb_evt_t e;
          e.kind = EVT_RELEASED;
          e.handle = h;
          e.pass_port = -1;
          check(cycle - um_killed_at[h] <= RELEASE_LIMIT, "model released late");
          emit(u, e);
          um_release_at[h][u] = -1;
          sent = 1'b1;
        end
      end
      while (!sent && evq[u].size() > 0) begin
        tb_evt_t e;
        e = evq[u].pop_front();
        if (!um_active[e.handle] || um_killed[e.handle] || kill_if.kill[e.handle]) begin
          continue;
        end
        emit(u, e);
        sent = 1'b1;
      end
    end
    for (int h = 0; h < JOB_SLOTS; h++) begin
      bit any;
      if (pending_held[h] && pending_until[h] >= 0 && pending_until[h] <= cycle) begin
        pending_held[h] = 1'b0;
      end
      wr_pending_tb[h] = pending_held[h];
      if (read_held[h] && read_until[h] >= 0 && read_until[h] <= cycle) begin
        read_held[h] = 1'b0;
      end
      unit_rd_pending_tb[h] = read_held[h];
      if (!um_active[h]) continue;
      any = 1'b0;
      for (int u = 0; u < NUM_UNITS; u++) any = any | um_held[h][u];
      if (!any && (um_finished[h] || um_killed[h])) begin
        um_active[h] = 1'b0;
      end
    end
  endfunction

  initial begin
    evt_valid_tb = '0;
    ctx_req_valid_tb = '0;
    model_lookup_valid = 1'b0;
    dropped_tb = 1'b0;
    job_if.ready = 1'b0;
    post_if.ready = 1'b0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      evt_tb[u] = '0;
      ctx_req_handle_tb[u] = '0;
    end
    forever begin
      @(posedge clk);
      #1;
      if (!rst_n || !model_enable) begin
        evt_valid_tb = '0;
        model_lookup_valid = 1'b0;
        dropped_tb = 1'b0;
        job_if.ready = 1'b0;
        post_if.ready = 1'b0;
        wr_pending_tb = '0;
        unit_rd_pending_tb = '0;
        // stopped units still hold their context requests until they are taken or reset
        if (rst_n) drive_ctx_requests(1'b0);
        else ctx_req_valid_tb = '0;
      end else begin
        watch_kills();
        advance_jobs();
        drive_events();
        drive_ctx_requests(1'b1);
        // burst headers
        dropped_tb = drop_pulse;
        drop_pulse = 1'b0;
        if (!lookup_busy && burst_tags.size() > 0 && burst_due[0] <= cycle) begin
          model_lookup_valid = 1'b1;
          model_lookup_tag = tag_t'(burst_tags[0]);
          lookup_tag_q = tag_t'(burst_tags[0]);
          void'(burst_tags.pop_front());
          void'(burst_due.pop_front());
          void'(burst_job.pop_front());
          lookup_busy  = 1'b1;
          lookup_stage = 0;
        end else begin
          model_lookup_valid = 1'b0;
        end
        job_if.ready  = urange(1, 100) <= job_ready_pct;
        post_if.ready = urange(1, 100) <= post_ready_pct;
      end
      @(negedge clk);
      if (rst_n && model_enable) begin
        sample_units();
      end else if (rst_n) begin
        sample_ctx();
      end
    end
  end

  // the handle of an idle port carries noise while the units run
  function automatic void drive_ctx_requests(bit noise);
    for (int u = 0; u < NUM_UNITS; u++) begin
      ctx_req_valid_tb[u] = ctx_todo[u].size() > 0;
      if (ctx_todo[u].size() > 0) ctx_req_handle_tb[u] = handle_t'(ctx_todo[u][0]);
      else if (noise) ctx_req_handle_tb[u] = handle_t'($urandom);
    end
  endfunction

  // context reads, taken and answered
  function automatic void sample_ctx();
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (ctx_rsp_valid_tb[u]) begin
        hk_jobq_tb_job job;
        job_ctx_t want;
        if (ctx_owed[u].size() == 0) begin
          fail($sformatf("unit %0d got a context it did not ask for", u));
        end else begin
          job  = ctx_owed[u].pop_front();
          want = desc_lib::ctx_of(job.desc, job.ring, job.slot);
          check(ctx_rsp_tb[u] == want, $sformatf("unit %0d context of job %0d differs", u, job.id));
        end
      end
      if (ctx_req_valid_tb[u] && ctx_req_ready_tb[u]) begin
        void'(ctx_todo[u].pop_front());
        ctx_owed[u].push_back(ctx_todo_job[u].pop_front());
      end
    end
  endfunction

  function automatic void sample_units();
    // a crc pass frees the process image once
    if (post_if.rel_valid) begin
      if (release_due.size() == 0) begin
        fail($sformatf("process %0d released without a passing block", post_if.rel_proc));
      end else begin
        check(int'(post_if.rel_proc) == release_due.pop_front(), "released process");
      end
    end
    sample_ctx();
    // lookup answer two cycles after the request
    if (lookup_busy) begin
      if (lookup_stage == 1) begin
        lookup_stage = 2;
      end else if (lookup_stage == 2) begin
        check(tag_if.rsp_valid, "no lookup answer");
        if (tag_if.rsp_hit) begin
          hk_jobq_tb_job job;
          int h;
          h   = int'(tag_if.rsp_handle);
          job = job_of_handle[h];
          if (job == null || job.desc.tag != int'(lookup_tag_q) || !job.decode) begin
            fail($sformatf("lookup of tag %04x bound handle %0d of another job", lookup_tag_q, h));
          end else begin
            job.bound = 1'b1;
            job.bound_at = cycle;
            take_over(h, UNIT_DEMAP, job);
          end
        end else begin
          drop_pulse = 1'b1;
          exp_dropped++;
        end
        lookup_busy = 1'b0;
      end else begin
        check(tag_if.lookup_ready, "lookup not taken");
        lookup_stage = 1;
      end
    end
    // encode dispatch
    if (job_if.valid && job_if.ready) begin
      hk_jobq_tb_job job;
      int h;
      h   = int'(job_if.handle);
      job = job_of_handle[h];
      // the offer of a killed job ends with its kill, so the encoder never gets it
      if (kill_if.kill[h]) begin
        fail($sformatf("encoder got killed handle %0d", h));
        if (job == null) job = last_job_of_handle[h];
        if (job != null) begin
          job.dispatched = 1'b1;
          take_over(h, UNIT_ENC, job);
          um_killed[h] = 1'b1;
          um_killed_at[h] = cycle;
        end
      end else if (job == null || job.decode || job.code != 0) begin
        fail($sformatf("encoder got handle %0d that is no valid encode job", h));
      end else begin
        check(job.fetch_seq > last_dispatch_seq, "encode jobs left out of fetch order");
        last_dispatch_seq = job.fetch_seq;
        job.dispatched = 1'b1;
        take_over(h, UNIT_ENC, job);
      end
    end
    // posting notices
    if (post_if.valid && post_if.ready) begin
      hk_jobq_tb_job job;
      int h;
      h   = int'(post_if.handle);
      job = job_of_handle[h];
      if (kill_if.kill[h]) begin
        fail($sformatf("posting notice taken for killed handle %0d", h));
      end else if (job == null || !job.decode || job.code != 0) begin
        fail($sformatf("posting notice for handle %0d that is no posted decode job", h));
      end else begin
        check(!job.notice_seen, $sformatf("second notice for job %0d", job.id));
        check(post_if.proc == proc_t'(job.desc.proc) && post_if.new_data == job.desc.new_data,
              "notice fields");
        job.notice_seen = 1'b1;
        job.posted_at   = cycle;
        if (job.burst && !job.has_override) begin
          schedule_burst(job, job.burst_delay);
        end
      end
    end
  endfunction

  // ------------------------------------------------------------------
  // statistics block model
  logic [31:0] stat_counter[NUM_RINGS][6];
  logic [31:0] stat_rd_q;

  assign stat_if.rd_data = stat_rd_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        for (int i = 0; i < 6; i++) stat_counter[r][i] <= '0;
      end
    end else begin
      if (stat_if.rd_en) begin
        stat_rd_q <= stat_if.rd_index < 3'd6 ? stat_counter[stat_if.rd_ring][stat_if.rd_index] : '0;
      end
      if (stat_if.clear) begin
        for (int i = 0; i < 6; i++) stat_counter[stat_if.clear_ring][i] <= '0;
      end else if (stat_if.upd_valid) begin
        int r;
        r = int'(stat_if.upd_ring);
        if (stat_if.upd_ok) stat_counter[r][0] <= stat_counter[r][0] + 1;
        else stat_counter[r][1] <= stat_counter[r][1] + 1;
        if (stat_if.upd_crc_fail) stat_counter[r][2] <= stat_counter[r][2] + 1;
        if (stat_if.upd_nonconv) stat_counter[r][3] <= stat_counter[r][3] + 1;
        stat_counter[r][4] <= stat_counter[r][4] + 32'(stat_if.upd_half_iters);
        stat_counter[r][5] <= stat_counter[r][5] + 32'(stat_if.upd_bits);
      end
    end
  end

  // ------------------------------------------------------------------
  // csr inputs
  logic sb_corr_tb;
  logic sb_uncorr_tb;
  logic ext_corr_tb;
  logic ext_uncorr_tb;
  logic rd_exhausted_tb;
  logic wr_exhausted_tb;
  logic dma_idle_tb;
  bit bus_hold;
  logic sb_armed_tb;
  logic ext_armed_tb;
  logic sb_word_tb;
  logic ext_word_tb;
  int ecc_writes;
  logic [8:0] ecc_write_fields;

  assign csr_if.sb_ecc_corr = sb_corr_tb;
  assign csr_if.sb_ecc_uncorr = sb_uncorr_tb;
  assign csr_if.ext_ecc_corr = ext_corr_tb;
  assign csr_if.ext_ecc_uncorr = ext_uncorr_tb;
  assign csr_if.rd_ids_exhausted = rd_exhausted_tb;
  assign csr_if.wr_ids_exhausted = wr_exhausted_tb;
  assign csr_if.dma_idle = dma_idle_tb;

  task automatic csr_quiet();
    sb_corr_tb = 1'b0;
    sb_uncorr_tb = 1'b0;
    ext_corr_tb = 1'b0;
    ext_uncorr_tb = 1'b0;
    rd_exhausted_tb = 1'b0;
    wr_exhausted_tb = 1'b0;
    late_until = 0;
    bus_hold = 1'b0;
    sb_word_tb = 1'b0;
    ext_word_tb = 1'b0;
  endtask

  // the bus side of the DMA, registered as in the DMA: requests, reads and writes without
  // their response, and the late response of a timed-out read
  always @(posedge clk) begin
    dma_idle_tb <= !rst_n || (!bus_hold && reads.size() == 0 && writes.size() == 0
        && !write_data_owed && cycle >= late_until && !rd_if.req_valid && !wr_if.req_valid);
  end

  // the memory units hold ARM, set by each write to ECC_INJECT and cleared by the corrupted word
  assign csr_if.sb_ecc_armed  = sb_armed_tb;
  assign csr_if.ext_ecc_armed = ext_armed_tb;

  always @(posedge clk) begin
    if (!rst_n) begin
      sb_armed_tb  <= 1'b0;
      ext_armed_tb <= 1'b0;
    end else if (csr_if.ecc_inject_write) begin
      ecc_writes++;
      ecc_write_fields = {
        csr_if.ecc_inject_arm, 5'd0, csr_if.ecc_inject_double, 2'(csr_if.ecc_inject_mem)
      };
      sb_armed_tb <= csr_if.ecc_inject_arm && csr_if.ecc_inject_mem == ECC_MEM_SOFTBUF;
      ext_armed_tb <= csr_if.ecc_inject_arm && (csr_if.ecc_inject_mem == ECC_MEM_EXT_A
          || csr_if.ecc_inject_mem == ECC_MEM_EXT_B);
    end else begin
      if (sb_word_tb) sb_armed_tb <= 1'b0;
      if (ext_word_tb) ext_armed_tb <= 1'b0;
    end
  end

  task automatic word_written(bit extrinsic);
    @(negedge clk);
    if (extrinsic) ext_word_tb = 1'b1;
    else sb_word_tb = 1'b1;
    @(negedge clk);
    ext_word_tb = 1'b0;
    sb_word_tb  = 1'b0;
  endtask

  // ------------------------------------------------------------------
  // software completion queue reader
  initial begin
    forever begin
      wait_cycles(urange(20, 60));
      if (rst_n && model_enable) begin
        for (int r = 0; r < NUM_RINGS; r++) begin
          if (cq_auto[r] && sw_cq_size[r] > 0 && records_ok[r] > 0) begin
            automatic logic [31:0] tail;
            apb_read(ring_reg(r, RING_CQ_TAIL), tail);
            apb_write(ring_reg(r, RING_CQ_HEAD), tail);
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // common checks at the end of a test

  // With every_job set, descriptors not yet fetched are waited for as well. A ring whose
  // completion queue is full fetches nothing until software reads the queue, so its last
  // descriptors can still be waiting when every fetched job has its record.
  task automatic wait_all_completed(longint limit, bit every_job = 1'b0);
    longint start;
    start = cycle;
    forever begin
      bit done;
      done = 1'b1;
      foreach (all_jobs[i]) begin
        if ((all_jobs[i].fetched || every_job) && !all_jobs[i].completed) done = 1'b0;
      end
      if (done) break;
      if (cycle - start > limit) begin
        fail("jobs without a completion record");
        foreach (all_jobs[i]) begin
          if ((all_jobs[i].fetched || every_job) && !all_jobs[i].completed) begin
            $display("  job %0d ring %0d slot %0d handle %0d code %0d bound %0d end %0d",
                     all_jobs[i].id, all_jobs[i].ring, all_jobs[i].slot, all_jobs[i].handle,
                     all_jobs[i].code, all_jobs[i].bound, all_jobs[i].end_known);
          end
        end
        break;
      end
      @(posedge clk);
    end
  endtask

  task automatic check_idle();
    logic [31:0] value;
    while (cycle < late_until) @(posedge clk);
    wait_cycles(40);
    check(release_due.size() == 0, $sformatf("%0d process releases missing", release_due.size()));
    for (int r = 0; r < NUM_RINGS; r++) begin
      apb_read(ring_reg(r, RING_STATUS), value);
      check(value[3] == 1'b0 && value[14:8] == '0, $sformatf(
            "ring %0d still active, status %08x", r, value));
    end
    apb_read(REG_STATUS, value);
    check(value[2], "block not idle at the end");
  endtask

  task automatic check_stats();
    logic [31:0] value;
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int i = 0; i < 6; i++) begin
        check(
            stat_counter[r][i] == 32'(exp_stat[r][i]), $sformatf(
            "ring %0d statistic %0d is %0d, expected %0d", r, i, stat_counter[r][i], exp_stat[r][i]
            ));
        apb_read(stat_reg(r, 12'(4 * i)), value);
        check(value == stat_counter[r][i], $sformatf("ring %0d statistic %0d read %0d", r, i, value
              ));
      end
    end
  endtask

  task automatic check_dropped();
    logic [31:0] value;
    apb_read(REG_DROPPED, value);
    check(value == 32'(exp_dropped), $sformatf("DROPPED %0d, expected %0d", value, exp_dropped));
  endtask

  task automatic fresh_start();
    model_enable = 1'b0;
    drive_idle();
    csr_quiet();
    clear_model();
    clear_units();
    race_lookup_valid = 1'b0;
    apply_reset(4);
    model_enable = 1'b1;
  endtask

  // ------------------------------------------------------------------
  // tests
  `include "hk_jobq_tests.svh"

  // event trace for debugging, with +DEBUG
  bit debug;
  initial debug = $test$plusargs("DEBUG");

  always @(negedge clk) begin
    if (debug && rst_n) begin
      if (rd_if.req_valid && rd_if.req_ready)
        $display("%0d read h%0d addr %012x", cycle, rd_if.req_handle, rd_if.req_addr);
      if (rd_if.done_valid)
        $display("%0d read done tag %0d err %0d", cycle, rd_if.done_tag, rd_if.done_err);
      if (u_dut.final_valid)
        $display(
            "%0d final h%0d tag %04x outcome %0d status %0d",
            cycle,
            u_dut.final_handle,
            u_dut.final_tag,
            u_dut.final_outcome,
            u_dut.check_end_status
        );
      if (tag_if.lookup_valid && tag_if.lookup_ready)
        $display("%0d lookup %04x", cycle, tag_if.lookup_tag);
      if (tag_if.rsp_valid)
        $display("%0d lookup hit %0d h%0d", cycle, tag_if.rsp_hit, tag_if.rsp_handle);
      if (post_if.valid && post_if.ready) $display("%0d notice h%0d", cycle, post_if.handle);
      for (int u = 0; u < NUM_UNITS; u++)
      if (evt_valid_tb[u])
        $display("%0d unit %0d event %0d h%0d", cycle, u, evt_tb[u].kind, evt_tb[u].handle);
      if (wr_if.req_valid && wr_if.req_ready) $display("%0d record h%0d", cycle, wr_if.req_handle);
    end
  end

  // watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("LIMIT=%d", limit)) limit = 400000;
    wait (cycle > limit);
    $fatal(1, "watchdog expired after %0d cycles in test %s", limit, test_name);
  end

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    log = new();
    memory = new();
    apb = new(apb_bus, log);
    fork
      apb.run();
    join_none
    model_enable = 1'b0;
    race_lookup_valid = 1'b0;
    test_dropped = 1'b0;
    wr_hold = 1'b0;
    wr_release_now = 1'b0;
    rd_done_hold = 1'b0;
    rd_done_release_now = 1'b0;
    drive_idle();
    csr_quiet();
    default_knobs();
    abort_limit = 2000;
    traffic_stop = 1'b0;
    traffic_running = 1'b0;
    cpl_err_clearing = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (test_name inside {test_names}) begin
      test_start = 1'b1;
      wait (test_done);
    end else begin
      fail($sformatf("no test named %s", test_name));
    end
    $display("test %s: %0d checks, %0d errors", test_name, log.checks, log.errors);
    if (log.errors == 0 && log.checks > 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $fatal(1, "FAIL %s", test_name);
    end
  end

endmodule
