module hk_sb_tb;

  import hk_pkg::*;

  parameter int LLR_W = 6;
  parameter int KMAX = 1024;

  localparam int WORDS = ncb_max(KMAX) / 8;
  localparam int ADDR_W = $clog2(WORDS);
  localparam int LLR_MAX = (1 << (LLR_W - 1)) - 1;
  localparam int HOT_WORDS = 6;
  localparam int DATA_W = 8 * LLR_W;
  localparam int CODE_W = DATA_W + hk_secded_pkg::secded_check_w(DATA_W);
  localparam int PACK = 2 * CODE_W <= AXI_DATA_W ? 2 : 1;
  localparam int IMAGE_BEATS = (WORDS + PACK - 1) / PACK;
  localparam int CASE_PROCS = 8;

  logic clk;
  logic rst_n;

  hk_cmb_if #(
      .LLR_W (LLR_W),
      .ADDR_W(ADDR_W)
  ) cmb_bus ();
  hk_sbrd_if #(
      .LLR_W (LLR_W),
      .ADDR_W(ADDR_W)
  ) sbrd_bus ();
  hk_bind_if bind_bus ();
  hk_post_if post_bus ();
  hk_evt_if evt_bus ();
  hk_kill_if kill_bus ();
  hk_csr_if csr_bus ();
  hk_ctx_if ctx_bus ();
  hk_dma_rd_if refill_bus ();
  hk_dma_wr_if spill_bus ();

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
      .evt(evt_bus),
      .kill(kill_bus),
      .csr(csr_bus),
      .ctx(ctx_bus),
      .refill(refill_bus),
      .spill(spill_bus)
  );

  // reference images of the two slots under test
  int image[2][WORDS][8];
  int slot_of[2];
  int expect_q[$];
  int errors;
  int error_limit = 1;
  int checks;
  int hazard_stalls;
  int combines;
  int reads;
  bit combining;

  // driven by the refill ownership case
  logic [JOB_SLOTS-1:0] kill_mask;
  logic post_valid;
  handle_t post_handle;
  proc_t post_proc;
  logic post_new;
  logic refill_accept;
  logic refill_done;
  logic refill_done_err;
  logic refill_beat;
  logic [DMA_OFS_W-1:0] refill_beat_ofs;
  typedef struct {
    evt_kind_e kind;
    handle_t   handle;
    status_e   status;
  } sb_event_t;
  sb_event_t events[$];
  longint cycle;

  assign evt_bus.ready = 1'b1;
  assign kill_bus.kill = kill_mask;
  assign post_bus.valid = post_valid;
  assign post_bus.handle = post_handle;
  assign post_bus.proc = post_proc;
  assign post_bus.new_data = post_new;
  assign post_bus.rel_valid = 1'b0;
  assign post_bus.rel_proc = '0;
  // ECC_INJECT requests as the register block sends them
  logic inject_write;
  logic inject_arm;
  logic inject_double;
  ecc_mem_e inject_mem;

  assign csr_bus.ecc_inject_write = inject_write;
  assign csr_bus.ecc_inject_arm = inject_arm;
  assign csr_bus.ecc_inject_double = inject_double;
  assign csr_bus.ecc_inject_mem = inject_mem;

  // the context gives each job a spill location of its own
  assign ctx_bus.req_ready = 1'b1;

  always_ff @(posedge clk) begin
    ctx_bus.rsp_valid <= rst_n && ctx_bus.req_valid;
    ctx_bus.rsp_ctx <= '0;
    ctx_bus.rsp_ctx.ncb <= K0_W'(ncb_max(KMAX));
    ctx_bus.rsp_ctx.spill_addr <= AXI_ADDR_W'(ctx_bus.req_handle) << 16;
  end

  // Refill reads are accepted and ended only when the case says so. Their beats are all zero,
  // or come from what the spills wrote when the case asks for it.
  logic [AXI_DATA_W-1:0] refill_data;
  bit refill_from_memory;
  int refill_beats_sent;

  assign refill_bus.req_ready   = refill_accept;
  assign refill_bus.data_valid  = refill_beat;
  assign refill_bus.data        = refill_data;
  assign refill_bus.data_ofs    = refill_beat_ofs;
  assign refill_bus.data_handle = refill_bus.req_handle;
  assign refill_bus.data_tag    = '0;
  assign refill_bus.data_err    = 1'b0;
  assign refill_bus.done_valid  = refill_done;
  assign refill_bus.done_err    = refill_done_err;

  // spill writes are taken at once and answered a few cycles after the last beat, failing when
  // the case asks for it
  logic [3:0] spill_answer_q;
  logic spill_fail;

  assign spill_bus.req_ready  = 1'b1;
  assign spill_bus.data_ready = 1'b1;
  assign spill_bus.done_valid = spill_answer_q == 4'd1;
  assign spill_bus.done_spill = 1'b1;
  assign spill_bus.done_err   = spill_fail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spill_answer_q <= '0;
    end else if (spill_bus.data_valid && spill_bus.data_last) begin
      spill_answer_q <= 4'd8;
    end else if (spill_answer_q != '0) begin
      spill_answer_q <= spill_answer_q - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && evt_bus.valid)
      events.push_back('{evt_bus.evt.kind, evt_bus.evt.handle, evt_bus.evt.status});
  end

  // memory behind the spill client, in 16-byte beats
  typedef struct {
    int proc;
    int beat;
    int beats;
  } spill_t;
  logic [AXI_DATA_W-1:0] memory[int];
  spill_t spills[$];
  int spill_next;
  int spill_dones;

  always @(posedge clk) begin
    if (rst_n && spill_bus.req_valid && spill_bus.req_ready) begin
      spills.push_back('{int'(spill_bus.req_proc), int'(spill_bus.req_addr >> 4),
                       int'(spill_bus.req_beats)});
      spill_next = 0;
    end
    if (rst_n && spill_bus.data_valid && spill_bus.data_ready && spills.size() != 0) begin
      memory[spills[$].beat+spill_next] = spill_bus.data;
      spill_next++;
    end
    if (rst_n && spill_bus.done_valid) spill_dones++;
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR %0t %s", $time, text);
      if (errors >= error_limit) $fatal(1, "hk_sb_tb: stopping after %0d errors", errors);
    end
  endfunction

  function automatic int saturate(int value);
    if (value > LLR_MAX) return LLR_MAX;
    if (value < -LLR_MAX) return -LLR_MAX;
    return value;
  endfunction

  task automatic bind_job(int handle, int proc, output int slot, input bit new_data = 1'b1);
    @(negedge clk);
    bind_bus.req_valid = 1'b1;
    bind_bus.req_handle = handle_t'(handle);
    bind_bus.req_proc = proc_t'(proc);
    bind_bus.req_new_data = new_data;
    do @(posedge clk); while (!bind_bus.req_ready);
    @(negedge clk);
    bind_bus.req_valid = 1'b0;
    do @(posedge clk); while (!bind_bus.ack_valid);
    check(!bind_bus.ack_dropped && !bind_bus.ack_err && bind_bus.ack_handle == handle_t'(handle),
          "bind ack");
    slot = int'(bind_bus.ack_slot);
  endtask

  // combine requests to a few hot words, so that a word often follows itself
  task automatic combine_traffic(int job, int count);
    for (int i = 0; i < count; i++) begin
      int addr;
      logic [7:0] mask;
      logic [7:0][LLR_W-1:0] llr;
      @(negedge clk);
      addr = $urandom_range(HOT_WORDS - 1);
      mask = 8'($urandom_range(255, 1));
      for (int lane = 0; lane < 8; lane++)
      llr[lane] = LLR_W'($urandom_range(2 * LLR_MAX) - LLR_MAX);
      cmb_bus.valid = 1'b1;
      cmb_bus.handle = handle_t'(job + 1);
      cmb_bus.slot = SB_SLOT_W'(slot_of[job]);
      cmb_bus.addr = ADDR_W'(addr);
      cmb_bus.mask = mask;
      cmb_bus.llr = llr;
      forever begin
        @(posedge clk);
        if (cmb_bus.ready) break;
        if (u_softbuf.u_data.cmb_hazard) hazard_stalls++;
      end
      for (int lane = 0; lane < 8; lane++) begin
        if (mask[lane])
          image[job][addr][lane] = saturate(image[job][addr][lane] + int'($signed(llr[lane])));
      end
      combines++;
      if ($urandom_range(3) == 0) begin
        @(negedge clk);
        cmb_bus.valid = 1'b0;
      end
    end
    @(negedge clk);
    cmb_bus.valid = 1'b0;
  endtask

  // reads of a whole image, answered in order
  task automatic read_traffic(int job, int count);
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      sbrd_bus.req_valid = 1'b1;
      sbrd_bus.req_slot  = SB_SLOT_W'(slot_of[job]);
      sbrd_bus.req_addr  = ADDR_W'(i % HOT_WORDS);
      do @(posedge clk); while (!sbrd_bus.req_ready);
      for (int lane = 0; lane < 8; lane++) expect_q.push_back(image[job][i%HOT_WORDS][lane]);
      reads++;
    end
    @(negedge clk);
    sbrd_bus.req_valid = 1'b0;
  endtask

  // the cases read one word at a time and judge each answer themselves
  typedef struct {
    logic [7:0][LLR_W-1:0] llr;
    logic err;
  } answer_t;
  answer_t answers_q[$];
  bit direct_reads;

  always @(posedge clk) begin
    if (rst_n && sbrd_bus.rsp_valid && direct_reads) begin
      answers_q.push_back('{sbrd_bus.rsp_llr, sbrd_bus.rsp_err});
    end else if (rst_n && sbrd_bus.rsp_valid) begin
      check(!sbrd_bus.rsp_err, "uncorrectable read");
      for (int lane = 0; lane < 8; lane++) begin
        int want;
        want = expect_q.size() != 0 ? expect_q.pop_front() : 9999;
        check(int'($signed(sbrd_bus.rsp_llr[lane])) == want, $sformatf(
              "read lane %0d got %0d want %0d", lane, $signed(sbrd_bus.rsp_llr[lane]), want));
      end
    end
  end

  // every word written to a bank is decoded, to see which one carries the injected error
  logic [SB_SLOTS-1:0] probe_single;
  logic [SB_SLOTS-1:0] probe_double;

  for (genvar s = 0; s < SB_SLOTS; s++) begin : g_probe
    logic [DATA_W-1:0] unused_data;

    hk_secded_dec #(
        .DATA_W(DATA_W)
    ) u_probe (
        .code(u_softbuf.u_data.ram_wdata[s]),
        .data(unused_data),
        .single_err(probe_single[s]),
        .double_err(probe_double[s])
    );
  end

  // Reference of the arming rule: a request arms or disarms the memory from the next cycle,
  // and an armed memory corrupts the first word written, combine before scrub before refill.
  bit model_armed;
  bit model_double;
  int injections;
  int requests_at_injection;
  int requests_after_injection;
  bit injected_last;

  // injected words by path (combine, scrub, refill) and by single or double arming, and requests
  // made in the cycle of a scrub or refill write
  int landed[3][2];
  int scrub_cycle_requests;
  int fill_cycle_requests;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_armed   = 1'b0;
      injected_last = 1'b0;
    end else begin
      int written[$];
      int paths  [$];
      written.delete();
      paths.delete();
      if (u_softbuf.u_data.c4_valid_q) begin
        written.push_back(int'(u_softbuf.u_data.c4_slot_q));
        paths.push_back(0);
      end
      if (u_softbuf.u_data.l4_valid_q) begin
        written.push_back(int'(u_softbuf.u_data.l4_slot_q));
        paths.push_back(1);
      end
      if (u_softbuf.u_data.fill_valid) begin
        written.push_back(int'(u_softbuf.u_data.fill_slot));
        paths.push_back(2);
      end
      check(csr_bus.sb_ecc_armed == model_armed, $sformatf(
            "ARM of the soft buffer is %0d, expected %0d", csr_bus.sb_ecc_armed, model_armed));
      foreach (written[i]) begin
        bit corrupt;
        int s;
        s = written[i];
        corrupt = model_armed && i == 0;
        check(
            probe_single[s] == (corrupt && !model_double)
              && probe_double[s] == (corrupt && model_double),
            $sformatf(
            "word written to slot %0d: single %0d double %0d, expected corrupt %0d double %0d",
            s,
            probe_single[s],
            probe_double[s],
            corrupt,
            model_double
            ));
      end
      if (inject_write && model_armed && written.size() != 0) requests_at_injection++;
      if (inject_write && u_softbuf.u_data.l4_valid_q) scrub_cycle_requests++;
      if (inject_write && u_softbuf.u_data.fill_valid) fill_cycle_requests++;
      if (model_armed && written.size() != 0) landed[paths[0]][model_double]++;
      if (inject_write && injected_last) requests_after_injection++;
      injected_last = model_armed && written.size() != 0;
      if (injected_last) injections++;
      if (inject_write) begin
        model_armed  = inject_arm && inject_mem == ECC_MEM_SOFTBUF;
        model_double = inject_double;
      end else if (written.size() != 0) begin
        model_armed = 1'b0;
      end
    end
  end

  // Requests at every spacing, back to back included, mostly arming this memory. The caller may
  // start at a rising edge, so the first request waits for a falling one.
  task automatic inject_traffic(int count);
    @(negedge clk);
    for (int i = 0; i < count; i++) begin
      repeat ($urandom_range(3) == 0 ? $urandom_range(40) : $urandom_range(3)) @(negedge clk);
      inject_write = 1'b1;
      inject_arm   = $urandom_range(7) != 0;
      inject_mem   = $urandom_range(7) != 0 ? ECC_MEM_SOFTBUF : ecc_mem_e'($urandom_range(3));
      @(negedge clk);
      inject_write = 1'b0;
    end
  endtask

  // single-bit errors are corrected on the next read of the word, so the images stay exact
  task automatic test_inject_spacing();
    int first_count;
    first_count = injections;
    fork
      inject_traffic(600);
      combine_traffic(0, 2000);
      begin
        repeat (20) @(negedge clk);
        read_traffic(1, 1500);
      end
    join
    fork
      inject_traffic(600);
      combine_traffic(1, 2000);
      read_traffic(0, 1500);
    join
    read_traffic(1, 600);
    read_traffic(0, 600);
    repeat (10) @(posedge clk);
    check(expect_q.size() == 0, "every read answered");
    check(injections - first_count > 100, $sformatf("%0d injections", injections - first_count));
    check(requests_at_injection > 0 && requests_after_injection > 0, $sformatf(
          "requests in the injection cycle %0d, in the cycle after %0d",
          requests_at_injection,
          requests_after_injection
          ));

    // the last arming is used up by reads of every hot word, then nothing is left armed
    @(negedge clk);
    inject_write = 1'b1;
    inject_arm   = 1'b0;
    @(negedge clk);
    inject_write = 1'b0;
    check(!csr_bus.sb_ecc_armed, "ARM set after a request with ARM = 0");
  endtask

  task automatic end_job(int handle, int slot);
    @(negedge clk);
    sbrd_bus.end_valid  = 1'b1;
    sbrd_bus.end_handle = handle_t'(handle);
    sbrd_bus.end_slot   = SB_SLOT_W'(slot);
    @(negedge clk);
    sbrd_bus.end_valid = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  task automatic post_job(int handle, int proc, bit new_data);
    @(negedge clk);
    post_valid  = 1'b1;
    post_handle = handle_t'(handle);
    post_proc   = proc_t'(proc);
    post_new    = new_data;
    do @(posedge clk); while (!post_bus.ready);
    @(negedge clk);
    post_valid = 1'b0;
  endtask

  function automatic int count_events(evt_kind_e kind, int handle);
    int count;
    count = 0;
    foreach (events[i])
    if (events[i].kind == kind && events[i].handle == handle_t'(handle)) count++;
    return count;
  endfunction

  task automatic wait_refill_request(int handle);
    int cycles;
    cycles = 0;
    while (!refill_bus.req_valid && cycles < 2000) begin
      @(posedge clk);
      cycles++;
    end
    check(refill_bus.req_valid && refill_bus.req_handle == handle_t'(handle), $sformatf(
          "refill request of job %0d", handle));
  endtask

  // every piece of the read, each request answered by its own done
  task automatic answer_refill(bit err);
    int idle;
    idle = 0;
    while (idle < 200) begin
      @(negedge clk);
      if (refill_bus.req_valid) begin
        int beats;
        int first;
        int base;
        idle = 0;
        beats = int'(refill_bus.req_beats);
        first = int'(refill_bus.req_ofs);
        base = int'(refill_bus.req_addr >> 4);
        refill_accept = 1'b1;
        @(negedge clk);
        refill_accept = 1'b0;
        if (!err) begin
          for (int b = 0; b < beats; b++) begin
            refill_beat = 1'b1;
            refill_beat_ofs = DMA_OFS_W'(first + b);
            refill_data = refill_from_memory && memory.exists(base + b) ? memory[base+b] : '0;
            refill_beats_sent++;
            @(negedge clk);
          end
          refill_beat = 1'b0;
          refill_data = '0;
        end
        repeat (3) @(negedge clk);
        refill_done = 1'b1;
        refill_done_err = err;
        @(negedge clk);
        refill_done = 1'b0;
        refill_done_err = 1'b0;
      end else begin
        idle++;
      end
    end
  endtask

  // a retransmission is held from its refill order, and when killed while its refill waits for
  // the bus it keeps its job until the read has been dropped, leaving the image in memory
  task automatic test_refill_kill();
    int slots[4];
    bit held_during_wait;
    slots[0] = slot_of[0];
    slots[1] = slot_of[1];
    end_job(1, slots[0]);
    end_job(2, slots[1]);
    bind_job(3, 3, slots[2]);
    bind_job(4, 4, slots[3]);
    end_job(3, slots[2]);
    end_job(4, slots[3]);

    // a new job with every slot holding an image spills the oldest, that of process 1
    post_job(5, 5, 1'b1);
    repeat (3000) begin
      @(posedge clk);
      if (u_softbuf.u_ctrl.u_table.state_q[1] == hk_softbuf_pkg::PROC_SPILLED) break;
    end
    check(u_softbuf.u_ctrl.u_table.state_q[1] == hk_softbuf_pkg::PROC_SPILLED, "process 1 spilled");

    post_job(6, 1, 1'b0);
    wait_refill_request(6);
    check(refill_bus.req_addr == AXI_ADDR_W'(1) << 16,
          "refill from the spill location of process 1");
    check(count_events(EVT_TAKE, 6) == 1, "a posted job is held from its refill order");

    @(negedge clk);
    kill_mask[6] = 1'b1;
    held_during_wait = 1'b1;
    repeat (100) begin
      @(posedge clk);
      if (count_events(EVT_RELEASED, 6) + count_events(EVT_PASS, 6) != 0) held_during_wait = 1'b0;
    end
    check(count_events(EVT_TAKE, 6) == 1, "no second take at the kill");
    check(held_during_wait, "killed job held while its refill request waits");
    check(refill_bus.req_valid, "refill request kept until taken");

    // the bus takes the request and drops it for the killed job
    answer_refill(1'b1);
    repeat (10) @(posedge clk);
    check(count_events(EVT_RELEASED, 6) == 1, "killed job released after its refill was dropped");
    check(count_events(EVT_ERROR, 6) == 0, "no error charged for a dropped refill");
    @(negedge clk);
    kill_mask[6] = 1'b0;

    // the next retransmission reads the image from the same place
    post_job(7, 1, 1'b0);
    wait_refill_request(7);
    check(refill_bus.req_addr == AXI_ADDR_W'(1) << 16, "image still in memory");
    answer_refill(1'b0);
    repeat (10) @(posedge clk);
    check(count_events(EVT_TAKE, 7) == 1 && count_events(EVT_PASS, 7) == 1,
          "refill of a posted job holds it until the read has ended");
    check(u_softbuf.u_ctrl.u_table.state_q[1] == hk_softbuf_pkg::PROC_RESIDENT,
          "refilled image resident");
  endtask

  // a bind request that may meet the kill of its job in its handshake cycle
  task automatic bind_request(int handle, int proc, bit new_data, bit killed, output int answers,
                              output bit dropped, output bit err, output status_e status);
    @(negedge clk);
    bind_bus.req_valid = 1'b1;
    bind_bus.req_handle = handle_t'(handle);
    bind_bus.req_proc = proc_t'(proc);
    bind_bus.req_new_data = new_data;
    if (killed) kill_mask[handle] = 1'b1;
    do @(posedge clk); while (!bind_bus.req_ready);
    @(negedge clk);
    bind_bus.req_valid = 1'b0;
    answers = 0;
    repeat (20) begin
      @(posedge clk);
      if (bind_bus.ack_valid && bind_bus.ack_handle == handle_t'(handle)) begin
        answers++;
        dropped = bind_bus.ack_dropped;
        err = bind_bus.ack_err;
        status = bind_bus.ack_status;
      end
    end
  endtask

  // A retransmission of a process whose spill failed is aborted while its slot request is open.
  // Only a BUF_LOST end or a NEW_DATA bind clears the lost mark, so the next retransmission of
  // the process must still end with BUF_LOST.
  task automatic test_lost_abort();
    int slot;
    int answers;
    bit dropped;
    bit err;
    status_e status;

    // one image in each slot, that of process 1 the oldest
    for (int p = 1; p <= 4; p++) begin
      bind_job(p, p, slot);
      end_job(p, slot);
    end

    // a new job finds no slot and spills process 1, whose write fails
    spill_fail = 1'b1;
    post_job(5, 5, 1'b1);
    repeat (3000) begin
      @(posedge clk);
      if (u_softbuf.u_ctrl.u_table.state_q[1] == hk_softbuf_pkg::PROC_LOST) break;
    end
    check(u_softbuf.u_ctrl.u_table.state_q[1] == hk_softbuf_pkg::PROC_LOST,
          "process 1 lost by a failed spill");
    spill_fail = 1'b0;

    // the aborted retransmission is answered once, as dropped, and is let go
    bind_request(10, 1, 1'b0, 1'b1, answers, dropped, err, status);
    check(answers == 1 && dropped && !err, $sformatf(
          "aborted retransmission answered as dropped (%0d answers, dropped %0d, error %0d)",
          answers,
          dropped,
          err
          ));
    check(count_events(EVT_TAKE, 10) == 0 && count_events(EVT_ERROR, 10) == 0,
          "aborted retransmission neither taken nor failed");
    @(negedge clk);
    kill_mask[10] = 1'b0;

    bind_request(11, 1, 1'b0, 1'b0, answers, dropped, err, status);
    check(answers == 1 && !dropped && err && status == ST_BUF_LOST, $sformatf(
          "next retransmission ends with BUF_LOST (%0d answers, dropped %0d, error %0d, %s)",
          answers,
          dropped,
          err,
          status.name()
          ));
  endtask

  // Slot model of the cases, kept from the ports. A slot is used when a burst is answered with it
  // and when the close event of that job is sent. Both recency rules are kept, so that a case
  // can show that it tells them apart.
  longint bind_use[SB_SLOTS];
  longint close_use[SB_SLOTS];
  bit holds_image[SB_SLOTS];
  int slot_proc[SB_SLOTS];
  int bound_slot[int];
  bit bound_failed[int];
  int proc_of_job[int];
  int spill_home[int];
  int case_image[CASE_PROCS][WORDS][8];
  int corr_pulses;
  int uncorr_pulses;
  int refill_requests;

  always @(posedge clk) begin
    bit closing;
    if (!rst_n) begin
      foreach (bind_use[s]) begin
        bind_use[s] = -1;
        close_use[s] = -1;
        holds_image[s] = 1'b0;
        slot_proc[s] = -1;
      end
      bound_slot.delete();
      bound_failed.delete();
    end else begin
      if (evt_bus.valid && evt_bus.evt.kind == EVT_ERROR && bound_slot.exists(evt_bus.evt.handle))
        bound_failed[evt_bus.evt.handle] = 1'b1;
      closing = evt_bus.valid && evt_bus.evt.kind inside {EVT_PASS, EVT_RELEASED};
      if (closing && bound_slot.exists(evt_bus.evt.handle)) begin
        int s;
        s = bound_slot[evt_bus.evt.handle];
        close_use[s] = cycle;
        holds_image[s] = !bound_failed.exists(evt_bus.evt.handle);
        bound_slot.delete(evt_bus.evt.handle);
      end
      if (bind_bus.ack_valid && !bind_bus.ack_dropped && !bind_bus.ack_err) begin
        int s;
        int proc;
        s = int'(bind_bus.ack_slot);
        proc = proc_of_job.exists(bind_bus.ack_handle) ? proc_of_job[bind_bus.ack_handle] : -1;
        bind_use[s] = cycle;
        holds_image[s] = 1'b0;
        slot_proc[s] = proc;
        bound_slot[bind_bus.ack_handle] = s;
        bound_failed.delete(bind_bus.ack_handle);
        spill_home[proc] = int'(bind_bus.ack_handle) << 12;
      end
      if (spill_bus.req_valid && spill_bus.req_ready) begin
        foreach (holds_image[s])
        if (holds_image[s] && slot_proc[s] == int'(spill_bus.req_proc)) holds_image[s] = 1'b0;
      end
      if (refill_bus.req_valid && refill_bus.req_ready && refill_bus.req_ofs == '0)
        refill_requests++;
      if (csr_bus.sb_ecc_corr) corr_pulses++;
      if (csr_bus.sb_ecc_uncorr) uncorr_pulses++;
    end
    cycle++;
  end

  // the image slot used least recently, by bind and close or by bind alone
  function automatic int least_recent(bit with_close);
    int victim;
    longint oldest;
    victim = -1;
    oldest = 0;
    foreach (holds_image[s]) begin
      longint last;
      last = with_close && close_use[s] > bind_use[s] ? close_use[s] : bind_use[s];
      if (holds_image[s] && (victim < 0 || last < oldest)) begin
        victim = s;
        oldest = last;
      end
    end
    return victim;
  endfunction

  function automatic int count_status(evt_kind_e kind, int handle, status_e status);
    int count;
    count = 0;
    foreach (events[i])
    if (events[i].kind == kind && events[i].handle == handle_t'(handle)
        && events[i].status == status)
      count++;
    return count;
  endfunction

  function automatic void clear_image(int proc);
    for (int w = 0; w < WORDS; w++) begin
      for (int lane = 0; lane < 8; lane++) case_image[proc][w][lane] = 0;
    end
  endfunction

  task automatic bind_case(int handle, int proc, bit new_data, output int slot);
    proc_of_job[handle] = proc;
    bind_job(handle, proc, slot, new_data);
    if (new_data) clear_image(proc);
  endtask

  function automatic int closes(int handle);
    return count_events(EVT_PASS, handle) + count_events(EVT_RELEASED, handle);
  endfunction

  task automatic close_job(int handle, int slot);
    int earlier;
    earlier = closes(handle);
    // The load pass ends a slot long after its last combine read; a slot end in the cycle of a
    // combine read or in the three after it breaks that rule (a_end_after_combine).
    repeat (4) @(posedge clk);
    end_job(handle, slot);
    repeat (200) begin
      if (closes(handle) != earlier) break;
      @(posedge clk);
    end
    check(closes(handle) != earlier, $sformatf("job %0d closed", handle));
  endtask

  task automatic combine_word(int handle, int slot, int proc, int addr);
    logic [7:0] mask;
    logic [7:0][LLR_W-1:0] llr;
    mask = 8'($urandom_range(255, 1));
    for (int lane = 0; lane < 8; lane++) llr[lane] = LLR_W'($urandom_range(2 * LLR_MAX) - LLR_MAX);
    @(negedge clk);
    cmb_bus.valid = 1'b1;
    cmb_bus.handle = handle_t'(handle);
    cmb_bus.slot = SB_SLOT_W'(slot);
    cmb_bus.addr = ADDR_W'(addr);
    cmb_bus.mask = mask;
    cmb_bus.llr = llr;
    do @(posedge clk); while (!cmb_bus.ready);
    @(negedge clk);
    cmb_bus.valid = 1'b0;
    for (int lane = 0; lane < 8; lane++) begin
      int sum;
      sum = case_image[proc][addr][lane] + int'($signed(llr[lane]));
      if (mask[lane]) case_image[proc][addr][lane] = saturate(sum);
    end
  endtask

  task automatic combine_image(int handle, int slot, int proc);
    for (int w = 0; w < WORDS; w++) combine_word(handle, slot, proc, w);
  endtask

  task automatic read_word(int slot, int addr, output logic [7:0][LLR_W-1:0] llr, output bit err);
    int waited;
    @(negedge clk);
    sbrd_bus.req_valid = 1'b1;
    sbrd_bus.req_slot  = SB_SLOT_W'(slot);
    sbrd_bus.req_addr  = ADDR_W'(addr);
    do @(posedge clk); while (!sbrd_bus.req_ready);
    @(negedge clk);
    sbrd_bus.req_valid = 1'b0;
    waited = 0;
    while (answers_q.size() == 0 && waited < 50) begin
      @(posedge clk);
      waited++;
    end
    check(answers_q.size() == 1, $sformatf("one answer to the read of word %0d", addr));
    llr = answers_q.size() != 0 ? answers_q[0].llr : '0;
    err = answers_q.size() != 0 ? answers_q[0].err : 1'b1;
    answers_q.delete();
  endtask

  function automatic bit word_matches(int proc, int addr, logic [7:0][LLR_W-1:0] llr);
    for (int lane = 0; lane < 8; lane++)
    if (int'($signed(llr[lane])) != case_image[proc][addr][lane]) return 1'b0;
    return 1'b1;
  endfunction

  // counts are sent a few cycles after the read that found the error
  task automatic settle();
    repeat (12) @(posedge clk);
  endtask

  // one read, its value or its uncorrectable mark, and the words it counted
  task automatic read_check(int slot, int proc, int addr, bit want_err, int want_corr, string what);
    logic [7:0][LLR_W-1:0] llr;
    bit err;
    int corr_before;
    int uncorr_before;
    corr_before   = corr_pulses;
    uncorr_before = uncorr_pulses;
    read_word(slot, addr, llr, err);
    settle();
    check(err == want_err && (want_err || word_matches(proc, addr, llr)), $sformatf(
          "%s: word %0d read with error %0d, expected %0d", what, addr, err, want_err));
    check(corr_pulses - corr_before == want_corr && uncorr_pulses - uncorr_before == int'(want_err),
          $sformatf(
          "%s: %0d corrected and %0d uncorrectable counted, expected %0d and %0d",
          what,
          corr_pulses - corr_before,
          uncorr_pulses - uncorr_before,
          want_corr,
          want_err
          ));
  endtask

  // the whole image in order, with the corrected words it counted
  task automatic read_image(int slot, int proc, int first, output int wrong, output int corrected);
    logic [7:0][LLR_W-1:0] llr;
    bit err;
    int corr_before;
    corr_before = corr_pulses;
    wrong = 0;
    for (int w = first; w < WORDS; w++) begin
      read_word(slot, w, llr, err);
      if (err || !word_matches(proc, w, llr)) wrong++;
    end
    settle();
    corrected = corr_pulses - corr_before;
  endtask

  task automatic inject_request(bit arm, bit double_bit);
    @(negedge clk);
    inject_write  = 1'b1;
    inject_arm    = arm;
    inject_double = double_bit;
    inject_mem    = ECC_MEM_SOFTBUF;
    @(negedge clk);
    inject_write  = 1'b0;
    inject_double = 1'b0;
  endtask

  // a combine write that takes a single-bit error, which the next read of the word finds
  task automatic plant_single(int handle, int slot, int proc, int addr);
    // earlier combine writes leave the pipeline first, so that the arming waits for this one
    repeat (8) @(posedge clk);
    inject_request(1'b1, 1'b0);
    combine_word(handle, slot, proc, addr);
    repeat (8) @(posedge clk);
    check(!csr_bus.sb_ecc_armed, $sformatf("arming taken by the combine write of word %0d", addr));
  endtask

  // the victim the bench expects, named before the spill is started
  function automatic int expect_victim(int proc, bit rules_differ);
    int by_close;
    int by_bind;
    by_close = least_recent(1'b1);
    by_bind  = least_recent(1'b0);
    check(by_close >= 0 && slot_proc[by_close] == proc, $sformatf(
          "slot model names process %0d as least recently used, the case expects %0d",
          by_close >= 0 ? slot_proc[by_close] : -1,
          proc
          ));
    check((by_bind != by_close) == rules_differ, $sformatf(
          "recency by bind alone names slot %0d, by bind and close slot %0d", by_bind, by_close));
    return by_close;
  endfunction

  // one spill of the expected process to its own location, holding its image
  task automatic check_spill(int proc, int first);
    int waited;
    int wrong;
    waited = 0;
    while (spill_dones <= first && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    check(spills.size() == first + 1 && spill_dones == first + 1, $sformatf(
          "one spill ended (%0d started, %0d ended, %0d before)", spills.size(), spill_dones, first
          ));
    if (spills.size() != first + 1) return;
    check(
        spills[first].proc == proc && spills[first].beat == spill_home[proc]
          && spills[first].beats == IMAGE_BEATS,
        $sformatf(
        "spill of process %0d at beat %0h of %0d beats, expected process %0d at %0h of %0d",
        spills[first].proc,
        spills[first].beat,
        spills[first].beats,
        proc,
        spill_home[proc],
        IMAGE_BEATS
        ));
    wrong = 0;
    for (int w = 0; w < WORDS; w++) begin
      logic [AXI_DATA_W-1:0] beat;
      logic [CODE_W-1:0] code;
      if (!memory.exists(spills[first].beat + w / PACK)) begin
        wrong++;
        continue;
      end
      beat = memory[spills[first].beat+w/PACK];
      code = beat[(w%PACK)*CODE_W+:CODE_W];
      for (int lane = 0; lane < 8; lane++)
      if (int'($signed(code[lane*LLR_W+:LLR_W])) != case_image[proc][w][lane]) wrong++;
      if (PACK * CODE_W < AXI_DATA_W && beat[AXI_DATA_W-1:PACK*CODE_W] != '0) wrong++;
    end
    check(wrong == 0, $sformatf("spilled image of process %0d: %0d fields wrong", proc, wrong));
  endtask

  // A retransmission of a spilled process finds every slot holding an image, so it waits for the
  // spill of the least recently used one and refills its own image into that slot. The arming is
  // made before the first refill beat (single or double), or in the middle of the refill.
  typedef enum int {
    ARM_NONE,
    ARM_SINGLE,
    ARM_DOUBLE,
    ARM_MIDWAY
  } arm_e;

  task automatic bind_refill(int handle, int proc, arm_e arm, output int slot);
    int requests;
    requests = refill_requests;
    fork
      bind_case(handle, proc, 1'b0, slot);
      begin
        wait_refill_request(handle);
        check(int'(refill_bus.req_addr >> 4) == spill_home[proc] && refill_bus.req_ofs == '0,
              $sformatf("refill of process %0d from its spill location", proc));
        if (arm inside {ARM_SINGLE, ARM_DOUBLE}) begin
          inject_request(1'b1, arm == ARM_DOUBLE);
          @(negedge clk);
          check(csr_bus.sb_ecc_armed, "armed ahead of the refill");
        end
        fork
          answer_refill(1'b0);
          if (arm == ARM_MIDWAY) begin
            int start;
            start = refill_beats_sent;
            while (refill_beats_sent < start + IMAGE_BEATS / 3) @(negedge clk);
            inject_request(1'b1, 1'b0);
          end
        join
      end
    join
    check(refill_requests == requests + 1, "one refill of the image");
    check(arm == ARM_NONE || !csr_bus.sb_ecc_armed, "arming taken by a refill write");
  endtask

  // Four images are closed in an order other than that of their binds, so recency by bind alone
  // and by bind and close name different victims three times over. The spilled images come back
  // through refills, which carry single and double armings.
  task automatic test_spill_victim();
    int slot[16];
    int victim;
    int first;
    int wrong;
    int corrected;
    int earlier;
    int error_at;
    logic [7:0][LLR_W-1:0] llr;
    bit err;

    for (int j = 1; j <= 4; j++) begin
      bind_case(j, j, 1'b1, slot[j]);
      combine_image(j, slot[j], j);
    end
    close_job(2, slot[2]);
    close_job(3, slot[3]);
    close_job(4, slot[4]);
    close_job(1, slot[1]);

    // a bound burst with every slot holding an image
    victim = expect_victim(2, 1'b1);
    first  = spills.size();
    bind_case(5, 5, 1'b1, slot[5]);
    check_spill(2, first);
    check(slot[5] == victim, $sformatf(
          "bound burst took slot %0d, the spilled one is %0d", slot[5], victim));
    combine_image(5, slot[5], 5);
    close_job(5, slot[5]);

    // a post with every slot holding an image starts the spill and leaves the slot to the bind
    victim = expect_victim(3, 1'b1);
    first  = spills.size();
    post_job(6, 6, 1'b1);
    check_spill(3, first);
    bind_case(6, 6, 1'b1, slot[6]);
    check(spills.size() == first + 1, "no second spill for the posted job");
    check(slot[6] == victim, $sformatf(
          "posted job took slot %0d, the spilled one is %0d", slot[6], victim));
    combine_image(6, slot[6], 6);
    close_job(6, slot[6]);

    // the first victim comes back with a single-bit arming ahead of its refill
    victim = expect_victim(4, 1'b1);
    first  = spills.size();
    bind_refill(7, 2, ARM_SINGLE, slot[7]);
    check_spill(4, first);
    check(slot[7] == victim, "refill into the spilled slot");

    // the first refill beat holds words 0 and 1, so one of them took the error
    earlier = corr_pulses;
    wrong   = 0;
    for (int w = 0; w < 2; w++) begin
      read_word(slot[7], w, llr, err);
      if (err || !word_matches(2, w, llr)) wrong++;
    end
    settle();
    check(wrong == 0 && corr_pulses - earlier == 1, $sformatf(
          "words 0 and 1 of the refill: %0d wrong, %0d corrected, expected 0 and 1",
          wrong,
          corr_pulses - earlier
          ));
    read_image(slot[7], 2, 2, wrong, corrected);
    check(
        wrong == 0 && corrected == 0, $sformatf(
        "rest of the refilled image of process 2: %0d words wrong, %0d corrected", wrong, corrected
        ));
    check(count_events(EVT_ECC_CORR, 7) == 1, "corrected word counted for the job");
    read_image(slot[7], 2, 0, wrong, corrected);
    check(wrong == 0 && corrected == 0, "refilled word written back corrected");
    close_job(7, slot[7]);

    // an arming in the middle of a refill corrupts one later word
    victim = expect_victim(1, 1'b0);
    first  = spills.size();
    bind_refill(8, 4, ARM_MIDWAY, slot[8]);
    check_spill(1, first);
    check(slot[8] == victim, "refill into the spilled slot");
    read_image(slot[8], 4, 0, wrong, corrected);
    check(wrong == 0 && corrected == 1, $sformatf(
          "refilled image of process 4: %0d words wrong, %0d corrected, expected 0 and 1",
          wrong,
          corrected
          ));
    close_job(8, slot[8]);

    // a double-bit arming ahead of the refill, found by the load at word 0 or 1
    victim = expect_victim(5, 1'b0);
    first  = spills.size();
    bind_refill(9, 3, ARM_DOUBLE, slot[9]);
    check_spill(5, first);
    check(slot[9] == victim, "refill into the spilled slot");
    earlier  = uncorr_pulses;
    error_at = -1;
    for (int w = 0; w < 2 && error_at < 0; w++) begin
      read_word(slot[9], w, llr, err);
      if (err) error_at = w;
      else check(word_matches(3, w, llr), $sformatf("refilled word %0d of process 3", w));
    end
    settle();
    check(error_at >= 0 && uncorr_pulses - earlier == 1, $sformatf(
          "double-bit refill word found at %0d, %0d uncorrectable counted",
          error_at,
          uncorr_pulses - earlier
          ));
    check(count_status(EVT_ERROR, 9, ST_ECC_ERR) == 1, "job ends with ECC_ERR");
    close_job(9, slot[9]);

    // the image is invalidated, so the next retransmission starts from zeros in the freed slot
    first   = spills.size();
    earlier = refill_requests;
    clear_image(3);
    bind_case(10, 3, 1'b0, slot[10]);
    check(spills.size() == first && refill_requests == earlier && slot[10] == slot[9],
          "retransmission after a double-bit error takes the freed slot, without spill or refill");
    read_image(slot[10], 3, 0, wrong, corrected);
    check(wrong == 0 && corrected == 0,
          "retransmission after a double-bit error starts from zeros");
    close_job(10, slot[10]);

    // a process that was never the victim kept its image in its slot
    bind_case(11, 6, 1'b0, slot[11]);
    check(spills.size() == first && refill_requests == earlier && slot[11] == slot[6],
          "resident image bound in place");
    read_image(slot[11], 6, 0, wrong, corrected);
    check(wrong == 0 && corrected == 0, "resident image of process 6 unchanged");
    close_job(11, slot[11]);
  endtask

  // Armings that land on the write-back of a corrected word. The word is first planted with a
  // single-bit error by a combine write, so that a load read finds it and writes it back.
  task automatic test_scrub_inject();
    int slot;
    int retx_slot;
    int hits;
    int misses;
    int wrong;
    int corrected;
    logic [7:0][LLR_W-1:0] llr;
    bit err;

    bind_case(1, 1, 1'b1, slot);
    for (int w = 0; w < 32; w++) combine_word(1, slot, 1, w);

    // single arming on the write-back, which stays corrupted until written again
    plant_single(1, slot, 1, 0);
    inject_request(1'b1, 1'b0);
    read_check(slot, 1, 0, 1'b0, 1, "planted word");
    check(!csr_bus.sb_ecc_armed, "arming taken by the write-back");
    read_check(slot, 1, 0, 1'b0, 1, "written back with a single-bit arming");
    read_check(slot, 1, 0, 1'b0, 0, "written back again without arming");
    check(count_events(EVT_ECC_CORR, 1) == 2, "two corrected words counted for the job");

    // The request moves across the read, from its issue to past its write-back. Whether it came
    // in time for the write-back is judged by the arming reference above.
    hits   = 0;
    misses = 0;
    for (int k = 0; k < 8; k++) begin
      int landed_before;
      int corr_before;
      landed_before = landed[1][0];
      plant_single(1, slot, 1, 1 + k);
      corr_before = corr_pulses;
      fork
        read_word(slot, 1 + k, llr, err);
        begin
          repeat (k) @(negedge clk);
          inject_request(1'b1, 1'b0);
        end
      join
      inject_request(1'b0, 1'b0);
      settle();
      check(!err && word_matches(1, 1 + k, llr) && corr_pulses - corr_before == 1, $sformatf(
            "planted word %0d corrected", 1 + k));
      if (landed[1][0] != landed_before) hits++;
      else misses++;
      read_check(slot, 1, 1 + k, 1'b0, landed[1][0] != landed_before, $sformatf(
                 "request %0d cycles into the read", k));
    end
    check(hits > 0 && misses > 0, $sformatf(
          "requests both before and after the write-back (%0d and %0d)", hits, misses));

    // double arming on the write-back ends the job and invalidates the image
    plant_single(1, slot, 1, 20);
    inject_request(1'b1, 1'b1);
    read_check(slot, 1, 20, 1'b0, 1, "planted word");
    check(!csr_bus.sb_ecc_armed, "arming taken by the write-back");
    read_check(slot, 1, 20, 1'b1, 0, "written back with a double-bit arming");
    check(count_status(EVT_ERROR, 1, ST_ECC_ERR) == 1, "job ends with ECC_ERR");
    close_job(1, slot);

    clear_image(1);
    bind_case(2, 1, 1'b0, retx_slot);
    read_image(retx_slot, 1, 0, wrong, corrected);
    check(wrong == 0 && corrected == 0,
          "retransmission after a double-bit error starts from zeros");
    close_job(2, retx_slot);
  endtask

  // A read finds a planted single-bit error, and its job is killed k cycles after the read was
  // taken, by a combine read or by a load read. The corrected word must be counted for the job
  // before its release, whenever the kill comes.
  task automatic test_kill_corr();
    int handle;
    handle = 20;
    for (int by_load = 0; by_load < 2; by_load++) begin
      for (int k = 0; k < 8; k++) begin
        int slot;
        int corr_before;
        int released_at;
        int last_corr_at;
        bind_case(handle, 1, 1'b1, slot);
        plant_single(handle, slot, 1, 0);
        corr_before = corr_pulses;
        @(negedge clk);
        if (by_load != 0) begin
          sbrd_bus.req_valid = 1'b1;
          sbrd_bus.req_slot  = SB_SLOT_W'(slot);
          sbrd_bus.req_addr  = '0;
          do @(posedge clk); while (!sbrd_bus.req_ready);
          @(negedge clk);
          sbrd_bus.req_valid = 1'b0;
        end else begin
          cmb_bus.valid = 1'b1;
          cmb_bus.handle = handle_t'(handle);
          cmb_bus.slot = SB_SLOT_W'(slot);
          cmb_bus.addr = '0;
          cmb_bus.mask = '1;
          cmb_bus.llr = '0;
          do @(posedge clk); while (!cmb_bus.ready);
          @(negedge clk);
          cmb_bus.valid = 1'b0;
        end
        repeat (k) @(negedge clk);
        kill_mask[handle] = 1'b1;
        repeat (200) begin
          if (closes(handle) != 0) break;
          @(posedge clk);
        end
        settle();
        answers_q.delete();

        released_at  = -1;
        last_corr_at = -1;
        foreach (events[i]) begin
          if (events[i].handle != handle_t'(handle)) continue;
          if (events[i].kind == EVT_RELEASED && released_at < 0) released_at = i;
          if (events[i].kind == EVT_ECC_CORR) last_corr_at = i;
        end
        check(corr_pulses - corr_before == 1, $sformatf(
              "%s read killed after %0d cycles: %0d corrected words counted, expected 1",
              by_load ? "load" : "combine",
              k,
              corr_pulses - corr_before
              ));
        check(count_events(EVT_ECC_CORR, handle) == corr_pulses - corr_before, $sformatf(
              "%s read killed after %0d cycles: %0d corrected words reported for the job, %0d counted",
              by_load ? "load" : "combine",
              k,
              count_events(
                  EVT_ECC_CORR, handle
              ),
              corr_pulses - corr_before
              ));
        check(released_at >= 0 && closes(handle) == 1 && last_corr_at < released_at, $sformatf(
              "%s read killed after %0d cycles: one release, after the corrected-word events",
              by_load ? "load" : "combine",
              k
              ));
        @(negedge clk);
        kill_mask[handle] = 1'b0;
        handle++;
      end
    end
  endtask

  task automatic reset_unit();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    events.delete();
    answers_q.delete();
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic test_cases();
    direct_reads = 1'b1;
    refill_from_memory = 1'b1;
    test_spill_victim();
    reset_unit();
    test_scrub_inject();
    check(landed[1][0] > 0 && landed[1][1] > 0 && landed[2][0] > 0 && landed[2][1] > 0, $sformatf(
          "armings landed on write-backs %0d single %0d double, on refill writes %0d and %0d",
          landed[1][0],
          landed[1][1],
          landed[2][0],
          landed[2][1]
          ));
    check(scrub_cycle_requests > 0 && fill_cycle_requests > 0, $sformatf(
          "requests in the cycle of a write-back %0d, of a refill write %0d",
          scrub_cycle_requests,
          fill_cycle_requests
          ));
    reset_unit();
    test_kill_corr();
    $display(
        "hk_sb_tb cases: %0d spills, %0d refills, armed write-backs %0d/%0d, refill words %0d/%0d",
        spill_dones, refill_requests, landed[1][0], landed[1][1], landed[2][0], landed[2][1]);
  endtask

  initial begin
    int slot;
    string tests;
    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    bind_bus.req_valid = 1'b0;
    cmb_bus.valid = 1'b0;
    sbrd_bus.req_valid = 1'b0;
    sbrd_bus.end_valid = 1'b0;
    kill_mask = '0;
    post_valid = 1'b0;
    refill_accept = 1'b0;
    refill_done = 1'b0;
    refill_done_err = 1'b0;
    refill_beat = 1'b0;
    refill_beat_ofs = '0;
    inject_write = 1'b0;
    inject_arm = 1'b0;
    inject_double = 1'b0;
    inject_mem = ECC_MEM_SOFTBUF;
    spill_fail = 1'b0;
    refill_data = '0;
    refill_from_memory = 1'b0;
    direct_reads = 1'b0;
    foreach (image[j, w, lane]) image[j][w][lane] = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // +tests=lost_abort runs that case alone, +tests=cases the spill victim and injection cases,
    // +tests=kill_corr the kills after a corrected read alone
    if (!$value$plusargs("tests=%s", tests)) tests = "all";
    void'($value$plusargs("error_limit=%d", error_limit));
    if (tests == "lost_abort") begin
      test_lost_abort();
    end else if (tests == "cases") begin
      test_cases();
    end else if (tests == "kill_corr") begin
      direct_reads = 1'b1;
      test_kill_corr();
    end else begin
      bind_job(1, 1, slot);
      slot_of[0] = slot;
      bind_job(2, 2, slot);
      slot_of[1] = slot;
      check(slot_of[0] != slot_of[1], "two slots");

      // job 1 combines on one slot while job 2 is read from the other, then the roles swap
      fork
        combine_traffic(0, 3000);
        begin
          repeat (50) @(negedge clk);
          read_traffic(1, 2000);
        end
      join
      fork
        combine_traffic(1, 3000);
        read_traffic(0, 2000);
      join
      read_traffic(1, 600);
      repeat (10) @(posedge clk);
      check(expect_q.size() == 0, "every read answered");
      check(hazard_stalls > 0, "combine requests met the read-after-write hazard");

      test_inject_spacing();
      test_refill_kill();
    end

    $display(
        "hk_sb_tb LLR_W %0d: %0d combines, %0d reads, %0d hazard stalls, %0d injections, %0d checks, %0d errors",
        LLR_W, combines, reads, hazard_stalls, injections, checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "hk_sb_tb FAILED");
    $display("hk_sb_tb PASSED");
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "hk_sb_tb: watchdog");
  end

endmodule
