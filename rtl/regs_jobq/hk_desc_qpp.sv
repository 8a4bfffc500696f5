module hk_desc_qpp (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic [hk_pkg::K_W-1:0] k,
    input  logic [hk_pkg::K_W-2:0] f1,
    input  logic [hk_pkg::K_W-2:0] f2,
    output logic                   done,
    output logic                   pass
);

  import hk_pkg::*;

  localparam int PRIMES = 3;
  localparam int PRIME_W = 10;
  localparam int INDEX_W = 9;
  localparam int EIGHTHS_W = K_W - 3;
  // F1 and F2 padded to an even width, two dividend bits per step
  localparam int VALUE_W = K_W;
  localparam int STEPS = VALUE_W / 2;
  localparam int COUNT_W = $clog2(STEPS + 1);

  typedef logic [PRIME_W-1:0] prime_t;

  logic   [EIGHTHS_W-1:0] eighths;
  logic   [EIGHTHS_W-1:0] odd_part;
  prime_t [   PRIMES-1:0] table_primes;
  logic                   unused_odd_part;

  logic   [  COUNT_W-1:0] count_q;
  prime_t [   PRIMES-1:0] primes_q;
  logic   [  VALUE_W-1:0] f1_bits_q;
  logic   [  VALUE_W-1:0] f2_bits_q;
  prime_t [   PRIMES-1:0] f1_rem_q;
  prime_t [   PRIMES-1:0] f2_rem_q;
  logic   [   PRIMES-1:0] prime_ok;

  // two restoring steps, each subtracting the prime at most once because the remainder is below it
  function automatic prime_t reduce(input prime_t rem, input logic [1:0] bits, input prime_t prime);
    logic [  PRIME_W:0] wide;
    logic [PRIME_W+1:0] diff;
    wide = {rem, bits[1]};
    diff = {1'b0, wide} - {2'b00, prime};
    if (!diff[PRIME_W+1]) begin
      wide = diff[PRIME_W:0];
    end
    wide = {wide[PRIME_W-1:0], bits[0]};
    diff = {1'b0, wide} - {2'b00, prime};
    if (!diff[PRIME_W+1]) begin
      wide = diff[PRIME_W:0];
    end
    return wide[PRIME_W-1:0];
  endfunction

  // odd part of K/8, the lowest set bit wins
  assign eighths = k[K_W-1:3];

  always_comb begin
    odd_part = eighths;
    for (int shift = EIGHTHS_W - 1; shift >= 0; shift--) begin
      if (eighths[shift]) begin
        odd_part = eighths >> shift;
      end
    end
  end

  // check 2 fails first unless K is a multiple of 8 and below 8,192
  hk_prime_table #(
      .INDEX_W(INDEX_W),
      .PRIME_W(PRIME_W)
  ) u_table (
      .index (odd_part[INDEX_W:1]),
      .primes(table_primes)
  );

  assign unused_odd_part = ^{odd_part[EIGHTHS_W-1:INDEX_W+1], odd_part[0], k[2:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (start) begin
      count_q <= COUNT_W'(STEPS);
    end else if (count_q != '0) begin
      count_q <= count_q - 1'b1;
    end
  end

  // remainders of F1 and F2 by every prime, top bits first
  always_ff @(posedge clk) begin
    if (start) begin
      primes_q  <= table_primes;
      f1_bits_q <= VALUE_W'(f1);
      f2_bits_q <= VALUE_W'(f2);
      f1_rem_q  <= '0;
      f2_rem_q  <= '0;
    end else if (count_q != '0) begin
      f1_bits_q <= f1_bits_q << 2;
      f2_bits_q <= f2_bits_q << 2;
      for (int i = 0; i < PRIMES; i++) begin
        f1_rem_q[i] <= reduce(f1_rem_q[i], f1_bits_q[VALUE_W-1-:2], primes_q[i]);
        f2_rem_q[i] <= reduce(f2_rem_q[i], f2_bits_q[VALUE_W-1-:2], primes_q[i]);
      end
    end
  end

  // an unused field holds zero
  always_comb begin
    for (int i = 0; i < PRIMES; i++) begin
      prime_ok[i] = primes_q[i] == '0 || (f1_rem_q[i] != '0 && f2_rem_q[i] == '0);
    end
  end

  assign done = count_q == '0;
  assign pass = &prime_ok;

endmodule
