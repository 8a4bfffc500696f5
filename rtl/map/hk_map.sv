module hk_map
  import hk_pkg::*;
  import hk_map_pkg::*;
#(
    parameter  int LLR_W = 6,
    parameter  int L_MAX = 1024,
    parameter  int RADIX = 2,
    localparam int EXT_W = LLR_W + 1,
    localparam int MET_W = met_w(LLR_W, RADIX)
) (
    input logic            clk,
    input logic            rst_n,
          hk_engine_if.map eng
);

  localparam int STEPS = radix_steps(RADIX);
  localparam int GAMMA_W = LLR_W + 2;
  localparam int LANE_W = EXT_W + LLR_W;
  localparam int A_W = LLR_W + 2;

  // a couple step keeps its three terms -A(u) beside Ly and Lw
  localparam int COUPLE_W = 3 * A_W + 2 * LLR_W;
  localparam int INPUT_BUFFER_W = (RADIX == 4 && COUPLE_W > STEPS * LANE_W) ? COUPLE_W :
      STEPS * LANE_W;

  // a window buffer word holds one tick, so the buffers halve at RADIX = 4
  localparam int WORD_OFFSET_W = OFFSET_W - STEPS + 1;
  localparam int WORD_ADDR_W = WORD_OFFSET_W + 1;
  localparam int WORD_DEPTH = BUF_DEPTH / STEPS;
  localparam int VECTOR_W = MAX_STATES * MET_W;
  localparam logic signed [EXT_W:0] APRIORI_MAX = (EXT_W + 1)'((1 << LLR_W) - 1);

  typedef logic [MAX_STATES-1:0][MET_W-1:0] metric_vector_t;

  // settings and tokens
  logic                                     last_out;
  logic         [           2:0]            nu_q;
  logic                                     dec_q;
  logic                                     uniform_q;
  logic                                     first_q;
  logic                                     last_q;
  logic                                     term_q;
  logic         [   SCALE_W-1:0]            scale_q;
  logic         [    MAX_NU-1:0][LLR_W-1:0] tail_ls_q;
  logic         [    MAX_NU-1:0][LLR_W-1:0] tail_lp_q;
  logic         [MAX_STATES-1:0]            state_mask_q;
  branch_code_t [MAX_STATES-1:0][      1:0] branch_code_q;
  branch_code_t [MAX_STATES-1:0][      1:0] fwd_code_q;
  logic         [  WINDOW_W-1:0]            last_window_q;
  logic                                     fwd_valid;
  fwd_token_t                               fwd_token;
  logic                                     bwd_valid;
  bwd_token_t                               bwd_token;
  logic                                     db_q;
  pair_code_t   [MAX_STATES-1:0][      3:0] fwd_pair_q;
  pair_code_t   [MAX_STATES-1:0][      3:0] bwd_pair_q;
  couple_code_t [MAX_STATES-1:0][      3:0] couple_code_q;
  logic         [           1:0][2:0][A_W-1:0] tail_couple_gamma_q;

  hk_map_ctrl #(
      .LLR_W(LLR_W),
      .RADIX(RADIX)
  ) u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .hi_start     (eng.hi_start),
      .en           (eng.en),
      .flush        (eng.flush),
      .last_out     (last_out),
      .hi_done      (eng.hi_done),
      .cfg_nu       (eng.cfg_nu),
      .cfg_fb       (eng.cfg_fb),
      .cfg_ff       (eng.cfg_ff),
      .cfg_seg_len  (eng.cfg_seg_len),
      .cfg_win      (eng.cfg_win),
      .cfg_dec      (eng.cfg_dec),
      .cfg_uniform  (eng.cfg_uniform),
      .cfg_first    (eng.cfg_first),
      .cfg_last     (eng.cfg_last),
      .cfg_term     (eng.cfg_term),
      .cfg_ext_scale(eng.cfg_ext_scale),
      .cfg_tail_ls  (eng.cfg_tail_ls),
      .cfg_tail_lp  (eng.cfg_tail_lp),
      .cfg_db       (eng.cfg_db),
      .cfg_fb2      (eng.cfg_fb2),
      .cfg_fy       (eng.cfg_fy),
      .cfg_fw       (eng.cfg_fw),
      .nu_q         (nu_q),
      .dec_q        (dec_q),
      .uniform_q    (uniform_q),
      .first_q      (first_q),
      .last_q       (last_q),
      .term_q       (term_q),
      .scale_q      (scale_q),
      .tail_ls_q    (tail_ls_q),
      .tail_lp_q    (tail_lp_q),
      .state_mask_q (state_mask_q),
      .branch_code_q(branch_code_q),
      .fwd_code_q   (fwd_code_q),
      .last_window_q(last_window_q),
      .db_q         (db_q),
      .fwd_pair_q   (fwd_pair_q),
      .bwd_pair_q   (bwd_pair_q),
      .couple_code_q(couple_code_q),
      .tail_couple_gamma_q(tail_couple_gamma_q),
      .fwd_valid    (fwd_valid),
      .fwd_token    (fwd_token),
      .bwd_valid    (bwd_valid),
      .bwd_token    (bwd_token)
  );

  // forward stage 1, step inputs
  logic                              f1_valid_q;
  fwd_token_t                        f1_token_q;
  logic       [STEPS-1:0][LLR_W-1:0] f1_ls_q;
  logic       [STEPS-1:0][EXT_W-1:0] f1_la_q;
  logic       [STEPS-1:0][LLR_W-1:0] f1_lp_q;

  // forward stage 2, clipped Ls + La
  logic                              f2_valid_q;
  fwd_token_t                        f2_token_q;
  logic       [STEPS-1:0][EXT_W-1:0] f2_apriori_q;
  logic       [STEPS-1:0][LLR_W-1:0] f2_lp_q;

  // forward stages 3 and 4, recursion and alpha_out capture
  logic                              f3_valid_q;
  fwd_token_t                        f3_token_q;
  logic                              f4_valid_q;
  logic                              f4_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n || eng.flush) begin
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
      f3_valid_q <= 1'b0;
      f4_valid_q <= 1'b0;
    end else if (eng.en) begin
      f1_valid_q <= fwd_valid;
      f2_valid_q <= f1_valid_q;
      f3_valid_q <= f2_valid_q;
      f4_valid_q <= f3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (eng.en) begin
      f1_token_q <= fwd_token;
      f1_ls_q <= eng.step_ls;
      f1_la_q <= eng.step_la;
      f1_lp_q <= eng.step_lp;

      f2_token_q <= f1_token_q;
      f2_lp_q <= f1_lp_q;

      f3_token_q <= f2_token_q;
      f4_last_q <= f3_token_q.last;
    end
  end

  for (genvar lane = 0; lane < STEPS; lane++) begin : g_apriori
    logic signed [EXT_W:0] f1_sum;

    assign f1_sum = (EXT_W + 1)'($signed(f1_ls_q[lane])) + (EXT_W + 1)'($signed(f1_la_q[lane]));

    always_ff @(posedge clk) begin
      if (eng.en) begin
        if (f1_sum > APRIORI_MAX) begin
          f2_apriori_q[lane] <= EXT_W'(APRIORI_MAX);
        end else if (f1_sum < -APRIORI_MAX) begin
          f2_apriori_q[lane] <= EXT_W'(-APRIORI_MAX);
        end else begin
          f2_apriori_q[lane] <= EXT_W'(f1_sum);
        end
      end
    end
  end

  // couple terms -A(u) of a double-binary step, for u = 10, 01 and 11
  logic [2:0][A_W-1:0] f2_couple_gamma_q;
  logic [STEPS*LANE_W-1:0] f2_step_word;
  logic [INPUT_BUFFER_W-1:0] f2_buffer_word;

  assign f2_step_word = {f2_apriori_q, f2_lp_q};

  if (RADIX == 4) begin : g_couple_in
    logic [EXT_W-1:0] f1_la_third_q;
    logic signed [A_W-1:0] ls_a;
    logic signed [A_W-1:0] ls_b;

    always_ff @(posedge clk) begin
      if (eng.en) begin
        f1_la_third_q <= eng.step_la_third;
      end
    end

    assign ls_a = A_W'($signed(f1_ls_q[0]));
    assign ls_b = A_W'($signed(f1_ls_q[1]));

    // A(u) is at most 2^(LLR_W + 1) - 3 in magnitude, so it takes no clip
    always_ff @(posedge clk) begin
      if (eng.en) begin
        f2_couple_gamma_q[0] <= -(ls_a + A_W'($signed(f1_la_q[0])));
        f2_couple_gamma_q[1] <= -(ls_b + A_W'($signed(f1_la_q[1])));
        f2_couple_gamma_q[2] <= -(ls_a + ls_b + A_W'($signed(f1_la_third_q)));
      end
    end

    assign f2_buffer_word = db_q ? INPUT_BUFFER_W'({f2_couple_gamma_q, f2_lp_q}) :
        INPUT_BUFFER_W'(f2_step_word);
  end else begin : g_couple_in
    logic unused_la_third;
    assign unused_la_third = ^eng.step_la_third;

    assign f2_couple_gamma_q = '0;
    assign f2_buffer_word = f2_step_word;
  end

  // forward branch metrics and recursion
  metric_vector_t                                    fwd_metric_q;
  logic           [MAX_STATES-1:0]                   fwd_reach_q;
  metric_vector_t                                    fwd_metric_used;
  logic           [MAX_STATES-1:0]                   fwd_reach_used;
  metric_vector_t                                    fwd_start;
  logic           [MAX_STATES-1:0]                   fwd_start_reach;
  logic                                              fwd_load;
  logic           [MAX_STATES-1:0][1:0][GAMMA_W-1:0] unused_fwd_step_gamma_q;

  // at RADIX = 4 the recursions register the start of a run, so they take it a tick ahead
  if (RADIX == 4) begin : g_fwd_load
    logic unused_f3_first;
    assign unused_f3_first = f3_token_q.first;

    assign fwd_load = f2_token_q.first;
  end else begin : g_fwd_load
    assign fwd_load = f3_token_q.first;
  end

  hk_map_recursion #(
      .BACKWARD(1'b0),
      .RADIX   (RADIX),
      .LLR_W   (LLR_W),
      .EXT_W   (EXT_W),
      .MET_W   (MET_W)
  ) u_fwd (
      .clk         (clk),
      .advance     (eng.en),
      .step        (eng.en && f3_valid_q),
      .load        (fwd_load),
      .start_take  (1'b1),
      .start_metric(fwd_start),
      .start_reach (fwd_start_reach),
      .nu          (nu_q),
      .apriori_sum (f2_apriori_q),
      .parity      (f2_lp_q),
      .code        (fwd_code_q),
      .db          (db_q),
      .couple_gamma(f2_couple_gamma_q),
      .pair        (fwd_pair_q),
      .allow       ('1),
      .metric_q    (fwd_metric_q),
      .reach_q     (fwd_reach_q),
      .metric_used (fwd_metric_used),
      .reach_used  (fwd_reach_used),
      .step_gamma_q(unused_fwd_step_gamma_q)
  );

  // reachability of alpha is rebuilt from the step index where the LLR unit needs it
  logic unused_fwd_reach;
  assign unused_fwd_reach = ^{fwd_reach_q, fwd_reach_used, unused_fwd_step_gamma_q};

  // step input window buffer, Ls + La and Lp of every lane for the backward unit
  logic                      input_buffer_read;
  logic [   WORD_ADDR_W-1:0] input_buffer_addr;
  logic [INPUT_BUFFER_W-1:0] input_buffer_rdata;

  hk_ram_1r1w #(
      .DEPTH(WORD_DEPTH),
      .WIDTH(INPUT_BUFFER_W)
  ) u_input_buffer (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (rst_n && input_buffer_read),
      .raddr(input_buffer_addr),
      .rdata(input_buffer_rdata),
      .we   (rst_n && eng.en && f2_valid_q),
      .waddr({f2_token_q.bank, f2_token_q.offset[WORD_OFFSET_W-1:0]}),
      .wdata(f2_buffer_word)
  );

  // alpha window buffer
  logic                   alpha_read;
  logic [WORD_ADDR_W-1:0] alpha_read_addr;
  logic [   VECTOR_W-1:0] alpha_rdata;

  hk_ram_1r1w #(
      .DEPTH(WORD_DEPTH),
      .WIDTH(VECTOR_W)
  ) u_alpha_buffer (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (rst_n && alpha_read),
      .raddr(alpha_read_addr),
      .rdata(alpha_rdata),
      .we   (rst_n && eng.en && f3_valid_q),
      .waddr({f3_token_q.bank, f3_token_q.offset[WORD_OFFSET_W-1:0]}),
      .wdata(fwd_metric_used)
  );

  // backward stage 0, input buffer and seed store reads
  assign input_buffer_read = eng.en && bwd_valid && !bwd_token.tail;
  assign input_buffer_addr = {bwd_token.bank, bwd_token.offset[WORD_OFFSET_W-1:0]};

  // backward stage 1, branch metrics and alpha read
  logic                                   b1_valid_q;
  bwd_token_t                             b1_token_q;
  logic       [STEPS-1:0][     EXT_W-1:0] b1_apriori;
  logic       [STEPS-1:0][     LLR_W-1:0] b1_lp;
  logic       [STEPS-1:0][     LLR_W-1:0] b1_step_lp;
  logic       [      2:0][       A_W-1:0] b1_couple_gamma;
  logic       [STEPS-1:0][MAX_STATES-1:0] b1_alpha_reach;

  for (genvar lane = 0; lane < STEPS; lane++) begin : g_b1_lane
    logic [1:0] tail_index;
    logic [K_W-1:0] step;
    logic [MAX_NU-1:0] known_mask;

    assign tail_index = b1_token_q.tail_index + 2'(lane);
    assign step = b1_token_q.step + K_W'(lane);

    always_comb begin
      if (b1_token_q.tail) begin
        b1_apriori[lane] = EXT_W'($signed(tail_ls_q[tail_index]));
        b1_step_lp[lane] = tail_lp_q[tail_index];
      end else begin
        b1_apriori[lane] = input_buffer_rdata[STEPS*LLR_W+lane*EXT_W+:EXT_W];
        b1_step_lp[lane] = input_buffer_rdata[lane*LLR_W+:LLR_W];
      end
    end

    // engine 0 starts in state 0, so in its first nu steps only states whose low nu - x bits
    // are zero are reachable
    always_comb begin
      known_mask = '0;
      if (first_q && step < K_W'(nu_q)) begin
        known_mask = MAX_NU'((1 << (nu_q - 3'(step))) - 1);
      end
    end

    for (genvar s = 0; s < MAX_STATES; s++) begin : g_alpha_reach
      assign b1_alpha_reach[lane][s] = state_mask_q[s] && (MAX_NU'(s) & known_mask) == '0;
    end
  end

  // a tail couple reads y and w from Lt[4i + 2] and Lt[4i + 3]
  if (RADIX == 4) begin : g_couple_b1
    logic [1:0] tail_index;

    assign tail_index = b1_token_q.tail_index + 2'd1;

    always_comb begin
      b1_lp = b1_step_lp;
      if (db_q && b1_token_q.tail) begin
        b1_lp[0] = tail_ls_q[tail_index];
        b1_lp[1] = tail_lp_q[tail_index];
      end
    end

    for (genvar u = 0; u < 3; u++) begin : g_gamma
      assign b1_couple_gamma[u] = b1_token_q.tail ?
          tail_couple_gamma_q[b1_token_q.tail_index[1]][u] :
          input_buffer_rdata[2*LLR_W+u*A_W+:A_W];
    end
  end else begin : g_couple_b1
    logic unused_tail_couple;
    assign unused_tail_couple = ^tail_couple_gamma_q;

    assign b1_lp = b1_step_lp;
    assign b1_couple_gamma = '0;
  end

  assign alpha_read = eng.en && b1_valid_q && !b1_token_q.tail;
  assign alpha_read_addr = {b1_token_q.bank, b1_token_q.offset[WORD_OFFSET_W-1:0]};

  // backward stage 2, recursion and LLR capture
  logic                                b2_valid_q;
  logic [     K_W-1:0]                 b2_step_q;
  logic [WINDOW_W-1:0]                 b2_window_q;
  logic                                b2_first_q;
  logic                                b2_last_q;
  logic                                b2_tail_q;
  logic                                b2_single_q;
  logic                                b2_final_q;
  logic [   STEPS-1:0][     EXT_W-1:0] b2_apriori_q;
  logic [   STEPS-1:0][     LLR_W-1:0] b2_lp_q;
  logic [   STEPS-1:0][MAX_STATES-1:0] b2_alpha_reach_q;
  logic [         2:0][       A_W-1:0] b2_couple_gamma_q;

  // backward stage 3, window start capture
  logic                                b3_valid_q;
  logic                                b3_last_q;
  logic                                b3_tail_q;
  logic                                b3_single_q;
  logic [WINDOW_W-1:0]                 b3_window_q;

  always_ff @(posedge clk) begin
    if (!rst_n || eng.flush) begin
      b1_valid_q <= 1'b0;
      b2_valid_q <= 1'b0;
      b3_valid_q <= 1'b0;
    end else if (eng.en) begin
      b1_valid_q <= bwd_valid;
      b2_valid_q <= b1_valid_q;
      b3_valid_q <= b2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (eng.en) begin
      b1_token_q <= bwd_token;
      b2_step_q <= b1_token_q.step;
      b2_window_q <= b1_token_q.window;
      b2_first_q <= b1_token_q.first;
      b2_last_q <= b1_token_q.last;
      b2_tail_q <= b1_token_q.tail;
      b2_single_q <= b1_token_q.single;
      b2_final_q <= b1_token_q.final_step;
      b2_apriori_q <= b1_apriori;
      b2_lp_q <= b1_lp;
      b2_alpha_reach_q <= b1_alpha_reach;
      b2_couple_gamma_q <= b1_couple_gamma;
      b3_last_q <= b2_last_q;
      b3_tail_q <= b2_tail_q;
      b3_single_q <= b2_single_q;
      b3_window_q <= b2_window_q;
    end
  end

  metric_vector_t                                    seed;
  logic           [MAX_STATES-1:0]                   seed_reach;
  metric_vector_t                                    bwd_metric_q;
  logic           [MAX_STATES-1:0]                   bwd_reach_q;
  metric_vector_t                                    bwd_metric_used;
  logic           [MAX_STATES-1:0]                   bwd_reach_used;
  logic           [MAX_STATES-1:0][1:0][GAMMA_W-1:0] bwd_step_gamma_q;
  logic                                              bwd_step;
  metric_vector_t                                    bwd_capture_metric;
  logic                                              bwd_load;
  logic                                              bwd_start_take;
  logic           [RADIX-1:0]                        bwd_allow;

  assign bwd_start_take = eng.en && b1_valid_q && b1_token_q.first;

  hk_map_recursion #(
      .BACKWARD(1'b1),
      .RADIX   (RADIX),
      .LLR_W   (LLR_W),
      .EXT_W   (EXT_W),
      .MET_W   (MET_W)
  ) u_bwd (
      .clk         (clk),
      .advance     (eng.en),
      .step        (bwd_step),
      .load        (bwd_load),
      .start_take  (bwd_start_take),
      .start_metric(seed),
      .start_reach (seed_reach),
      .nu          (nu_q),
      .apriori_sum (b1_apriori),
      .parity      (b1_lp),
      .code        (branch_code_q),
      .db          (db_q),
      .couple_gamma(b1_couple_gamma),
      .pair        (bwd_pair_q),
      .allow       (bwd_allow),
      .metric_q    (bwd_metric_q),
      .reach_q     (bwd_reach_q),
      .metric_used (bwd_metric_used),
      .reach_used  (bwd_reach_used),
      .step_gamma_q(bwd_step_gamma_q)
  );

  if (RADIX == 4) begin : g_bwd_load
    logic unused_b2_first;
    assign unused_b2_first = b2_first_q;

    assign bwd_load = b1_token_q.first;
    assign bwd_allow = (db_q && b1_token_q.tail) ? 4'b0001 : 4'b1111;
  end else begin : g_bwd_load
    assign bwd_load  = b2_first_q;
    assign bwd_allow = '1;
  end

  if (RADIX == 4) begin : g_single
    metric_vector_t                  single_metric_q;
    logic           [MAX_STATES-1:0] single_reach_q;
    metric_vector_t                  unused_single_used;
    logic           [MAX_STATES-1:0] unused_single_reach_used;

    assign bwd_step = eng.en && b2_valid_q && !b2_single_q;

    // an odd tail ends with step 0 alone, taken from the pair result outside the loop
    hk_map_acs #(
        .BACKWARD(1'b1),
        .MET_W   (MET_W),
        .GAMMA_W (GAMMA_W)
    ) u_single_acs (
        .clk         (clk),
        .step        (eng.en && b2_valid_q && b2_single_q),
        .load        (1'b1),
        .nu          (nu_q),
        .start_metric(bwd_metric_q),
        .start_reach (bwd_reach_q),
        .gamma       (bwd_step_gamma_q),
        .metric_q    (single_metric_q),
        .reach_q     (single_reach_q),
        .metric_used (unused_single_used),
        .reach_used  (unused_single_reach_used)
    );

    // every state is reachable after nu tail steps
    logic unused_single;
    assign unused_single = ^{single_reach_q, unused_single_used, unused_single_reach_used};

    assign bwd_capture_metric = b3_single_q ? single_metric_q : bwd_metric_q;
  end else begin : g_single
    assign bwd_step = eng.en && b2_valid_q;

    logic unused_single;
    assign unused_single = ^{b3_single_q, bwd_step_gamma_q};

    assign bwd_capture_metric = bwd_metric_q;
  end

  // beta is fully reachable outside the tail, which produces no output
  logic unused_bwd_reach;
  assign unused_bwd_reach = ^{bwd_reach_q, bwd_reach_used};

  // seeds, boundary metrics and the next-iteration store
  hk_map_seed #(
      .MET_W(MET_W),
      .L_MAX(L_MAX),
      .RADIX(RADIX)
  ) u_seed (
      .clk               (clk),
      .rst_n             (rst_n),
      .dec               (dec_q),
      .uniform           (uniform_q),
      .first             (first_q),
      .last              (last_q),
      .term              (term_q),
      .xchg              (eng.xchg),
      .xchg_dec          (eng.cfg_dec),
      .xchg_slot         (last_window_q),
      .alpha_in          (eng.alpha_in),
      .beta_in           (eng.beta_in),
      .fwd_start         (fwd_start),
      .fwd_start_reach   (fwd_start_reach),
      .seed_read         (eng.en && bwd_valid && bwd_token.first && !bwd_token.tail),
      .seed_read_slot    (bwd_token.window),
      .seed_load         (bwd_start_take),
      .seed_tail         (b1_token_q.tail),
      .seed_last_window  (b1_token_q.last_window),
      .seed              (seed),
      .seed_reach        (seed_reach),
      .bwd_capture       (eng.en && b3_valid_q && b3_last_q),
      .bwd_capture_tail  (b3_tail_q),
      .bwd_capture_window(b3_window_q),
      .bwd_metric        (bwd_capture_metric),
      .fwd_capture       (eng.en && f4_valid_q && f4_last_q),
      .fwd_metric        (fwd_metric_q),
      .alpha_out_q       (eng.alpha_out),
      .beta_out_q        (eng.beta_out)
  );

  // LLR, extrinsic and hard decision
  logic out_valid_q;
  logic out_final_q;

  hk_map_llr #(
      .LLR_W(LLR_W),
      .EXT_W(EXT_W),
      .MET_W(MET_W),
      .RADIX(RADIX)
  ) u_llr (
      .clk           (clk),
      .rst_n         (rst_n),
      .en            (eng.en),
      .clear         (eng.flush),
      .nu            (nu_q),
      .code          (branch_code_q),
      .fwd_code      (fwd_code_q),
      .scale         (scale_q),
      .db            (db_q),
      .couple_code   (couple_code_q),
      .in_valid      (b2_valid_q && !b2_tail_q),
      .in_step       (b2_step_q),
      .in_final      (b2_final_q),
      .in_alpha      (alpha_rdata),
      .in_alpha_reach(b2_alpha_reach_q),
      .in_beta       (bwd_metric_used),
      .in_apriori_sum(b2_apriori_q),
      .in_parity     (b2_lp_q),
      .in_couple_gamma(b2_couple_gamma_q),
      .out_valid_q   (out_valid_q),
      .out_step_q    (eng.out_step),
      .out_final_q   (out_final_q),
      .out_le_q      (eng.out_le),
      .out_hd_q      (eng.out_hd),
      .out_le_third_q(eng.out_le_third)
  );

  // the schedule counts the steps, and the checker holds step_valid to it
  logic unused_step_valid;
  assign unused_step_valid = eng.step_valid;

  // outputs move only in enabled cycles
  assign eng.out_valid = eng.en && out_valid_q;
  assign last_out = out_valid_q && out_final_q;

endmodule
