class hk_channel_model;

  hk_rng rng;

  function new(longint unsigned seed = 1);
    rng = new(seed);
  endfunction

  // exact geometry, as a modulator would send it
  static function void ideal_points(hk_job_cfg cfg, output real x[$], output real y[$]);
    x = {};
    y = {};
    for (int point = 0; point < cfg.num_points(); point++) begin
      real radius;
      real phase;
      radius = real'(cfg.amp);
      if (cfg.modulation == 2 && point < 4) radius = real'(cfg.amp) * real'(cfg.rr) / 256.0;
      phase = real'(hk_demap_model::angle(cfg, point)) * 3.141592653589793 / 180.0;
      x.push_back(radius * $cos(phase));
      y.push_back(radius * $sin(phase));
    end
  endfunction

  static function real symbol_energy(hk_job_cfg cfg);
    real x[$];
    real y[$];
    real sum;
    ideal_points(cfg, x, y);
    sum = 0.0;
    foreach (x[point]) sum += x[point] * x[point] + y[point] * y[point];
    return sum / real'(x.size());
  endfunction

  static function real esn0_from_ebn0(real ebn0_db, int info_bits, int e, int qm);
    return ebn0_db + 10.0 * $log10(real'(info_bits) * real'(qm) / real'(e));
  endfunction

  // noise variance per dimension in squared input units
  static function real sigma2(hk_job_cfg cfg, real esn0_db);
    return symbol_energy(cfg) / (2.0 * $pow(10.0, esn0_db / 10.0));
  endfunction

  // header NV, sigma^2 = NV/16
  static function int nv_from_sigma2(real variance);
    real scaled;
    scaled = $floor(16.0 * variance + 0.5);
    if (scaled < 1.0) return 1;
    if (scaled > 16777215.0) return 16777215;
    return int'(scaled);
  endfunction

  static function int nv_from_esn0(hk_job_cfg cfg, real esn0_db);
    return nv_from_sigma2(sigma2(cfg, esn0_db));
  endfunction

  // nearest 12-bit sample
  static function int quantize(real value);
    real rounded;
    rounded = $floor(value + 0.5);
    if (rounded > real'(SAMPLE_MAX)) return SAMPLE_MAX;
    if (rounded < real'(SAMPLE_MIN)) return SAMPLE_MIN;
    return int'(rounded);
  endfunction

  function void modulate(hk_job_cfg cfg, int lbl[$], output real i_out[$], output real q_out[$]);
    real x[$];
    real y[$];
    int point_of[16];
    ideal_points(cfg, x, y);
    foreach (point_of[label]) point_of[label] = 0;
    for (int point = cfg.num_points() - 1; point >= 0; point--) point_of[cfg.labels[point]] = point;
    i_out = {};
    q_out = {};
    foreach (lbl[n]) begin
      i_out.push_back(x[point_of[lbl[n]]]);
      q_out.push_back(y[point_of[lbl[n]]]);
    end
  endfunction

  function void awgn(real variance, ref real i_io[$], ref real q_io[$]);
    real deviation;
    deviation = $sqrt(variance);
    foreach (i_io[n]) begin
      i_io[n] += deviation * rng.gauss();
      q_io[n] += deviation * rng.gauss();
    end
  endfunction

  // labels to noisy 12-bit samples
  function void burst(hk_job_cfg cfg, int lbl[$], real variance, output int i_out[$],
                      output int q_out[$]);
    real i_real[$];
    real q_real[$];
    modulate(cfg, lbl, i_real, q_real);
    if (variance > 0.0) awgn(variance, i_real, q_real);
    i_out = {};
    q_out = {};
    foreach (i_real[n]) begin
      i_out.push_back(quantize(i_real[n]));
      q_out.push_back(quantize(q_real[n]));
    end
  endfunction

endclass
