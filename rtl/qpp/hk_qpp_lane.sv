module hk_qpp_lane #(
    parameter int KMAX = 8192
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [hk_pkg::K_W-1:0] cfg_k,
    input  logic [hk_pkg::K_W-2:0] cfg_f1,
    input  logic [hk_pkg::K_W-2:0] cfg_f2,
    input  logic                   start,
    input  logic                   adv,
    output logic [hk_pkg::K_W-1:0] pi
);

  import hk_pkg::*;

  localparam int VALUE_W = $clog2(KMAX);

  typedef logic [VALUE_W-1:0] value_t;

  logic   [VALUE_W:0] k_q;
  value_t             pi_q;
  value_t             g_q;
  value_t             d_q;
  value_t             pi_next;
  value_t             g_next;
  value_t             g_start;
  value_t             d_start;
  logic               bank_unused;
  logic               bank_next_unused;

  function automatic value_t add_mod(input value_t a, input value_t b, input logic [VALUE_W:0] k);
    value_t plain;
    logic [VALUE_W+1:0] wrapped;
    plain   = a + b;
    wrapped = {2'b00, a} + {2'b00, b} - {1'b0, k};
    return wrapped[VALUE_W+1] ? plain : wrapped[VALUE_W-1:0];
  endfunction

  // g(0) = f1 + f2 and d = 2*f2, both mod K
  assign g_start = add_mod(value_t'(cfg_f1), value_t'(cfg_f2), (VALUE_W + 1)'(cfg_k));
  assign d_start = add_mod(value_t'(cfg_f2), value_t'(cfg_f2), (VALUE_W + 1)'(cfg_k));

  // a single bank, so the offset digit carries the whole value
  hk_qpp_add #(
      .BANK_W(1),
      .OFS_W (VALUE_W)
  ) u_pi_add (
      .a_bank(1'b0),
      .a_ofs(pi_q),
      .b_bank(1'b0),
      .b_ofs(g_q),
      .banks(2'd1),
      .seg_len(k_q),
      .sum_bank(bank_unused),
      .sum_ofs(pi_next)
  );

  hk_qpp_add #(
      .BANK_W(1),
      .OFS_W (VALUE_W)
  ) u_g_add (
      .a_bank(1'b0),
      .a_ofs(g_q),
      .b_bank(1'b0),
      .b_ofs(d_q),
      .banks(2'd1),
      .seg_len(k_q),
      .sum_bank(bank_next_unused),
      .sum_ofs(g_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      k_q  <= '0;
      pi_q <= '0;
      g_q  <= '0;
      d_q  <= '0;
    end else if (start) begin
      k_q  <= (VALUE_W + 1)'(cfg_k);
      pi_q <= '0;
      g_q  <= g_start;
      d_q  <= d_start;
    end else if (adv) begin
      pi_q <= pi_next;
      g_q  <= g_next;
    end
  end

  assign pi = K_W'(pi_q);

  // settings stay below KMAX, so their top bits are never set
  if (VALUE_W + 1 < K_W) begin : g_narrow
    logic unused_top;
    assign unused_top = ^{cfg_k[K_W-1:VALUE_W+1], cfg_f1[K_W-2:VALUE_W], cfg_f2[K_W-2:VALUE_W]};
  end

endmodule
