module hk_demap_llr
  import hk_pkg::*;
  import hk_demap_pkg::*;
#(
    parameter int LLR_W = 6,
    parameter int QUEUE_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // job constants
    input logic        [        2:0]               qm,
    input logic        [   MAGS-1:0][   MAG_W-1:0] mag,
    input logic        [   MAGS-1:0][ENERGY_W-1:0] energy,
    input label_ctrl_t [ POINTS-1:0]               label_ctrl,
    input logic        [   MU_W-1:0]               mu,
    input logic        [SHIFT_W-1:0]               shift,

    // symbols
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic signed [SAMPLE_W-1:0] in_i,
    input  logic signed [SAMPLE_W-1:0] in_q,
    input  logic                       in_last,

    // LLRs of one symbol per beat
    output logic                        out_valid,
    input  logic                        out_ready,
    output logic [LANES-1:0][LLR_W-1:0] out_llr,
    output logic                        out_last
);

  localparam int HALF_W = MAG_W / 2;
  localparam int PART_W = SAMPLE_W + HALF_W;
  localparam int CHUNK_W = 6;
  localparam int CHUNKS = (MU_W + CHUNK_W - 1) / CHUNK_W;
  localparam int PP_W = DELTA_W + CHUNK_W;
  localparam int SUM_W = DELTA_W + 2 * CHUNK_W;
  localparam int FULL_W = DELTA_W + MU_W;
  localparam int SCALED_W = FULL_W - NORM_SHIFT;
  localparam int LLR_MAX = (1 << (LLR_W - 1)) - 1;
  localparam int STAGES = 14;
  localparam int ENTRY_W = LANES * LLR_W + 1;
  localparam int OCC_W = $clog2(QUEUE_DEPTH + 1);

  // stage valid and last flags
  logic        [  STAGES-1:0]            valid_q;
  logic        [  STAGES-1:0]            last_q;

  // input
  logic signed [SAMPLE_W-1:0]            sample_i_q;
  logic signed [SAMPLE_W-1:0]            sample_q_q;

  // coordinate products
  logic signed [  PART_W-1:0]            part_i_low_q   [    MAGS];
  logic signed [  PART_W-1:0]            part_i_high_q  [    MAGS];
  logic signed [  PART_W-1:0]            part_q_low_q   [    MAGS];
  logic signed [  PART_W-1:0]            part_q_high_q  [    MAGS];
  logic signed [  PROD_W-1:0]            prod_i_q       [    MAGS];
  logic signed [  PROD_W-1:0]            prod_q_q       [    MAGS];

  // metrics by label
  logic signed [   DOT_W-1:0]            dot_q          [  POINTS];
  logic signed [METRIC_W-1:0]            metric_q       [  POINTS];

  // minima
  logic signed [METRIC_W-1:0]            pair_even_q    [POINTS/2];
  logic signed [METRIC_W-1:0]            pair_wide_q    [POINTS/2];
  logic signed [METRIC_W-1:0]            quarter_high_q [       4];
  logic signed [METRIC_W-1:0]            quarter_low_q  [       4];
  logic signed [METRIC_W-1:0]            min_one_q      [   LANES];
  logic signed [METRIC_W-1:0]            min_zero_q     [   LANES];

  // scaling per lane
  logic        [ DELTA_W-1:0]            delta_q        [   LANES];
  logic        [   LANES-1:0]            negative_q;
  logic        [   LANES-1:0]            negative_pipe_q[       4];
  logic        [    PP_W-1:0]            pp_q           [   LANES] [CHUNKS];
  logic        [   SUM_W-1:0]            sum_low_q      [   LANES];
  logic        [    PP_W-1:0]            pp_high_q      [   LANES];
  logic        [  FULL_W-1:0]            product_q      [   LANES];
  logic        [   LLR_W-1:0]            low_q          [   LANES];
  logic        [   LANES-1:0]            high_q;
  logic        [   LANES-1:0][LLR_W-1:0] llr_q;

  // credit and queue
  logic        [   OCC_W-1:0]            occupancy_q;
  logic                                  accept;
  logic                                  pop;
  logic        [ ENTRY_W-1:0]            entry_out;

  function automatic logic signed [METRIC_W-1:0] smaller(input logic signed [METRIC_W-1:0] a,
                                                         input logic signed [METRIC_W-1:0] b);
    return (b < a) ? b : a;
  endfunction

  // a symbol is taken only while the queue can absorb everything in flight
  assign in_ready = rst_n && occupancy_q != OCC_W'(QUEUE_DEPTH);
  assign accept = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + OCC_W'(accept) - OCC_W'(pop);
    end
  end

  // valid and last along the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], accept};
    end
  end

  always_ff @(posedge clk) begin
    last_q <= {last_q[STAGES-2:0], in_last};
    negative_pipe_q[0] <= negative_q;
    for (int s = 1; s < 4; s++) begin
      negative_pipe_q[s] <= negative_pipe_q[s-1];
    end
  end

  // stage 0: input
  always_ff @(posedge clk) begin
    sample_i_q <= in_i;
    sample_q_q <= in_q;
  end

  // stages 1 and 2: sample times magnitude, in two halves of the magnitude
  always_ff @(posedge clk) begin
    for (int k = 0; k < MAGS; k++) begin
      part_i_low_q[k] <= sample_i_q * $signed({1'b0, mag[k][HALF_W-1:0]});
      part_i_high_q[k] <= sample_i_q * $signed({1'b0, mag[k][MAG_W-1:HALF_W]});
      part_q_low_q[k] <= sample_q_q * $signed({1'b0, mag[k][HALF_W-1:0]});
      part_q_high_q[k] <= sample_q_q * $signed({1'b0, mag[k][MAG_W-1:HALF_W]});
      prod_i_q[k] <= PROD_W'(part_i_low_q[k]) + (PROD_W'(part_i_high_q[k]) <<< HALF_W);
      prod_q_q[k] <= PROD_W'(part_q_low_q[k]) + (PROD_W'(part_q_high_q[k]) <<< HALF_W);
    end
  end

  // stages 3 and 4: metric m = X^2 + Y^2 - 2 (I X + Q Y) of every label
  always_ff @(posedge clk) begin
    for (int label = 0; label < POINTS; label++) begin
      logic signed [DOT_W-1:0] a;
      logic signed [DOT_W-1:0] b;
      logic signed [METRIC_W-1:0] twice;
      logic signed [METRIC_W-1:0] base;
      label_ctrl_t ctrl;
      ctrl = label_ctrl[label];

      a = ctrl.x_zero ? '0 : DOT_W'(prod_i_q[ctrl.x_mag]);
      b = ctrl.y_zero ? '0 : DOT_W'(prod_q_q[ctrl.y_mag]);
      dot_q[label] <= ctrl.dot_sub ? a - b : a + b;

      twice = METRIC_W'(dot_q[label]) <<< 1;
      base  = $signed(METRIC_W'(energy[ctrl.energy]));
      if (!ctrl.used) begin
        metric_q[label] <= METRIC_MAX;
      end else if (ctrl.dot_neg) begin
        metric_q[label] <= base + twice;
      end else begin
        metric_q[label] <= base - twice;
      end
    end
  end

  // stages 5 to 7: minima per label bit; pairs are split by bits 0 and 3,
  // quarters by bits 3:2 and 1:0
  always_ff @(posedge clk) begin
    for (int i = 0; i < POINTS / 2; i++) begin
      pair_even_q[i] <= smaller(metric_q[2*i], metric_q[2*i+1]);
      pair_wide_q[i] <= smaller(metric_q[i], metric_q[i+POINTS/2]);
    end

    for (int k = 0; k < 4; k++) begin
      quarter_high_q[k] <= smaller(pair_even_q[2*k], pair_even_q[2*k+1]);
      quarter_low_q[k]  <= smaller(pair_wide_q[k], pair_wide_q[k+4]);
    end

    min_one_q[3]  <= smaller(quarter_high_q[2], quarter_high_q[3]);
    min_zero_q[3] <= smaller(quarter_high_q[0], quarter_high_q[1]);
    min_one_q[2]  <= smaller(quarter_high_q[1], quarter_high_q[3]);
    min_zero_q[2] <= smaller(quarter_high_q[0], quarter_high_q[2]);
    min_one_q[1]  <= smaller(quarter_low_q[2], quarter_low_q[3]);
    min_zero_q[1] <= smaller(quarter_low_q[0], quarter_low_q[1]);
    min_one_q[0]  <= smaller(quarter_low_q[1], quarter_low_q[3]);
    min_zero_q[0] <= smaller(quarter_low_q[0], quarter_low_q[2]);
  end

  // stage 8: delta per lane, lane 0 carrying the most significant label bit
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [1:0] bit_index;
      logic signed [METRIC_W:0] one_minus_zero;
      logic [DELTA_W-1:0] zero_minus_one;
      bit_index = 2'(qm - 3'd1 - 3'(lane));
      one_minus_zero = (METRIC_W + 1)'(min_one_q[bit_index]) - (METRIC_W + 1)'(min_zero_q[bit_index]);
      zero_minus_one = DELTA_W'(min_zero_q[bit_index]) - DELTA_W'(min_one_q[bit_index]);
      if (3'(lane) >= qm) begin
        delta_q[lane] <= '0;
        negative_q[lane] <= 1'b0;
      end else if (one_minus_zero < 0) begin
        delta_q[lane] <= zero_minus_one;
        negative_q[lane] <= 1'b1;
      end else begin
        delta_q[lane] <= DELTA_W'(one_minus_zero);
        negative_q[lane] <= 1'b0;
      end
    end
  end

  // stages 9 to 11: delta times mu, in chunks of mu
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int c = 0; c < CHUNKS; c++) begin
        logic [CHUNK_W-1:0] chunk;
        chunk = CHUNK_W'(mu >> (c * CHUNK_W));
        pp_q[lane][c] <= PP_W'(delta_q[lane]) * PP_W'(chunk);
      end
      sum_low_q[lane] <= SUM_W'(pp_q[lane][0]) + (SUM_W'(pp_q[lane][1]) << CHUNK_W);
      pp_high_q[lane] <= pp_q[lane][2];
      product_q[lane] <= FULL_W'(sum_low_q[lane]) + (FULL_W'(pp_high_q[lane]) << (2 * CHUNK_W));
    end
  end

  // stage 12: shift by sigma - 1, keeping the bits below LLR_W and whether any is above
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [SCALED_W-1:0] scaled;
      scaled = SCALED_W'(product_q[lane] >> NORM_SHIFT) >> shift;
      low_q[lane]  <= scaled[LLR_W-1:0];
      high_q[lane] <= scaled[SCALED_W-1:LLR_W] != '0;
    end
  end

  // stage 13: round half away from zero and saturate symmetrically
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [LLR_W-1:0] magnitude;
      if (high_q[lane] || low_q[lane] == '1) begin
        magnitude = LLR_W'(LLR_MAX);
      end else begin
        magnitude = (low_q[lane] + 1'b1) >> 1;
      end
      llr_q[lane] <= negative_pipe_q[3][lane] ? -magnitude : magnitude;
    end
  end

  // output queue
  hk_demap_queue #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .push(valid_q[STAGES-1]),
      .push_data({last_q[STAGES-1], llr_q}),
      .out_valid(out_valid),
      .pop(pop),
      .out_data(entry_out)
  );

  assign out_llr  = entry_out[LANES*LLR_W-1:0];
  assign out_last = entry_out[ENTRY_W-1];

endmodule
