class hk_turbo_model;

  int llr_w;

  // decode results
  int hd[$];
  int half_iters;
  bit crc_ok;
  bit nonconv;

  // trace_le[h] and trace_hd[h] belong to half-iteration h, in natural order.
  // trace_le[0] is the all-zero a priori of half-iteration 1 and trace_hd[0] is empty.
  int_q trace_le[$];
  int_q trace_hd[$];

  // per step values of the last map_segment call
  int seg_le_raw[$];
  int seg_llr[$];

  // largest metric spread and ACS candidate gap seen since the last reset
  longint max_spread;
  longint max_acs_gap;

  // extrinsic arrays A and B at natural positions
  int ext_a[$];
  int ext_b[$];

  // per decoder: has run a half-iteration, alpha at each segment end,
  // beta at each window start (segment-major)
  bit seeded[2];
  metric_t alpha_store1[$];
  metric_t alpha_store2[$];
  metric_t beta_store1[$];
  metric_t beta_store2[$];

  function new(int width = 6);
    llr_w = width;
  endfunction

  function int llr_max();
    return (1 << (llr_w - 1)) - 1;
  endfunction

  function int ext_max();
    return (1 << llr_w) - 1;
  endfunction

  function int a_max();
    return (1 << llr_w) - 1;
  endfunction

  function longint met_half_range();
    return longint'(1) << (llr_w + 3);
  endfunction

  static function int clip(int value, int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // metric vectors

  static function void uniform(int nu, output metric_t vec);
    foreach (vec[s]) vec[s] = (s < (1 << nu)) ? 0 : UNREACHABLE;
  endfunction

  static function void known(int nu, output metric_t vec);
    foreach (vec[s]) vec[s] = (s == 0) ? 0 : UNREACHABLE;
    if (nu < 1) $error("nu %0d", nu);
  endfunction

  // a hardware vector of MET_W-bit values matches when every reachable state
  // has the same difference to the first reachable state, modulo 2^MET_W
  static function bit metric_equal_mod(int nu, metric_t model, longint hw[$], int met_w);
    int ref_state;
    longint modulus;
    ref_state = -1;
    modulus   = longint'(1) << met_w;
    for (int s = 0; s < (1 << nu); s++) begin
      if (model[s] == UNREACHABLE) continue;
      if (ref_state < 0) begin
        ref_state = s;
        continue;
      end
      if ((((hw[s] - hw[ref_state]) - (model[s] - model[ref_state])) % modulus) != 0) return 0;
    end
    return 1;
  endfunction

  function void note_spread(int nu, metric_t vec);
    longint high;
    longint low;
    bit any;
    any  = 0;
    high = 0;
    low  = 0;
    for (int s = 0; s < (1 << nu); s++) begin
      if (vec[s] == UNREACHABLE) continue;
      if (!any || vec[s] > high) high = vec[s];
      if (!any || vec[s] < low) low = vec[s];
      any = 1;
    end
    if (any && high - low > max_spread) max_spread = high - low;
  endfunction

  function void note_gap(longint first, longint second);
    longint gap;
    if (first == UNREACHABLE || second == UNREACHABLE) return;
    gap = (first > second) ? first - second : second - first;
    if (gap > max_acs_gap) max_acs_gap = gap;
  endfunction

  function int branch(hk_trellis trellis, int s, int u, int a_value, int lp);
    return ((u == 0) ? a_value : 0) + ((trellis.parity[s][u] == 0) ? lp : 0);
  endfunction

  function void backward_step(hk_trellis trellis, int a_value, int lp, metric_t after,
                              output metric_t earlier);
    foreach (earlier[s]) earlier[s] = UNREACHABLE;
    for (int s = 0; s < trellis.states; s++) begin
      longint cand[2];
      for (int u = 0; u < 2; u++) begin
        longint next_value;
        next_value = after[trellis.next_state[s][u]];
        cand[u] = (next_value == UNREACHABLE) ? UNREACHABLE :
            next_value + longint'(branch(trellis, s, u, a_value, lp));
        if (cand[u] > earlier[s]) earlier[s] = cand[u];
      end
      note_gap(cand[0], cand[1]);
    end
    note_spread(trellis.nu, earlier);
  endfunction

  // beta at step K from the tail steps, backward from state 0
  function void tail_beta(hk_job_cfg cfg, int tail_ls[$], int tail_lp[$], output metric_t beta);
    hk_trellis trellis;
    metric_t   after;
    trellis = new(cfg.nu, cfg.fb, cfg.ff);
    known(cfg.nu, after);
    for (int i = cfg.nu - 1; i >= 0; i--) begin
      backward_step(trellis, clip(tail_ls[i], a_max()), tail_lp[i], after, beta);
      after = beta;
    end
    beta = after;
  endfunction

  // one engine over one segment of ls.size() steps, with seeds[w] the beta
  // vector at the end of window w and beta_start[w] the one at its start
  function void map_segment(hk_job_cfg cfg, int ls[$], int la[$], int lp[$], metric_t alpha_start,
                            metric_t seeds[$], output int le[$], output int hard[$],
                            output metric_t alpha_end, output metric_t beta_start[$]);
    hk_trellis trellis;
    int length;
    int windows;
    int a_value[$];
    metric_t alpha[$];
    metric_t current;

    trellis = new(cfg.nu, cfg.fb, cfg.ff);
    length  = ls.size();
    windows = (length + cfg.win - 1) / cfg.win;
    if (seeds.size() != windows) $error("%0d seeds for %0d windows", seeds.size(), windows);

    le = {};
    hard = {};
    seg_le_raw = {};
    seg_llr = {};
    beta_start = {};
    for (int x = 0; x < length; x++) begin
      a_value.push_back(clip(ls[x] + la[x], a_max()));
      le.push_back(0);
      hard.push_back(0);
      seg_le_raw.push_back(0);
      seg_llr.push_back(0);
    end
    for (int w = 0; w < windows; w++) beta_start.push_back(current);

    // forward through the whole segment
    alpha.push_back(alpha_start);
    for (int x = 0; x < length; x++) begin
      metric_t next_alpha;
      longint  first_cand [MAX_STATES];
      foreach (next_alpha[s]) begin
        next_alpha[s] = UNREACHABLE;
        first_cand[s] = UNREACHABLE;
      end
      for (int s = 0; s < trellis.states; s++) begin
        if (alpha[x][s] == UNREACHABLE) continue;
        for (int u = 0; u < 2; u++) begin
          int target;
          longint cand;
          target = trellis.next_state[s][u];
          cand   = alpha[x][s] + longint'(branch(trellis, s, u, a_value[x], lp[x]));
          if (first_cand[target] == UNREACHABLE) first_cand[target] = cand;
          else note_gap(first_cand[target], cand);
          if (cand > next_alpha[target]) next_alpha[target] = cand;
        end
      end
      note_spread(cfg.nu, next_alpha);
      alpha.push_back(next_alpha);
    end
    alpha_end = alpha[length];

    // backward per window from its seed, outputs in reverse step order
    for (int w = windows - 1; w >= 0; w--) begin
      int stop;
      stop = (w + 1) * cfg.win;
      if (stop > length) stop = length;
      current = seeds[w];
      for (int x = stop - 1; x >= w * cfg.win; x--) begin
        metric_t earlier;
        longint best[2];
        bit have[2];
        int le_raw;
        longint scaled;
        longint magnitude;
        int llr;

        // LLR from alpha x, gamma x and beta x+1
        have[0] = 0;
        have[1] = 0;
        best[0] = 0;
        best[1] = 0;
        for (int s = 0; s < trellis.states; s++) begin
          if (alpha[x][s] == UNREACHABLE) continue;
          for (int u = 0; u < 2; u++) begin
            longint next_value;
            longint cand;
            next_value = current[trellis.next_state[s][u]];
            if (next_value == UNREACHABLE) continue;
            cand = alpha[x][s] + ((trellis.parity[s][u] == 0) ? longint'(lp[x]) : 64'sd0) + next_value;
            if (!have[u] || cand > best[u]) best[u] = cand;
            have[u] = 1;
          end
        end
        if (!have[0] || !have[1]) $error("step %0d has no path for one input value", x);
        le_raw = int'(best[0] - best[1]);
        llr = a_value[x] + le_raw;
        scaled = longint'(le_raw) * cfg.scale;
        magnitude = (scaled < 0) ? -scaled : scaled;
        magnitude = (magnitude + 8) >>> 4;
        le[x] = clip(int'((scaled < 0) ? -magnitude : magnitude), ext_max());
        hard[x] = (llr < 0) ? 1 : 0;
        seg_le_raw[x] = le_raw;
        seg_llr[x] = llr;

        backward_step(trellis, a_value[x], lp[x], current, earlier);
        current = earlier;
      end
      beta_start[w] = current;
    end
  endfunction

  // engine inputs of segment seg in step order, and where its outputs go
  function void segment_inputs(hk_job_cfg cfg, int dec, int seg, int ls[$], int lp1[$], int lp2[$],
                               int la_natural[$], output int seg_ls[$], output int seg_la[$],
                               output int seg_lp[$], output int seg_pos[$]);
    seg_ls  = {};
    seg_la  = {};
    seg_lp  = {};
    seg_pos = {};
    for (int x = 0; x < cfg.l; x++) begin
      int step;
      int pos;
      step = seg * cfg.l + x;
      pos  = (dec == 1) ? step : cfg.pi(step);
      seg_ls.push_back(ls[pos]);
      seg_la.push_back(la_natural[pos]);
      seg_lp.push_back((dec == 1) ? lp1[step] : lp2[step]);
      seg_pos.push_back(pos);
    end
  endfunction

  function void tail_inputs(hk_job_cfg cfg, int dec, int lt[$], output int tail_ls[$],
                            output int tail_lp[$]);
    int base;
    base = (dec == 1) ? 0 : 2 * cfg.nu;
    tail_ls = {};
    tail_lp = {};
    for (int i = 0; i < cfg.nu; i++) begin
      tail_ls.push_back(lt[base+2*i]);
      tail_lp.push_back(lt[base+2*i+1]);
    end
  endfunction

  // start vector and window seeds of segment seg for the next half-iteration of dec
  function void segment_seeds(hk_job_cfg cfg, int dec, int seg, metric_t beta_tail,
                              output metric_t alpha_start, output metric_t seeds[$]);
    bit first;
    int windows;
    metric_t flat;
    first   = !seeded[dec-1];
    windows = cfg.num_windows();
    uniform(cfg.nu, flat);
    seeds = {};

    if (seg == 0) known(cfg.nu, alpha_start);
    else if (first) alpha_start = flat;
    else alpha_start = (dec == 1) ? alpha_store1[seg-1] : alpha_store2[seg-1];

    for (int w = 0; w < windows - 1; w++) begin
      if (first) seeds.push_back(flat);
      else if (dec == 1) seeds.push_back(beta_store1[seg*windows+w+1]);
      else seeds.push_back(beta_store2[seg*windows+w+1]);
    end
    if (seg == cfg.p - 1) seeds.push_back(cfg.term != 0 ? beta_tail : flat);
    else if (first) seeds.push_back(flat);
    else if (dec == 1) seeds.push_back(beta_store1[(seg+1)*windows]);
    else seeds.push_back(beta_store2[(seg+1)*windows]);
  endfunction

  function void reset(hk_job_cfg cfg);
    hd = {};
    ext_a = {};
    ext_b = {};
    repeat (cfg.k) begin
      ext_a.push_back(0);
      ext_b.push_back(0);
    end
    seeded[0] = 0;
    seeded[1] = 0;
    alpha_store1 = {};
    alpha_store2 = {};
    beta_store1 = {};
    beta_store2 = {};
    trace_le = {};
    trace_hd = {};
    trace_le.push_back(ext_a);
    trace_hd.push_back(hd);
    max_spread  = 0;
    max_acs_gap = 0;
  endfunction

  // one half-iteration of decoder dec over all P segments
  function void half(hk_job_cfg cfg, int dec, int ls[$], int lp1[$], int lp2[$], int lt[$],
                     output int le_natural[$], output int hd_natural[$]);
    metric_t beta_tail;
    metric_t new_alpha[$];
    metric_t new_beta[$];
    int la_natural[$];

    uniform(cfg.nu, beta_tail);
    if (cfg.term != 0) begin
      int tail_ls[$];
      int tail_lp[$];
      tail_inputs(cfg, dec, lt, tail_ls, tail_lp);
      tail_beta(cfg, tail_ls, tail_lp, beta_tail);
    end

    if (dec == 1) begin
      la_natural = ext_a;
      le_natural = ext_b;
    end else begin
      la_natural = ext_b;
      le_natural = ext_a;
    end
    hd_natural = {};
    repeat (cfg.k) hd_natural.push_back(0);

    for (int seg = 0; seg < cfg.p; seg++) begin
      int seg_ls[$];
      int seg_la[$];
      int seg_lp[$];
      int seg_pos[$];
      int le[$];
      int hd_seg[$];
      metric_t alpha_start;
      metric_t seeds[$];
      metric_t alpha_end;
      metric_t beta_start[$];
      segment_inputs(cfg, dec, seg, ls, lp1, lp2, la_natural, seg_ls, seg_la, seg_lp, seg_pos);
      segment_seeds(cfg, dec, seg, beta_tail, alpha_start, seeds);
      map_segment(cfg, seg_ls, seg_la, seg_lp, alpha_start, seeds, le, hd_seg, alpha_end,
                  beta_start);
      foreach (seg_pos[x]) begin
        le_natural[seg_pos[x]] = le[x];
        hd_natural[seg_pos[x]] = hd_seg[x];
      end
      new_alpha.push_back(alpha_end);
      foreach (beta_start[w]) new_beta.push_back(beta_start[w]);
    end

    // stores change only after every segment has read them
    if (dec == 1) begin
      alpha_store1 = new_alpha;
      beta_store1 = new_beta;
      ext_b = le_natural;
    end else begin
      alpha_store2 = new_alpha;
      beta_store2 = new_beta;
      ext_a = le_natural;
    end
    seeded[dec-1] = 1;
  endfunction

  function bit block_crc(hk_job_cfg cfg, int bits[$]);
    bit_q tail_bits;
    for (int n = cfg.filler; n < cfg.k; n++) tail_bits.push_back(bits[n] != 0);
    return hk_crc_model::pass(cfg.crc_poly, cfg.crc_len(), tail_bits);
  endfunction

  function void decode(hk_job_cfg cfg, int ls[$], int lp1[$], int lp2[$], int lt[$]);
    int previous[$];
    reset(cfg);
    half_iters = 0;
    crc_ok = 0;
    nonconv = 0;
    if (cfg.max_half < 1) $error("MAX_HALF %0d", cfg.max_half);
    for (int h = 1; h <= cfg.max_half; h++) begin
      int le_natural[$];
      int hd_natural[$];
      bit crc_h;
      bit stable_h;
      half(cfg, (h % 2 == 1) ? 1 : 2, ls, lp1, lp2, lt, le_natural, hd_natural);
      trace_le.push_back(le_natural);
      trace_hd.push_back(hd_natural);
      crc_h = block_crc(cfg, hd_natural);
      stable_h = (h >= 2) && (hd_natural == previous);
      if ((cfg.stop_crc != 0 && crc_h) || (cfg.stop_stab != 0 && stable_h) ||
          h == cfg.max_half) begin
        hd = hd_natural;
        half_iters = h;
        crc_ok = crc_h;
        nonconv = !crc_h && !stable_h && (h == cfg.max_half);
        break;
      end
      previous = hd_natural;
    end
  endfunction

  function byte_q output_bytes(hk_job_cfg cfg);
    bit_q blk;
    foreach (hd[n]) blk.push_back(hd[n] != 0);
    return hk_code_model::pack_bytes(cfg, blk);
  endfunction

endclass
