logic [31:0] post_timeout_written;

// ------------------------------------------------------------------
// common test tasks

task automatic expect_reg(input logic [11:0] addr, input logic [31:0] want, input string what);
  apb.cycles = cycle;
  apb.expect_value(addr, want, what);
endtask

task automatic expect_error(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input string what);
  apb.cycles = cycle;
  apb.expect_error(write, addr, data, strb, what);
endtask

function automatic hk_jobq_tb_job make_job(int ring, bit decode, int tag, int proc);
  return new_job(ring, random_desc(decode, NUM_MAP, KMAX, tag, proc));
endfunction

task automatic wait_notice(hk_jobq_tb_job job, int limit);
  longint start;
  start = cycle;
  while (!job.notice_seen && cycle - start < limit) @(posedge clk);
  check(job.notice_seen, $sformatf("job %0d was never posted", job.id));
endtask

task automatic wait_completed(hk_jobq_tb_job job, int limit);
  longint start;
  start = cycle;
  while (!job.completed && cycle - start < limit) @(posedge clk);
  check(job.completed, $sformatf("job %0d has no completion", job.id));
endtask

task automatic wait_bound(hk_jobq_tb_job job, int limit);
  longint start;
  start = cycle;
  while (!job.bound && cycle - start < limit) @(posedge clk);
  check(job.bound, $sformatf("job %0d was never bound", job.id));
endtask

function automatic void override(hk_jobq_tb_job job, status_e status);
  job.has_override = 1'b1;
  job.override_status = status;
endfunction

