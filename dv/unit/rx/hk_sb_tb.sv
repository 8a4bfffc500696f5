module hk_sb_tb;

  import hk_pkg::*;

  parameter int LLR_W = 6;
  parameter int KMAX = 1024;

  localparam int WORDS = ncb_max(KMAX) / 8;
  localparam int ADDR_W = $clog2(WORDS);
  localparam int LLR_MAX = (1 << (LLR_W - 1)) - 1;
  localparam int HOT_WORDS = 6;
  localparam int DATA_W = 8 * LLR_W;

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
  } sb_event_t;
  sb_event_t events[$];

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

  // refill reads are accepted and ended only when the case says so, with all-zero beats
  assign refill_bus.req_ready   = refill_accept;
  assign refill_bus.data_valid  = refill_beat;
  assign refill_bus.data        = '0;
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
    if (rst_n && evt_bus.valid) events.push_back('{evt_bus.evt.kind, evt_bus.evt.handle});
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("ERROR %0t %s", $time, text);
    end
  endfunction

  function automatic int saturate(int value);
    if (value > LLR_MAX) return LLR_MAX;
    if (value < -LLR_MAX) return -LLR_MAX;
    return value;
  endfunction

  task automatic bind_job(int handle, int proc, output int slot);
    @(negedge clk);
    bind_bus.req_valid = 1'b1;
    bind_bus.req_handle = handle_t'(handle);
    bind_bus.req_proc = proc_t'(proc);
    bind_bus.req_new_data = 1'b1;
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

  always @(posedge clk) begin
    if (rst_n && sbrd_bus.rsp_valid) begin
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

  always @(posedge clk) begin
    if (!rst_n) begin
      model_armed   = 1'b0;
      injected_last = 1'b0;
    end else begin
      int written[$];
      written.delete();
      if (u_softbuf.u_data.c4_valid_q) written.push_back(int'(u_softbuf.u_data.c4_slot_q));
      if (u_softbuf.u_data.l4_valid_q) written.push_back(int'(u_softbuf.u_data.l4_slot_q));
      if (u_softbuf.u_data.fill_valid) written.push_back(int'(u_softbuf.u_data.fill_slot));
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

  // requests at every spacing, back to back included, mostly arming this memory
  task automatic inject_traffic(int count);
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
        idle = 0;
        beats = int'(refill_bus.req_beats);
        first = int'(refill_bus.req_ofs);
        refill_accept = 1'b1;
        @(negedge clk);
        refill_accept = 1'b0;
        if (!err) begin
          for (int b = 0; b < beats; b++) begin
            refill_beat = 1'b1;
            refill_beat_ofs = DMA_OFS_W'(first + b);
            @(negedge clk);
          end
          refill_beat = 1'b0;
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
    foreach (image[j, w, lane]) image[j][w][lane] = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // +tests=lost_abort runs that case alone
    if (!$value$plusargs("tests=%s", tests)) tests = "all";
    if (tests == "lost_abort") begin
      test_lost_abort();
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
