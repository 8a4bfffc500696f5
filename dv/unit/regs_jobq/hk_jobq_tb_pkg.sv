package hk_jobq_tb_pkg;

  import hk_pkg::*;

  typedef logic [31:0] desc_words_t[DESC_WORDS];

  // descriptor fields as software writes them
  typedef struct {
    int          job_type;
    bit          term;
    bit          stop_crc;
    bit          stop_stab;
    bit          new_data;
    int          tag;
    int          k;
    int          p;
    int          l;
    int          win;
    int          nu;
    int          fb;
    int          ff;
    int          crc;
    int          max_half;
    logic [31:0] crc_poly;
    int          f1;
    int          f2;
    int          filler;
    int          scale;
    int          frac;
    int          e;
    int          k0;
    int          modulation;
    int          rr;
    int          amp;
    int          labels[16];
    int          proc;
    logic [47:0] data_addr;
    logic [47:0] spill_addr;
    int          perm[32];
    bit          db;
    bit          swap;
    int          fb2;
    int          fy;
    int          fw;
  } desc_t;

  // descriptor functions, as class methods so the simulator does not inline them at every call
  class desc_lib;

    static function automatic int urange(int low, int high);
      if (high <= low) return low;
      return low + int'($urandom_range(32'(high - low), 0));
    endfunction

    static function automatic desc_words_t pack(desc_t d);
      desc_words_t w;
      for (int i = 0; i < DESC_WORDS; i++) w[i] = '0;
      w[0][7:0] = 8'(d.job_type);
      w[0][8] = d.term;
      w[0][9] = d.stop_crc;
      w[0][10] = d.stop_stab;
      w[0][11] = d.new_data;
      w[0][12] = d.db;
      w[0][13] = d.swap;
      w[0][31:16] = 16'(d.tag);
      w[1][13:0] = 14'(d.k);
      w[1][20:16] = 5'(d.p);
      w[2][13:0] = 14'(d.l);
      w[2][22:16] = 7'(d.win);
      w[2][26:24] = 3'(d.nu);
      w[3][4:0] = 5'(d.fb);
      w[3][12:8] = 5'(d.ff);
      w[3][17:16] = 2'(d.crc);
      w[3][29:24] = 6'(d.max_half);
      w[4] = d.crc_poly;
      w[5][12:0] = 13'(d.f1);
      w[5][28:16] = 13'(d.f2);
      w[6][13:0] = 14'(d.filler);
      w[6][20:16] = 5'(d.scale);
      w[6][25:24] = 2'(d.frac);
      w[7][17:0] = 18'(d.e);
      w[8][15:0] = 16'(d.k0);
      w[9][1:0] = 2'(d.modulation);
      w[9][15:8] = 8'(d.rr);
      w[9][27:16] = 12'(d.amp);
      for (int p = 0; p < 16; p++) begin
        w[10+p/8][4*(p%8)+:4] = 4'(d.labels[p]);
      end
      w[12][5:0] = 6'(d.proc);
      w[13][4:0] = 5'(d.fb2);
      w[13][13:8] = 6'(d.fy);
      w[13][21:16] = 6'(d.fw);
      w[14] = d.data_addr[31:0];
      w[15][15:0] = d.data_addr[47:32];
      w[16] = d.spill_addr[31:0];
      w[17][15:0] = d.spill_addr[47:32];
      for (int c = 0; c < 32; c++) begin
        w[18+c/6][5*(c%6)+:5] = 5'(d.perm[c]);
      end
      return w;
    endfunction

    // sizes of the validation table
    static function automatic int qm_of(int modulation);
      case (modulation)
        0: return 2;
        1: return 3;
        2: return 4;
        default: return 0;
      endcase
    endfunction

    static function automatic int crc_bits(desc_t d);
      if (d.job_type != 1) return 0;
      case (d.crc)
        1: return 16;
        2: return 24;
        3: return 32;
        default: return 0;
      endcase
    endfunction

    // T from the tail bit count, 4 nu or 8 ceil(nu / 2) for double-binary codes
    static function automatic int tail_len(desc_t d);
      int bits;
      if (!d.term) return 0;
      bits = d.db ? 8 * ((d.nu + 1) / 2) : 4 * d.nu;
      return (bits + 2) / 3;
    endfunction

    // the interleaver permutes bits, or the K/2 couples of a double-binary job
    static function automatic int qpp_size(desc_t d);
      return d.db ? d.k / 2 : d.k;
    endfunction

    static function automatic bit feedback_ok(int poly, int nu);
      return poly < (1 << (nu + 1)) && ((poly >> nu) & 1) == 1 && (poly & 1) == 1;
    endfunction

    // a valid feedback polynomial of memory nu
    static function automatic int random_feedback(int nu);
      return (1 << nu) | 1 | (urange(0, (1 << nu) - 1) & ~1);
    endfunction

    static function automatic int rows_of(desc_t d);
      int stream;
      stream = d.k + tail_len(d);
      return 8 * ((stream + 255) / 256);
    endfunction

    static function automatic int ncb_of(desc_t d);
      return 96 * rows_of(d);
    endfunction

    // product of the distinct prime factors, by trial division
    static function automatic int radical(int value);
      int product = 1;
      for (int prime = 2; prime <= value; prime++) begin
        if (value % prime == 0) begin
          product *= prime;
          while (value % prime == 0) value /= prime;
        end
      end
      return product;
    endfunction

    static function automatic int gcd(int a, int b);
      while (b != 0) begin
        int rest = a % b;
        a = b;
        b = rest;
      end
      return a;
    endfunction

    // the smallest odd prime factor, 0 when there is none
    static function automatic int odd_prime(int value);
      for (int prime = 3; prime <= value; prime += 2) begin
        if (value % prime == 0) return prime;
      end
      return 0;
    endfunction

    // code of the first check that fails, 0 when valid; check 19 comes right after check 1
    static function automatic int check_code(desc_t d, int num_map, int kmax, bit config_db);
      bit decode;
      int qm;
      int points;
      int l_max;
      int seen;
      int size;
      decode = d.job_type == 1;
      qm = qm_of(d.modulation);
      l_max = kmax;
      for (int n = num_map; n > 1; n = n / 2) l_max = l_max / 2;
      size = qpp_size(d);
      if (d.job_type != 1 && d.job_type != 2) return 1;
      if (decode && d.db && !config_db) return 19;
      if (d.k < 64 || d.k > kmax || d.k % 8 != 0) return 2;
      if (decode && (d.p < 1 || d.p > num_map)) return 3;
      if (decode && (d.p * d.l != d.k || d.l % 8 != 0 || d.l > l_max)) return 4;
      if (decode && (d.win < 32 || d.win > 64 || d.win % 8 != 0)) return 5;
      if (d.nu < 2 || d.nu > 4) return 6;
      if (!feedback_ok(d.fb, d.nu)) return 7;
      if (!d.db && d.ff >= (1 << (d.nu + 1))) return 7;
      if (d.db && (!feedback_ok(d.fb2, d.nu) || d.fy >= (4 << d.nu) || d.fw >= (4 << d.nu)))
        return 7;
      if (decode && (d.max_half < 1 || d.max_half > 63)) return 8;
      if (decode && d.crc == 0 && d.stop_crc) return 9;
      if (d.f1 >= size || d.f2 >= size || gcd(d.f1, size) != 1 || d.f2 % radical(size) != 0)
        return 10;
      if (d.filler % 8 != 0 || d.filler + crc_bits(d) + 8 > d.k) return 11;
      if (decode && (d.scale > 16 || d.frac > 3)) return 12;
      if (d.modulation > 2) return 15;
      if (d.e % qm != 0 || qm > d.e) return 13;
      if (d.k0 >= ncb_of(d)) return 14;
      seen = 0;
      for (int c = 0; c < 32; c++) seen = seen | (1 << d.perm[c]);
      if (seen != -1) return 16;
      if (d.data_addr % 16 != 0 || (decode && d.spill_addr % 16 != 0)) return 17;
      points = 1 << qm;
      seen   = 0;
      for (int p = 0; p < points; p++) seen = seen | (1 << d.labels[p]);
      if (seen != (1 << points) - 1) return 18;
      return 0;
    endfunction

    // fields a unit reads back through its context port
    static function automatic job_ctx_t ctx_of(desc_t d, int ring, int slot);
      job_ctx_t c;
      c = '0;
      c.job_type = job_type_e'(d.job_type);
      c.tag = 16'(d.tag);
      c.ring = 3'(ring);
      c.ring_slot = 16'(slot);
      c.term = d.term;
      c.stop_crc = d.stop_crc;
      c.stop_stab = d.stop_stab;
      c.new_data = d.new_data;
      c.k = 14'(d.k);
      c.p = 5'(d.p);
      c.l = 14'(d.l);
      c.win = 7'(d.win);
      c.nu = 3'(d.nu);
      c.fb = 5'(d.fb);
      c.ff = 5'(d.ff);
      c.db = d.db;
      c.swap = d.db && d.swap;
      c.fb2 = 5'(d.fb2);
      c.fy = 6'(d.fy);
      c.fw = 6'(d.fw);
      c.crc_sel = crc_sel_e'(d.crc);
      c.max_half = 6'(d.max_half);
      c.crc_poly = d.crc_poly;
      c.f1 = 13'(d.f1);
      c.f2 = 13'(d.f2);
      c.filler = 14'(d.filler);
      c.ext_scale = 5'(d.scale);
      c.llr_frac = 2'(d.frac);
      c.e = 18'(d.e);
      c.k0 = 16'(d.k0);
      c.modulation = mod_e'(d.modulation);
      c.amp = 12'(d.amp);
      c.ring_ratio = 8'(d.rr);
      for (int p = 0; p < 16; p++) c.labels[p] = 4'(d.labels[p]);
      c.proc = 6'(d.proc);
      c.data_addr = d.data_addr;
      c.spill_addr = d.spill_addr;
      for (int i = 0; i < 32; i++) c.col_perm[i] = 5'(d.perm[i]);
      c.rows = 9'(rows_of(d));
      c.ncb = 16'(ncb_of(d));
      c.stream_len = 14'(d.k + tail_len(d));
      c.qm = 3'(qm_of(d.modulation));
      c.crc_len = 6'(crc_bits(d));
      return c;
    endfunction

    static function automatic void shuffle(ref int values[32], input int count);
      for (int i = count - 1; i > 0; i--) begin
        int j;
        int t;
        j = urange(0, i);
        t = values[i];
        values[i] = values[j];
        values[j] = t;
      end
    endfunction

    // double-binary fields hold any value in a binary job, which ignores them
    static function automatic desc_t random_desc(bit decode, int num_map, int kmax, int tag,
                                                 int proc, bit db = 1'b0);
      desc_t d;
      int l_max;
      int c;
      int qm;
      int ncb;
      int size;
      int order[32];
      l_max = kmax;
      for (int n = num_map; n > 1; n = n / 2) l_max = l_max / 2;
      d.job_type = decode ? 1 : 2;
      d.term = 1'($urandom);
      d.new_data = 1'($urandom);
      d.tag = tag;
      d.proc = proc;
      d.p = urange(1, num_map);
      d.l = 8 *
          urange((64 + 8 * d.p - 1) / (8 * d.p), (l_max < kmax / d.p ? l_max : kmax / d.p) / 8);
      d.k = d.p * d.l;
      if (!decode) begin
        d.k = 8 * urange(8, kmax / 8);
        d.p = urange(0, 31);
        d.l = urange(0, 16383);
      end
      d.win = 8 * urange(4, 8);
      d.nu = urange(2, 4);
      d.fb = (1 << d.nu) | 1 | (urange(0, (1 << d.nu) - 1) & ~1);
      d.ff = urange(0, (1 << (d.nu + 1)) - 1);
      d.crc = urange(0, 3);
      d.stop_crc = d.crc != 0 && 1'($urandom);
      d.stop_stab = 1'($urandom);
      d.max_half = urange(1, 63);
      d.crc_poly = $urandom;
      d.db = db;
      d.swap = 1'($urandom);
      d.fb2 = db ? random_feedback(d.nu) : urange(0, 31);
      d.fy = urange(0, db ? (4 << d.nu) - 1 : 63);
      d.fw = urange(0, db ? (4 << d.nu) - 1 : 63);
      if (db) d.ff = urange(0, 31);
      size = qpp_size(d);
      do d.f1 = 2 * urange(0, (size - 2) / 2) + 1; while (gcd(d.f1, size) != 1);
      d.f2 = radical(size) * urange(0, (size - 1) / radical(size));
      c = crc_bits(d);
      d.filler = 8 * urange(0, (d.k - c - 8) / 8);
      d.scale = urange(0, 16);
      d.frac = urange(0, 3);
      d.modulation = urange(0, 2);
      qm = qm_of(d.modulation);
      ncb = ncb_of(d);
      d.e = qm * urange(1, (3 * ncb) / qm < 262143 / qm ? (3 * ncb) / qm : 262143 / qm);
      d.k0 = urange(0, ncb - 1);
      d.rr = urange(0, 255);
      d.amp = urange(0, 4095);
      for (int i = 0; i < 32; i++) order[i] = i;
      shuffle(order, 32);
      d.perm = order;
      for (int i = 0; i < 32; i++) order[i] = i;
      shuffle(order, 1 << qm);
      for (int p = 0; p < 16; p++) d.labels[p] = p < (1 << qm) ? order[p] : urange(0, 15);
      d.data_addr  = {16'($urandom), 28'($urandom), 4'h0};
      d.spill_addr = {16'($urandom), 28'($urandom), 4'h0};
      if (!decode) begin
        d.spill_addr[3:0] = 4'($urandom);
        d.win = urange(0, 127);
        d.max_half = urange(0, 63);
        d.scale = urange(0, 31);
        d.stop_crc = 1'($urandom);
        d.crc = urange(0, 3);
      end
      return d;
    endfunction

    // break one field so that the given check is the first to fail
    static function automatic desc_t break_desc(desc_t d, int code, int num_map, int kmax);
      int l_max;
      int qm;
      int points;
      int size;
      l_max = kmax;
      for (int n = num_map; n > 1; n = n / 2) l_max = l_max / 2;
      qm = qm_of(d.modulation);
      points = 1 << qm;
      size = qpp_size(d);
      case (code)
        1: d.job_type = urange(0, 1) == 0 ? 0 : urange(3, 255);
        2:
        case (urange(
            0, 2
        ))
          0: d.k = 8 * urange(0, 7);
          1: d.k = d.k + urange(1, 7);
          default: d.k = kmax + 8 * urange(1, 8);
        endcase
        3: d.p = urange(0, 1) == 0 ? 0 : urange(num_map + 1, 31);
        4:
        case (urange(
            0, 2
        ))
          0: d.l = d.l + 8;
          1: begin
            d.p = 1;
            d.l = d.k + urange(1, 7);
          end
          default: begin
            if (d.k > l_max) begin
              d.p = 1;
              d.l = d.k;
            end else begin
              d.l = d.l + 8;
            end
          end
        endcase
        5:
        d.win = urange(0, 2) == 0 ? 8 * urange(0, 3) : urange(0, 1) == 0 ? 8 * urange(9, 15) : 33;
        6: d.nu = urange(0, 1) == 0 ? urange(0, 1) : urange(5, 7);
        7:
        if (d.db) begin
          case (urange(
              0, 4
          ))
            0: d.fb = d.fb & ~1;
            1: d.fb2 = d.fb2 & ~1;
            2: d.fb2 = d.fb2 & ~(1 << d.nu);
            3: begin
              if (d.nu < 4) d.fy = d.fy | (1 << (d.nu + 2));
              else d.fb2 = d.fb2 & ~(1 << d.nu);
            end
            default: begin
              if (d.nu < 4) d.fw = d.fw | (1 << urange(d.nu + 2, 5));
              else d.fb2 = d.fb2 & ~1;
            end
          endcase
        end else begin
          case (urange(
              0, 2
          ))
            0: d.fb = d.fb & ~1;
            1: d.fb = d.fb & ~(1 << d.nu);
            default: begin
              if (d.nu < 4) d.ff = d.ff | (1 << (d.nu + 1));
              else d.fb = d.fb & ~1;
            end
          endcase
        end
        8: d.max_half = 0;
        9: begin
          d.crc = 0;
          d.stop_crc = 1;
          d.filler = 0;
        end
        10:
        case (urange(
            0, 5
        ))
          0: d.f1 = d.f1 & ~1;
          1: d.f1 = size + 1 <= 8191 ? size + 1 : 8191;
          2: d.f2 = d.f2 | 1;
          3: d.f2 = size <= 8190 ? size : 8190;
          // an odd prime of the size shared by F1 or missing from F2, or F2 odd without one
          4:
          if (odd_prime(size) != 0)
            d.f1 = odd_prime(size) * (2 * urange(0, (size / odd_prime(size) - 1) / 2) + 1);
          else d.f1 = d.f1 & ~1;
          default:
          if (odd_prime(size) != 0) d.f2 = (d.f2 + 2 * urange(1, odd_prime(size) - 1)) % size;
          else d.f2 = d.f2 | 1;
        endcase
        11:
        case (urange(
            0, 1
        ))
          0: d.filler = d.filler + urange(1, 7);
          default: d.filler = d.k - crc_bits(d) - 8 + 8 * urange(1, 4);
        endcase
        12: d.scale = urange(17, 31);
        13: begin
          if (urange(0, 1) == 0 || qm == 4) d.e = d.e + urange(1, qm - 1);
          else d.e = 0;
        end
        14: d.k0 = urange(ncb_of(d), 65535);
        15: d.modulation = 3;
        16: d.perm[urange(0, 31)] = d.perm[urange(0, 31)] ^ 1;
        17: begin
          if (d.job_type == 1 && urange(0, 1) == 0) d.spill_addr[3:0] = 4'(urange(1, 15));
          else d.data_addr[3:0] = 4'(urange(1, 15));
        end
        18: begin
          if (urange(0, 1) == 0) d.labels[urange(0, points-1)] = d.labels[urange(0, points-1)];
          else d.labels[urange(0, points-1)] = urange(points, 15) % 16;
        end
        default: d.db = 1'b1;
      endcase
      return d;
    endfunction

  endclass

  // one descriptor from software write to completion record
  class hk_jobq_tb_job;

    int              id;
    int              ring;
    int              slot;
    desc_t           desc;
    desc_words_t     words;
    int              code;
    bit              decode;
    int              handle;
    longint          fetch_seq;
    longint          written_at;
    longint          fetched_at;
    longint          read_done_at;
    longint          posted_at;
    longint          bound_at;
    longint          ended_at;
    bit              fetched;
    bit              read_done;
    bit              notice_seen;
    bit              bound;
    bit              dispatched;
    bit              completed;
    bit              record_lost;
    // behaviour chosen by the test
    int              fetch_fault;
    bit              cpl_fault;
    bit              burst;
    int              burst_delay;
    int              stage_cycles    [6];
    int              error_stage;
    hk_pkg::status_e error_status;
    int              ecc_percent;
    bit              crc_ok;
    bit              nonconv;
    int              half_iters;
    int              pending_tail;
    int              read_tail;
    int              hold_stage;
    int              proc_slot;
    // outcome known to the bench
    bit              has_override;
    hk_pkg::status_e override_status;
    hk_pkg::status_e end_status;
    bit              end_known;
    int              ecc_sent;
    bit              aborted;
    longint          abort_at;
    hk_pkg::status_e record_status;

    function new(int id);
      this.id = id;
      handle = -1;
      error_stage = -1;
      fetch_fault = 0;
      cpl_fault = 0;
      burst = 1;
      burst_delay = 0;
      for (int i = 0; i < 6; i++) stage_cycles[i] = 4;
      ecc_percent = 0;
      half_iters = 1;
      pending_tail = 0;
      read_tail = 0;
      hold_stage = -1;
      proc_slot = -1;
      has_override = 0;
      end_known = 0;
      ecc_sent = 0;
      aborted = 0;
    endfunction

  endclass

  // byte memory behind the descriptor and completion ports, one 16-byte beat per entry
  class hk_jobq_tb_mem;
    logic [127:0] beats[longint];

    function void write_desc(logic [47:0] addr, desc_words_t words);
      for (int b = 0; b < DESC_BEATS; b++) begin
        logic [127:0] beat;
        for (int w = 0; w < 4; w++) beat[32*w+:32] = words[4*b+w];
        beats[longint'(addr>>4)+b] = beat;
      end
    endfunction

    function logic [127:0] read(logic [47:0] addr);
      if (beats.exists(longint'(addr >> 4))) return beats[longint'(addr>>4)];
      return '0;
    endfunction

    function void write(logic [47:0] addr, logic [127:0] data);
      beats[longint'(addr>>4)] = data;
    endfunction
  endclass

  // check counts of every bench process
  class hk_jobq_tb_log;
    int errors;
    int error_limit = 1;
    int checks;

    function new();
      void'($value$plusargs("ERROR_LIMIT=%d", error_limit));
    endfunction

    function void fail(string msg, longint cycle);
      errors++;
      $display("ERROR @%0d: %s", cycle, msg);
      if (errors >= error_limit) $fatal(1, "stopping after %0d errors", errors);
    endfunction

    function void check(bit ok, string msg, longint cycle);
      checks++;
      if (!ok) fail(msg, cycle);
    endfunction
  endclass

  // register port driver; callers queue accesses and one process drives the port
  class hk_jobq_tb_apb;
    typedef struct {
      bit          write;
      logic [11:0] addr;
      logic [31:0] data;
      logic [3:0]  strb;
    } request_t;

    virtual hk_jobq_tb_apb_if        vif;
    hk_jobq_tb_log                   log;
    bit                              busy;
    request_t                        queue         [$];
    int                              issued;
    int                              finished;
    logic                     [31:0] rdata_of[int];
    bit                              err_of[int];
    longint                          cycles;

    function new(virtual hk_jobq_tb_apb_if vif, hk_jobq_tb_log log);
      this.vif = vif;
      this.log = log;
    endfunction

    function void idle();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
      busy = 1'b0;
    endfunction

    task run();
      forever begin
        request_t request;
        wait (queue.size() > 0);
        request = queue.pop_front();
        while (busy) @(posedge vif.clk);
        busy = 1'b1;
        @(posedge vif.clk);
        #1;
        vif.paddr   = request.addr;
        vif.pwrite  = request.write;
        vif.pwdata  = request.write ? request.data : $urandom;
        vif.pstrb   = request.strb;
        vif.pprot   = 3'($urandom);
        vif.psel    = 1'b1;
        vif.penable = 1'b0;
        @(posedge vif.clk);
        #1;
        vif.penable = 1'b1;
        forever begin
          @(negedge vif.clk);
          if (vif.pready) break;
          @(posedge vif.clk);
          #1;
        end
        rdata_of[finished] = vif.prdata;
        err_of[finished]   = vif.pslverr;
        @(posedge vif.clk);
        #1;
        vif.psel = 1'b0;
        vif.penable = 1'b0;
        vif.paddr = 12'($urandom);
        busy = 1'b0;
        finished++;
      end
    endtask

    task access (input bit write, input logic [11:0] addr, input logic [31:0] data,
                 input logic [3:0] strb, output logic [31:0] rdata, output bit err);
      request_t request;
      int id;
      request.write = write;
      request.addr = addr;
      request.data = data;
      request.strb = strb;
      id = issued++;
      queue.push_back(request);
      wait (finished > id);
      rdata = rdata_of[id];
      err   = err_of[id];
      rdata_of.delete(id);
      err_of.delete(id);
    endtask

    task write(input logic [11:0] addr, input logic [31:0] data);
      logic [31:0] rdata;
      bit err;
      access (1'b1, addr, data, 4'hF, rdata, err);
      log.check(!err, $sformatf("write of 0x%03x answered with an error", addr), cycles);
    endtask

    task read(input logic [11:0] addr, output logic [31:0] data);
      bit err;
      access (1'b0, addr, '0, 4'hF, data, err);
      log.check(!err, $sformatf("read of 0x%03x answered with an error", addr), cycles);
    endtask

    task expect_value(input logic [11:0] addr, input logic [31:0] want, input string what);
      logic [31:0] value;
      read(addr, value);
      log.check(value == want, $sformatf(
                "%s at 0x%03x reads %08x, expected %08x", what, addr, value, want), cycles);
    endtask

    task expect_error(input bit write, input logic [11:0] addr, input logic [31:0] data,
                      input logic [3:0] strb, input string what);
      logic [31:0] rdata;
      bit err;
      access (write, addr, data, strb, rdata, err);
      log.check(err, $sformatf("%s at 0x%03x completed without an error", what, addr), cycles);
      if (!write)
        log.check(rdata == '0, $sformatf("%s at 0x%03x returned data", what, addr), cycles);
    endtask

    // a test that drives the port itself takes it once the queue is empty
    task claim();
      while (busy || queue.size() > 0) @(posedge vif.clk);
      busy = 1'b1;
    endtask

    function void release_port();
      busy = 1'b0;
    endfunction
  endclass

endpackage
