class hk_crc_model;

  // remainder of bits(x)·x^len modulo x^len + poly, first bit most significant
  static function int remainder(int poly, int len, bit bits[$]);
    longint unsigned state;
    longint unsigned mask;
    longint unsigned top;
    if (len == 0) return 0;
    mask  = (longint'(1) << len) - 1;
    top   = longint'(1) << (len - 1);
    state = 0;
    foreach (bits[i]) begin
      bit feedback;
      feedback = ((state & top) != 0) ^ bits[i];
      state = (state << 1) & mask;
      if (feedback) state ^= longint'(unsigned'(poly)) & mask;
    end
    return int'(state);
  endfunction

  // a block with len = 0 carries no CRC and never passes
  static function bit pass(int poly, int len, bit bits[$]);
    return (len > 0) && (remainder(poly, len, bits) == 0);
  endfunction

endclass
