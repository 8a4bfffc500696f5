class hk_demap_model;

  int llr_w;

  function new(int width = 6);
    llr_w = width;
  endfunction

  function int llr_max();
    return (1 << (llr_w - 1)) - 1;
  endfunction

  // geometry

  static function int angle(hk_job_cfg cfg, int point);
    case (cfg.modulation)
      0: return 45 + 90 * point;
      1: return 45 * point;
      default: return (point < 4) ? 45 + 90 * point : 15 + 30 * (point - 4);
    endcase
  endfunction

  static function int radius(hk_job_cfg cfg, int point);
    if (cfg.modulation == 2 && point < 4) return (cfg.amp * cfg.rr + 128) / 256;
    return cfg.amp;
  endfunction

  // unit vector in units of 2^-14 for angles of 0, 15, 45 or 75 degrees modulo 90
  static function void unit_vector(int degrees, output int cosine, output int sine);
    int base_c;
    int base_s;
    case (degrees % 90)
      0: begin
        base_c = 16384;
        base_s = 0;
      end
      15: begin
        base_c = 15826;
        base_s = 4240;
      end
      45: begin
        base_c = 11585;
        base_s = 11585;
      end
      75: begin
        base_c = 4240;
        base_s = 15826;
      end
      default: begin
        $error("angle %0d has no unit vector", degrees);
        base_c = 0;
        base_s = 0;
      end
    endcase
    case ((degrees / 90) % 4)
      0: begin
        cosine = base_c;
        sine   = base_s;
      end
      1: begin
        cosine = -base_s;
        sine   = base_c;
      end
      2: begin
        cosine = -base_c;
        sine   = -base_s;
      end
      default: begin
        cosine = base_s;
        sine   = -base_c;
      end
    endcase
  endfunction

  static function int rnd14(longint value);
    longint magnitude;
    magnitude = (value < 0) ? -value : value;
    magnitude = (magnitude + 8192) >>> 14;
    return int'((value < 0) ? -magnitude : magnitude);
  endfunction

  static function void points(hk_job_cfg cfg, output int x[$], output int y[$]);
    x = {};
    y = {};
    for (int point = 0; point < cfg.num_points(); point++) begin
      int cosine;
      int sine;
      unit_vector(angle(cfg, point), cosine, sine);
      x.push_back(rnd14(longint'(radius(cfg, point)) * cosine));
      y.push_back(rnd14(longint'(radius(cfg, point)) * sine));
    end
  endfunction

  // reciprocal and shift of the noise variance
  static function void reciprocal(int nv, int frac, output longint mu, output int shift);
    int high;
    longint normal;
    nv = nv & 'hff_ffff;
    if (nv == 0) nv = 1;
    high = 0;
    for (int i = 0; i < 24; i++) if (nv[i]) high = i;
    normal = longint'(nv) << (23 - high);
    mu = (longint'(1) << 39) / normal;
    shift = high + 13 - frac;
  endfunction

  // max-log difference per label bit, positive favours 0
  static function void deltas(hk_job_cfg cfg, int x[$], int y[$], int i_in, int q_in,
                              output longint delta[$]);
    longint metric[$];
    int qm;
    qm = cfg.qm();
    foreach (x[point])
    metric.push_back(
        longint'(x[point]) * x[point] + longint'(y[point]) * y[point] -
                       2 * (longint'(i_in) * x[point] + longint'(q_in) * y[point]));
    delta = {};
    for (int q = 0; q < qm; q++) begin
      longint min_one;
      longint min_zero;
      bit have_one;
      bit have_zero;
      have_one  = 0;
      have_zero = 0;
      min_one   = 0;
      min_zero  = 0;
      foreach (metric[point]) begin
        if (cfg.labels[point][qm-1-q]) begin
          if (!have_one || metric[point] < min_one) min_one = metric[point];
          have_one = 1;
        end else begin
          if (!have_zero || metric[point] < min_zero) min_zero = metric[point];
          have_zero = 1;
        end
      end
      delta.push_back(min_one - min_zero);
    end
  endfunction

  function int scale_llr(longint delta, longint mu, int shift);
    longint product;
    longint magnitude;
    longint value;
    product = delta * mu;
    magnitude = (product < 0) ? -product : product;
    magnitude = (magnitude + (longint'(1) << (shift - 1))) >>> shift;
    value = (product < 0) ? -magnitude : magnitude;
    if (value > longint'(llr_max())) value = longint'(llr_max());
    if (value < -longint'(llr_max())) value = -longint'(llr_max());
    return int'(value);
  endfunction

  // Qm LLRs of one symbol, first label bit first
  function void llr(hk_job_cfg cfg, int nv, int i, int q, output int l[$]);
    longint delta[$];
    longint mu;
    int shift;
    int x[$];
    int y[$];
    points(cfg, x, y);
    reciprocal(nv, cfg.frac, mu, shift);
    deltas(cfg, x, y, i, q, delta);
    l = {};
    foreach (delta[b]) l.push_back(scale_llr(delta[b], mu, shift));
  endfunction

  // LLRs of a whole burst in transmitted bit order
  function void burst(hk_job_cfg cfg, int nv, int i_in[$], int q_in[$], output int l[$]);
    longint delta[$];
    longint mu;
    int shift;
    int x[$];
    int y[$];
    points(cfg, x, y);
    reciprocal(nv, cfg.frac, mu, shift);
    l = {};
    foreach (i_in[n]) begin
      deltas(cfg, x, y, i_in[n], q_in[n], delta);
      foreach (delta[b]) l.push_back(scale_llr(delta[b], mu, shift));
    end
  endfunction

endclass
