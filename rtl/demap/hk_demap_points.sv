module hk_demap_points
  import hk_pkg::*;
  import hk_demap_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   start,
    input  mod_e                                   modulation,
    input  logic        [ AMP_W-1:0]               amp,
    input  logic        [       7:0]               ring_ratio,
    input  logic        [POINTS-1:0][         3:0] labels,
    output logic                                   done,
    output logic        [  MAGS-1:0][   MAG_W-1:0] mag,
    output logic        [  MAGS-1:0][ENERGY_W-1:0] energy,
    output label_ctrl_t [POINTS-1:0]               label_ctrl
);

  localparam int STEPS = 9;
  localparam int STEP_W = $clog2(STEPS + 1);
  localparam int FACTOR_W = 14;
  localparam int HALF_W = FACTOR_W / 2;
  localparam int PART_W = MAG_W + HALF_W;
  localparam int PRODUCT_W = MAG_W + FACTOR_W;

  // products in issue order; a result is written three cycles after its issue,
  // so no step may read a result made fewer than three steps before it
  localparam logic [STEP_W-1:0] STEP_INNER = STEP_W'(0);
  localparam logic [STEP_W-1:0] STEP_DIAGONAL = STEP_W'(1);
  localparam logic [STEP_W-1:0] STEP_SHALLOW = STEP_W'(2);
  localparam logic [STEP_W-1:0] STEP_STEEP = STEP_W'(3);
  localparam logic [STEP_W-1:0] STEP_INNER_DIAGONAL = STEP_W'(4);
  localparam logic [STEP_W-1:0] STEP_SQUARES = STEP_W'(5);

  logic        [   STEP_W-1:0]               step_q;
  logic                                      issue;
  logic        [MAG_SEL_W-1:0]               square_index;
  logic        [MAG_SEL_W-1:0]               product_square;
  logic        [    MAG_W-1:0]               operand_a;
  logic        [ FACTOR_W-1:0]               operand_b;
  logic                                      part_valid_q;
  logic        [   STEP_W-1:0]               part_step_q;
  logic        [   PART_W-1:0]               part_low_q;
  logic        [   PART_W-1:0]               part_high_q;
  logic                                      product_valid_q;
  logic        [   STEP_W-1:0]               product_step_q;
  logic        [PRODUCT_W-1:0]               product_q;
  logic        [    MAG_W-1:0]               rounded14;
  logic        [    MAG_W-1:0]               rounded8;
  logic        [    MAG_W-1:0]               inner_radius_q;
  logic        [     MAGS-1:0][   MAG_W-1:0] mag_q;
  logic        [     MAGS-1:0][ENERGY_W-1:0] square_q;
  logic        [     MAGS-1:0][ENERGY_W-1:0] energy_q;
  logic                                      squares_done_q;
  logic                                      done_q;
  label_ctrl_t [   POINTS-1:0]               label_ctrl_q;

  // operand select
  assign issue = step_q < STEP_W'(STEPS);
  assign square_index = MAG_SEL_W'(step_q - STEP_SQUARES);
  assign product_square = MAG_SEL_W'(product_step_q - STEP_SQUARES);

  always_comb begin
    operand_a = amp;
    operand_b = FACTOR_W'(C45);
    case (step_q)
      STEP_INNER: operand_b = FACTOR_W'(ring_ratio);
      STEP_SHALLOW: operand_b = FACTOR_W'(C15);
      STEP_STEEP: operand_b = FACTOR_W'(C75);
      STEP_INNER_DIAGONAL: operand_a = inner_radius_q;
      default: begin
        if (step_q >= STEP_SQUARES) begin
          operand_a = mag_q[square_index];
          operand_b = FACTOR_W'(mag_q[square_index]);
        end
      end
    endcase
  end

  // shared multiplier, split in two halves of the second operand
  always_ff @(posedge clk) begin
    part_low_q <= operand_a * operand_b[HALF_W-1:0];
    part_high_q <= operand_a * operand_b[FACTOR_W-1:HALF_W];
    part_step_q <= step_q;
    product_q <= PRODUCT_W'(part_low_q) + (PRODUCT_W'(part_high_q) << HALF_W);
    product_step_q <= part_step_q;
  end

  // rounding of the products that give coordinates and the inner radius
  assign rounded14 = MAG_W'((product_q + PRODUCT_W'(1 << 13)) >> 14);
  assign rounded8  = MAG_W'((product_q + PRODUCT_W'(1 << 7)) >> 8);

  always_ff @(posedge clk) begin
    if (product_valid_q) begin
      case (product_step_q)
        STEP_INNER: inner_radius_q <= rounded8;
        STEP_DIAGONAL: mag_q[MAG_DIAGONAL] <= rounded14;
        STEP_SHALLOW: mag_q[MAG_SHALLOW] <= (modulation == MOD_8PSK) ? amp : rounded14;
        STEP_STEEP: mag_q[MAG_STEEP] <= rounded14;
        STEP_INNER_DIAGONAL: mag_q[MAG_INNER] <= rounded14;
        default: square_q[product_square] <= ENERGY_W'(product_q);
      endcase
    end
  end

  // energies by kind
  always_ff @(posedge clk) begin
    energy_q[ENERGY_DIAGONAL] <= square_q[MAG_DIAGONAL] << 1;
    energy_q[ENERGY_AXIS] <= square_q[MAG_SHALLOW];
    energy_q[ENERGY_SKEW] <= square_q[MAG_SHALLOW] + square_q[MAG_STEEP];
    energy_q[ENERGY_INNER] <= square_q[MAG_INNER] << 1;
  end

  // sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q <= STEP_W'(STEPS);
      part_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      squares_done_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      part_valid_q <= issue;
      product_valid_q <= part_valid_q;
      if (start) begin
        step_q <= '0;
        squares_done_q <= 1'b0;
        done_q <= 1'b0;
      end else begin
        if (issue) begin
          step_q <= step_q + 1'b1;
        end
        if (product_valid_q && product_step_q == STEP_W'(STEPS - 1)) begin
          squares_done_q <= 1'b1;
        end
        if (squares_done_q) begin
          done_q <= 1'b1;
        end
      end
    end
  end

  // points reordered by label, so that every label bit splits the metrics the same way
  always_ff @(posedge clk) begin
    if (start) begin
      for (int label = 0; label < POINTS; label++) begin
        logic [LABEL_W-1:0] point;
        label_ctrl_t ctrl;
        point = '0;
        for (int p = 0; p < POINTS; p++) begin
          if ((LABEL_W + 1)'(p) < num_points(modulation) && labels[p] == LABEL_W'(label)) begin
            point = LABEL_W'(p);
          end
        end
        ctrl = point_ctrl(modulation, point);
        ctrl.used = (LABEL_W + 1)'(label) < num_points(modulation);
        label_ctrl_q[label] <= ctrl;
      end
    end
  end

  assign done = done_q;
  assign mag = mag_q;
  assign energy = energy_q;
  assign label_ctrl = label_ctrl_q;

endmodule
