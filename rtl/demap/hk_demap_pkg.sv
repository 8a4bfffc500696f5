package hk_demap_pkg;

  import hk_pkg::*;

  // constellation
  localparam int POINTS = 16;
  localparam int LABEL_W = 4;
  localparam int MAGS = 4;
  localparam int MAG_SEL_W = 2;
  localparam int MAG_W = 12;
  localparam int ENERGY_W = 24;
  localparam int LANES = 4;

  // coordinate magnitudes by slot: 45 degrees on the outer ring, the 8PSK axis or
  // 15 degrees, 75 degrees, and 45 degrees on the 16APSK inner ring
  localparam logic [MAG_SEL_W-1:0] MAG_DIAGONAL = 2'd0;
  localparam logic [MAG_SEL_W-1:0] MAG_SHALLOW = 2'd1;
  localparam logic [MAG_SEL_W-1:0] MAG_STEEP = 2'd2;
  localparam logic [MAG_SEL_W-1:0] MAG_INNER = 2'd3;

  // unit vector constants in units of 2^-14
  localparam int C15 = 15826;
  localparam int C45 = 11585;
  localparam int C75 = 4240;

  // datapath widths
  localparam int PROD_W = SAMPLE_W + MAG_W;
  localparam int DOT_W = PROD_W + 1;
  localparam int METRIC_W = 27;
  localparam int DELTA_W = METRIC_W;
  localparam int MU_W = 17;
  localparam int SHIFT_W = 5;
  localparam int NORM_SHIFT = 9;

  localparam logic signed [METRIC_W-1:0] METRIC_MAX = {1'b0, {(METRIC_W - 1) {1'b1}}};

  // point energy X^2 + Y^2 by kind
  typedef enum logic [1:0] {
    ENERGY_DIAGONAL = 2'd0,
    ENERGY_AXIS     = 2'd1,
    ENERGY_SKEW     = 2'd2,
    ENERGY_INNER    = 2'd3
  } energy_e;

  // metric of one label: a = I*mag[x_mag], b = Q*mag[y_mag], each zero when
  // flagged, v = a +/- b, and m = E - 2v, or E + 2v when dot_neg is set
  typedef struct packed {
    logic                 used;
    logic [MAG_SEL_W-1:0] x_mag;
    logic                 x_zero;
    logic [MAG_SEL_W-1:0] y_mag;
    logic                 y_zero;
    logic                 dot_sub;
    logic                 dot_neg;
    energy_e              energy;
  } label_ctrl_t;

  typedef enum logic [1:0] {
    SIGN_ZERO,
    SIGN_PLUS,
    SIGN_MINUS
  } sign_e;

  function automatic label_ctrl_t make_ctrl(input sign_e x_sign, input logic [MAG_SEL_W-1:0] x_mag,
                                            input sign_e y_sign, input logic [MAG_SEL_W-1:0] y_mag,
                                            input energy_e energy);
    label_ctrl_t ctrl;
    ctrl.used   = 1'b1;
    ctrl.x_mag  = x_mag;
    ctrl.y_mag  = y_mag;
    ctrl.x_zero = x_sign == SIGN_ZERO;
    ctrl.y_zero = y_sign == SIGN_ZERO;
    ctrl.energy = energy;
    if (x_sign == SIGN_ZERO) begin
      ctrl.dot_sub = 1'b0;
      ctrl.dot_neg = y_sign == SIGN_MINUS;
    end else if (y_sign == SIGN_ZERO) begin
      ctrl.dot_sub = 1'b0;
      ctrl.dot_neg = x_sign == SIGN_MINUS;
    end else begin
      ctrl.dot_sub = x_sign != y_sign;
      ctrl.dot_neg = x_sign == SIGN_MINUS;
    end
    return ctrl;
  endfunction

  // geometry of point p
  function automatic label_ctrl_t point_ctrl(input mod_e modulation,
                                             input logic [LABEL_W-1:0] point);
    label_ctrl_t ctrl;
    ctrl = '0;
    case (modulation)
      MOD_8PSK: begin
        case (point)
          4'd0: ctrl = make_ctrl(SIGN_PLUS, MAG_SHALLOW, SIGN_ZERO, MAG_SHALLOW, ENERGY_AXIS);
          4'd1: ctrl = make_ctrl(SIGN_PLUS, MAG_DIAGONAL, SIGN_PLUS, MAG_DIAGONAL, ENERGY_DIAGONAL);
          4'd2: ctrl = make_ctrl(SIGN_ZERO, MAG_SHALLOW, SIGN_PLUS, MAG_SHALLOW, ENERGY_AXIS);
          4'd3:
          ctrl = make_ctrl(SIGN_MINUS, MAG_DIAGONAL, SIGN_PLUS, MAG_DIAGONAL, ENERGY_DIAGONAL);
          4'd4: ctrl = make_ctrl(SIGN_MINUS, MAG_SHALLOW, SIGN_ZERO, MAG_SHALLOW, ENERGY_AXIS);
          4'd5:
          ctrl = make_ctrl(SIGN_MINUS, MAG_DIAGONAL, SIGN_MINUS, MAG_DIAGONAL, ENERGY_DIAGONAL);
          4'd6: ctrl = make_ctrl(SIGN_ZERO, MAG_SHALLOW, SIGN_MINUS, MAG_SHALLOW, ENERGY_AXIS);
          default:
          ctrl = make_ctrl(SIGN_PLUS, MAG_DIAGONAL, SIGN_MINUS, MAG_DIAGONAL, ENERGY_DIAGONAL);
        endcase
      end
      MOD_16APSK: begin
        case (point)
          4'd0: ctrl = make_ctrl(SIGN_PLUS, MAG_INNER, SIGN_PLUS, MAG_INNER, ENERGY_INNER);
          4'd1: ctrl = make_ctrl(SIGN_MINUS, MAG_INNER, SIGN_PLUS, MAG_INNER, ENERGY_INNER);
          4'd2: ctrl = make_ctrl(SIGN_MINUS, MAG_INNER, SIGN_MINUS, MAG_INNER, ENERGY_INNER);
          4'd3: ctrl = make_ctrl(SIGN_PLUS, MAG_INNER, SIGN_MINUS, MAG_INNER, ENERGY_INNER);
          4'd4: ctrl = make_ctrl(SIGN_PLUS, MAG_SHALLOW, SIGN_PLUS, MAG_STEEP, ENERGY_SKEW);
          4'd5: ctrl = make_ctrl(SIGN_PLUS, MAG_DIAGONAL, SIGN_PLUS, MAG_DIAGONAL, ENERGY_DIAGONAL);
          4'd6: ctrl = make_ctrl(SIGN_PLUS, MAG_STEEP, SIGN_PLUS, MAG_SHALLOW, ENERGY_SKEW);
          4'd7: ctrl = make_ctrl(SIGN_MINUS, MAG_STEEP, SIGN_PLUS, MAG_SHALLOW, ENERGY_SKEW);
          4'd8:
          ctrl = make_ctrl(SIGN_MINUS, MAG_DIAGONAL, SIGN_PLUS, MAG_DIAGONAL, ENERGY_DIAGONAL);
          4'd9: ctrl = make_ctrl(SIGN_MINUS, MAG_SHALLOW, SIGN_PLUS, MAG_STEEP, ENERGY_SKEW);
          4'd10: ctrl = make_ctrl(SIGN_MINUS, MAG_SHALLOW, SIGN_MINUS, MAG_STEEP, ENERGY_SKEW);
          4'd11:
          ctrl = make_ctrl(SIGN_MINUS, MAG_DIAGONAL, SIGN_MINUS, MAG_DIAGONAL, ENERGY_DIAGONAL);
          4'd12: ctrl = make_ctrl(SIGN_MINUS, MAG_STEEP, SIGN_MINUS, MAG_SHALLOW, ENERGY_SKEW);
          4'd13: ctrl = make_ctrl(SIGN_PLUS, MAG_STEEP, SIGN_MINUS, MAG_SHALLOW, ENERGY_SKEW);
          4'd14:
          ctrl = make_ctrl(SIGN_PLUS, MAG_DIAGONAL, SIGN_MINUS, MAG_DIAGONAL, ENERGY_DIAGONAL);
          default: ctrl = make_ctrl(SIGN_PLUS, MAG_SHALLOW, SIGN_MINUS, MAG_STEEP, ENERGY_SKEW);
        endcase
      end
      default: begin
        case (point[1:0])
          2'd0: ctrl = make_ctrl(SIGN_PLUS, MAG_DIAGONAL, SIGN_PLUS, MAG_DIAGONAL, ENERGY_DIAGONAL);
          2'd1:
          ctrl = make_ctrl(SIGN_MINUS, MAG_DIAGONAL, SIGN_PLUS, MAG_DIAGONAL, ENERGY_DIAGONAL);
          2'd2:
          ctrl = make_ctrl(SIGN_MINUS, MAG_DIAGONAL, SIGN_MINUS, MAG_DIAGONAL, ENERGY_DIAGONAL);
          default:
          ctrl = make_ctrl(SIGN_PLUS, MAG_DIAGONAL, SIGN_MINUS, MAG_DIAGONAL, ENERGY_DIAGONAL);
        endcase
      end
    endcase
    return ctrl;
  endfunction

  function automatic logic [LABEL_W:0] num_points(input mod_e modulation);
    case (modulation)
      MOD_8PSK: return 5'd8;
      MOD_16APSK: return 5'd16;
      default: return 5'd4;
    endcase
  endfunction

endpackage
