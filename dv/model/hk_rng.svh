class hk_rng;

  longint unsigned state;
  bit have_spare;
  real spare;

  function new(longint unsigned seed = 1);
    reseed(seed);
  endfunction

  function void reseed(longint unsigned seed);
    state = seed;
    have_spare = 0;
  endfunction

  // splitmix64
  function longint unsigned next();
    longint unsigned mix;
    state += 64'h9e37_79b9_7f4a_7c15;
    mix = state;
    mix = (mix ^ (mix >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    mix = (mix ^ (mix >> 27)) * 64'h94d0_49bb_1331_11eb;
    return mix ^ (mix >> 31);
  endfunction

  // uniform integer in 0 .. limit
  function int unsigned below(int unsigned limit);
    return int'(next() % (longint'(limit) + 1));
  endfunction

  // uniform in (0, 1]
  function real uniform();
    return (real'(next() >> 11) + 1.0) / 9007199254740992.0;
  endfunction

  // unit normal by Box-Muller, the second value of each pair kept for the next call
  function real gauss();
    real radius;
    real angle;
    if (have_spare) begin
      have_spare = 0;
      return spare;
    end
    radius = $sqrt(-2.0 * $ln(uniform()));
    angle = 6.283185307179586 * uniform();
    spare = radius * $sin(angle);
    have_spare = 1;
    return radius * $cos(angle);
  endfunction

endclass
