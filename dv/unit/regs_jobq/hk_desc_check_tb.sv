module hk_desc_check_tb #(
    parameter int NUM_MAP = 8,
    parameter int KMAX    = 8192,
    parameter int RANDOM  = 3000
);

  import hk_pkg::*;
  import hk_jobq_pkg::*;

  localparam int L_MAX = l_max(KMAX, NUM_MAP);
  localparam int WATCHDOG = 2_000_000;
  localparam int BEATS = 1 << BEAT_W;

  // QPP case kinds, for the tally
  typedef enum int {
    KIND_VALID,
    KIND_F1_EVEN,
    KIND_F2_ODD,
    KIND_F1_RANGE,
    KIND_F2_RANGE,
    KIND_F1_PRIME,
    KIND_F2_PRIME,
    KIND_RANDOM,
    KINDS
  } kind_e;

  typedef struct {
    int     handle;
    bit     err;
    bit     decode;
    int     k;
    int     f1;
    int     f2;
    int     early_code;
    int     late_code;
    kind_e  kind;
    int     primes;
    longint popped;
  } desc_t;

  logic                                 clk;
  logic                                 rst_n;
  logic                                 done_valid;
  logic                                 done_ready;
  fetch_done_t                          done_entry;
  logic                                 stage_read;
  logic        [FETCH_BUF_W+BEAT_W-1:0] stage_addr;
  logic        [        AXI_DATA_W-1:0] stage_data;
  logic                                 buffer_release;
  logic        [       FETCH_BUF_W-1:0] buffer_released;
  logic                                 ctx_write_valid;
  handle_t                              ctx_write_handle;
  job_ctx_t                             ctx_write;
  tag_t                                 dup_tag;
  proc_t                                check_proc;
  logic                                 final_valid;
  handle_t                              final_handle;
  outcome_e                             final_outcome;
  tag_t                                 final_tag;
  proc_t                                final_proc;
  logic                                 final_new_data;
  logic                                 end_valid;
  status_e                              end_status;
  logic        [          DETAIL_W-1:0] end_detail;
  logic                                 info_valid;
  cpl_info_t                            info;

  hk_desc_check #(
      .NUM_MAP(NUM_MAP),
      .KMAX   (KMAX)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_entry(done_entry),
      .stage_read(stage_read),
      .stage_addr(stage_addr),
      .stage_data(stage_data),
      .buffer_release(buffer_release),
      .buffer_released(buffer_released),
      .ctx_write_valid(ctx_write_valid),
      .ctx_write_handle(ctx_write_handle),
      .ctx_write(ctx_write),
      .ended('0),
      .dup_tag(dup_tag),
      .dup_hit(1'b0),
      .check_proc(check_proc),
      .proc_hit(1'b0),
      .final_valid(final_valid),
      .final_handle(final_handle),
      .final_outcome(final_outcome),
      .final_tag(final_tag),
      .final_proc(final_proc),
      .final_new_data(final_new_data),
      .end_valid(end_valid),
      .end_status(end_status),
      .end_detail(end_detail),
      .info_valid(info_valid),
      .info(info)
  );

  // staging buffers, one cycle of read latency as the RAM wrapper
  logic [AXI_DATA_W-1:0] stage_mem[FETCH_BUFS*BEATS];

  always_ff @(posedge clk) begin
    if (stage_read) begin
      stage_data <= stage_mem[stage_addr];
    end
  end

  initial clk = 1'b0;
  always #5 clk = !clk;

  longint cycle;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(WATCHDOG * 10);
    $display("desc_check: FAIL watchdog expired");
    $fatal(1);
  end

  int     errors;
  int     checks;
  desc_t  pending     [    $];
  desc_t  expected    [    $];
  longint pop_cycles  [    $];
  int     next_handle;
  int     next_buffer;
  int     gap_max;
  int     latency_min;
  int     latency_max;
  int     tally       [KINDS] [4];
  int     tally_fail  [KINDS] [4];

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("desc_check: error at cycle %0d: %s", cycle, what);
    end
  endtask

  // independent reference: Euclid and trial division
  function automatic int gcd(input int a, input int b);
    while (b != 0) begin
      int t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  function automatic void odd_primes_of(input int value, ref int primes[$]);
    int rest = value;
    primes.delete();
    while (rest % 2 == 0) rest /= 2;
    for (int p = 3; p <= rest; p += 2) begin
      if (rest % p == 0) begin
        primes.push_back(p);
        while (rest % p == 0) rest /= p;
      end
    end
  endfunction

  function automatic int radical(input int value);
    int primes[$];
    int product = 2;
    odd_primes_of(value, primes);
    foreach (primes[i]) product *= primes[i];
    return product;
  endfunction

  function automatic bit qpp_ok(input int k, input int f1, input int f2);
    return f1 < k && f2 < k && gcd(f1, k) == 1 && f2 % radical(k) == 0;
  endfunction

  // random odd f1 below the limit, coprime to the odd primes that are not in keep
  function automatic int pick_f1(input int k, input int limit, input int keep_prime);
    int primes[$];
    int value;
    bit good;
    odd_primes_of(k, primes);
    do begin
      if (keep_prime != 0) begin
        value = keep_prime * (2 * $urandom_range((limit / keep_prime - 1) / 2) + 1);
      end else begin
        value = 2 * $urandom_range((limit - 2) / 2) + 1;
      end
      good = value < limit;
      foreach (primes[i]) begin
        if (primes[i] != keep_prime && value % primes[i] == 0) good = 1'b0;
      end
    end while (!good);
    return value;
  endfunction

  // f2 a multiple of every odd prime except drop, and of two unless odd is set
  function automatic int pick_f2(input int k, input int limit, input int drop_prime, input bit odd);
    int primes[$];
    int step = 1;
    int value;
    odd_primes_of(k, primes);
    foreach (primes[i]) begin
      if (primes[i] != drop_prime) step *= primes[i];
    end
    do begin
      int mult = $urandom_range((limit - 1) / (odd ? step : 2 * step));
      value = odd ? step * (2 * (mult / 2) + 1) : 2 * step * mult;
    end while (value >= limit || (drop_prime != 0 && value % drop_prime == 0));
    return value;
  endfunction

  // a descriptor whose every other field passes
  function automatic void build(input desc_t d, input int buffer, input bit crc_bad,
                                input bit filler_bad);
    logic [31:0] word[DESC_USED_WORDS];
    int p;
    int l;
    for (int w = 0; w < DESC_USED_WORDS; w++) word[w] = '0;
    word[0][7:0] = d.decode ? 8'(JOB_DECODE) : 8'(JOB_ENCODE);
    word[0][9] = crc_bad;
    word[0][31:16] = 16'(d.handle);
    p = 1;
    l = d.k;
    if (d.decode) begin
      for (int n = NUM_MAP; n >= 1; n--) begin
        if (d.k % n == 0 && (d.k / n) % 8 == 0 && d.k / n <= L_MAX) begin
          p = n;
          l = d.k / n;
          break;
        end
      end
    end
    word[1][13:0] = 14'(d.k);
    word[1][20:16] = 5'(p);
    word[2][13:0] = 14'(l);
    word[2][22:16] = 7'd32;
    word[2][26:24] = 3'd2;
    word[3][4:0] = 5'b00111;
    word[3][12:8] = 5'b00101;
    word[3][29:24] = 6'd8;
    word[5][12:0] = 13'(d.f1);
    word[5][28:16] = 13'(d.f2);
    word[6][13:0] = filler_bad ? 14'd4 : 14'd0;
    word[6][20:16] = 5'd8;
    word[7][17:0] = 18'd1000;
    word[10] = 32'h7654_3210;
    word[11] = 32'hfedc_ba98;
    word[12] = 32'(d.handle % 64);
    word[14] = 32'h0000_1000;
    word[16] = 32'h0000_2000;
    for (int c = 0; c < COLS; c++) word[18+c/6][5*(c%6)+:5] = 5'(c);
    for (int b = 0; b < DESC_USED_BEATS; b++) begin
      stage_mem[buffer*BEATS+b] = {word[4*b+3], word[4*b+2], word[4*b+1], word[4*b]};
    end
  endfunction

  function automatic bit decode_fits(input int k);
    for (int n = 1; n <= NUM_MAP; n++) begin
      if (k % n == 0 && (k / n) % 8 == 0 && k / n <= L_MAX) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void add(input int k, input int f1, input int f2, input kind_e kind,
                              input bit err, input bit crc_bad, input bit filler_bad);
    desc_t d;
    int primes[$];
    d.handle = next_handle;
    next_handle = (next_handle + 1) % JOB_SLOTS;
    d.err = err;
    d.decode = decode_fits(k) && $urandom_range(1) == 1;
    d.k = k;
    d.f1 = f1;
    d.f2 = f2;
    d.kind = kind;
    odd_primes_of(k, primes);
    d.primes = primes.size();
    d.early_code = d.decode && crc_bad ? int'(INV_CRC) : 0;
    d.late_code = filler_bad ? int'(INV_FILLER) : 0;
    pending.push_back(d);
  endfunction

  function automatic int expected_code(input desc_t d);
    if (d.early_code != 0) return d.early_code;
    if (!qpp_ok(d.k, d.f1, d.f2)) return int'(INV_QPP);
    return d.late_code;
  endfunction

  // every condition of check 10 at one K
  task automatic directed_k(input int k);
    int primes[$];
    odd_primes_of(k, primes);
    for (int n = 0; n < 3; n++) begin
      add(k, pick_f1(k, k, 0), pick_f2(k, k, 0, 1'b0), KIND_VALID, 1'b0, 1'b0, 1'b0);
    end
    add(k, pick_f1(k, k, 0) ^ 1, pick_f2(k, k, 0, 1'b0), KIND_F1_EVEN, 1'b0, 1'b0, 1'b0);
    if (primes.size() > 0) begin
      add(k, pick_f1(k, k, 0), pick_f2(k, k, 0, 1'b1), KIND_F2_ODD, 1'b0, 1'b0, 1'b0);
    end else begin
      add(k, pick_f1(k, k, 0), 2 * $urandom_range(k / 2 - 1) + 1, KIND_F2_ODD, 1'b0, 1'b0, 1'b0);
    end
    if (k + 1 < 8192) begin
      add(k, k + 1, pick_f2(k, k, 0, 1'b0), KIND_F1_RANGE, 1'b0, 1'b0, 1'b0);
      add(k, pick_f1(k, k, 0), k, KIND_F2_RANGE, 1'b0, 1'b0, 1'b0);
    end
    foreach (primes[i]) begin
      add(k, pick_f1(k, k, primes[i]), pick_f2(k, k, 0, 1'b0), KIND_F1_PRIME, 1'b0, 1'b0, 1'b0);
      add(k, pick_f1(k, k, 0), pick_f2(k, k, primes[i], 1'b0), KIND_F2_PRIME, 1'b0, 1'b0, 1'b0);
    end
    // the order of checks: 9 ahead of 10 ahead of 11
    add(k, pick_f1(k, k, 0) ^ 1, pick_f2(k, k, 0, 1'b0), KIND_F1_EVEN, 1'b0, 1'b1, 1'b1);
    add(k, pick_f1(k, k, 0) ^ 1, pick_f2(k, k, 0, 1'b0), KIND_F1_EVEN, 1'b0, 1'b0, 1'b1);
    add(k, pick_f1(k, k, 0), pick_f2(k, k, 0, 1'b0), KIND_VALID, 1'b0, 1'b0, 1'b1);
  endtask

  // presents the descriptors in order, at full rate or with gaps, with fetch errors between
  task automatic drive(input int gap_limit);
    while (pending.size() > 0) begin
      desc_t d;
      d = pending.pop_front();
      @(negedge clk);
      if (!d.err) begin
        build(d, next_buffer, d.early_code != 0, d.late_code != 0);
      end
      done_entry.err = d.err;
      done_entry.handle = handle_t'(d.handle);
      done_entry.buffer = FETCH_BUF_W'(next_buffer);
      done_entry.ring = ring_t'(d.handle % 8);
      done_entry.ring_slot = '0;
      done_valid = 1'b1;
      while (!done_ready) @(negedge clk);
      expected.push_back(d);
      @(posedge clk);
      #1;
      done_valid  = 1'b0;
      next_buffer = (next_buffer + 1) % FETCH_BUFS;
      repeat ($urandom_range(gap_limit)) @(negedge clk);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && done_valid && done_ready) begin
      pop_cycles.push_back(cycle);
    end
  end

  // outcome of every descriptor, in order
  always @(posedge clk) begin
    if (rst_n && final_valid) begin
      desc_t d;
      int code;
      int latency;
      if (expected.size() == 0) begin
        fail("outcome with no descriptor");
      end else begin
        d = expected.pop_front();
        d.popped = pop_cycles.pop_front();
        checks++;
        if (int'(final_handle) != d.handle) begin
          fail($sformatf("handle %0d, expected %0d", final_handle, d.handle));
        end
        if (d.err) begin
          if (!end_valid || end_status != ST_FETCH_ERR) begin
            fail("fetch error not ended with FETCH_ERR");
          end
        end else begin
          code = expected_code(d);
          latency = int'(cycle - d.popped);
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          if (code == 0) begin
            if (end_valid || final_outcome != (d.decode ? OUTCOME_POST : OUTCOME_QUEUE)) begin
              fail($sformatf(
                   "K=%0d F1=%0d F2=%0d %s: ended with %s/%0d, expected it accepted",
                   d.k,
                   d.f1,
                   d.f2,
                   d.kind.name(),
                   end_status.name(),
                   end_detail
                   ));
            end
          end else if (!end_valid || end_status != ST_INVALID || int'(end_detail) != code) begin
            fail($sformatf(
                 "K=%0d F1=%0d F2=%0d %s: got %0d %s/%0d, expected INVALID/%0d",
                 d.k,
                 d.f1,
                 d.f2,
                 d.kind.name(),
                 end_valid,
                 end_status.name(),
                 end_detail,
                 code
                 ));
          end
          if (d.early_code == 0 && d.late_code == 0) begin
            tally[d.kind][d.primes]++;
            if (code != 0) tally_fail[d.kind][d.primes]++;
          end
        end
      end
    end
  end

  // the even and odd F1, F2 cases must split as their kind says
  task automatic check_tally();
    for (int n = 0; n < 4; n++) begin
      for (int kind = 0; kind < int'(KIND_RANDOM); kind++) begin
        kind_e named = kind_e'(kind);
        if (kind_e'(kind) == KIND_F1_PRIME || kind_e'(kind) == KIND_F2_PRIME) begin
          if (n == 0) continue;
        end
        checks++;
        if (tally[kind][n] == 0) begin
          fail($sformatf("no %s case at K with %0d odd primes", named.name(), n));
        end
        if (kind_e'(kind) == KIND_VALID && tally_fail[kind][n] != 0) begin
          fail($sformatf("valid pairs rejected by the reference at %0d odd primes", n));
        end
        if (kind_e'(kind) != KIND_VALID && tally_fail[kind][n] != tally[kind][n]) begin
          fail($sformatf("%s pairs accepted by the reference", named.name()));
        end
      end
    end
  endtask

  initial begin
    int seed;
    int ks[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    cycle = 0;
    next_handle = 0;
    next_buffer = 0;
    latency_min = 1 << 30;
    latency_max = 0;
    for (int i = 0; i < FETCH_BUFS * BEATS; i++) stage_mem[i] = '0;
    done_valid = 1'b0;
    done_entry = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // no odd prime, one, two and three
    ks = '{64, 1024, 8192, 192, 320, 6144, 8168, 120, 616, 8024, 6120, 840, 8008, 8184, 8040};
    foreach (ks[i]) begin
      if (ks[i] <= KMAX) directed_k(ks[i]);
    end
    drive(0);
    repeat (40) @(posedge clk);
    foreach (ks[i]) begin
      if (ks[i] <= KMAX) directed_k(ks[i]);
    end
    drive(12);
    repeat (40) @(posedge clk);

    // random pairs, mostly near the valid set, with fetch errors between
    for (int n = 0; n < RANDOM; n++) begin
      int k;
      int f1;
      int f2;
      k  = 8 * $urandom_range(8, KMAX / 8);
      f1 = pick_f1(k, k, 0);
      f2 = pick_f2(k, k, 0, 1'b0);
      case ($urandom_range(
          5
      ))
        0: f1 = $urandom_range(8191);
        1: f2 = $urandom_range(8191);
        2: f2 = f2 + 2 * $urandom_range(3);
        3: f1 = f1 + 2 * $urandom_range(3);
        default: ;
      endcase
      f1 = f1 % 8192;
      f2 = f2 % 8192;
      add(k, f1, f2, KIND_RANDOM, $urandom_range(7) == 0, $urandom_range(15) == 0, $urandom_range(15
          ) == 0);
    end
    drive(3);
    repeat (40) @(posedge clk);

    checks++;
    if (expected.size() != 0) begin
      fail($sformatf("%0d descriptors without an outcome", expected.size()));
    end
    check_tally();
    checks++;
    if (latency_min != latency_max) begin
      fail($sformatf("validation took %0d to %0d cycles", latency_min, latency_max));
    end

    $display("desc_check: NUM_MAP=%0d KMAX=%0d, %0d cycles from entry to outcome", NUM_MAP, KMAX,
             latency_max);
    for (int n = 0; n < 4; n++) begin
      $display({"desc_check: %0d odd primes: %0d valid, %0d F1 even, %0d F2 odd, %0d F1 >= K, ",
                "%0d F2 >= K, %0d F1 shares a prime, %0d F2 misses a prime, %0d random ",
                "(%0d rejected)"}, n, tally[KIND_VALID][n], tally[KIND_F1_EVEN][n],
                 tally[KIND_F2_ODD][n], tally[KIND_F1_RANGE][n], tally[KIND_F2_RANGE][n],
                 tally[KIND_F1_PRIME][n], tally[KIND_F2_PRIME][n], tally[KIND_RANDOM][n],
                 tally_fail[KIND_RANDOM][n]);
    end
    $display("desc_check: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("desc_check: PASS");
      $finish;
    end else begin
      $display("desc_check: FAIL");
      $fatal(1);
    end
  end

endmodule
