module hk_demap_recip
  import hk_pkg::*;
  import hk_demap_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  logic [   NV_W-1:0] nv,
    input  logic [        1:0] frac,
    output logic               done,
    output logic [   MU_W-1:0] mu,
    output logic [SHIFT_W-1:0] shift
);

  localparam int HIGH_W = $clog2(NV_W);
  localparam int REM_W = NV_W + 1;
  localparam int COUNT_W = $clog2(MU_W);

  typedef enum logic [1:0] {
    RECIP_IDLE,
    RECIP_NORM,
    RECIP_DIVIDE
  } recip_state_e;

  recip_state_e               state_q;
  logic         [   NV_W-1:0] nv_q;
  logic         [ HIGH_W-1:0] high;
  logic         [   NV_W-1:0] divisor_q;
  logic         [   NV_W-1:0] rem_q;
  logic         [  REM_W-1:0] rem_shifted;
  logic         [    REM_W:0] rem_diff;
  logic         [COUNT_W-1:0] count_q;
  logic         [   MU_W-1:0] quotient_q;
  logic         [SHIFT_W-1:0] shift_q;
  logic                       done_q;

  // highest set bit
  always_comb begin
    high = '0;
    for (int b = 0; b < NV_W; b++) begin
      if (nv_q[b]) high = HIGH_W'(b);
    end
  end

  // one restoring step per cycle
  assign rem_shifted = {rem_q, 1'b0};
  assign rem_diff = {1'b0, rem_shifted} - {2'b00, divisor_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= RECIP_IDLE;
      done_q  <= 1'b0;
      count_q <= '0;
    end else begin
      case (state_q)
        RECIP_NORM: begin
          state_q <= RECIP_DIVIDE;
          count_q <= COUNT_W'(MU_W - 1);
        end
        RECIP_DIVIDE: begin
          count_q <= count_q - 1'b1;
          if (count_q == '0) begin
            state_q <= RECIP_IDLE;
            done_q  <= 1'b1;
          end
        end
        default: ;
      endcase
      if (start) begin
        state_q <= RECIP_NORM;
        done_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      nv_q <= (nv == '0) ? NV_W'(1) : nv;
    end

    // the quotient 2^39 / N has 17 bits, so the remainder starts at 2^39 / 2^17
    if (state_q == RECIP_NORM) begin
      divisor_q <= nv_q << (HIGH_W'(NV_W - 1) - high);
      rem_q <= NV_W'(1) << (NV_W - 2);
      shift_q <= SHIFT_W'(high) + SHIFT_W'(3) - SHIFT_W'(frac);
    end

    if (state_q == RECIP_DIVIDE) begin
      if (!rem_diff[REM_W]) begin
        rem_q <= rem_diff[NV_W-1:0];
      end else begin
        rem_q <= rem_shifted[NV_W-1:0];
      end
      quotient_q <= {quotient_q[MU_W-2:0], !rem_diff[REM_W]};
    end
  end

  assign done  = done_q;
  assign mu    = quotient_q;
  assign shift = shift_q;

endmodule
