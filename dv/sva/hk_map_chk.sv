module hk_map_chk
  import hk_pkg::*;
  import hk_map_pkg::*;
#(
    parameter  int LLR_W       = 6,
    parameter  int L_MAX       = 1024,
    parameter  int RADIX       = 2,
    localparam int MET_W       = met_w(LLR_W, RADIX),
    localparam int STEPS       = radix_steps(RADIX),
    localparam int CANDIDATES  = RADIX,
    localparam int GAMMA_W     = LLR_W + 1 + STEPS,
    localparam int WORD_ADDR_W = OFFSET_W + 2 - STEPS,
    localparam int EXT_W       = LLR_W + 1
) (
    input logic clk,
    input logic rst_n,

    // port
    input logic             hi_start,
    input logic             en,
    input logic             flush,
    input logic             xchg,
    input logic             step_valid,
    input logic             out_valid,
    input logic [  K_W-1:0] out_step,
    input logic             hi_done,
    input logic [  K_W-1:0] cfg_seg_len,
    input logic [      2:0] cfg_nu,
    input logic [      4:0] cfg_fb,
    input logic [      4:0] cfg_ff,
    input logic [WIN_W-1:0] cfg_win,
    input logic [      4:0] cfg_flags,
    input logic             cfg_db,
    input logic [     16:0] cfg_couple,

    // extrinsic outputs, and the couple mode of the half-iteration
    input logic                        db,
    input logic [STEPS-1:0][EXT_W-1:0] out_le,
    input logic [    EXT_W-1:0]        out_le_third,

    // schedule
    input logic running,
    input logic fwd_valid,
    input logic bwd_valid,
    input logic seed_read,
    input logic store_write,
    input logic alpha_read,
    input logic alpha_write,
    input logic [WORD_ADDR_W-1:0] alpha_read_addr,
    input logic [WORD_ADDR_W-1:0] alpha_write_addr,
    input logic input_read,
    input logic input_write,
    input logic [WORD_ADDR_W-1:0] input_read_addr,
    input logic [WORD_ADDR_W-1:0] input_write_addr,

    // recursions, forward in index 0
    input logic [1:0]                                              acs_step,
    input logic [1:0]                                              acs_load,
    input logic [2:0]                                              acs_nu,
    input logic [1:0][MAX_STATES-1:0][     MET_W-1:0]              acs_start,
    input logic [1:0][MAX_STATES-1:0]                              acs_start_reach,
    input logic [1:0][MAX_STATES-1:0][CANDIDATES-1:0][GAMMA_W-1:0] acs_gamma,
    input logic [1:0][MAX_STATES-1:0][     MET_W-1:0]              acs_metric,
    input logic [1:0][MAX_STATES-1:0]                              acs_reach,
    input logic [1:0]                                              acs_couple_tail
);

  localparam longint HALF_RANGE = longint'(1) << (MET_W - 1);
  localparam longint MODULUS = longint'(1) << MET_W;

  // half-iteration bookkeeping
  logic             active_q;
  logic [  K_W-1:0] seg_len_q;
  logic [L_MAX-1:0] seen_q;
  int               count_q;
  logic             repeat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      count_q  <= 0;
      repeat_q <= 1'b0;
    end else if (flush) begin
      active_q <= 1'b0;
    end else if (hi_start) begin
      active_q <= 1'b1;
      seg_len_q <= cfg_seg_len;
      seen_q <= '0;
      count_q <= 0;
      repeat_q <= 1'b0;
    end else begin
      if (out_valid) begin
        for (int lane = 0; lane < STEPS; lane++) begin
          if (32'(out_step) + lane < L_MAX) begin
            if (seen_q[32'(out_step)+lane]) repeat_q <= 1'b1;
            seen_q[32'(out_step)+lane] <= 1'b1;
          end
        end
        count_q <= count_q + STEPS;
      end
      if (hi_done) active_q <= 1'b0;
    end
  end

  a_out_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> active_q && !hi_start);

  // the LLR unit selects its outputs by a copy of the couple mode one cycle late
  a_out_start_gap :
  assert property (@(posedge clk) disable iff (!rst_n) hi_start |=> !out_valid);

  // out_step names lane 0, an even step at RADIX = 4
  a_out_step_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> 32'(out_step) + STEPS <= 32'(seg_len_q) && 32'(out_step) % STEPS == 0);

  a_out_step_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> !seen_q[out_step] && !seen_q[32'(out_step)+STEPS-1]);

  a_no_repeat :
  assert property (@(posedge clk) disable iff (!rst_n) !repeat_q);

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) hi_done |-> active_q && en);

  a_done_after_all_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      hi_done |-> !out_valid && count_q == 32'(seg_len_q));

  a_out_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> en);

  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush |=> !running && !fwd_valid && !bwd_valid && !out_valid && !hi_done);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !running |-> !out_valid && !hi_done);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) hi_start |-> !active_q && !flush && !xchg);

  a_xchg_idle :
  assert property (@(posedge clk) disable iff (!rst_n) xchg |-> !active_q && !running);

  a_step_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && !hi_start && !flush |-> step_valid == (active_q && fwd_valid));

  a_settings_stable :
  assert property (@(posedge clk) disable iff (!rst_n) active_q && !hi_start |-> $stable(
      {cfg_seg_len, cfg_nu, cfg_fb, cfg_ff, cfg_win, cfg_flags, cfg_db, cfg_couple}
  ));

  // double-binary steps run on the radix-4 engine alone
  if (RADIX == 2) begin : g_couple_radix
    a_couple_radix :
    assert property (@(posedge clk) disable iff (!rst_n) !(hi_start && cfg_db));
  end

  // X(u) for u = 10, 01 and 11 with X(00) = 0 spread by at most EXT_MAX, so each lies within
  // EXT_MAX of zero
  localparam int EXT_MAX = (1 << LLR_W) - 1;

  function automatic bit couple_spread_ok(logic [STEPS-1:0][EXT_W-1:0] le,
                                          logic [EXT_W-1:0] third);
    int values[4];
    int high;
    int low;
    values[0] = 0;
    values[1] = int'($signed(le[0]));
    values[2] = int'($signed(le[STEPS-1]));
    values[3] = int'($signed(third));
    high = 0;
    low = 0;
    foreach (values[u]) begin
      if (values[u] > high) high = values[u];
      if (values[u] < low) low = values[u];
    end
    return high - low <= EXT_MAX;
  endfunction

  a_couple_extrinsic :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && db |-> couple_spread_ok(out_le, out_le_third));

  a_third_idle :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !db |-> out_le_third == '0);

  a_store_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(seed_read && store_write));

  // the window schedule never reads a buffer word in the cycle it is written
  a_alpha_buffer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      alpha_read && alpha_write |-> alpha_read_addr != alpha_write_addr);

  a_input_buffer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      input_read && input_write |-> input_read_addr != input_write_addr);

  // encoder shift register of the specification, register bit i holding a_{k-i}, which is state
  // bit nu - i
  function automatic int encoder_next(int state, bit u, int fb, int nu);
    /* verilator no_inline_task */
    bit [MAX_NU:1] shift;
    bit            a;
    int            next;
    for (int i = 1; i <= nu; i++) shift[i] = 1'((state >> (nu - i)) & 1);
    a = u;
    for (int i = 1; i <= nu; i++) a ^= 1'((fb >> (nu - i)) & 1) & shift[i];
    for (int i = nu; i > 1; i--) shift[i] = shift[i-1];
    shift[1] = a;
    next = 0;
    for (int i = 1; i <= nu; i++) next |= int'(shift[i]) << (nu - i);
    return next;
  endfunction

  // A forward branch is named by the register bit it shifts out (a_{k-nu}) and a backward branch
  // by the bit it shifts in (a_k), which is the candidate order of the branch metrics. The result
  // is -1 unless exactly one branch of the code fits.
  function automatic int trellis_step(bit backward, int state, bit branch, int fb, int nu);
    /* verilator no_inline_task */
    int found;
    int count;
    found = -1;
    count = 0;
    for (int origin = 0; origin < (1 << nu); origin++) begin
      for (int u = 0; u < 2; u++) begin
        int target;
        target = encoder_next(origin, 1'(u), fb, nu);
        if (backward && origin == state && 1'((target >> (nu - 1)) & 1) == branch) begin
          found = target;
          count++;
        end
        if (!backward && target == state && 1'(origin & 1) == branch) begin
          found = origin;
          count++;
        end
      end
    end
    return count == 1 ? found : -1;
  endfunction

  // the top bit of a path names the branch next to the state
  function automatic int trellis_neighbour(bit backward, int state, int path, int distance, int fb,
                                           int nu);
    /* verilator no_inline_task */
    int node;
    node = state;
    for (int k = distance - 1; k >= 0; k--) begin
      if (node >= 0) node = trellis_step(backward, node, 1'((path >> k) & 1), fb, nu);
    end
    return node;
  endfunction

  // The shadow recursions take their neighbours from this table. It is built once, and the
  // package function that the engine is built from must agree with it at every memory, direction,
  // state, path and valid feedback polynomial.
  int node_table[MAX_NU+1][2][MAX_STATES][CANDIDATES];

  initial begin
    for (int nu = 2; nu <= MAX_NU; nu++) begin
      for (int backward = 0; backward < 2; backward++) begin
        for (int s = 0; s < (1 << nu); s++) begin
          for (int c = 0; c < CANDIDATES; c++) begin
            node_table[nu][backward][s][c] =
                trellis_neighbour(backward == 1, s, c, STEPS, (1 << nu) | 1, nu);
          end

          for (int distance = 1; distance <= 2; distance++) begin
            for (int path = 0; path < (1 << distance); path++) begin
              for (int fb = (1 << nu) | 1; fb < (2 << nu); fb += 2) begin
                int encoder_node;
                int package_node;
                encoder_node = trellis_neighbour(backward == 1, s, path, distance, fb, nu);
                package_node = neighbour(backward == 1, s, path, distance, nu);
                a_trellis_neighbour :
                assert (encoder_node == package_node)
                else
                  $error(
                      "nu %0d %s state %0d path %0d distance %0d FB 0x%0h: package %0d, encoder %0d",
                      nu,
                      backward == 1 ? "successor" : "predecessor",
                      s,
                      path,
                      distance,
                      fb,
                      package_node,
                      encoder_node
                  );
              end
            end
          end
        end
      end
    end
  end

  // shadow recursions on unbounded metrics, checking the modulo invariant
  for (genvar dir = 0; dir < 2; dir++) begin : g_acs
    longint shadow_q       [MAX_STATES];
    logic   shadow_reach_q [MAX_STATES];
    logic   shadow_valid_q;
    logic   gap_ok_q;
    logic   spread_ok_q;
    int     nu_q;

    // blocking locals compute the step, so this is a plain always block
    always @(posedge clk) begin
      if (!rst_n || flush) begin
        shadow_valid_q <= 1'b0;
        gap_ok_q <= 1'b1;
        spread_ok_q <= 1'b1;
      end else if (acs_step[dir] && (acs_load[dir] || shadow_valid_q)) begin
        longint used      [MAX_STATES];
        logic   used_reach[MAX_STATES];
        longint next      [MAX_STATES];
        logic   next_reach[MAX_STATES];
        longint high;
        longint low;
        logic   any;
        logic   gap_ok;
        int     nu;

        nu = int'(acs_nu);
        for (int s = 0; s < MAX_STATES; s++) begin
          if (acs_load[dir]) begin
            logic [MET_W-1:0] relative;
            relative = acs_start[dir][s] - acs_start[dir][0];
            used[s] = longint'($signed(relative));
            used_reach[s] = acs_start_reach[dir][s];
          end else begin
            used[s] = shadow_q[s];
            used_reach[s] = shadow_reach_q[s];
          end
        end

        gap_ok = 1'b1;
        any = 1'b0;
        high = 0;
        low = 0;
        for (int s = 0; s < MAX_STATES; s++) begin
          next[s] = 0;
          next_reach[s] = 1'b0;
          if (s < (1 << nu)) begin
            longint candidate[CANDIDATES];
            logic candidate_reach[CANDIDATES];
            longint best;
            longint worst;
            logic have;
            have  = 1'b0;
            best  = 0;
            worst = 0;
            for (int c = 0; c < CANDIDATES; c++) begin
              int node;
              node = node_table[nu][dir][s][c];
              candidate[c] = used[node] + longint'($signed(acs_gamma[dir][s][c]));
              candidate_reach[c] = used_reach[node] && (!acs_couple_tail[dir] || c == 0);
              if (candidate_reach[c]) begin
                if (!have || candidate[c] > best) best = candidate[c];
                if (!have || candidate[c] < worst) worst = candidate[c];
                have = 1'b1;
              end
            end

            // the candidates of one state spread by less than half the metric range
            if (have && best - worst >= HALF_RANGE) gap_ok = 1'b0;
            next[s] = best;
            next_reach[s] = have;
            if (next_reach[s]) begin
              if (!any || next[s] > high) high = next[s];
              if (!any || next[s] < low) low = next[s];
              any = 1'b1;
            end
          end
        end

        shadow_q <= next;
        shadow_reach_q <= next_reach;
        shadow_valid_q <= 1'b1;
        nu_q <= nu;
        gap_ok_q <= gap_ok;
        spread_ok_q <= (high - low) < HALF_RANGE;
      end
    end

    // the register matches the shadow modulo 2^MET_W, relative to state 0
    logic match;

    always_comb begin
      match = shadow_reach_q[0];
      for (int s = 0; s < MAX_STATES; s++) begin
        if (s < (1 << nu_q)) begin
          if (acs_reach[dir][s] != shadow_reach_q[s]) match = 1'b0;
          if (shadow_reach_q[s]) begin
            logic [MET_W-1:0] relative;
            longint hardware;
            longint shadow;
            relative = acs_metric[dir][s] - acs_metric[dir][0];
            hardware = longint'(relative);
            shadow   = (shadow_q[s] - shadow_q[0]) % MODULUS;
            if (shadow < 0) shadow += MODULUS;
            if (hardware != shadow) match = 1'b0;
          end
        end
      end
    end

    a_candidate_gap :
    assert property (@(posedge clk) disable iff (!rst_n) shadow_valid_q |-> gap_ok_q);

    a_metric_spread :
    assert property (@(posedge clk) disable iff (!rst_n) shadow_valid_q |-> spread_ok_q);

    a_metric_modulo :
    assert property (@(posedge clk) disable iff (!rst_n) shadow_valid_q |-> match);
  end

endmodule

bind hk_map hk_map_chk #(
    .LLR_W(LLR_W),
    .L_MAX(L_MAX),
    .RADIX(RADIX)
) u_hk_map_chk (
    .clk(clk),
    .rst_n(rst_n),
    .hi_start(eng.hi_start),
    .en(eng.en),
    .flush(eng.flush),
    .xchg(eng.xchg),
    .step_valid(eng.step_valid),
    .out_valid(eng.out_valid),
    .out_step(eng.out_step),
    .hi_done(eng.hi_done),
    .cfg_seg_len(eng.cfg_seg_len),
    .cfg_nu(eng.cfg_nu),
    .cfg_fb(eng.cfg_fb),
    .cfg_ff(eng.cfg_ff),
    .cfg_win(eng.cfg_win),
    .cfg_flags({eng.cfg_dec, eng.cfg_uniform, eng.cfg_first, eng.cfg_last, eng.cfg_term}),
    .cfg_db(eng.cfg_db),
    .cfg_couple({eng.cfg_fb2, eng.cfg_fy, eng.cfg_fw}),
    .db(db_q),
    .out_le(eng.out_le),
    .out_le_third(eng.out_le_third),
    .running(u_ctrl.state_q != 0),
    .fwd_valid(u_ctrl.fwd_valid),
    .bwd_valid(u_ctrl.bwd_valid),
    .seed_read(u_seed.seed_read),
    .store_write(u_seed.store_write),
    .alpha_read(u_alpha_buffer.re),
    .alpha_write(u_alpha_buffer.we),
    .alpha_read_addr(u_alpha_buffer.raddr),
    .alpha_write_addr(u_alpha_buffer.waddr),
    .input_read(u_input_buffer.re),
    .input_write(u_input_buffer.we),
    .input_read_addr(u_input_buffer.raddr),
    .input_write_addr(u_input_buffer.waddr),
    .acs_step({u_bwd.step, u_fwd.step}),
    .acs_load({u_bwd.acs_load, u_fwd.acs_load}),
    .acs_nu(u_ctrl.nu_q),
    .acs_start({u_bwd.acs_start_metric, u_fwd.acs_start_metric}),
    .acs_start_reach({u_bwd.acs_start_reach, u_fwd.acs_start_reach}),
    .acs_gamma({u_bwd.g_radix.u_acs.gamma, u_fwd.g_radix.u_acs.gamma}),
    .acs_metric({u_bwd.metric_q, u_fwd.metric_q}),
    .acs_reach({u_bwd.reach_q, u_fwd.reach_q}),
    .acs_couple_tail({db_q && b2_tail_q, 1'b0})
);
