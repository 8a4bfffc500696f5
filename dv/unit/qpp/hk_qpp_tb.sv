module hk_qpp_tb #(
    parameter int NUM_MAP = 8,
    parameter int KMAX    = 8192,
    parameter int RADIX   = 2,
    parameter int JOBS    = 60
);

  import hk_pkg::*;

  localparam int L_MAX = l_max(KMAX, NUM_MAP);
  localparam int BANK_W = NUM_MAP > 1 ? $clog2(NUM_MAP) : 1;
  localparam int OFS_W = $clog2(L_MAX);
  localparam int WATCHDOG = 4_000_000;
  localparam int LANES = RADIX / 2;

  logic clk;
  logic rst_n;

  hk_addr_if #(
      .NUM_MAP(NUM_MAP),
      .BANK_W (BANK_W),
      .OFS_W  (OFS_W),
      .RADIX  (RADIX)
  ) addr ();

  hk_qpp #(
      .NUM_MAP(NUM_MAP),
      .BANK_W (BANK_W),
      .OFS_W  (OFS_W),
      .RADIX  (RADIX)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .addr (addr.qpp)
  );

  // encoder lane
  logic [K_W-1:0] lane_k;
  logic [K_W-2:0] lane_f1;
  logic [K_W-2:0] lane_f2;
  logic           lane_start;
  logic           lane_adv;
  logic [K_W-1:0] lane_pi;

  hk_qpp_lane #(
      .KMAX(KMAX)
  ) u_lane (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_k(lane_k),
      .cfg_f1(lane_f1),
      .cfg_f2(lane_f2),
      .start(lane_start),
      .adv(lane_adv),
      .pi(lane_pi)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int errors;
  int error_limit = 1;
  int checks;
  int cycle;
  int conflicts_seen;
  int first_conflict;
  int late_cases;
  int db_jobs;
  int setup_max;
  int setup_max_p;
  int setup_max_k;

  // job under test
  int k;
  int p;
  int l;
  int win;
  int f1;
  int f2;
  // db drives cfg_db, and db_mode is what the generators must follow, because radix 2 ignores it
  bit db;
  bit db_mode;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(WATCHDOG * 10);
    $display("qpp: FAIL watchdog expired");
    $fatal(1);
  end

  // reference interleaver, over couples in DB mode: bits 2i and 2i + 1 go to 2*pi(i) and one above
  function automatic int pi_ref(input int n);
    longint value;
    longint c;
    if (!db_mode) begin
      value = (longint'(f1) * n + longint'(f2) * n * n) % k;
      return int'(value);
    end
    c = longint'(n / 2);
    value = (longint'(f1) * c + longint'(f2) * c * c) % longint'(k / 2);
    return int'(2 * value) + n % 2;
  endfunction

  // the polynomial runs over couples in DB mode
  function automatic int modulus();
    return db_mode ? k / 2 : k;
  endfunction

  function automatic void set_mode(input bit want_db);
    db = want_db;
    db_mode = want_db && RADIX == 4;
  endfunction

  function automatic int gcd(input int a, input int b);
    while (b != 0) begin
      int t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  function automatic int radical(input int value);
    int rest = value;
    int product = 1;
    for (int prime = 2; prime <= rest; prime++) begin
      if (rest % prime == 0) begin
        product *= prime;
        while (rest % prime == 0) rest /= prime;
      end
    end
    return product;
  endfunction

  function automatic int min_int(input int a, input int b);
    return a < b ? a : b;
  endfunction

  function automatic int max_int(input int a, input int b);
    return a > b ? a : b;
  endfunction

  task automatic fail(input string what);
    errors++;
    $display("qpp: error at cycle %0d: %s (K=%0d P=%0d L=%0d W=%0d f1=%0d f2=%0d DB=%0d)", cycle,
             what, k, p, l, win, f1, f2, db);
    if (errors >= error_limit) $fatal(1, "qpp: stopping after %0d errors", errors);
  endtask

  // random segment shape
  task automatic pick_shape(input bit short_segment);
    int lmin;
    int lmax;
    do begin
      p = 1 + $urandom_range(NUM_MAP - 1);
      lmin = max_int(8, ((64 + p - 1) / p + 7) / 8 * 8);
      lmax = min_int(L_MAX, KMAX / p) / 8 * 8;
    end while (lmin > lmax);
    if (short_segment) begin
      lmax = min_int(lmax, max_int(lmin, 96));
    end
    l   = 8 * $urandom_range(lmin / 8, lmax / 8);
    k   = p * l;
    win = 8 * $urandom_range(4, 8);
  endtask

  task automatic pick_valid();
    int m = modulus();
    int rad;
    do begin
      f1 = 2 * $urandom_range((m - 2) / 2) + 1;
    end while (gcd(
        f1, m
    ) != 1);
    rad = radical(m);
    f2  = rad * $urandom_range((m - 1) / rad);
  endtask

  // address of lane i of engine j in cycle c: position jL + c*LANES + i, or its interleaved one
  function automatic int address(input int j, input int c, input int i, input bit inter);
    int n = j * l + c * LANES + i;
    return inter ? pi_ref(n) : n;
  endfunction

  // two reads of one cycle on one bank, and at radix 4 on one half of it (the low offset bit,
  // because L is even)
  function automatic bit clash_at(input int c, input bit inter);
    for (int n = 1; n < p * LANES; n++) begin
      for (int m = 0; m < n; m++) begin
        int a = address(n / LANES, c, n % LANES, inter);
        int b = address(m / LANES, c, m % LANES, inter);
        if (a / l == b / l && (RADIX == 2 || (a % l) % 2 == (b % l) % 2)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // banks of engines i and j differ by (j - i)(f1 + f2((i + j)L + 2x)) mod P, so with odd f1 and
  // even f2 two engines can only meet when P has an odd factor
  function automatic bit has_clash();
    for (int c = 0; c < l / LANES; c++) begin
      if (clash_at(c, 1'b1)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit power_of_two(input int value);
    return (value & (value - 1)) == 0;
  endfunction

  task automatic pick_invalid();
    int tries = 0;
    do begin
      if (NUM_MAP >= 3) begin
        do begin
          pick_shape(1'b1);
        end while (power_of_two(
            p
        ));
        do begin
          f1 = 2 * $urandom_range((modulus() - 2) / 2) + 1;
        end while (gcd(
            f1, modulus()
        ) != 1);
        do begin
          f2 = 2 * $urandom_range((modulus() - 2) / 2);
        end while (f2 % radical(
            modulus()
        ) == 0);
      end else begin
        // two engines always differ for odd f1, so an even f1 stands in here
        do begin
          pick_shape(1'b1);
        end while (p != 2);
        f1 = 2 * $urandom_range((modulus() - 2) / 2);
        f2 = 2 * $urandom_range((modulus() - 2) / 2);
      end
      tries++;
    end while (!has_clash() && tries < 1000);
    if (!has_clash()) begin
      fail("no invalid coefficient pair with a bank clash found");
    end
  endtask

  task automatic idle_inputs();
    addr.cfg_k = '0;
    addr.cfg_p = '0;
    addr.cfg_l = '0;
    addr.cfg_win = '0;
    addr.cfg_f1 = '0;
    addr.cfg_f2 = '0;
    addr.cfg_db = 1'b0;
    addr.setup = 1'b0;
    addr.restart = 1'b0;
    addr.interleaved = 1'b0;
    addr.rd_adv = 1'b0;
    addr.wr_adv = 1'b0;
  endtask

  task automatic do_setup();
    int waited;
    @(negedge clk);
    addr.cfg_k   = K_W'(k);
    addr.cfg_p   = P_W'(p);
    addr.cfg_l   = K_W'(l);
    addr.cfg_win = WIN_W'(win);
    addr.cfg_f1  = (K_W - 1)'(f1);
    addr.cfg_f2  = (K_W - 1)'(f2);
    addr.cfg_db  = db;
    addr.setup   = 1'b1;
    @(negedge clk);
    addr.setup  = 1'b0;
    addr.cfg_k  = '0;
    addr.cfg_f1 = '0;
    addr.cfg_f2 = '0;
    addr.cfg_db = !db;
    if (db_mode) db_jobs++;
    waited = 1;
    checks++;
    if (addr.setup_done) fail("setup_done stayed high after setup");
    while (!addr.setup_done) begin
      @(negedge clk);
      waited++;
      if (waited > 1000) begin
        fail("setup never finished");
        return;
      end
    end
    if (waited > setup_max) begin
      setup_max   = waited;
      setup_max_p = p;
      setup_max_k = k;
    end
  endtask

  // one half-iteration with random read and write spacing, a cycle covering LANES steps
  task automatic run_half(input bit inter, input bit expect_clash, input int abort_at);
    int cycles;
    int win_cycles;
    int rd_cycle;
    int wr_idx;
    int num_win;
    int win_last_read[];
    int order[$];
    int written_windows;
    int written_in_window;
    int rd_density;
    int wr_density;
    bit do_rd;
    bit do_wr;
    int local_cycle;
    int clash_steps;

    cycles = l / LANES;
    win_cycles = win / LANES;
    num_win = (cycles + win_cycles - 1) / win_cycles;
    win_last_read = new[num_win];
    for (int w = 0; w < num_win; w++) begin
      win_last_read[w] = -1;
      for (int c = min_int((w + 1) * win_cycles, cycles) - 1; c >= w * win_cycles; c--) begin
        order.push_back(c);
      end
    end
    rd_density = $urandom_range(30, 100);
    wr_density = $urandom_range(30, 100);

    @(negedge clk);
    addr.restart = 1'b1;
    addr.interleaved = inter;
    @(negedge clk);
    addr.restart = 1'b0;

    rd_cycle = 0;
    wr_idx = 0;
    written_windows = 0;
    written_in_window = 0;
    local_cycle = 0;
    clash_steps = 0;
    first_conflict = -1;
    while (rd_cycle < cycles || wr_idx < cycles) begin
      int w;
      int expect_addr;
      bit clash;

      if (abort_at >= 0 && local_cycle == abort_at) begin
        addr.rd_adv = 1'b0;
        addr.wr_adv = 1'b0;
        return;
      end

      do_rd = 1'b0;
      do_wr = 1'b0;
      if (rd_cycle < cycles && $urandom_range(99) < rd_density) begin
        w = rd_cycle / win_cycles;
        do_rd = w < 3 || written_windows >= w - 2;
      end
      if (wr_idx < cycles && $urandom_range(99) < wr_density) begin
        w = order[wr_idx] / win_cycles;
        do_wr = win_last_read[w] >= 0 && local_cycle >= win_last_read[w] + 3;
      end
      addr.rd_adv = do_rd;
      addr.wr_adv = do_wr;
      #1;

      // radix 4 also checks the writes of a cycle
      clash = 1'b0;
      if (do_rd) begin
        clash = clash_at(rd_cycle, inter);
        if (clash) clash_steps++;
        for (int j = 0; j < p; j++) begin
          for (int i = 0; i < LANES; i++) begin
            expect_addr = address(j, rd_cycle, i, inter);
            checks++;
            if (int'(addr.rd_bank[j][i]) != expect_addr / l ||
                int'(addr.rd_ofs[j][i]) != expect_addr % l) begin
              fail($sformatf(
                   "read cycle %0d engine %0d lane %0d: got (%0d,%0d) expected (%0d,%0d)",
                   rd_cycle,
                   j,
                   i,
                   addr.rd_bank[j][i],
                   addr.rd_ofs[j][i],
                   expect_addr / l,
                   expect_addr % l
                   ));
            end
          end
        end
      end
      if (do_wr && RADIX == 4) begin
        clash = clash || clash_at(order[wr_idx], inter);
      end
      checks++;
      if (addr.conflict != clash) begin
        fail($sformatf(
             "conflict %0d at read cycle %0d (rd_adv %0d, wr_adv %0d), expected %0d",
             addr.conflict,
             rd_cycle,
             do_rd,
             do_wr,
             clash
             ));
      end
      if (addr.conflict && first_conflict == -1) first_conflict = do_rd ? rd_cycle : -2;

      if (do_wr) begin
        for (int j = 0; j < p; j++) begin
          for (int i = 0; i < LANES; i++) begin
            expect_addr = address(j, order[wr_idx], i, inter);
            checks++;
            if (int'(addr.wr_bank[j][i]) != expect_addr / l ||
                int'(addr.wr_ofs[j][i]) != expect_addr % l) begin
              fail($sformatf(
                   "write %0d (cycle %0d) engine %0d lane %0d: got (%0d,%0d) expected (%0d,%0d)",
                   wr_idx,
                   order[wr_idx],
                   j,
                   i,
                   addr.wr_bank[j][i],
                   addr.wr_ofs[j][i],
                   expect_addr / l,
                   expect_addr % l
                   ));
            end
          end
        end
      end

      @(negedge clk);
      local_cycle++;
      if (do_rd) begin
        if (rd_cycle == min_int((rd_cycle / win_cycles + 1) * win_cycles, cycles) - 1) begin
          win_last_read[rd_cycle/win_cycles] = local_cycle - 1;
        end
        rd_cycle++;
      end
      if (do_wr) begin
        wr_idx++;
        written_in_window++;
        w = order[wr_idx-1] / win_cycles;
        if (written_in_window == min_int((w + 1) * win_cycles, cycles) - w * win_cycles) begin
          written_windows++;
          written_in_window = 0;
        end
      end
    end
    addr.rd_adv = 1'b0;
    addr.wr_adv = 1'b0;
    if (inter && expect_clash) begin
      checks++;
      if (clash_steps == 0) fail("invalid coefficients gave no conflict");
      conflicts_seen += clash_steps;
    end
  endtask

  task automatic run_job(input bit valid);
    set_mode($urandom_range(1));
    if (valid) begin
      pick_shape($urandom_range(2) == 0);
      pick_valid();
    end else begin
      pick_invalid();
    end
    do_setup();
    for (int h = 0; h < 4; h++) begin
      run_half(h % 2 == 1 || $urandom_range(3) == 0, !valid, -1);
    end
  endtask

  // encoder lane, one whole block
  task automatic run_lane();
    int x;
    set_mode(1'b0);
    pick_shape(1'b0);
    if ($urandom_range(1) == 0) begin
      k = 8 * $urandom_range(8, KMAX / 8);
    end
    pick_valid();
    @(negedge clk);
    lane_k = K_W'(k);
    lane_f1 = (K_W - 1)'(f1);
    lane_f2 = (K_W - 1)'(f2);
    lane_start = 1'b1;
    @(negedge clk);
    lane_start = 1'b0;
    x = 0;
    while (x < k) begin
      lane_adv = $urandom_range(3) != 0;
      checks++;
      if (int'(lane_pi) != pi_ref(x)) begin
        fail($sformatf("lane step %0d: got %0d expected %0d", x, lane_pi, pi_ref(x)));
      end
      @(negedge clk);
      if (lane_adv) x++;
    end
    lane_adv = 1'b0;
  endtask

  // one job at a fixed shape, both half-iteration orders
  task automatic run_fixed(input int job_k, input int job_p, input int job_f1, input int job_f2,
                           input bit job_db);
    set_mode(job_db);
    k   = job_k;
    p   = job_p;
    l   = k / p;
    win = 32;
    f1  = job_f1;
    f2  = job_f2;
    checks++;
    if (has_clash()) fail("fixed job has a bank clash in the reference");
    do_setup();
    run_half(1'b1, 1'b0, -1);
    run_half(1'b0, 1'b0, -1);
    run_half(1'b1, 1'b0, -1);
  endtask

  // DB jobs at every power-of-two P up to 8 and K with one, two and three odd primes, then at
  // the same P the double-binary job of K = 64, f1 = 3, f2 = 2 between binary jobs
  task automatic run_db_directed();
    int sizes[6] = '{64, 192, 960, 840, 3360, 6720};
    for (int job_p = 1; job_p <= NUM_MAP && job_p <= 8; job_p *= 2) begin
      foreach (sizes[n]) begin
        if (sizes[n] > KMAX || sizes[n] % (8 * job_p) != 0 || sizes[n] / job_p > L_MAX) continue;
        set_mode(1'b1);
        k = sizes[n];
        pick_valid();
        run_fixed(sizes[n], job_p, f1, f2, 1'b1);
      end
    end
    for (int job_p = 1; job_p <= NUM_MAP && job_p <= 8; job_p *= 2) begin
      run_fixed(64, job_p, 7, 16, 1'b0);
      run_fixed(64, job_p, 3, 2, 1'b1);
      run_fixed(64, job_p, 7, 16, 1'b0);
      run_fixed(64, job_p, 3, 2, 1'b1);
    end
  endtask

  // The table holds, for each P, coefficients whose first bank conflict comes as late as any
  // can, and that step from an exhaustive search of its generator. The reference must find the
  // same step before the design is judged against it.
  task automatic run_late(input bit job_db, input int job_p, input int job_k, input int job_f1,
                          input int job_f2, input int step);
    int expect_cycle;
    set_mode(job_db);
    k   = job_k;
    p   = job_p;
    l   = k / p;
    win = 8 * $urandom_range(4, 8);
    f1  = job_f1;
    f2  = job_f2;
    expect_cycle = -1;
    for (int c = 0; c < l / LANES && expect_cycle < 0; c++) begin
      if (clash_at(c, 1'b1)) expect_cycle = c;
    end
    checks++;
    if (expect_cycle != (db_mode ? step : step / LANES)) begin
      fail($sformatf("reference conflicts first in cycle %0d, the table in step %0d", expect_cycle,
                     step));
    end
    do_setup();
    run_half(1'b1, 1'b1, -1);
    checks++;
    if (first_conflict != expect_cycle) begin
      fail($sformatf("first conflict in read cycle %0d, expected %0d", first_conflict,
                     expect_cycle));
    end
    late_cases++;
  endtask

  task automatic run_late_table();
    int fd;
    string line;
    int kind;
    int job_p;
    int job_k;
    int job_f1;
    int job_f2;
    int step;
    fd = $fopen("dv/tests/cases/qpp_late_conflict.txt", "r");
    if (fd == 0) begin
      fail("cannot open dv/tests/cases/qpp_late_conflict.txt");
      return;
    end
    while ($fgets(line, fd) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %d %d %d %d", kind, job_p, job_k, job_f1, job_f2, step) != 6) begin
        fail($sformatf("unreadable line of the late conflict table: %s", line));
        continue;
      end
      // double-binary steps are couple steps, which only radix 4 decodes
      if (kind == 1 && RADIX == 2) continue;
      if (job_p > NUM_MAP || job_k > KMAX || job_k / job_p > L_MAX) continue;
      run_late(kind == 1, job_p, job_k, job_f1, job_f2, step);
    end
    $fclose(fd);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("error_limit=%d", error_limit));
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    cycle = 0;
    conflicts_seen = 0;
    late_cases = 0;
    db_jobs = 0;
    setup_max = 0;
    idle_inputs();
    lane_k = '0;
    lane_f1 = '0;
    lane_f2 = '0;
    lane_start = 1'b0;
    lane_adv = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // setup in the first cycle after reset
    set_mode($urandom_range(1));
    pick_shape(1'b1);
    pick_valid();
    addr.cfg_k   = K_W'(k);
    addr.cfg_p   = P_W'(p);
    addr.cfg_l   = K_W'(l);
    addr.cfg_win = WIN_W'(win);
    addr.cfg_f1  = (K_W - 1)'(f1);
    addr.cfg_f2  = (K_W - 1)'(f2);
    addr.cfg_db  = db;
    addr.setup   = 1'b1;
    @(negedge clk);
    addr.setup = 1'b0;
    while (!addr.setup_done) @(negedge clk);
    run_half(1'b1, 1'b0, -1);

    for (int job = 0; job < JOBS; job++) begin
      run_job(1'b1);
    end

    // K = 64, f1 = 7, f2 = 16, where a three-operand pair step leaves the range
    set_mode(1'b0);
    for (p = 1; p <= NUM_MAP && p <= 8; p *= 2) begin
      k = 64;
      l = k / p;
      if (l > L_MAX) continue;
      win = 32;
      f1  = 7;
      f2  = 16;
      do_setup();
      run_half(1'b1, 1'b0, -1);
      run_half(1'b0, 1'b0, -1);
      run_half(1'b1, 1'b0, -1);
    end

    run_db_directed();

    // coefficients that break the bank split
    if (NUM_MAP > 1) begin
      for (int job = 0; job < 4; job++) begin
        run_job(1'b0);
      end
      checks++;
      if (conflicts_seen == 0) fail("no conflict raised");
    end

    // latest first conflicts
    if (NUM_MAP >= 3) begin
      run_late_table();
      checks++;
      if (late_cases == 0) fail("no late conflict case run");
    end

    // reset in the middle of a half-iteration, then a fresh job
    set_mode($urandom_range(1));
    pick_shape(1'b0);
    pick_valid();
    do_setup();
    run_half(1'b1, 1'b0, l / 2 + 5);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    checks++;
    if (addr.setup_done) fail("setup_done high after reset");
    run_job(1'b1);

    for (int block = 0; block < 6; block++) begin
      run_lane();
    end

    $display("qpp: NUM_MAP=%0d KMAX=%0d RADIX=%0d setup takes at most %0d cycles (P=%0d K=%0d)",
             NUM_MAP, KMAX, RADIX, setup_max, setup_max_p, setup_max_k);
    $display("qpp: %0d conflict steps flagged for invalid coefficients", conflicts_seen);
    $display("qpp: %0d DB jobs, %0d late conflict cases", db_jobs, late_cases);
    checks++;
    if (RADIX == 4 && db_jobs == 0) fail("no DB job run");
    $display("qpp: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("qpp: PASS");
      $finish;
    end else begin
      $display("qpp: FAIL");
      $fatal(1);
    end
  end

endmodule
