class hk_trellis;

  int nu;
  int fb;
  int ff;
  int states;
  int next_state[MAX_STATES][2];
  int parity[MAX_STATES][2];

  function new(int memory, int feedback, int feedforward);
    int mask;
    nu = memory;
    fb = feedback;
    ff = feedforward;
    states = 1 << nu;
    mask = states - 1;
    for (int s = 0; s < states; s++) begin
      for (int u = 0; u < 2; u++) begin
        int a;
        a = u ^ xor_bits(fb & s & mask);
        next_state[s][u] = (a << (nu - 1)) | (s >> 1);
        parity[s][u] = (((ff >> nu) & 1) & a) ^ xor_bits(ff & s & mask);
      end
    end
  endfunction

  static function int xor_bits(int value);
    int result;
    result = 0;
    for (int i = 0; i < 32; i++) result ^= (value >> i) & 1;
    return result;
  endfunction

  // input that drives the register input to zero, used by the tail steps
  function int tail_input(int s);
    return xor_bits(fb & s & (states - 1));
  endfunction

endclass
