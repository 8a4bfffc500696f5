module hk_qpp_setup_pair #(
    parameter int NUM_MAP = 8,
    parameter int BANK_W  = 4,
    parameter int OFS_W   = 13
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           setup,
    input  logic                           base_done,
    input  logic [   BANK_W:0]             banks,
    input  logic [    OFS_W:0]             seg_len,
    input  logic [NUM_MAP-1:0][BANK_W-1:0] start_pi_bank,
    input  logic [NUM_MAP-1:0][BANK_W-1:0] start_g_bank,
    input  logic [  OFS_W-1:0]             start_g_ofs,
    input  logic [ BANK_W-1:0]             step_d_bank,
    input  logic [  OFS_W-1:0]             step_d_ofs,
    output logic                           done,
    output logic [NUM_MAP-1:0][BANK_W-1:0] odd_pi_bank,
    output logic [NUM_MAP-1:0][BANK_W-1:0] even_h_bank,
    output logic [NUM_MAP-1:0][BANK_W-1:0] odd_h_bank,
    output logic [  OFS_W-1:0]             even_h_ofs,
    output logic [  OFS_W-1:0]             odd_h_ofs,
    output logic [ BANK_W-1:0]             step_e_bank,
    output logic [  OFS_W-1:0]             step_e_ofs
);

  localparam int COUNT_W = $clog2(NUM_MAP + 2);

  typedef enum logic [1:0] {
    PAIR_IDLE,
    PAIR_WAIT,
    PAIR_SWEEP
  } pair_state_e;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [OFS_W-1:0] ofs_t;

  pair_state_e               state_q;
  logic        [COUNT_W-1:0] count_q;
  logic                      sweep_last;

  // g(jL) of the engine in the first stage
  bank_t                     g_bank;
  bank_t                     two_g_bank;
  ofs_t                      two_g_ofs;
  bank_t                     two_g_bank_q;
  ofs_t                      two_g_ofs_q;

  // h(jL) = 2g(jL) + 2f2, and h(jL + 1) = h(jL) + 4f2
  bank_t                     even_h_bank_sum;
  ofs_t                      even_h_ofs_sum;
  bank_t                     even_h_bank_q;
  ofs_t                      even_h_ofs_q;
  bank_t                     odd_h_bank_sum;
  ofs_t                      odd_h_ofs_sum;

  // 4f2 and 8f2 by doubling 2f2 twice
  bank_t                     double_in_bank;
  ofs_t                      double_in_ofs;
  bank_t                     double_bank;
  ofs_t                      double_ofs;
  bank_t                     quad_f2_bank_q;
  ofs_t                      quad_f2_ofs_q;

  assign sweep_last = count_q == COUNT_W'(NUM_MAP + 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= PAIR_IDLE;
      count_q <= '0;
      done <= 1'b0;
    end else if (setup) begin
      state_q <= PAIR_WAIT;
      count_q <= '0;
      done <= 1'b0;
    end else begin
      case (state_q)
        PAIR_WAIT: begin
          if (base_done) begin
            state_q <= PAIR_SWEEP;
          end
        end
        PAIR_SWEEP: begin
          count_q <= count_q + 1'b1;
          if (sweep_last) begin
            state_q <= PAIR_IDLE;
            done <= 1'b1;
          end
        end
        default: state_q <= PAIR_IDLE;
      endcase
    end
  end

  // stage one: engine count_q
  always_comb begin
    g_bank = '0;
    for (int j = 0; j < NUM_MAP; j++) begin
      if (count_q == COUNT_W'(j)) begin
        g_bank = start_g_bank[j];
      end
    end
  end

  hk_qpp_add #(
      .BANK_W(BANK_W),
      .OFS_W (OFS_W)
  ) u_two_g_add (
      .a_bank(g_bank),
      .a_ofs(start_g_ofs),
      .b_bank(g_bank),
      .b_ofs(start_g_ofs),
      .banks(banks),
      .seg_len(seg_len),
      .sum_bank(two_g_bank),
      .sum_ofs(two_g_ofs)
  );

  // stage two: engine count_q - 1
  hk_qpp_add #(
      .BANK_W(BANK_W),
      .OFS_W (OFS_W)
  ) u_even_h_add (
      .a_bank(two_g_bank_q),
      .a_ofs(two_g_ofs_q),
      .b_bank(step_d_bank),
      .b_ofs(step_d_ofs),
      .banks(banks),
      .seg_len(seg_len),
      .sum_bank(even_h_bank_sum),
      .sum_ofs(even_h_ofs_sum)
  );

  // stage three: engine count_q - 2
  hk_qpp_add #(
      .BANK_W(BANK_W),
      .OFS_W (OFS_W)
  ) u_odd_h_add (
      .a_bank(even_h_bank_q),
      .a_ofs(even_h_ofs_q),
      .b_bank(quad_f2_bank_q),
      .b_ofs(quad_f2_ofs_q),
      .banks(banks),
      .seg_len(seg_len),
      .sum_bank(odd_h_bank_sum),
      .sum_ofs(odd_h_ofs_sum)
  );

  // 4f2 in the first sweep cycle, 8f2 in the second
  assign double_in_bank = count_q == '0 ? step_d_bank : quad_f2_bank_q;
  assign double_in_ofs  = count_q == '0 ? step_d_ofs : quad_f2_ofs_q;

  hk_qpp_add #(
      .BANK_W(BANK_W),
      .OFS_W (OFS_W)
  ) u_double_add (
      .a_bank(double_in_bank),
      .a_ofs(double_in_ofs),
      .b_bank(double_in_bank),
      .b_ofs(double_in_ofs),
      .banks(banks),
      .seg_len(seg_len),
      .sum_bank(double_bank),
      .sum_ofs(double_ofs)
  );

  always_ff @(posedge clk) begin
    if (state_q == PAIR_SWEEP) begin
      two_g_bank_q  <= two_g_bank;
      two_g_ofs_q   <= two_g_ofs;
      even_h_bank_q <= even_h_bank_sum;
      even_h_ofs_q  <= even_h_ofs_sum;
      if (count_q == COUNT_W'(0)) begin
        quad_f2_bank_q <= double_bank;
        quad_f2_ofs_q  <= double_ofs;
      end
      if (count_q == COUNT_W'(1)) begin
        step_e_bank <= double_bank;
        step_e_ofs  <= double_ofs;
      end
      if (count_q == COUNT_W'(1)) begin
        even_h_ofs <= even_h_ofs_sum;
      end
      if (count_q == COUNT_W'(2)) begin
        odd_h_ofs <= odd_h_ofs_sum;
      end
    end
  end

  // the offsets of pi(jL + 1) and of both h are the same for every engine
  for (genvar j = 0; j < NUM_MAP; j++) begin : g_engine
    bank_t odd_pi_sum;

    hk_qpp_mod_add #(
        .WIDTH(BANK_W)
    ) u_odd_pi_add (
        .a(start_pi_bank[j]),
        .b(start_g_bank[j]),
        .modulus(banks),
        .result(odd_pi_sum)
    );

    always_ff @(posedge clk) begin
      if (state_q == PAIR_SWEEP) begin
        if (count_q == COUNT_W'(j)) begin
          odd_pi_bank[j] <= odd_pi_sum;
        end
        if (count_q == COUNT_W'(j + 1)) begin
          even_h_bank[j] <= even_h_bank_sum;
        end
        if (count_q == COUNT_W'(j + 2)) begin
          odd_h_bank[j] <= odd_h_bank_sum;
        end
      end
    end
  end

endmodule