task automatic abort_ring(int ring);
  logic [31:0] ctrl;
  apb_read(ring_reg(ring, RING_CTRL), ctrl);
  apb_write(ring_reg(ring, RING_CTRL), ctrl | 32'h2);
  abort_at[ring] = cycle;
  foreach (all_jobs[i]) begin
    if (all_jobs[i].ring == ring && !all_jobs[i].completed) begin
      // a second write while the ring is still aborting does not move the cut-off
      if (!all_jobs[i].aborted) all_jobs[i].abort_at = cycle;
      all_jobs[i].aborted = 1'b1;
    end
  end
endtask

task automatic wait_abort_done(int ring, int limit, output longint took);
  logic [31:0] status;
  longint start;
  start = abort_at[ring];
  forever begin
    apb_read(ring_reg(ring, RING_STATUS), status);
    if (status[0]) break;
    if (cycle - start > limit + 200) break;
  end
  took = cycle - start;
  check(status[0], $sformatf("ring %0d abort not done", ring));
  check(took <= limit, $sformatf("ring %0d abort took %0d cycles", ring, took));
endtask

function automatic int desc_with_code(ref desc_t d, input bit decode, input int code, input int tag,
                                      input int proc, input bit db = 1'b0);
  for (int attempt = 0; attempt < 200; attempt++) begin
    d = break_desc(random_desc(decode, NUM_MAP, KMAX, tag, proc, db), code, NUM_MAP, KMAX);
    if (desc_lib::check_code(d, NUM_MAP, KMAX, CONFIG_DB) == code) return 1;
  end
  return 0;
endfunction

// ------------------------------------------------------------------
task automatic test_smoke();
  fresh_start();
  setup_ring(0, 16, 16, 4);
  setup_ring(3, 8, 8, 2);
  for (int i = 0; i < 12; i++) begin
    submit(make_job(i % 2 == 0 ? 0 : 3, i % 3 != 0, 'h100 + i, i));
    wait_cycles(urange(0, 30));
  end
  wait_all_completed(40000);
  check_idle();
  check_stats();
  check_dropped();
endtask

// ------------------------------------------------------------------
// register map, reset values and access types
typedef struct {
  logic [11:0] addr;
  logic [31:0] reset;
  logic [31:0] writable;
} reg_entry_t;

// release 1.0
localparam logic [11:0] VERSION_ADDR = 12'h01C;
localparam logic [31:0] VERSION_RESET = 32'h0000_0100;

task automatic test_regs();
  reg_entry_t table_g[$];
  logic [31:0] value;
  logic [31:0] rdata;
  bit err;
  fresh_start();
  model_enable = 1'b0;

  // global reset values
  table_g.push_back('{REG_ID, 32'h484B5444, 32'h0});
  table_g.push_back('{REG_CONFIG, {3'h0, CONFIG_DB, 4'(RADIX), 4'h0, 4'(KMAX / 1024), 4'h0,
                                  4'(LLR_W), 3'h0, 5'(NUM_MAP)},
                    32'h0});
  table_g.push_back('{REG_STATUS, 32'h4, 32'h0});
  table_g.push_back('{REG_DROPPED, 32'h0, 32'h0});
  table_g.push_back('{REG_DMA_TIMEOUT, 32'd800, 32'hFFFF});
  table_g.push_back('{REG_POST_TIMEOUT, 32'd1024, 32'hFFFF});
  table_g.push_back('{REG_ECC_INJECT, 32'h0, 32'h107});
  table_g.push_back('{VERSION_ADDR, VERSION_RESET, 32'h0});
  table_g.push_back('{REG_ECC_SB_CORR, 32'h0, 32'h0});
  table_g.push_back('{REG_ECC_SB_UNCORR, 32'h0, 32'h0});
  table_g.push_back('{REG_ECC_EXT_CORR, 32'h0, 32'h0});
  table_g.push_back('{REG_ECC_EXT_UNCORR, 32'h0, 32'h0});
  table_g.push_back('{REG_IRQ_PENDING, 32'h0, 32'h0});
  foreach (table_g[i]) expect_reg(table_g[i].addr, table_g[i].reset, "reset value");
  for (int r = 0; r < NUM_RINGS; r++) begin
    for (int ofs = 0; ofs <= 'h34; ofs += 4) begin
      expect_reg(ring_reg(r, 12'(ofs)), ofs == 'h28 ? 32'h400 : 32'h0, "ring reset value");
    end
    for (int ofs = 0; ofs <= 'h18; ofs += 4) begin
      expect_reg(stat_reg(r, 12'(ofs)), 32'h0, "statistic reset value");
    end
  end

  // read and write registers keep their writable bits only
  for (int n = 0; n < 4; n++) begin
    logic [31:0] data;
    data = $urandom;
    post_timeout_written = data & 32'hFFFF;
    apb_write(REG_POST_TIMEOUT, data);
    expect_reg(REG_POST_TIMEOUT, data & 32'hFFFF, "POST_TIMEOUT");
    apb_write(REG_DMA_TIMEOUT, data);
    expect_reg(REG_DMA_TIMEOUT, data[15:0] < 16 ? 32'd16 : data & 32'hFFFF, "DMA_TIMEOUT");
    apb_write(REG_ECC_INJECT, data & 32'hFFFF_FEFF);
    expect_reg(REG_ECC_INJECT, data & 32'h007, "ECC_INJECT");
  end
  apb_write(REG_DMA_TIMEOUT, 32'd5);
  expect_reg(REG_DMA_TIMEOUT, 32'd16, "DMA_TIMEOUT below 16");
  check(csr_if.dma_timeout == 16'd16, "dma timeout setting below 16");
  apb_write(REG_DMA_TIMEOUT, 32'd777);
  check(csr_if.dma_timeout == 16'd777, "dma timeout setting");

  // read-only registers ignore writes
  apb_write(REG_ID, 32'hFFFF_FFFF);
  expect_reg(REG_ID, 32'h484B5444, "ID after write");
  apb_write(REG_CONFIG, 32'h0);
  apb_write(REG_STATUS, 32'h0);
  apb_write(REG_IRQ_PENDING, 32'hFF);
  expect_reg(REG_STATUS, 32'h4, "STATUS after write");
  apb_write(VERSION_ADDR, 32'hFFFF_FFFF);
  expect_reg(VERSION_ADDR, VERSION_RESET, "VERSION after write");
  apb_write(VERSION_ADDR, 32'h0);
  expect_reg(VERSION_ADDR, VERSION_RESET, "VERSION after write of zero");
  expect_error(1'b1, VERSION_ADDR, 32'h0, 4'h3, "partial write");
  expect_reg(VERSION_ADDR, VERSION_RESET, "VERSION after a partial write");

  // ring registers
  for (int r = 0; r < NUM_RINGS; r++) begin
    logic [31:0] data;
    data = $urandom;
    apb_write(ring_reg(r, RING_BASE_LO), data);
    expect_reg(ring_reg(r, RING_BASE_LO), data & 32'hFFFF_FF80, "RING_BASE_LO");
    apb_write(ring_reg(r, RING_BASE_HI), data);
    expect_reg(ring_reg(r, RING_BASE_HI), data & 32'hFFFF, "RING_BASE_HI");
    apb_write(ring_reg(r, RING_CQ_BASE_LO), data);
    expect_reg(ring_reg(r, RING_CQ_BASE_LO), data & 32'hFFFF_FFF0, "CQ_BASE_LO");
    apb_write(ring_reg(r, RING_CQ_BASE_HI), ~data);
    expect_reg(ring_reg(r, RING_CQ_BASE_HI), ~data & 32'hFFFF, "CQ_BASE_HI");
    apb_write(ring_reg(r, RING_SIZE), {16'hFFFF, 16'd100});
    expect_reg(ring_reg(r, RING_SIZE), 32'd100, "RING_SIZE");
    apb_write(ring_reg(r, RING_CQ_SIZE), {16'hFFFF, 16'd50});
    expect_reg(ring_reg(r, RING_CQ_SIZE), 32'd50, "CQ_SIZE");
    apb_write(ring_reg(r, RING_IRQ_ENABLE), 32'hFFFF_FFFF);
    expect_reg(ring_reg(r, RING_IRQ_ENABLE), 32'h7, "IRQ_ENABLE");
    apb_write(ring_reg(r, RING_IRQ_ENABLE), 32'h0);
    apb_write(ring_reg(r, RING_CTRL), 32'h0000_0200);
    expect_reg(ring_reg(r, RING_CTRL), 32'h200, "RING_CTRL cap");
    apb_write(ring_reg(r, RING_CTRL), 32'h0000_0100);
    expect_reg(ring_reg(r, RING_CTRL), 32'h100, "RING_CTRL cap 1");
    // abort of an idle ring reads zero, finishes and raises its status bit
    apb_write(ring_reg(r, RING_CTRL), 32'h0000_0303);
    expect_reg(ring_reg(r, RING_CTRL), 32'h300, "abort clears enable and reads zero");
    wait_cycles(4);
    expect_reg(ring_reg(r, RING_STATUS), 32'h1, "ABORT_DONE of an idle ring");
    expect_reg(ring_reg(r, RING_IRQ_STATUS), 32'h4, "IRQ_STATUS after abort");
    apb_write(ring_reg(r, RING_STATUS), 32'hFFFF_FFFE);
    expect_reg(ring_reg(r, RING_STATUS), 32'h1, "ABORT_DONE kept by write of zero");
    apb_write(ring_reg(r, RING_STATUS), 32'h1);
    expect_reg(ring_reg(r, RING_STATUS), 32'h0, "ABORT_DONE cleared");
    apb_write(ring_reg(r, RING_IRQ_STATUS), 32'h4);
    expect_reg(ring_reg(r, RING_IRQ_STATUS), 32'h0, "IRQ_STATUS cleared");
    // tail and head limits
    apb_write(ring_reg(r, RING_TAIL), 32'd99);
    expect_reg(ring_reg(r, RING_TAIL), 32'd99, "RING_TAIL");
    apb_write(ring_reg(r, RING_CQ_HEAD), 32'd49);
    expect_reg(ring_reg(r, RING_CQ_HEAD), 32'd49, "CQ_HEAD");
    apb_write(ring_reg(r, RING_HEAD), 32'd7);
    expect_reg(ring_reg(r, RING_HEAD), 32'd0, "RING_HEAD read only");
    apb_write(ring_reg(r, RING_CQ_TAIL), 32'd7);
    expect_reg(ring_reg(r, RING_CQ_TAIL), 32'd0, "CQ_TAIL read only");
    // size writes reset the pointers
    apb_write(ring_reg(r, RING_SIZE), 32'd100);
    expect_reg(ring_reg(r, RING_TAIL), 32'd0, "RING_TAIL after size write");
    apb_write(ring_reg(r, RING_CQ_SIZE), 32'd50);
    expect_reg(ring_reg(r, RING_CQ_HEAD), 32'd0, "CQ_HEAD after size write");
    // statistics clear is write only
    apb_write(stat_reg(r, STAT_CLEAR), 32'hFFFF_FFFF);
    expect_reg(stat_reg(r, STAT_CLEAR), 32'h0, "STAT_CLEAR reads zero");
  end

  // error responses change nothing
  expect_error(1'b1, 12'h034, '1, 4'hF, "write past the globals");
  expect_error(1'b0, 12'h034, '0, 4'hF, "read past the globals");
  expect_error(1'b0, 12'h038, '0, 4'hF, "read past the globals");
  expect_error(1'b0, 12'h0FC, '0, 4'hF, "read past the globals");
  expect_error(1'b0, 12'h001, '0, 4'hF, "unaligned read");
  expect_error(1'b0, ring_reg(0, 12'h38), '0, 4'hF, "read past the ring block");
  expect_error(1'b1, ring_reg(7, 12'h3C), '1, 4'hF, "write past the ring block");
  expect_error(1'b0, 12'h300, '0, 4'hF, "read between blocks");
  expect_error(1'b0, stat_reg(3, 12'h1C), '0, 4'hF, "read past the statistics");
  expect_error(1'b0, 12'h500, '0, 4'hF, "read past the map");
  expect_error(1'b0, 12'hFFC, '0, 4'hF, "read at the top");
  for (int n = 0; n < 6; n++) begin
    logic [3:0] strb;
    strb = 4'(urange(0, 14));
    expect_error(1'b1, REG_POST_TIMEOUT, 32'h1234, strb, "partial write");
    expect_error(1'b1, ring_reg(n, RING_CTRL), 32'h301, strb, "partial write");
  end
  expect_reg(REG_POST_TIMEOUT, post_timeout_written, "POST_TIMEOUT after partial writes");
  expect_reg(ring_reg(0, RING_CTRL), 32'h300, "RING_CTRL after partial writes");
  for (int cap = 0; cap < 8; cap++) begin
    if (cap >= 1 && cap <= 4) continue;
    expect_error(1'b1, ring_reg(2, RING_CTRL), {21'h0, 3'(cap), 8'h01}, 4'hF, "cap out of range");
  end
  expect_reg(ring_reg(2, RING_CTRL), 32'h300, "RING_CTRL after refused writes");
  expect_error(1'b1, ring_reg(1, RING_TAIL), 32'd100, 4'hF, "tail at the size");
  expect_error(1'b1, ring_reg(1, RING_CQ_HEAD), 32'd50, 4'hF, "cq head at the size");
  expect_reg(ring_reg(1, RING_TAIL), 32'd0, "RING_TAIL after refused write");
  apb_write(ring_reg(1, RING_CTRL), 32'h401);
  expect_error(1'b1, ring_reg(1, RING_BASE_LO), 32'h80, 4'hF, "base while enabled");
  expect_error(1'b1, ring_reg(1, RING_BASE_HI), 32'h1, 4'hF, "base while enabled");
  expect_error(1'b1, ring_reg(1, RING_SIZE), 32'd4, 4'hF, "size while enabled");
  expect_error(1'b1, ring_reg(1, RING_CQ_BASE_LO), 32'h10, 4'hF, "cq base while enabled");
  expect_error(1'b1, ring_reg(1, RING_CQ_BASE_HI), 32'h1, 4'hF, "cq base while enabled");
  expect_error(1'b1, ring_reg(1, RING_CQ_SIZE), 32'd4, 4'hF, "cq size while enabled");
  expect_reg(ring_reg(1, RING_SIZE), 32'd100, "RING_SIZE after refused write");
  apb_write(ring_reg(1, RING_CTRL), 32'h400);

  // a ring that holds jobs refuses its configuration even when disabled
  model_enable = 1'b1;
  setup_ring(4, 8, 8, 4);
  begin
    hk_jobq_tb_job job;
    job = make_job(4, 1'b1, 'h44, 4);
    job.burst = 1'b0;
    submit(job);
    wait_notice(job, 2000);
    apb_write(ring_reg(4, RING_CTRL), 32'h400);
    expect_error(1'b1, ring_reg(4, RING_SIZE), 32'd16, 4'hF, "size while active");
    expect_error(1'b1, ring_reg(4, RING_CQ_BASE_LO), 32'h100, 4'hF, "cq base while active");
    expect_reg(ring_reg(4, RING_STATUS), 32'h0000_0108, "one job, active");
    schedule_burst(job, 0);
    wait_completed(job, 5000);
  end
  wait_cycles(50);
  apb_write(ring_reg(4, RING_SIZE), 32'd16);
  expect_reg(ring_reg(4, RING_SIZE), 32'd16, "RING_SIZE once idle");

  // an access in the first cycle after reset
  for (int n = 0; n < 2; n++) begin
    model_enable = 1'b0;
    apb.claim();
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    apb_bus.psel = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n   = 1'b1;
    apb_bus.paddr   = n == 0 ? REG_ID : REG_POST_TIMEOUT;
    apb_bus.pwrite  = n == 1;
    apb_bus.pwdata  = 32'd77;
    apb_bus.pstrb   = 4'hF;
    apb_bus.psel    = 1'b1;
    apb_bus.penable = 1'b0;
    @(posedge clk);
    #1;
    apb_bus.penable = 1'b1;
    @(negedge clk);
    check(apb_bus.pready, "access in the first cycle after reset waits");
    check(!apb_bus.pslverr, "access in the first cycle after reset fails");
    if (n == 0) check(apb_bus.prdata == 32'h484B5444, "ID in the first cycle after reset");
    @(posedge clk);
    #1;
    apb_bus.psel = 1'b0;
    apb_bus.penable = 1'b0;
    apb.release_port();
  end
  expect_reg(REG_POST_TIMEOUT, 32'd77, "write in the first cycle after reset");
  clear_model();
  clear_units();
endtask


// ------------------------------------------------------------------
// every validation code, fetch errors
task automatic test_invalid();
  int tag;
  fresh_start();
  apb_write(REG_POST_TIMEOUT, 0);
  setup_ring(0, 64, 64, 4);
  setup_ring(5, 32, 32, 3);
  tag = 'h2000;
  // the second encode descriptor of each code is double-binary, as are decode descriptors at a
  // build that decodes them
  for (int code = 1; code <= 19; code++) begin
    for (int kind = 0; kind < 2; kind++) begin
      desc_t d;
      bit decode;
      decode = kind == 0;
      if (!decode && code inside {3, 4, 5, 8, 9, 12, 19}) continue;
      for (int n = 0; n < 2; n++) begin
        hk_jobq_tb_job job;
        bit db;
        db = n == 1 && (!decode || CONFIG_DB);
        if (!desc_with_code(d, decode, code, tag, tag % 64, db)) begin
          fail($sformatf("no descriptor found for check %0d", code));
          continue;
        end
        tag++;
        job = new_job(n == 0 ? 0 : 5, d);
        submit(job);
      end
    end
  end
  // checks 13 and 15 together report 15
  begin
    desc_t d;
    hk_jobq_tb_job job;
    d = random_desc(1'b1, NUM_MAP, KMAX, tag++, 1);
    d.modulation = 3;
    d.e = 7;
    job = new_job(0, d);
    check(job.code == 15, "model orders check 15 before 13");
    submit(job);
    d = random_desc(1'b0, NUM_MAP, KMAX, tag++, 2);
    d.e = 1;
    d.k0 = 65535;
    job = new_job(0, d);
    check(job.code == 13, "model orders check 13 before 14");
    submit(job);
  end
  // valid double-binary jobs, which end with code 19 as decode jobs unless the build decodes them
  for (int n = 0; n < 6; n++) begin
    hk_jobq_tb_job job;
    job = new_job(n % 2 == 0 ? 0 : 5, random_desc(n < 2, NUM_MAP, KMAX, tag++, 30 + n, 1'b1));
    check(job.code == (n < 2 && !CONFIG_DB ? 19 : 0), "model of a valid double-binary job");
    submit(job);
  end
  // several broken fields, the first in table order is reported
  for (int n = 0; n < 30; n++) begin
    desc_t d;
    d = random_desc(urange(0, 1) == 1, NUM_MAP, KMAX, tag++, n, n % 3 == 0);
    for (int b = 0; b < 3; b++) d = break_desc(d, urange(1, 19), NUM_MAP, KMAX);
    submit(new_job(5, d));
  end
  // fetch errors
  for (int n = 0; n < 6; n++) begin
    hk_jobq_tb_job job;
    job = make_job(n % 2 == 0 ? 0 : 5, 1'b1, tag++, n + 10);
    job.fetch_fault = n < 3 ? FAULT_DATA : FAULT_TIMEOUT;
    submit(job);
    submit(make_job(n % 2 == 0 ? 0 : 5, n % 3 == 0, tag++, n + 20));
  end
  wait_all_completed(100000);
  check_idle();
  check_stats();
endtask

// ------------------------------------------------------------------
// duplicate tags and busy processes
task automatic test_dup_proc();
  hk_jobq_tb_job a;
  hk_jobq_tb_job b;
  hk_jobq_tb_job c;
  hk_jobq_tb_job d;
  hk_jobq_tb_job e;
  hk_jobq_tb_job f;
  hk_jobq_tb_job g;
  hk_jobq_tb_job h;
  fresh_start();
  apb_write(REG_POST_TIMEOUT, 0);
  setup_ring(0, 16, 16, 4);
  setup_ring(6, 16, 16, 4);
  a = make_job(0, 1'b1, 'h7777, 5);
  a.burst = 1'b0;
  submit(a);
  wait_notice(a, 2000);
  b = make_job(0, 1'b1, 'h7777, 6);
  override(b, ST_DUP_TAG);
  submit(b);
  g = make_job(6, 1'b1, 'h7777, 7);
  override(g, ST_DUP_TAG);
  submit(g);
  c = make_job(0, 1'b1, 'h1234, 5);
  override(c, ST_PROC_BUSY);
  submit(c);
  h = make_job(6, 1'b1, 'h1235, 5);
  override(h, ST_PROC_BUSY);
  submit(h);
  d = make_job(0, 1'b0, 'h7777, 5);
  submit(d);
  wait_completed(b, 3000);
  wait_completed(c, 3000);
  wait_completed(g, 3000);
  wait_completed(h, 3000);
  wait_completed(d, 20000);
  check(!a.completed, "first job with the tag ended");
  // the tag binds, then a new job may post it again
  schedule_burst(a, 0);
  wait_bound(a, 2000);
  a.stage_cycles[UNIT_ITER] = 2000;
  e = make_job(0, 1'b1, 'h7777, 9);
  e.burst = 1'b0;
  submit(e);
  wait_notice(e, 2000);
  // the process stays busy until the record is written
  f = make_job(6, 1'b1, 'h4321, 5);
  override(f, ST_PROC_BUSY);
  submit(f);
  wait_completed(f, 3000);
  wait_completed(a, 20000);
  wait_cycles(20);
  f = make_job(6, 1'b1, 'h4322, 5);
  submit(f);
  schedule_burst(e, 0);
  wait_all_completed(40000);
  check_idle();
  check_stats();
  check_dropped();
endtask

// ------------------------------------------------------------------
// posting cap and reserved count
task automatic test_cap();
  hk_jobq_tb_job jobs[$];
  hk_jobq_tb_job enc[$];
  hk_jobq_tb_job slow;
  logic [31:0] value;
  fresh_start();
  apb_write(REG_POST_TIMEOUT, 0);
  setup_ring(0, 16, 16, 2);
  for (int i = 0; i < 8; i++) begin
    hk_jobq_tb_job job;
    job = make_job(0, 1'b1, 'h300 + i, i);
    job.burst = 1'b0;
    jobs.push_back(job);
    submit(job, 1'b0);
  end
  move_tail(0);
  wait_cycles(600);
  expect_reg(ring_reg(0, RING_HEAD), 32'd2, "posted jobs held at cap 2");
  expect_reg(ring_reg(0, RING_STATUS), 32'h0000_0208, "two jobs in slots");
  // a bound job no longer counts
  jobs[0].stage_cycles[UNIT_ITER] = 3000;
  schedule_burst(jobs[0], 0);
  wait_bound(jobs[0], 2000);
  wait_cycles(300);
  expect_reg(ring_reg(0, RING_HEAD), 32'd3, "bound job frees a posting place");
  apb_write(ring_reg(0, RING_CTRL), 32'h401);
  wait_cycles(300);
  expect_reg(ring_reg(0, RING_HEAD), 32'd5, "cap 4");
  expect_reg(ring_reg(0, RING_STATUS), 32'h0000_0508, "five jobs in slots");
  apb_write(ring_reg(0, RING_CTRL), 32'h101);
  for (int i = 1; i < 8; i++) begin
    wait_notice(jobs[i], 4000);
    schedule_burst(jobs[i], urange(0, 50));
  end

  // encode jobs count until the encoder takes them
  setup_ring(1, 16, 16, 3);
  job_ready_pct = 0;
  for (int i = 0; i < 6; i++) begin
    hk_jobq_tb_job job;
    job = make_job(1, 1'b0, 'h400 + i, i);
    enc.push_back(job);
    submit(job, 1'b0);
  end
  move_tail(1);
  wait_cycles(600);
  expect_reg(ring_reg(1, RING_HEAD), 32'd3, "queued encode jobs held at cap 3");
  job_ready_pct = 50;

  // a descriptor being fetched counts as well
  setup_ring(2, 16, 16, 1);
  slow = make_job(2, 1'b1, 'h500, 40);
  slow.fetch_fault = FAULT_SLOW;
  submit(slow);
  submit(make_job(2, 1'b1, 'h501, 41));
  wait_cycles(200);
  expect_reg(ring_reg(2, RING_HEAD), 32'd1, "fetch in flight holds the cap");

  // an ended job waiting for its own writes counts
  setup_ring(3, 16, 16, 1);
  begin
    hk_jobq_tb_job first;
    hk_jobq_tb_job second;
    first = make_job(3, 1'b1, 'h600, 50);
    first.pending_tail = 1500;
    submit(first);
    while (!first.end_known) @(posedge clk);
    second = make_job(3, 1'b1, 'h601, 51);
    submit(second);
    wait_cycles(500);
    expect_reg(ring_reg(3, RING_HEAD), 32'd1, "ended job waiting for its writes holds the cap");
    expect_reg(ring_reg(3, RING_STATUS), 32'h0000_0108, "one job waiting");
    check(!first.completed, "record written before the writes ended");
    wait_completed(first, 3000);
    wait_completed(second, 8000);
  end

  wait_all_completed(60000);
  check_idle();
  check_stats();
endtask

// ------------------------------------------------------------------
// posting time limit and the same-cycle lookup
longint post_cycle_of  [JOB_SLOTS];
longint expiry_cycle_of[JOB_SLOTS];

always @(negedge clk) begin
  if (rst_n && u_dut.final_valid && u_dut.final_outcome == hk_jobq_pkg::OUTCOME_POST) begin
    post_cycle_of[u_dut.final_handle]   = cycle;
    expiry_cycle_of[u_dut.final_handle] = -1;
  end
  if (rst_n && u_dut.sweep_valid && u_dut.sweep_status == ST_NO_BURST) begin
    expiry_cycle_of[u_dut.sweep_handle] = cycle;
  end
end

// one lookup of the job's tag taken in cycle at, answered two cycles later
task automatic probe_lookup(hk_jobq_tb_job job, longint at, bit want_hit, string what);
  check(cycle < at, $sformatf("%s: lookup cycle %0d already passed", what, at));
  while (cycle < at) begin
    @(posedge clk);
    #1;
  end
  race_lookup_valid = 1'b1;
  race_lookup_tag   = tag_t'(job.desc.tag);
  @(posedge clk);
  #1;
  race_lookup_valid = 1'b0;
  @(posedge clk);
  @(negedge clk);
  check(tag_if.rsp_valid, $sformatf("%s: no lookup answer", what));
  if (want_hit) begin
    check(tag_if.rsp_hit && int'(tag_if.rsp_handle) == job.handle, $sformatf(
          "%s: lookup compared %0d cycles after posting did not bind",
          what,
          at + 1 - post_cycle_of[job.handle]
          ));
  end else begin
    check(!tag_if.rsp_hit, $sformatf(
          "%s: lookup compared %0d cycles after posting bound the job",
          what,
          at + 1 - post_cycle_of[job.handle]
          ));
  end
  if (tag_if.rsp_valid && tag_if.rsp_hit) begin
    job.bound = 1'b1;
    take_over(job.handle, UNIT_DEMAP, job);
  end
endtask

// the lookup compares one cycle after it is taken, so it is offered in the cycle before the
// scan reaches the job with its time already run out
task automatic race_lookup(hk_jobq_tb_job job, output bit raced);
  longint start;
  raced = 1'b0;
  start = cycle;
  forever begin
    @(posedge clk);
    #1;
    if (int'(u_dut.u_job_sweep.scan_q) == (job.handle + JOB_SLOTS - 1) % JOB_SLOTS
          && u_dut.u_job_sweep.age_q[job.handle] >= u_dut.u_job_sweep.limit) begin
      race_lookup_valid = 1'b1;
      race_lookup_tag = tag_t'(job.desc.tag);
      raced = 1'b1;
      break;
    end
    if (cycle - start > 5000) break;
  end
  check(raced, "expiry never came due");
  @(posedge clk);
  #1;
  race_lookup_valid = 1'b0;
  @(negedge clk);
  check(u_dut.u_job_sweep.expiry_due && int'(u_dut.u_job_sweep.scan_q) == job.handle,
        "lookup missed the cycle of the expiry");
  @(negedge clk);
  check(tag_if.rsp_valid && tag_if.rsp_hit && int'(tag_if.rsp_handle) == job.handle,
        "lookup in the expiry cycle did not bind");
  if (tag_if.rsp_valid && tag_if.rsp_hit) begin
    job.bound = 1'b1;
    take_over(job.handle, UNIT_DEMAP, job);
  end
endtask

// returns how far past the limit the job expired
function automatic int check_expiry_window(hk_jobq_tb_job job, int limit);
  longint posted;
  longint expired;
  posted  = post_cycle_of[job.handle];
  expired = expiry_cycle_of[job.handle];
  check(
      expired >= posted + 1024 * limit + 1 && expired <= posted + 1024 * limit + 64, $sformatf(
      "job %0d expired %0d cycles after posting at a limit of %0d", job.id, expired - posted, limit
      ));
  return int'(expired - posted - 1024 * limit);
endfunction

task automatic test_expiry();
  hk_jobq_tb_job waiting[$];
  hk_jobq_tb_job expired;
  int tag;
  int late_min;
  int late_max;
  longint written;
  fresh_start();
  for (int r = 0; r < NUM_RINGS; r++) setup_ring(r, 32, 32, 4);
  tag = 'h900;

  // lookups at both edges of the window, one job at a time
  for (int limit = 1; limit <= 2; limit++) begin
    apb_write(REG_POST_TIMEOUT, limit);
    for (int n = 0; n < 6; n++) begin
      hk_jobq_tb_job job;
      bit late;
      late = n % 2 == 1;
      job = make_job(n % 3 == 0 ? 0 : 2, 1'b1, tag++, 6 * limit + n);
      job.burst = 1'b0;
      if (late) override(job, ST_NO_BURST);
      submit(job);
      wait_notice(job, 2000);
      wait_cycles(urange(0, 63));
      if (late) begin
        probe_lookup(job, post_cycle_of[job.handle] + 1024 * limit + 64, 1'b0, "after expiry");
        wait_completed(job, 500);
        void'(check_expiry_window(job, limit));
      end else begin
        probe_lookup(job, post_cycle_of[job.handle] + 1024 * limit, 1'b1, "at the limit");
      end
    end
  end

  // several at once, all expiring
  apb_write(REG_POST_TIMEOUT, 1);
  for (int i = 0; i < 6; i++) begin
    hk_jobq_tb_job job;
    job = make_job(i % 2 == 0 ? 0 : 2, 1'b1, tag++, 20 + i);
    job.burst = 1'b0;
    override(job, ST_NO_BURST);
    submit(job);
    waiting.push_back(job);
    wait_cycles(urange(0, 40));
  end
  foreach (waiting[i]) begin
    wait_completed(waiting[i], 4000);
    void'(check_expiry_window(waiting[i], 1));
  end
  expired = waiting[0];
  waiting.delete();

  // a header after expiry finds nothing
  schedule_burst(expired, 0);
  wait_cycles(20);

  // a lower limit reaches jobs already posted
  apb_write(REG_POST_TIMEOUT, 0);
  for (int i = 0; i < 3; i++) begin
    hk_jobq_tb_job job;
    job = make_job(0, 1'b1, tag++, 26 + i);
    job.burst = 1'b0;
    override(job, ST_NO_BURST);
    submit(job);
    waiting.push_back(job);
  end
  foreach (waiting[i]) wait_notice(waiting[i], 2000);
  wait_cycles(1500);
  apb_write(REG_POST_TIMEOUT, 1);
  written = cycle;
  foreach (waiting[i]) begin
    wait_completed(waiting[i], 2000);
    check(
        expiry_cycle_of[waiting[i].handle] > written - 8
          && expiry_cycle_of[waiting[i].handle] <= written + 64,
        $sformatf(
        "job %0d expired %0d cycles after the limit was written",
        waiting[i].id,
        expiry_cycle_of[waiting[i].handle] - written
        ));
  end
  waiting.delete();

  // lookups that meet the expiry in one cycle bind
  for (int n = 0; n < 3; n++) begin
    hk_jobq_tb_job job;
    bit raced;
    job = make_job(n % 2 == 0 ? 2 : 0, 1'b1, tag++, 30 + n);
    job.burst = 1'b0;
    submit(job);
    wait_notice(job, 2000);
    race_lookup(job, raced);
  end

  // more jobs at a longer limit, bound in time
  apb_write(REG_POST_TIMEOUT, 3);
  for (int n = 0; n < 6; n++) begin
    hk_jobq_tb_job job;
    job = make_job(0, 1'b1, tag++, 40 + n);
    job.burst_delay = urange(100, 2000);
    submit(job);
  end
  wait_all_completed(40000);

  // every ring full of jobs that expire, until both ends of the window have been seen
  apb_write(REG_POST_TIMEOUT, 1);
  late_min = 1000;
  late_max = -1;
  for (int batch = 0; batch < 16; batch++) begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int k = 0; k < 4; k++) begin
        hk_jobq_tb_job job;
        job = make_job(r, 1'b1, tag++, 4 * r + k);
        job.burst = 1'b0;
        override(job, ST_NO_BURST);
        submit(job);
        waiting.push_back(job);
      end
    end
    foreach (waiting[i]) begin
      int late;
      wait_completed(waiting[i], 4000);
      late = check_expiry_window(waiting[i], 1);
      late_min = late < late_min ? late : late_min;
      late_max = late > late_max ? late : late_max;
    end
    waiting.delete();
  end
  check(late_min == 1 && late_max == 64, $sformatf(
        "expiries came %0d to %0d cycles past the limit, the window ends were not both reached",
        late_min,
        late_max
        ));

  check_idle();
  check_stats();
  check_dropped();
endtask

// ------------------------------------------------------------------
// abort with jobs in every state
task automatic background_ring(int ring, int count, int base_tag);
  for (int i = 0; i < count; i++) begin
    logic [31:0] head;
    hk_jobq_tb_job job;
    forever begin
      apb_read(ring_reg(ring, RING_HEAD), head);
      if ((sw_tail[ring] + 1) % sw_ring_size[ring] != int'(head)) break;
      wait_cycles(50);
    end
    begin
      int proc;
      alloc_proc(32, 63, proc);
      job = make_job(ring, urange(0, 3) != 0, base_tag + i, proc);
      job.proc_slot = proc;
    end
    job.stage_cycles[UNIT_ITER] = urange(10, 200);
    submit(job);
    wait_cycles(urange(10, 80));
  end
endtask

task automatic test_abort();
  hk_jobq_tb_job posted;
  hk_jobq_tb_job demap;
  hk_jobq_tb_job iter;
  hk_jobq_tb_job enc_busy;
  hk_jobq_tb_job enc_queued;
  hk_jobq_tb_job done_waiting;
  hk_jobq_tb_job err_waiting;
  hk_jobq_tb_job fetching;
  hk_jobq_tb_job later[$];
  longint took;
  longint ring1_before;
  logic [31:0] value;
  fresh_start();
  apb_write(REG_POST_TIMEOUT, 0);
  rd_ready_pct = 100;
  setup_ring(0, 32, 32, 4);
  setup_ring(1, 16, 16, 4);
  fork
    background_ring(1, 40, 'hC00);
  join_none

  // bound and held at the demapper and in the decoder
  demap = make_job(0, 1'b1, 'h100, 1);
  demap.hold_stage = UNIT_DEMAP;
  submit(demap);
  iter = make_job(0, 1'b1, 'h101, 2);
  iter.hold_stage = UNIT_ITER;
  submit(iter);
  job_ready_pct = 100;
  enc_busy = make_job(0, 1'b0, 'h102, 3);
  enc_busy.hold_stage = ENC_STAGE;
  submit(enc_busy);
  wait_bound(demap, 3000);
  wait_bound(iter, 3000);
  while (!enc_busy.dispatched) @(posedge clk);
  job_ready_pct = 0;
  // ended with its output write still open
  done_waiting = make_job(0, 1'b1, 'h103, 4);
  done_waiting.pending_tail = 600;
  submit(done_waiting);
  while (!done_waiting.end_known) @(posedge clk);
  // posted, queued for the encoder, and being fetched
  posted = make_job(0, 1'b1, 'h104, 5);
  posted.burst = 1'b0;
  submit(posted);
  enc_queued = make_job(0, 1'b0, 'h105, 6);
  submit(enc_queued);
  wait_notice(posted, 3000);
  wait_cycles(100);
  fetching = make_job(0, 1'b1, 'h106, 7);
  fetching.fetch_fault = FAULT_SLOW;
  submit(fetching);
  for (int i = 0; i < 3; i++) begin
    hk_jobq_tb_job job;
    job = make_job(0, 1'b1, 'h110 + i, 8 + i);
    later.push_back(job);
    submit(job);
  end
  while (!fetching.fetched) @(posedge clk);
  wait_cycles(20);
  check(!done_waiting.completed, "record of the ended job already written");

  ring1_before = records_ok[1];
  abort_ring(0);
  wait_abort_done(0, 2000, took);
  $display("abort done after %0d cycles", took);
  check(irq[0], "abort done interrupt");
  expect_reg(ring_reg(0, RING_CTRL), 32'h400, "ring disabled by the abort");
  foreach (later[i]) check(!later[i].fetched, "descriptor fetched after the abort");
  check(
      demap.completed && iter.completed && enc_busy.completed && posted.completed
          && enc_queued.completed && fetching.completed && done_waiting.completed,
      "records of the aborted ring");
  job_ready_pct = 60;
  wait_cycles(500);
  check(records_ok[1] > ring1_before, "ring 1 stopped during the abort");

  // an error that ended before the abort keeps its status
  apb_write(ring_reg(0, RING_STATUS), 32'h1);
  apb_write(ring_reg(0, RING_IRQ_STATUS), 32'h7);
  foreach (later[i]) later[i].aborted = 1'b0;
  apb_write(ring_reg(0, RING_CTRL), 32'h401);
  err_waiting = make_job(0, 1'b1, 'h120, 20);
  err_waiting.error_stage = UNIT_CRC_OUT;
  err_waiting.error_status = ST_AXI_ERR;
  err_waiting.pending_tail = 700;
  submit(err_waiting);
  for (int i = 0; i < 3; i++) begin
    hk_jobq_tb_job job;
    job = make_job(0, 1'b1, 'h130 + i, 21 + i);
    job.hold_stage = i;
    submit(job);
  end
  while (!err_waiting.end_known) @(posedge clk);
  wait_cycles(250);
  check(!err_waiting.completed, "record of the failed job already written");
  abort_ring(0);
  wait_abort_done(0, 2000, took);
  $display("second abort done after %0d cycles", took);
  apb_read(ring_reg(0, RING_HEAD), value);
  check(value == 32'(sw_tail[0]), "every written descriptor fetched");

  wait_all_completed(80000);
  check_idle();
  check_stats();
endtask

// ------------------------------------------------------------------
// ends from validation and the units while the abort walk runs
longint final_cycle_of[JOB_SLOTS];

always @(negedge clk) begin
  if (rst_n && u_dut.final_valid) final_cycle_of[u_dut.final_handle] = cycle;
end

task automatic until_cycle(longint at);
  while (cycle < at) begin
    @(posedge clk);
    #1;
  end
endtask

// the held job reports at its stage in cycle at
task automatic release_in_cycle(hk_jobq_tb_job job, longint at);
  check(cycle < at - 1, $sformatf("job %0d: release cycle %0d already passed", job.id, at));
  until_cycle(at - 1);
  @(negedge clk);
  job.hold_stage = -1;
endtask

// the held read end is given in cycle at
task automatic read_end_in_cycle(longint at);
  check(cycle < at - 1, $sformatf("read end cycle %0d already passed", at));
  until_cycle(at - 1);
  @(negedge clk);
  rd_done_release_now = 1'b1;
endtask

// the caller holds the register port, and the access phase of the write is cycle at
task automatic abort_in_cycle(int ring, logic [31:0] ctrl, longint at);
  check(cycle < at - 1, $sformatf("abort cycle %0d already passed", at));
  until_cycle(at - 1);
  apb_bus.paddr   = ring_reg(ring, RING_CTRL);
  apb_bus.pwrite  = 1'b1;
  apb_bus.pwdata  = ctrl | 32'h2;
  apb_bus.pstrb   = 4'hF;
  apb_bus.psel    = 1'b1;
  apb_bus.penable = 1'b0;
  @(posedge clk);
  #1;
  apb_bus.penable = 1'b1;
  @(negedge clk);
  check(apb_bus.pready && !apb_bus.pslverr && cycle == at, "abort write not in its cycle");
  @(posedge clk);
  #1;
  apb_bus.psel = 1'b0;
  apb_bus.penable = 1'b0;
  apb.release_port();
  abort_at[ring] = at + 1;
  foreach (all_jobs[i]) begin
    if (all_jobs[i].ring == ring && !all_jobs[i].completed) begin
      all_jobs[i].aborted  = 1'b1;
      all_jobs[i].abort_at = at + 1;
    end
  end
endtask

// bound decode jobs held at the demapper take the lowest slots and keep the walk busy
task automatic fill_walk(int ring, int count, int base_tag, ref hk_jobq_tb_job held[$]);
  for (int i = 0; i < count; i++) begin
    hk_jobq_tb_job job;
    job = make_job(ring, 1'b1, base_tag + i, base_tag % 32 + i);
    job.hold_stage = UNIT_DEMAP;
    submit(job);
    held.push_back(job);
  end
  foreach (held[i]) wait_bound(held[i], 3000);
endtask

function automatic int highest_handle(hk_jobq_tb_job jobs[$]);
  int high;
  high = -1;
  foreach (jobs[i]) high = jobs[i].handle > high ? jobs[i].handle : high;
  return high;
endfunction

task automatic wait_held(hk_jobq_tb_job job, int stage);
  longint start;
  start = cycle;
  while (!(job.handle >= 0 && um_active[job.handle] && um_stage[job.handle] == stage
      && um_timer[job.handle] == 0) && cycle - start < 3000) begin
    @(posedge clk);
  end
  check(job.handle >= 0 && um_stage[job.handle] == stage, $sformatf(
        "job %0d did not reach stage %0d", job.id, stage));
endtask

task automatic reenable_after_abort(int ring);
  longint took;
  wait_abort_done(ring, 2000, took);
  apb_write(ring_reg(ring, RING_STATUS), 32'h1);
  apb_write(ring_reg(ring, RING_IRQ_STATUS), 32'h7);
  foreach (all_jobs[i]) begin
    if (all_jobs[i].ring == ring && !all_jobs[i].fetched) all_jobs[i].aborted = 1'b0;
  end
  apb_write(ring_reg(ring, RING_CTRL), 32'h401);
  wait_cycles(400);
endtask

// an invalid descriptor whose validation ends offset cycles after the abort write
task automatic validation_round(int offset, int latency, int base_tag, status_e want);
  hk_jobq_tb_job held[$];
  hk_jobq_tb_job broken;
  desc_t d;
  logic [31:0] ctrl;
  longint read_end;
  longint at;
  fill_walk(0, 8, base_tag, held);
  check(desc_with_code(d, 1'b1, 3, base_tag + 8, base_tag % 32 + 8) == 1,
        "no descriptor with code 3");
  broken = new_job(0, d);
  rd_done_hold = 1'b1;
  submit(broken);
  while (!broken.fetched) @(posedge clk);
  wait_cycles(80);
  check(reads.size() == 1 && reads[0].sent == reads[0].send_beats, "descriptor beats not all sent");
  check(broken.handle > highest_handle(held), "invalid descriptor below the held jobs");
  apb_read(ring_reg(0, RING_CTRL), ctrl);
  apb.claim();
  read_end = cycle + 10;
  at = read_end + latency - offset;
  fork
    read_end_in_cycle(read_end);
    abort_in_cycle(0, ctrl, at);
  join
  rd_done_hold = 1'b0;
  reenable_after_abort(0);
  check(final_cycle_of[broken.handle] == at + offset, $sformatf(
        "validation ended %0d cycles after the abort write, not %0d",
        final_cycle_of[broken.handle] - at,
        offset
        ));
  check(broken.completed && broken.record_status == want, $sformatf(
        "validation end %0d cycles after the abort write recorded status %0d, expected %0d",
        offset,
        broken.record_status,
        want
        ));
  foreach (held[i]) begin
    check(held[i].completed && held[i].record_status == ST_ABORTED, $sformatf(
          "held job %0d recorded status %0d", held[i].id, held[i].record_status));
  end
endtask

task automatic test_abort_end();
  hk_jobq_tb_job held[$];
  hk_jobq_tb_job same;
  hk_jobq_tb_job next;
  hk_jobq_tb_job later;
  hk_jobq_tb_job enc;
  hk_jobq_tb_job probe;
  desc_t d;
  logic [31:0] ctrl;
  longint read_end;
  longint at;
  int latency;
  int floor;
  fresh_start();
  apb_write(REG_POST_TIMEOUT, 0);
  rd_ready_pct  = 100;
  job_ready_pct = 100;
  setup_ring(0, 32, 32, 4);

  // unit ends in the cycle of the write, and one, four and six cycles after it
  fill_walk(0, 8, 'h300, held);
  same = make_job(0, 1'b1, 'h310, 40);
  same.hold_stage = UNIT_CRC_OUT;
  next = make_job(0, 1'b1, 'h311, 41);
  next.hold_stage = UNIT_CRC_OUT;
  later = make_job(0, 1'b1, 'h312, 42);
  later.hold_stage = UNIT_CRC_OUT;
  later.error_stage = UNIT_CRC_OUT;
  later.error_status = ST_AXI_ERR;
  enc = make_job(0, 1'b0, 'h313, 43);
  enc.hold_stage = ENC_STAGE;
  submit(same);
  submit(next);
  submit(later);
  submit(enc);
  wait_held(same, UNIT_CRC_OUT);
  wait_held(next, UNIT_CRC_OUT);
  wait_held(later, UNIT_CRC_OUT);
  wait_held(enc, ENC_STAGE);
  floor = highest_handle(held);
  check(same.handle > floor && next.handle > floor && later.handle > floor && enc.handle > floor,
        "unit jobs below the held jobs");
  apb_read(ring_reg(0, RING_CTRL), ctrl);
  apb.claim();
  at = cycle + 20;
  fork
    release_in_cycle(same, at);
    release_in_cycle(next, at + 1);
    release_in_cycle(later, at + 4);
    release_in_cycle(enc, at + 6);
    abort_in_cycle(0, ctrl, at);
  join
  reenable_after_abort(0);
  check(
      same.ended_at == at && next.ended_at == at + 1 && later.ended_at == at + 4
          && enc.ended_at == at + 6,
      "unit ends not in their cycles");
  check(same.completed && same.record_status == ST_OK, $sformatf(
        "done in the cycle of the abort write recorded status %0d", same.record_status));
  check(next.completed && next.record_status == ST_ABORTED, $sformatf(
        "done a cycle after the abort write recorded status %0d", next.record_status));
  check(later.completed && later.record_status == ST_ABORTED, $sformatf(
        "AXI_ERR four cycles after the abort write recorded status %0d", later.record_status));
  check(enc.completed && enc.record_status == ST_ABORTED, $sformatf(
        "encode done six cycles after the abort write recorded status %0d", enc.record_status));
  foreach (held[i]) begin
    check(held[i].completed && held[i].record_status == ST_ABORTED, $sformatf(
          "held job %0d recorded status %0d", held[i].id, held[i].record_status));
  end
  held.delete();

  // validation latency from the read end, with the checker idle
  check(desc_with_code(d, 1'b1, 3, 'h320, 50) == 1, "no descriptor with code 3");
  probe = new_job(0, d);
  rd_done_hold = 1'b1;
  submit(probe);
  while (!probe.fetched) @(posedge clk);
  wait_cycles(80);
  read_end = cycle + 5;
  read_end_in_cycle(read_end);
  rd_done_hold = 1'b0;
  wait_completed(probe, 2000);
  latency = int'(final_cycle_of[probe.handle] - read_end);
  check(probe.record_status == ST_INVALID, "probe descriptor not INVALID");

  // validation ends a cycle after the write, and in its cycle
  validation_round(1, latency, 'h330, ST_ABORTED);
  validation_round(0, latency, 'h350, ST_INVALID);

  wait_all_completed(20000);
  check_idle();
  check_stats();
endtask

// ------------------------------------------------------------------
// image release against the abort of a job whose crc passes
longint kill_rise_of[JOB_SLOTS];
int releases_of[int];

always @(negedge clk) begin
  if (rst_n) begin
    for (int h = 0; h < JOB_SLOTS; h++) begin
      if (kill_if.kill[h] && kill_rise_of[h] < 0) kill_rise_of[h] = cycle;
    end
    if (post_if.rel_valid) begin
      if (releases_of.exists(int'(post_if.rel_proc))) releases_of[int'(post_if.rel_proc)]++;
      else releases_of[int'(post_if.rel_proc)] = 1;
    end
  end
end

function automatic int releases(int proc);
  return releases_of.exists(proc) ? releases_of[proc] : 0;
endfunction

// the record and the releases of one job's process, once the release delay has passed
task automatic check_release(hk_jobq_tb_job job, status_e want_status, bit want_release,
                             string what);
  wait_completed(job, 3000);
  wait_cycles(8);
  check(job.record_status == want_status, $sformatf("%s: status %0d, expected %0d", what,
        job.record_status, want_status));
  check(releases(job.desc.proc) == (want_release ? 1 : 0), $sformatf(
        "%s: status %0d, process %0d released %0d times", what, job.record_status, job.desc.proc,
        releases(job.desc.proc)));
endtask

task automatic test_crc_abort();
  hk_jobq_tb_job held[$];
  hk_jobq_tb_job job;
  hk_jobq_tb_job other;
  logic [31:0] ctrl;
  longint at;
  longint kill_at;
  bit done;
  bit want_ok;
  int done_first;
  int done_between;
  int kill_first;
  fresh_start();
  apb_write(REG_POST_TIMEOUT, 0);
  rd_ready_pct  = 100;
  job_ready_pct = 100;
  setup_ring(0, 32, 32, 4);
  setup_ring(1, 16, 16, 4);
  done_first   = 0;
  done_between = 0;
  kill_first   = 0;

  // The crc pass is reported from 3 cycles before the abort write to 12 after it. Eight jobs
  // held in lower slots delay the walk, so the pass also lands between the write and the kill.
  for (int offset = -3; offset <= 12; offset++) begin
    int proc;
    proc = 40 + offset;
    fill_walk(0, 8, 'h400 + 16 * (offset + 3), held);
    job = make_job(0, 1'b1, 'h40F + 16 * (offset + 3), proc);
    job.crc_ok = 1'b1;
    job.hold_stage = UNIT_CRC_OUT;
    submit(job);
    wait_held(job, UNIT_CRC_OUT);
    check(job.handle > highest_handle(held), "crc job below the held jobs");
    kill_rise_of[job.handle] = -1;
    releases_of.delete(proc);
    apb_read(ring_reg(0, RING_CTRL), ctrl);
    apb.claim();
    at = cycle + 20;
    fork
      release_in_cycle(job, at + offset);
      abort_in_cycle(0, ctrl, at);
    join
    reenable_after_abort(0);
    wait_completed(job, 3000);
    kill_at = kill_rise_of[job.handle];
    done = job.end_known && job.end_status == ST_OK;
    want_ok = done && job.ended_at <= at;
    check_release(job, want_ok ? ST_OK : ST_ABORTED, want_ok, $sformatf(
                  "crc pass at offset %0d", offset));
    if (want_ok) done_first++;
    else if (done && (kill_at < 0 || job.ended_at < kill_at)) done_between++;
    else if (!done && kill_at >= 0) kill_first++;
    $display("offset %0d: pass %0s, kill %0s, status %0d, %0d releases", offset,
             done ? $sformatf("at %0d", job.ended_at - at) : "dropped",
             kill_at >= 0 ? $sformatf("at %0d", kill_at - at) : "none", job.record_status,
             releases(proc));
    held.delete();
  end
  check(done_first > 0 && done_between > 0 && kill_first > 0, $sformatf(
        "passes before the write %0d, between the write and the kill %0d, after the kill %0d",
        done_first, done_between, kill_first));

  // ends by other kills keep the image, and a pass on another ring releases it during the abort
  job = make_job(0, 1'b1, 'h500, 56);
  job.crc_ok = 1'b1;
  job.error_stage = UNIT_CRC_OUT;
  job.error_status = ST_AXI_ERR;
  releases_of.delete(56);
  submit(job);
  check_release(job, ST_AXI_ERR, 1'b0, "AXI_ERR at the output");
  job = make_job(0, 1'b1, 'h501, 57);
  job.crc_ok = 1'b1;
  job.error_stage = UNIT_ITER;
  job.error_status = ST_ECC_ERR;
  releases_of.delete(57);
  submit(job);
  check_release(job, ST_ECC_ERR, 1'b0, "ECC_ERR in the decoder");
  job = make_job(0, 1'b1, 'h502, 58);
  job.crc_ok = 1'b0;
  releases_of.delete(58);
  submit(job);
  check_release(job, ST_OK, 1'b0, "OK with a failing crc");
  job = make_job(0, 1'b1, 'h503, 59);
  job.crc_ok = 1'b1;
  job.hold_stage = UNIT_CRC_OUT;
  other = make_job(1, 1'b1, 'h504, 60);
  other.crc_ok = 1'b1;
  other.hold_stage = UNIT_CRC_OUT;
  releases_of.delete(59);
  releases_of.delete(60);
  submit(job);
  submit(other);
  wait_held(job, UNIT_CRC_OUT);
  wait_held(other, UNIT_CRC_OUT);
  apb_read(ring_reg(0, RING_CTRL), ctrl);
  apb.claim();
  at = cycle + 20;
  fork
    release_in_cycle(job, at + 1);
    release_in_cycle(other, at + 1);
    abort_in_cycle(0, ctrl, at);
  join
  reenable_after_abort(0);
  check_release(job, ST_ABORTED, 1'b0, "pass a cycle after the abort write");
  check_release(other, ST_OK, 1'b1, "pass on ring 1 during the abort");

  wait_all_completed(20000);
  check_idle();
  check_stats();
endtask

// ------------------------------------------------------------------
// one ring with a full completion queue, another completing
task automatic test_cq_full();
  hk_jobq_tb_job ring0[$];
  logic [31:0] head_a;
  logic [31:0] head_b;
  logic [31:0] status;
  int ring1_before;
  fresh_start();
  apb_write(REG_POST_TIMEOUT, 0);
  setup_ring(0, 32, 4, 4);
  setup_ring(1, 32, 32, 4);
  cq_auto[0] = 1'b0;
  fork
    background_ring(1, 90, 'hD00);
  join_none
  for (int i = 0; i < 12; i++) begin
    hk_jobq_tb_job job;
    job = make_job(0, urange(0, 2) != 0, 'h200 + i, i);
    job.stage_cycles[UNIT_ITER] = urange(5, 300);
    ring0.push_back(job);
    submit(job);
  end
  forever begin
    apb_read(ring_reg(0, RING_STATUS), status);
    if (status[2]) break;
  end
  check(records_ok[0] == 3, $sformatf("%0d records in a queue of 4", records_ok[0]));
  wait_cycles(3000);
  apb_read(ring_reg(0, RING_HEAD), head_a);
  ring1_before = records_ok[1];
  wait_cycles(2000);
  apb_read(ring_reg(0, RING_HEAD), head_b);
  check(head_a == head_b, "ring with a full queue kept fetching");
  check(records_ok[1] > ring1_before, "other ring stopped behind a full queue");
  check(records_ok[0] == 3, "record written into a full queue");
  cq_auto[0] = 1'b1;
  wait_all_completed(80000);
  // records follow the order in which the jobs ended
  for (int i = 1; i < cpl_order[0].size(); i++) begin
    hk_jobq_tb_job prev;
    hk_jobq_tb_job next;
    prev = cpl_order[0][i-1];
    next = cpl_order[0][i];
    if (prev.end_known && next.end_known && prev.code == 0 && next.code == 0) begin
      check(next.ended_at >= prev.ended_at - 2, $sformatf(
            "record of job %0d (end %0d) after job %0d (end %0d)",
            next.id,
            next.ended_at,
            prev.id,
            prev.ended_at
            ));
    end
  end
  check_idle();
  check_stats();
endtask

// ------------------------------------------------------------------
// completion write error
task automatic test_cpl_err();
  hk_jobq_tb_job bad;
  hk_jobq_tb_job rest[$];
  logic [31:0] value;
  logic [31:0] head_a;
  fresh_start();
  apb_write(REG_POST_TIMEOUT, 0);
  setup_ring(0, 32, 16, 4);
  setup_ring(7, 32, 16, 4);
  fork
    background_ring(7, 25, 'hE00);
  join_none
  bad = make_job(0, 1'b1, 'h300, 1);
  bad.cpl_fault = 1'b1;
  bad.stage_cycles[UNIT_ITER] = 5;
  submit(bad);
  for (int i = 0; i < 3; i++) begin
    hk_jobq_tb_job job;
    job = make_job(0, 1'b1, 'h310 + i, 10 + i);
    job.stage_cycles[UNIT_ITER] = 400;
    rest.push_back(job);
    submit(job);
  end
  wait_completed(bad, 5000);
  wait_cycles(10);
  apb_read(ring_reg(0, RING_STATUS), value);
  check(value[1:0] == 2'b10 && value[3], $sformatf("CPL_ERR set, status %08x", value));
  expect_reg(ring_reg(0, RING_IRQ_STATUS), 32'h2, "ERR interrupt cause");
  check(irq[0], "irq line of the failed ring");
  expect_reg(ring_reg(0, RING_CQ_TAIL), 32'h0, "queue tail kept after a failed record");
  for (int i = 0; i < 4; i++) begin
    hk_jobq_tb_job job;
    job = make_job(0, 1'b1, 'h320 + i, 20 + i);
    rest.push_back(job);
    submit(job, 1'b0);
  end
  move_tail(0);
  apb_read(ring_reg(0, RING_HEAD), head_a);
  foreach (rest[i]) if (i < 3) wait_completed(rest[i], 5000);
  apb_read(ring_reg(0, RING_HEAD), value);
  check(value == head_a, "ring fetched while CPL_ERR was set");
  apb_write(ring_reg(0, RING_STATUS), 32'h2);
  apb_write(ring_reg(0, RING_IRQ_STATUS), 32'h2);
  wait_all_completed(60000);
  check_idle();
  check_stats();
endtask

// ------------------------------------------------------------------
// interrupt lines and the phase bit
task automatic test_irq_phase();
  logic [31:0] value;
  fresh_start();
  apb_write(REG_POST_TIMEOUT, 0);
  for (int r = 0; r < NUM_RINGS; r++) begin
    setup_ring(r, 8, 3 + r, 4);
    apb_write(ring_reg(r, RING_IRQ_ENABLE), r % 2 == 0 ? 32'h1 : 32'h0);
  end
  for (int i = 0; i < 24; i++) begin
    submit(make_job(i % NUM_RINGS, urange(0, 3) != 0, 'h500 + i, i));
  end
  wait_all_completed(60000);
  wait_cycles(20);
  apb_read(REG_IRQ_PENDING, value);
  check(value == 32'h55, $sformatf("IRQ_PENDING %02x", value));
  check(irq == 8'h55, "irq lines follow the enables");
  for (int r = 0; r < NUM_RINGS; r++) begin
    expect_reg(ring_reg(r, RING_IRQ_STATUS), 32'h1, "CPL cause");
    apb_write(ring_reg(r, RING_IRQ_STATUS), 32'h1);
  end
  check(irq == 8'h00, "irq lines after clearing");
  // more records wrap the small queues
  for (int i = 0; i < 40; i++) begin
    submit(make_job(i % NUM_RINGS, urange(0, 3) != 0, 'h600 + i, i));
    wait_cycles(urange(0, 20));
  end
  wait_all_completed(60000);
  wait_cycles(20);
  check(irq == 8'h55, "irq lines after the second round");
  for (int r = 0; r < NUM_RINGS; r++) apb_write(ring_reg(r, RING_IRQ_ENABLE), 32'h6);
  check(irq == 8'h00, "irq lines masked");
  check_idle();
  check_stats();
endtask

// ------------------------------------------------------------------
// eight rings of four posted jobs fill 32 slots, ring 0 keeps fetching
task automatic test_review_fill();
  hk_jobq_tb_job held[$];
  hk_jobq_tb_job waiting[$];
  logic [31:0] value;
  int tag;
  fresh_start();
  apb_write(REG_POST_TIMEOUT, 0);
  for (int r = 0; r < NUM_RINGS; r++) setup_ring(r, 64, 64, 4);
  tag = 'h1000;
  for (int r = 1; r < NUM_RINGS; r++) begin
    for (int i = 0; i < 4; i++) begin
      hk_jobq_tb_job job;
      job = make_job(r, 1'b1, tag++, tag % 64);
      job.burst = 1'b0;
      waiting.push_back(job);
      submit(job, 1'b0);
    end
    move_tail(r);
  end
  for (int i = 0; i < 24; i++) begin
    hk_jobq_tb_job job;
    job = make_job(0, 1'b1, tag++, tag % 64);
    job.stage_cycles[UNIT_ITER] = 6000;
    job.burst_delay = 0;
    held.push_back(job);
    submit(job, 1'b0);
  end
  move_tail(0);
  wait_cycles(4000);
  apb_read(ring_reg(0, RING_HEAD), value);
  check(value == 32'd24, $sformatf("ring 0 head %0d while its jobs decode", value));
  apb_read(ring_reg(0, RING_STATUS), value);
  check(value[14:8] == 7'd24, $sformatf("ring 0 holds %0d slots", value[14:8]));
  for (int r = 1; r < NUM_RINGS; r++) begin
    apb_read(ring_reg(r, RING_HEAD), value);
    check(value == 32'd4, $sformatf("ring %0d head %0d", r, value));
  end
  foreach (waiting[i]) schedule_burst(waiting[i], urange(0, 200));
  wait_all_completed(80000);
  check_idle();
  check_stats();
endtask

// ------------------------------------------------------------------
// everything at once on fixed seeds
task automatic alloc_proc(input int low, input int high, output int proc);
  proc = -1;
  while (proc < 0) begin
    for (int p = low; p <= high; p++) begin
      if (!proc_used[p]) begin
        proc = p;
        break;
      end
    end
    if (proc < 0) wait_cycles(20);
  end
  proc_used[proc] = 1'b1;
endtask

task automatic random_traffic(int jobs_total, bit with_aborts, bit with_faults);
  int tag;
  int submitted;
  int rings[$];
  traffic_running = 1'b1;
  for (int r = 0; r < NUM_RINGS; r++) begin
    if (r == 0 || urange(0, 3) != 0) begin
      setup_ring(r, urange(4, 24), urange(2, 24), urange(1, 4));
      rings.push_back(r);
    end
  end
  for (int p = 0; p < 64; p++) proc_used[p] = 1'b0;
  tag = urange(0, 'h8000);
  submitted = 0;
  while (submitted < jobs_total) begin
    int r;
    logic [31:0] head;
    hk_jobq_tb_job job;
    desc_t d;
    int proc;
    int roll;
    r = rings[urange(0, rings.size()-1)];
    apb_read(ring_reg(r, RING_HEAD), head);
    if ((sw_tail[r] + 1) % sw_ring_size[r] == int'(head)) begin
      wait_cycles(urange(10, 100));
      continue;
    end
    if (traffic_stop) break;
    alloc_proc(0, 63, proc);
    d = random_desc(urange(0, 3) != 0, NUM_MAP, KMAX, tag, proc, urange(0, 15) == 0);
    tag = (tag + 1) % 65536;
    roll = urange(1, 100);
    if (roll <= 8) begin
      d = break_desc(d, urange(1, 19), NUM_MAP, KMAX);
    end
    job = new_job(r, d);
    job.proc_slot = proc;
    if (with_faults && roll > 8 && roll <= 11)
      job.fetch_fault = urange(0, 1) == 0 ? FAULT_DATA : FAULT_TIMEOUT;
    if (with_faults && urange(1, 100) <= 2) job.cpl_fault = 1'b1;
    if (urange(1, 100) <= 10) begin
      job.error_stage = job.decode ? urange(0, 4) : ENC_STAGE;
      case (job.error_stage)
        UNIT_DEMAP: job.error_status = ST_BURST_LEN;
        UNIT_SOFTBUF: job.error_status = urange(0, 1) == 0 ? ST_ECC_ERR : ST_BUF_LOST;
        UNIT_ITER: job.error_status = urange(0, 1) == 0 ? ST_ECC_ERR : ST_ILV_ERR;
        default: job.error_status = ST_AXI_ERR;
      endcase
    end
    job.ecc_percent = urange(0, 3) == 0 ? urange(1, 30) : 0;
    submit(job);
    submitted++;
    if (urange(1, 100) <= 5) begin
      burst_tags.push_back(urange(0, 65535));
      burst_due.push_back(cycle + urange(0, 100));
      burst_job.push_back(null);
    end
    if (with_aborts && urange(1, 1000) <= 8) begin
      int victim;
      victim = rings[urange(0, rings.size()-1)];
      abort_ring(victim);
      fork
        begin
          automatic int ring = victim;
          automatic longint took;
          wait_abort_done(ring, abort_limit, took);
          apb_write(ring_reg(ring, RING_STATUS), 32'h1);
          foreach (all_jobs[i]) begin
            if (all_jobs[i].ring == ring && !all_jobs[i].fetched) all_jobs[i].aborted = 1'b0;
          end
          apb_write(ring_reg(ring, RING_CTRL), 32'h401);
        end
      join_none
      wait_cycles(10);
    end
    wait_cycles(urange(0, 60));
  end
  traffic_running = 1'b0;
endtask

// failed records stop their ring until software clears the error
initial begin
  forever begin
    wait_cycles(200);
    if (rst_n && model_enable && cpl_err_clearing) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (records_lost[r] > 0) begin
          automatic logic [31:0] status;
          apb_read(ring_reg(r, RING_STATUS), status);
          if (status[1]) apb_write(ring_reg(r, RING_STATUS), 32'h2);
        end
      end
    end
  end
end

task automatic test_random();
  fresh_start();
  cpl_err_clearing = 1'b1;
  apb_write(REG_POST_TIMEOUT, 0);
  rd_ready_pct = urange(30, 100);
  wr_req_ready_pct = urange(30, 100);
  wr_data_ready_pct = urange(30, 100);
  job_ready_pct = urange(20, 100);
  post_ready_pct = urange(20, 100);
  release_max = urange(1, 150);
  // the bench reads small queues slowly, so the bound is checked in the abort test only
  abort_limit = 30000;
  random_traffic(400, 1'b1, 1'b1);
  wait_all_completed(200000, 1'b1);
  $display("records by status (OK INVALID FETCH_ERR DUP BURST_LEN AXI ECC BUF_LOST ILV ABORTED):");
  $display("  %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d, %0d lost, %0d bursts dropped",
           status_count[0], status_count[1], status_count[2], status_count[3], status_count[4],
           status_count[5], status_count[6], status_count[7], status_count[8], status_count[9],
           records_lost.sum(), exp_dropped);
  check_idle();
  check_stats();
  check_dropped();
  cpl_err_clearing = 1'b0;
endtask

// ------------------------------------------------------------------
// reset in mid-traffic
task automatic test_reset();
  logic [31:0] value;
  fresh_start();
  cpl_err_clearing = 1'b1;
  apb_write(REG_POST_TIMEOUT, 0);
  traffic_stop = 1'b0;
  fork
    random_traffic(400, 1'b0, 1'b0);
  join_none
  wait_cycles(urange(1500, 3000));
  traffic_stop = 1'b1;
  while (traffic_running) @(posedge clk);
  model_enable = 1'b0;
  apb.claim();
  @(posedge clk);
  #1;
  rst_n = 1'b0;
  apb_bus.psel = 1'b0;
  apb_bus.penable = 1'b0;
  @(negedge clk);
  check(!apb_bus.pready && irq == '0, "ready and interrupts in reset");
  @(negedge clk);
  check(!rd_if.req_valid && !wr_if.req_valid && !job_if.valid && !post_if.valid,
        "requests in reset");
  clear_model();
  clear_units();
  wait_cycles(3);
  #1;
  rst_n = 1'b1;
  apb_bus.psel = 1'b1;
  apb_bus.paddr = ring_reg(0, RING_HEAD);
  apb_bus.pwrite = 1'b0;
  @(posedge clk);
  #1;
  apb_bus.penable = 1'b1;
  @(negedge clk);
  check(apb_bus.pready && !apb_bus.pslverr && apb_bus.prdata == '0,
        "read in the first cycle after reset");
  @(posedge clk);
  #1;
  apb_bus.psel = 1'b0;
  apb_bus.penable = 1'b0;
  apb.release_port();
  model_enable = 1'b1;
  expect_reg(REG_STATUS, 32'h4, "idle after reset");
  for (int r = 0; r < NUM_RINGS; r++) expect_reg(ring_reg(r, RING_CTRL), 32'h400, "ring reset");
  apb_write(REG_POST_TIMEOUT, 0);
  traffic_stop = 1'b0;
  random_traffic(40, 1'b0, 1'b0);
  wait_all_completed(100000, 1'b1);
  check_idle();
  check_stats();
  cpl_err_clearing = 1'b0;
endtask

// ------------------------------------------------------------------
// counters, error injection setting and status bits
task automatic pulse_during_write(input logic [11:0] addr, input int which);
  apb.claim();
  @(posedge clk);
  #1;
  apb_bus.paddr   = addr;
  apb_bus.pwrite  = 1'b1;
  apb_bus.pwdata  = 32'h0;
  apb_bus.pstrb   = 4'hF;
  apb_bus.psel    = 1'b1;
  apb_bus.penable = 1'b0;
  @(posedge clk);
  #1;
  apb_bus.penable = 1'b1;
  case (which)
    0: test_dropped = 1'b1;
    1: sb_corr_tb = 1'b1;
    2: sb_uncorr_tb = 1'b1;
    3: ext_corr_tb = 1'b1;
    default: ext_uncorr_tb = 1'b1;
  endcase
  @(negedge clk);
  check(apb_bus.pready, "write completes in its access cycle");
  @(posedge clk);
  #1;
  apb_bus.psel = 1'b0;
  apb_bus.penable = 1'b0;
  csr_quiet();
  test_dropped = 1'b0;
  apb.release_port();
endtask

task automatic pulse(int which, int count);
  for (int n = 0; n < count; n++) begin
    @(posedge clk);
    #1;
    case (which)
      0: test_dropped = 1'b1;
      1: sb_corr_tb = 1'b1;
      2: sb_uncorr_tb = 1'b1;
      3: ext_corr_tb = 1'b1;
      default: ext_uncorr_tb = 1'b1;
    endcase
    @(posedge clk);
    #1;
    csr_quiet();
    test_dropped = 1'b0;
  end
endtask

task automatic test_counters();
  logic [11:0] counter_addr[5];
  logic [31:0] value;
  fresh_start();
  model_enable = 1'b0;
  counter_addr = '{
      REG_DROPPED,
      REG_ECC_SB_CORR,
      REG_ECC_SB_UNCORR,
      REG_ECC_EXT_CORR,
      REG_ECC_EXT_UNCORR
  };
  for (int c = 0; c < 5; c++) begin
    int n;
    n = urange(1, 40);
    pulse(c, n);
    expect_reg(counter_addr[c], 32'(n), "counter");
    apb_write(counter_addr[c], $urandom);
    expect_reg(counter_addr[c], 32'h0, "counter after write");
    pulse(c, 3);
    pulse_during_write(counter_addr[c], c);
    expect_reg(counter_addr[c], 32'h0, "count in the cycle of the clearing write");
    pulse(c, 2);
    expect_reg(counter_addr[c], 32'h2, "counter after the race");
  end
  // injection arm returns to zero when its memory took the word
  apb_write(REG_ECC_INJECT, 32'h105);
  expect_reg(REG_ECC_INJECT, 32'h105, "ECC_INJECT armed");
  check(csr_if.ecc_inject_arm && csr_if.ecc_inject_mem == ECC_MEM_EXT_A && csr_if.ecc_inject_double,
        "injection settings");
  word_written(1'b0);
  expect_reg(REG_ECC_INJECT, 32'h105, "arm kept when another memory took a word");
  word_written(1'b1);
  expect_reg(REG_ECC_INJECT, 32'h005, "arm cleared");
  apb_write(REG_ECC_INJECT, 32'h100);
  wait_cycles(2);
  word_written(1'b0);
  expect_reg(REG_ECC_INJECT, 32'h000, "soft buffer arm cleared");
  // bus status
  rd_exhausted_tb = 1'b1;
  expect_reg(REG_STATUS, 32'h5, "read ids exhausted");
  rd_exhausted_tb = 1'b0;
  wr_exhausted_tb = 1'b1;
  expect_reg(REG_STATUS, 32'h6, "write ids exhausted");
  wr_exhausted_tb = 1'b0;
  // statistics through the register port, and their clear
  model_enable = 1'b1;
  apb_write(REG_POST_TIMEOUT, 0);
  setup_ring(2, 16, 16, 4);
  setup_ring(5, 16, 16, 4);
  for (int i = 0; i < 10; i++) submit(make_job(i % 2 == 0 ? 2 : 5, 1'b1, 'h700 + i, i));
  wait_all_completed(40000);
  check_stats();
  apb_write(stat_reg(2, STAT_CLEAR), 32'h0);
  for (int i = 0; i < 6; i++) exp_stat[2][i] = 0;
  check_stats();
  check_idle();
endtask

// ------------------------------------------------------------------
// a W1C write and a hardware set of the same bit in one cycle leave it set
task automatic w1c_with_response(input logic [11:0] addr, input logic [31:0] data);
  while (writes.size() == 0 || writes[0].due > cycle - 4) @(posedge clk);
  apb.claim();
  @(posedge clk);
  #1;
  apb_bus.paddr   = addr;
  apb_bus.pwrite  = 1'b1;
  apb_bus.pwdata  = data;
  apb_bus.pstrb   = 4'hF;
  apb_bus.psel    = 1'b1;
  apb_bus.penable = 1'b0;
  @(negedge clk);
  wr_release_now = 1'b1;
  @(posedge clk);
  #1;
  apb_bus.penable = 1'b1;
  @(negedge clk);
  check(apb_bus.pready && !apb_bus.pslverr, "write in the cycle of the response");
  check(wr_if.done_valid, "response not in the cycle of the write");
  @(posedge clk);
  #1;
  apb_bus.psel = 1'b0;
  apb_bus.penable = 1'b0;
  apb.release_port();
endtask

task automatic test_set_clear();
  hk_jobq_tb_job job;
  logic [31:0] value;
  fresh_start();
  apb_write(REG_POST_TIMEOUT, 0);
  setup_ring(4, 16, 16, 4);
  wr_hold = 1'b1;
  // record written in the cycle of the clearing write
  job = make_job(4, 1'b1, 'h800, 1);
  submit(job);
  w1c_with_response(ring_reg(4, RING_IRQ_STATUS), 32'h7);
  wait_cycles(2);
  check(job.completed, "record not written");
  expect_reg(ring_reg(4, RING_IRQ_STATUS), 32'h1, "CPL set in the cycle of its clear");
  check(irq[4], "interrupt line after the race");
  apb_write(ring_reg(4, RING_IRQ_STATUS), 32'h1);
  expect_reg(ring_reg(4, RING_IRQ_STATUS), 32'h0, "CPL cleared");
  // failed record in the cycle of the clearing write
  job = make_job(4, 1'b1, 'h801, 2);
  job.cpl_fault = 1'b1;
  submit(job);
  w1c_with_response(ring_reg(4, RING_STATUS), 32'h3);
  wait_cycles(2);
  apb_read(ring_reg(4, RING_STATUS), value);
  check(value[1], "CPL_ERR set in the cycle of its clear");
  expect_reg(ring_reg(4, RING_IRQ_STATUS), 32'h2, "ERR cause");
  apb_write(ring_reg(4, RING_STATUS), 32'h2);
  apb_write(ring_reg(4, RING_IRQ_STATUS), 32'h2);
  expect_reg(ring_reg(4, RING_IRQ_STATUS), 32'h0, "ERR cleared");
  wr_hold = 1'b0;
  for (int i = 0; i < 4; i++) submit(make_job(4, urange(0, 1) == 1, 'h810 + i, 10 + i));
  wait_all_completed(20000);
  check_idle();
  check_stats();
endtask

// ------------------------------------------------------------------
// STATUS.IDLE with the bus owing a response and with a slot in use
task automatic test_idle();
  hk_jobq_tb_job job;
  logic [31:0] value;
  fresh_start();
  setup_ring(0, 16, 16, 4);
  expect_reg(REG_STATUS, 32'h4, "STATUS out of reset");

  bus_hold = 1'b1;
  wait_cycles(2);
  expect_reg(REG_STATUS, 32'h0, "STATUS with the bus owing a response");
  bus_hold = 1'b0;
  wait_cycles(2);
  expect_reg(REG_STATUS, 32'h4, "STATUS with the bus quiet");

  // a timed-out descriptor read frees its slot before its late response arrives
  job = make_job(0, 1'b1, 'h700, 1);
  job.fetch_fault = FAULT_TIMEOUT;
  submit(job);
  wait_completed(job, 5000);
  while (writes.size() != 0 || write_data_owed) @(posedge clk);
  wait_cycles(8);
  check(cycle + 20 < late_until, "late response window missed");
  apb_read(ring_reg(0, RING_STATUS), value);
  check(value[3] == 1'b0 && value[14:8] == '0, $sformatf(
        "ring 0 still holds a job after FETCH_ERR, status %08x", value));
  expect_reg(REG_STATUS, 32'h0, "STATUS while a timed-out read awaits its response");
  while (cycle < late_until) @(posedge clk);
  wait_cycles(4);
  expect_reg(REG_STATUS, 32'h4, "STATUS after the late response");

  // a posted job waiting for its burst holds a slot while the bus is quiet
  apb_write(REG_POST_TIMEOUT, 1);
  job = make_job(0, 1'b1, 'h701, 2);
  job.burst = 1'b0;
  override(job, ST_NO_BURST);
  submit(job);
  wait_notice(job, 2000);
  wait_cycles(20);
  check(dma_idle_tb, "bus not quiet while the job waits for its burst");
  expect_reg(REG_STATUS, 32'h0, "STATUS with a job in a slot");
  wait_completed(job, 4000);
  check_idle();
endtask

// ------------------------------------------------------------------
// ECC_INJECT requests to the memory units and ARM read back from them
task automatic test_ecc_arm();
  int count_before;
  fresh_start();
  for (int n = 0; n < 64; n++) begin
    logic [31:0] data;
    logic [ 1:0] mem;
    bit          arm;
    bit          double_bit;
    bit          armed;
    data = $urandom;
    mem = data[1:0];
    arm = data[8];
    double_bit = data[2];
    armed = arm && mem != 2'd3;
    count_before = ecc_writes;
    apb_write(REG_ECC_INJECT, data);
    expect_reg(REG_ECC_INJECT, {23'd0, armed, 5'd0, double_bit, mem}, "ECC_INJECT after a write");
    check(ecc_writes == count_before + 1, $sformatf(
          "%0d requests for one write", ecc_writes - count_before));
    check(ecc_write_fields == {arm, 5'd0, double_bit, mem}, $sformatf(
          "request fields %03x for a write of %08x", ecc_write_fields, data));
    if (armed) begin
      // a word of the other memory leaves ARM set, a word of the armed memory clears it
      word_written(mem == 2'd0);
      expect_reg(REG_ECC_INJECT, {23'd0, 1'b1, 5'd0, double_bit, mem}, "ARM after another word");
      word_written(mem != 2'd0);
      expect_reg(REG_ECC_INJECT, {23'd0, 1'b0, 5'd0, double_bit, mem}, "ARM after its word");
    end
  end

  // refused and other writes send nothing
  count_before = ecc_writes;
  expect_error(1'b1, REG_ECC_INJECT, 32'h100, 4'h3, "partial ECC_INJECT write");
  apb_write(REG_DMA_TIMEOUT, 32'h100);
  apb_write(REG_POST_TIMEOUT, 32'h100);
  wait_cycles(2);
  check(ecc_writes == count_before, "request without a full ECC_INJECT write");
endtask

// ------------------------------------------------------------------
// killed jobs leave the hand-over queues while the encoder and the soft buffer are busy

// until the job is offered to the encoder, or its notice to the soft buffer
task automatic wait_offered(hk_jobq_tb_job job, bit notice, int limit);
  longint start;
  bit seen;
  start = cycle;
  seen  = 1'b0;
  while (!seen && cycle - start < limit) begin
    @(negedge clk);
    if (job.handle >= 0) begin
      seen = notice ? post_if.valid && int'(post_if.handle) == job.handle
          : job_if.valid && int'(job_if.handle) == job.handle;
    end
  end
  check(seen, $sformatf("job %0d was never offered", job.id));
endtask

// until every job is fetched and validated, or the limit has passed
task automatic wait_validated(hk_jobq_tb_job jobs[$], int limit);
  longint start;
  bit all;
  start = cycle;
  forever begin
    all = 1'b1;
    foreach (jobs[i]) begin
      if (!jobs[i].fetched || final_cycle_of[jobs[i].handle] < jobs[i].fetched_at) all = 1'b0;
    end
    if (all || cycle - start > limit) break;
    @(posedge clk);
  end
  check(all, "jobs not validated in time");
endtask

// RING_STATUS.JOBS of the ring after its abort write
task automatic wait_ring_empty(int ring, int limit, output longint took);
  logic [31:0] status;
  forever begin
    apb_read(ring_reg(ring, RING_STATUS), status);
    took = cycle - abort_at[ring];
    if (status[14:8] == '0 || took > limit + 2000) break;
  end
  check(status[14:8] == '0 && took <= limit, $sformatf(
        "ring %0d holds %0d jobs %0d cycles after its abort", ring, status[14:8], took));
endtask

task automatic test_kill_release();
  hk_jobq_tb_job held;
  hk_jobq_tb_job waiting;
  hk_jobq_tb_job notice;
  hk_jobq_tb_job late;
  hk_jobq_tb_job killed[$];
  longint took;
  fresh_start();
  apb_write(REG_POST_TIMEOUT, 0);
  rd_ready_pct = 100;
  for (int r = 0; r < NUM_RINGS; r++) setup_ring(r, 8, 16, 4);

  // the encoder holds one job of ring 0 and takes nothing more, and the next one waits offered
  job_ready_pct = 100;
  post_ready_pct = 0;
  held = make_job(0, 1'b0, 'h800, 0);
  held.hold_stage = ENC_STAGE;
  submit(held);
  while (!held.dispatched) @(posedge clk);
  job_ready_pct = 0;
  waiting = make_job(0, 1'b0, 'h801, 1);
  submit(waiting);
  wait_offered(waiting, 1'b0, 2000);

  // encode jobs of ring 1 queued behind the offered one
  for (int i = 0; i < 3; i++) begin
    hk_jobq_tb_job job;
    job = make_job(1, 1'b0, 'h810 + i, 10 + i);
    killed.push_back(job);
    submit(job);
  end
  wait_validated(killed, 2000);
  wait_cycles(50);
  abort_ring(1);
  wait_ring_empty(1, RELEASE_LIMIT, took);
  $display("ring 1 of queued encode jobs empty %0d cycles after its abort", took);
  foreach (killed[i]) check(killed[i].completed, "record of a queued encode job");
  check(!waiting.dispatched && !waiting.completed, "offered encode job of ring 0 left");
  reenable_after_abort(1);

  // decode jobs of ring 1 posted behind a notice that the soft buffer does not take
  notice = make_job(0, 1'b1, 'h820, 20);
  notice.burst = 1'b0;
  submit(notice);
  wait_offered(notice, 1'b1, 2000);
  killed.delete();
  for (int i = 0; i < 3; i++) begin
    hk_jobq_tb_job job;
    job = make_job(1, 1'b1, 'h830 + i, 30 + i);
    job.burst = 1'b0;
    killed.push_back(job);
    submit(job);
  end
  wait_validated(killed, 2000);
  wait_cycles(50);
  abort_ring(1);
  wait_ring_empty(1, RELEASE_LIMIT, took);
  $display("ring 1 of posted decode jobs empty %0d cycles after its abort", took);
  foreach (killed[i]) check(killed[i].completed, "record of a posted decode job");
  reenable_after_abort(1);

  // Rings 1 to 6 fetch four encode jobs each and are aborted, three times over, which is more
  // killed jobs than there are slots. Ring 7 must still fetch.
  for (int round = 0; round < 3; round++) begin
    killed.delete();
    for (int r = 1; r <= 6; r++) begin
      for (int i = 0; i < 4; i++) begin
        hk_jobq_tb_job job;
        job = make_job(r, 1'b0, 'h900 + 32 * round + 4 * r + i, 0);
        killed.push_back(job);
        submit(job);
      end
    end
    wait_validated(killed, 3000);
    for (int r = 1; r <= 6; r++) abort_ring(r);
    // the records of all six rings are written one at a time
    for (int r = 1; r <= 6; r++) wait_ring_empty(r, abort_limit, took);
    $display("round %0d: rings 1 to 6 empty %0d cycles after the abort of ring 6", round, took);
    for (int r = 1; r <= 6; r++) wait_abort_done(r, abort_limit, took);
    for (int r = 1; r <= 6; r++) begin
      apb_write(ring_reg(r, RING_STATUS), 32'h1);
      apb_write(ring_reg(r, RING_IRQ_STATUS), 32'h7);
      apb_write(ring_reg(r, RING_CTRL), 32'h401);
    end
  end
  late = make_job(7, 1'b1, 'hA00, 40);
  submit(late);
  begin
    longint start;
    start = cycle;
    while (!late.fetched && cycle - start < 2000) @(posedge clk);
  end
  check(late.fetched, "ring 7 fetches nothing while the killed jobs wait");
  $display("ring 7 fetched %0d cycles after its descriptor was written",
           late.fetched_at - late.written_at);

  // the units take up their work again
  job_ready_pct = 60;
  notice.burst = 1'b1;
  post_ready_pct = 60;
  held.hold_stage = -1;
  wait_all_completed(40000);
  check(waiting.completed && waiting.record_status == ST_OK, "offered encode job of ring 0");
  check(notice.completed, "posted decode job of ring 0");

  // An encode job is aborted while the encoder fetches its payload, and the encoder lets it go
  // at once while the read runs 600 cycles more. Its record and its slot wait for the read, and
  // ring 3 runs meanwhile.
  begin
    hk_jobq_tb_job reading;
    longint aborted_at;
    longint read_end;
    int others_before;
    job_ready_pct = 100;
    reading = make_job(2, 1'b0, 'hA80, 0);
    reading.hold_stage = ENC_STAGE;
    reading.read_tail = 600;
    submit(reading);
    while (!reading.dispatched) @(posedge clk);
    wait_cycles(20);
    others_before = records_ok[3];
    abort_ring(2);
    aborted_at = cycle;
    for (int i = 0; i < 6; i++) submit(make_job(3, 1'b0, 'hA90 + i, 0));
    while (unit_rd_pending_tb[reading.handle] && !reading.completed && cycle - aborted_at < 2000) begin
      @(posedge clk);
    end
    read_end = cycle;
    check(!reading.completed, "record written while the payload read of the aborted job ran");
    check(!read_held[reading.handle], "payload read of the aborted job never ended");
    check(read_end - aborted_at >= 600, $sformatf(
          "payload read ended %0d cycles after the abort", read_end - aborted_at));
    check(records_ok[3] > others_before, "ring 3 stopped while the aborted job's read ran");
    wait_completed(reading, 200);
    check(reading.record_status == ST_ABORTED, $sformatf(
          "aborted encode job recorded with status %0d", reading.record_status));
    $display("record of an encode job aborted during its payload read %0d cycles after the abort",
             cycle - aborted_at);
    reenable_after_abort(2);
    job_ready_pct = 60;
    wait_all_completed(20000);
  end
  check_idle();
  check_stats();
endtask

// the encoder becomes ready in cycle at
task automatic encoder_ready_in_cycle(longint at);
  until_cycle(at - 1);
  @(negedge clk);
  job_ready_pct = 100;
endtask

// An encode job offered to a busy encoder is aborted, and the encoder becomes ready 0 to 15
// cycles after the abort write, across the cycles in which its record is picked and requested.
// A take before the kill reaches the offer is allowed, and the bench fails any later one.
task automatic test_kill_take();
  hk_jobq_tb_job jobs[$];
  int withdrawn;
  withdrawn = 0;
  fresh_start();
  apb_write(REG_POST_TIMEOUT, 0);
  rd_ready_pct = 100;
  wr_req_ready_pct = 100;
  wr_data_ready_pct = 100;
  setup_ring(1, 8, 16, 4);
  for (int offset = 0; offset < 16; offset++) begin
    hk_jobq_tb_job job;
    logic [31:0] ctrl;
    longint at;
    job_ready_pct = 0;
    job = make_job(1, 1'b0, 'hB00 + offset, 0);
    jobs.push_back(job);
    submit(job);
    wait_offered(job, 1'b0, 2000);
    apb_read(ring_reg(1, RING_CTRL), ctrl);
    apb.claim();
    at = cycle + 10;
    fork
      abort_in_cycle(1, ctrl, at);
      encoder_ready_in_cycle(at + offset);
    join
    wait_completed(job, 2000);
    check(job.record_status == ST_ABORTED, $sformatf(
          "encoder ready %0d cycles after the abort: status %0d", offset, job.record_status));
    if (!job.dispatched) withdrawn++;
    reenable_after_abort(1);
  end
  $display("%0d of 16 aborted offers withdrawn before the encoder was ready", withdrawn);
  check(withdrawn > 0, "every aborted offer was taken");
  job_ready_pct = 60;
  wait_all_completed(20000);
  check_idle();
  check_stats();
endtask

// each test runs in its own process, which keeps the generated code of one process small
string test_names[$] = '{
    "smoke",
    "regs",
    "invalid",
    "dup_proc",
    "cap",
    "expiry",
    "abort",
    "abort_end",
    "crc_abort",
    "cq_full",
    "cpl_err",
    "irq_phase",
    "set_clear",
    "review_fill",
    "random",
    "reset",
    "counters",
    "idle",
    "ecc_arm",
    "kill_release",
    "kill_take"
};
bit test_start;
bit test_done;

initial begin
  wait (test_start);
  if (test_name == "smoke") begin
    test_smoke();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "regs") begin
    test_regs();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "invalid") begin
    test_invalid();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "dup_proc") begin
    test_dup_proc();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "cap") begin
    test_cap();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "expiry") begin
    test_expiry();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "abort") begin
    test_abort();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "abort_end") begin
    test_abort_end();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "crc_abort") begin
    test_crc_abort();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "cq_full") begin
    test_cq_full();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "cpl_err") begin
    test_cpl_err();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "irq_phase") begin
    test_irq_phase();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "set_clear") begin
    test_set_clear();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "review_fill") begin
    test_review_fill();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "random") begin
    test_random();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "reset") begin
    test_reset();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "counters") begin
    test_counters();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "idle") begin
    test_idle();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "ecc_arm") begin
    test_ecc_arm();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "kill_release") begin
    test_kill_release();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_start);
  if (test_name == "kill_take") begin
    test_kill_take();
    test_done = 1'b1;
  end
end
