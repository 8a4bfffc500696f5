class hk_cpl_rec;

  int status;
  int detail;
  bit crc_ok;
  bit nonconv;
  bit encode;
  int tag;
  int ring_slot;
  int half_iters;
  int ecc_corr;
  bit phase;

  // set by a parse that finds an unnamed bit high
  bit reserved_set;

  function void pack(output bit [31:0] words[4]);
    words[0] = {13'd0, encode, nonconv, crc_ok, 8'(detail), 8'(status)};
    words[1] = {16'(ring_slot), 16'(tag)};
    words[2] = {16'(ecc_corr), 8'd0, 8'(half_iters)};
    words[3] = {phase, 31'd0};
  endfunction

  function void parse_words(bit [31:0] words[4]);
    status = int'(words[0][7:0]);
    detail = int'(words[0][15:8]);
    crc_ok = words[0][16];
    nonconv = words[0][17];
    encode = words[0][18];
    tag = int'(words[1][15:0]);
    ring_slot = int'(words[1][31:16]);
    half_iters = int'(words[2][7:0]);
    ecc_corr = int'(words[2][31:16]);
    phase = words[3][31];
    reserved_set = (words[0][31:19] != 0) || (words[2][15:8] != 0) || (words[3][30:0] != 0);
  endfunction

  // byte i of the record in byte lane i
  function void parse_bytes(byte unsigned bytes[$]);
    bit [31:0] words[4];
    if (bytes.size() != 16) $error("completion record of %0d bytes", bytes.size());
    foreach (words[i]) for (int b = 0; b < 4; b++) words[i][8*b+:8] = bytes[4*i+b];
    parse_words(words);
  endfunction

  function void parse_beat(bit [127:0] beat);
    bit [31:0] words[4];
    foreach (words[i]) words[i] = beat[32*i+:32];
    parse_words(words);
  endfunction

  function byte_q to_bytes();
    bit [31:0] words[4];
    byte_q bytes;
    pack(words);
    foreach (words[i]) for (int b = 0; b < 4; b++) bytes.push_back(words[i][8*b+:8]);
    return bytes;
  endfunction

  // fields compared against an expected record; ECC_CORR and PHASE are left
  // to the caller because they depend on injection and on queue position
  function bit same_as(hk_cpl_rec expected);
    return status == expected.status && detail == expected.detail &&
        crc_ok == expected.crc_ok && nonconv == expected.nonconv &&
        encode == expected.encode && tag == expected.tag && ring_slot == expected.ring_slot &&
        half_iters == expected.half_iters && !reserved_set;
  endfunction

  function string sprint();
    return $sformatf(
        "status %0d detail %0d crc_ok %0d nonconv %0d encode %0d tag %04h slot %0d half %0d ecc %0d phase %0d",
        status,
        detail,
        crc_ok,
        nonconv,
        encode,
        tag,
        ring_slot,
        half_iters,
        ecc_corr,
        phase
    );
  endfunction

endclass
