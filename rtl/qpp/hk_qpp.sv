module hk_qpp #(
    parameter int NUM_MAP = 8,
    parameter int BANK_W  = 4,
    parameter int OFS_W   = 13,
    parameter int WIN_MAX = 64,
    parameter int RADIX   = 2
) (
    input logic          clk,
    input logic          rst_n,
          hk_addr_if.qpp addr
);

  import hk_pkg::*;

  localparam int LANES = RADIX / 2;
  localparam int ADDR_W = BANK_W + OFS_W;
  localparam int DATA_W = NUM_MAP * LANES * ADDR_W;
  // step and window counts, wide enough for both L and W
  localparam int COUNT_W = OFS_W + 1 > WIN_W ? OFS_W + 1 : WIN_W;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [OFS_W-1:0] ofs_t;

  // job settings
  logic  [   BANK_W:0] banks_q;
  logic  [    OFS_W:0] seg_len_q;
  logic  [  WIN_W-1:0] win_q;
  logic  [NUM_MAP-1:0] active_q;

  // start values from setup
  bank_t [NUM_MAP-1:0] start_pi_bank;
  bank_t [NUM_MAP-1:0] start_g_bank;
  ofs_t                start_g_ofs;
  bank_t               step_d_bank;
  ofs_t                step_d_ofs;

  // write addresses
  logic  [ DATA_W-1:0] rec_data;
  logic  [ DATA_W-1:0] wr_data;

  logic                base_done;
  logic  [COUNT_W-1:0] rec_len;
  logic  [  WIN_W-1:0] rec_win;

  // settings are taken at setup
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      banks_q <= '0;
      seg_len_q <= '0;
      win_q <= '0;
      active_q <= '0;
    end else if (addr.setup) begin
      banks_q <= (BANK_W + 1)'(addr.cfg_p);
      seg_len_q <= (OFS_W + 1)'(addr.cfg_l);
      win_q <= addr.cfg_win;
      for (int j = 0; j < NUM_MAP; j++) begin
        active_q[j] <= P_W'(j) < addr.cfg_p;
      end
    end
  end

  hk_qpp_setup #(
      .NUM_MAP(NUM_MAP),
      .BANK_W (BANK_W),
      .OFS_W  (OFS_W)
  ) u_setup (
      .clk(clk),
      .rst_n(rst_n),
      .start(addr.setup),
      .cfg_k(addr.cfg_k),
      .cfg_p((BANK_W + 1)'(addr.cfg_p)),
      .cfg_l(addr.cfg_l),
      .cfg_f1(addr.cfg_f1),
      .cfg_f2(addr.cfg_f2),
      .done(base_done),
      .start_pi_bank(start_pi_bank),
      .start_g_bank(start_g_bank),
      .start_g_ofs(start_g_ofs),
      .step_d_bank(step_d_bank),
      .step_d_ofs(step_d_ofs)
  );

  if (RADIX != 2 && RADIX != 4) begin : g_radix_check
    $error("hk_qpp: RADIX must be 2 or 4");
  end

  if (RADIX == 2) begin : g_radix2
    bank_t [NUM_MAP-1:0] pi_bank_q;
    ofs_t  [NUM_MAP-1:0] pi_ofs_q;
    bank_t [NUM_MAP-1:0] g_bank_q;
    ofs_t  [NUM_MAP-1:0] g_ofs_q;
    bank_t [NUM_MAP-1:0] pi_bank_next;
    ofs_t  [NUM_MAP-1:0] pi_ofs_next;
    bank_t [NUM_MAP-1:0] g_bank_next;
    ofs_t  [NUM_MAP-1:0] g_ofs_next;
    bank_t               d_bank_q;
    ofs_t                d_ofs_q;
    logic                bank_clash;

    assign addr.setup_done = base_done;
    assign rec_len = COUNT_W'(seg_len_q);
    assign rec_win = win_q;

    // one step of pi and of its increment per engine
    for (genvar j = 0; j < NUM_MAP; j++) begin : g_engine
      hk_qpp_add #(
          .BANK_W(BANK_W),
          .OFS_W (OFS_W)
      ) u_pi_add (
          .a_bank(pi_bank_q[j]),
          .a_ofs(pi_ofs_q[j]),
          .b_bank(g_bank_q[j]),
          .b_ofs(g_ofs_q[j]),
          .banks(banks_q),
          .seg_len(seg_len_q),
          .sum_bank(pi_bank_next[j]),
          .sum_ofs(pi_ofs_next[j])
      );

      hk_qpp_add #(
          .BANK_W(BANK_W),
          .OFS_W (OFS_W)
      ) u_g_add (
          .a_bank(g_bank_q[j]),
          .a_ofs(g_ofs_q[j]),
          .b_bank(d_bank_q),
          .b_ofs(d_ofs_q),
          .banks(banks_q),
          .seg_len(seg_len_q),
          .sum_bank(g_bank_next[j]),
          .sum_ofs(g_ofs_next[j])
      );

      // natural order is the QPP with increment 1 and step 0
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          pi_bank_q[j] <= '0;
          pi_ofs_q[j]  <= '0;
          g_bank_q[j]  <= '0;
          g_ofs_q[j]   <= '0;
        end else if (addr.restart) begin
          pi_bank_q[j] <= addr.interleaved ? start_pi_bank[j] : bank_t'(j);
          pi_ofs_q[j]  <= '0;
          g_bank_q[j]  <= addr.interleaved ? start_g_bank[j] : '0;
          g_ofs_q[j]   <= addr.interleaved ? start_g_ofs : ofs_t'(1);
        end else if (addr.rd_adv) begin
          pi_bank_q[j] <= pi_bank_next[j];
          pi_ofs_q[j]  <= pi_ofs_next[j];
          g_bank_q[j]  <= g_bank_next[j];
          g_ofs_q[j]   <= g_ofs_next[j];
        end
      end

      assign addr.rd_bank[j] = pi_bank_q[j];
      assign addr.rd_ofs[j] = pi_ofs_q[j];
      assign rec_data[j*ADDR_W+:ADDR_W] = {pi_bank_q[j], pi_ofs_q[j]};
      assign addr.wr_bank[j] = wr_data[j*ADDR_W+OFS_W+:BANK_W];
      assign addr.wr_ofs[j] = wr_data[j*ADDR_W+:OFS_W];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        d_bank_q <= '0;
        d_ofs_q  <= '0;
      end else if (addr.restart) begin
        d_bank_q <= addr.interleaved ? step_d_bank : '0;
        d_ofs_q  <= addr.interleaved ? step_d_ofs : '0;
      end
    end

    // two active engines on one bank
    always_comb begin
      bank_clash = 1'b0;
      for (int j = 0; j < NUM_MAP; j++) begin
        for (int i = 0; i < j; i++) begin
          if (active_q[i] && active_q[j] && pi_bank_q[i] == pi_bank_q[j]) begin
            bank_clash = 1'b1;
          end
        end
      end
    end

    assign addr.conflict = addr.rd_adv && bank_clash;
  end else begin : g_radix4
    // pair setup: odd-step starts, both h starts and the step 8*f2
    bank_t [NUM_MAP-1:0]            odd_pi_bank;
    bank_t [NUM_MAP-1:0]            even_h_bank;
    bank_t [NUM_MAP-1:0]            odd_h_bank;
    ofs_t                           even_h_ofs;
    ofs_t                           odd_h_ofs;
    bank_t                          step_e_bank;
    ofs_t                           step_e_ofs;

    // generators, lane 0 the even step and lane 1 the odd step
    bank_t [NUM_MAP-1:0][LANES-1:0] pi_bank_q;
    ofs_t  [NUM_MAP-1:0][LANES-1:0] pi_ofs_q;
    bank_t [NUM_MAP-1:0][LANES-1:0] h_bank_q;
    ofs_t  [NUM_MAP-1:0][LANES-1:0] h_ofs_q;
    bank_t [NUM_MAP-1:0][LANES-1:0] pi_bank_next;
    ofs_t  [NUM_MAP-1:0][LANES-1:0] pi_ofs_next;
    bank_t [NUM_MAP-1:0][LANES-1:0] h_bank_next;
    ofs_t  [NUM_MAP-1:0][LANES-1:0] h_ofs_next;
    bank_t                          e_bank_q;
    ofs_t                           e_ofs_q;

    // bank check over (bank, half)
    logic  [NUM_MAP-1:0][LANES-1:0] lane_active;
    logic                           read_clash;
    logic                           write_clash;

    hk_qpp_setup_pair #(
        .NUM_MAP(NUM_MAP),
        .BANK_W (BANK_W),
        .OFS_W  (OFS_W)
    ) u_setup_pair (
        .clk(clk),
        .rst_n(rst_n),
        .setup(addr.setup),
        .base_done(base_done),
        .banks(banks_q),
        .seg_len(seg_len_q),
        .start_pi_bank(start_pi_bank),
        .start_g_bank(start_g_bank),
        .start_g_ofs(start_g_ofs),
        .step_d_bank(step_d_bank),
        .step_d_ofs(step_d_ofs),
        .done(addr.setup_done),
        .odd_pi_bank(odd_pi_bank),
        .even_h_bank(even_h_bank),
        .odd_h_bank(odd_h_bank),
        .even_h_ofs(even_h_ofs),
        .odd_h_ofs(odd_h_ofs),
        .step_e_bank(step_e_bank),
        .step_e_ofs(step_e_ofs)
    );

    // a window of W steps is W/2 cycles of step pairs
    assign rec_len = COUNT_W'(seg_len_q >> 1);
    assign rec_win = win_q >> 1;

    // pi(x + 2) = pi(x) + h(x) and h(x + 2) = h(x) + 8*f2
    for (genvar j = 0; j < NUM_MAP; j++) begin : g_engine
      for (genvar i = 0; i < LANES; i++) begin : g_lane
        hk_qpp_add #(
            .BANK_W(BANK_W),
            .OFS_W (OFS_W)
        ) u_pi_add (
            .a_bank(pi_bank_q[j][i]),
            .a_ofs(pi_ofs_q[j][i]),
            .b_bank(h_bank_q[j][i]),
            .b_ofs(h_ofs_q[j][i]),
            .banks(banks_q),
            .seg_len(seg_len_q),
            .sum_bank(pi_bank_next[j][i]),
            .sum_ofs(pi_ofs_next[j][i])
        );

        hk_qpp_add #(
            .BANK_W(BANK_W),
            .OFS_W (OFS_W)
        ) u_h_add (
            .a_bank(h_bank_q[j][i]),
            .a_ofs(h_ofs_q[j][i]),
            .b_bank(e_bank_q),
            .b_ofs(e_ofs_q),
            .banks(banks_q),
            .seg_len(seg_len_q),
            .sum_bank(h_bank_next[j][i]),
            .sum_ofs(h_ofs_next[j][i])
        );

        assign addr.rd_bank[j][i] = pi_bank_q[j][i];
        assign addr.rd_ofs[j][i] = pi_ofs_q[j][i];
        assign rec_data[(j*LANES+i)*ADDR_W+:ADDR_W] = {pi_bank_q[j][i], pi_ofs_q[j][i]};
        assign addr.wr_bank[j][i] = wr_data[(j*LANES+i)*ADDR_W+OFS_W+:BANK_W];
        assign addr.wr_ofs[j][i] = wr_data[(j*LANES+i)*ADDR_W+:OFS_W];
        assign lane_active[j][i] = active_q[j];
      end

      // natural order steps by 2 from positions jL and jL + 1
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          pi_bank_q[j] <= '0;
          pi_ofs_q[j]  <= '0;
          h_bank_q[j]  <= '0;
          h_ofs_q[j]   <= '0;
        end else if (addr.restart) begin
          pi_bank_q[j][0] <= addr.interleaved ? start_pi_bank[j] : bank_t'(j);
          pi_ofs_q[j][0]  <= '0;
          h_bank_q[j][0]  <= addr.interleaved ? even_h_bank[j] : '0;
          h_ofs_q[j][0]   <= addr.interleaved ? even_h_ofs : ofs_t'(2);
          pi_bank_q[j][1] <= addr.interleaved ? odd_pi_bank[j] : bank_t'(j);
          pi_ofs_q[j][1]  <= addr.interleaved ? start_g_ofs : ofs_t'(1);
          h_bank_q[j][1]  <= addr.interleaved ? odd_h_bank[j] : '0;
          h_ofs_q[j][1]   <= addr.interleaved ? odd_h_ofs : ofs_t'(2);
        end else if (addr.rd_adv) begin
          pi_bank_q[j] <= pi_bank_next[j];
          pi_ofs_q[j]  <= pi_ofs_next[j];
          h_bank_q[j]  <= h_bank_next[j];
          h_ofs_q[j]   <= h_ofs_next[j];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        e_bank_q <= '0;
        e_ofs_q  <= '0;
      end else if (addr.restart) begin
        e_bank_q <= addr.interleaved ? step_e_bank : '0;
        e_ofs_q  <= addr.interleaved ? step_e_ofs : '0;
      end
    end

    // the half is the low offset bit, because L is even, and an engine's own pair is compared too
    always_comb begin
      read_clash  = 1'b0;
      write_clash = 1'b0;
      for (int n = 0; n < NUM_MAP * LANES; n++) begin
        for (int m = 0; m < n; m++) begin
          if (lane_active[n/LANES][n%LANES] && lane_active[m/LANES][m%LANES]) begin
            if (pi_bank_q[n/LANES][n%LANES] == pi_bank_q[m/LANES][m%LANES]
                && pi_ofs_q[n/LANES][n%LANES][0] == pi_ofs_q[m/LANES][m%LANES][0]) begin
              read_clash = 1'b1;
            end
            if (addr.wr_bank[n/LANES][n%LANES] == addr.wr_bank[m/LANES][m%LANES]
                && addr.wr_ofs[n/LANES][n%LANES][0] == addr.wr_ofs[m/LANES][m%LANES][0]) begin
              write_clash = 1'b1;
            end
          end
        end
      end
    end

    assign addr.conflict = addr.rd_adv && read_clash || addr.wr_adv && write_clash;
  end

  // read addresses are kept per window and given back in reverse
  hk_qpp_wrbuf #(
      .DATA_W (DATA_W),
      .COUNT_W(COUNT_W),
      .WIN_MAX(WIN_MAX / LANES),
      .SLOTS  (LANES + 2)
  ) u_wrbuf (
      .clk(clk),
      .rst_n(rst_n),
      .restart(addr.restart),
      .seg_len(rec_len),
      .win(rec_win),
      .rec_valid(addr.rd_adv),
      .rec_data(rec_data),
      .wr_adv(addr.wr_adv),
      .wr_data(wr_data)
  );

endmodule
