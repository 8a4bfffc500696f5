module hk_crc_engine #(
    parameter  int DATA_W  = 8,
    localparam int BYTES   = DATA_W / 8,
    localparam int BYTES_W = $clog2(BYTES + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           load,
    input  hk_pkg::crc_sel_e               crc_sel,
    input  logic             [       31:0] crc_poly,
    input  logic                           data_valid,
    input  logic             [BYTES_W-1:0] data_bytes,
    input  logic             [ DATA_W-1:0] data,
    output logic                           ready,
    output logic                           zero
);

  import hk_pkg::*;

  localparam int CRC_W = 32;
  localparam int BUILD_STEPS = 8;
  localparam int ROWS_PER_STEP = DATA_W / BUILD_STEPS;

  // the register is kept left-aligned, so a 16- or 24-bit CRC sits in its top bits
  logic [ CRC_W-1:0] poly_q;
  logic [ CRC_W-1:0] remainder_q;
  logic [ CRC_W-1:0] table_q      [       DATA_W];
  logic [       3:0] build_q;
  logic [ CRC_W-1:0] poly_aligned;
  logic [ CRC_W-1:0] first_rows   [ROWS_PER_STEP];
  logic [ CRC_W-1:0] next_rows    [ROWS_PER_STEP];
  logic [DATA_W-1:0] index;
  logic [ CRC_W-1:0] kept;
  logic [ CRC_W-1:0] feedback;

  function automatic logic [CRC_W-1:0] bit_step(input logic [CRC_W-1:0] row,
                                                input logic [CRC_W-1:0] poly);
    return {row[CRC_W-2:0], 1'b0} ^ (row[CRC_W-1] ? poly : '0);
  endfunction

  always_comb begin
    case (crc_sel)
      CRC_16:  poly_aligned = {crc_poly[15:0], 16'h0000};
      CRC_24:  poly_aligned = {crc_poly[23:0], 8'h00};
      default: poly_aligned = crc_poly;
    endcase
  end

  // Row i is x^(C+i) modulo the polynomial, one bit step after row i - 1. The table
  // is built in eight steps of DATA_W/8 chained bit steps each, so the chain stays
  // at most four deep at every width.
  always_comb begin
    first_rows[0] = poly_aligned;
    next_rows[0]  = bit_step(table_q[DATA_W-1], poly_q);
    for (int r = 1; r < ROWS_PER_STEP; r++) begin
      first_rows[r] = bit_step(first_rows[r-1], poly_aligned);
      next_rows[r]  = bit_step(next_rows[r-1], poly_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build_q <= '0;
    end else if (load) begin
      build_q <= 4'd1;
    end else if (build_q != '0 && build_q != 4'(BUILD_STEPS)) begin
      build_q <= build_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      poly_q <= poly_aligned;
      for (int r = 0; r < ROWS_PER_STEP; r++) begin
        table_q[DATA_W-ROWS_PER_STEP+r] <= first_rows[r];
      end
    end else if (!ready) begin
      for (int i = 0; i < DATA_W - ROWS_PER_STEP; i++) begin
        table_q[i] <= table_q[i+ROWS_PER_STEP];
      end
      for (int r = 0; r < ROWS_PER_STEP; r++) begin
        table_q[DATA_W-ROWS_PER_STEP+r] <= next_rows[r];
      end
    end
  end

  // A step takes data_bytes bytes from the top of data, first bit highest. The leading
  // bits of the remainder meet the data, and the rest shifts up past them.
  always_comb begin
    index = DATA_W'(remainder_q >> (CRC_W - DATA_W)) ^ data;
    kept  = DATA_W < CRC_W ? remainder_q << DATA_W : '0;
    for (int n = 1; n < BYTES; n++) begin
      if (data_bytes == BYTES_W'(n)) begin
        index = DATA_W'(remainder_q >> (CRC_W - 8 * n)) ^ (data >> (DATA_W - 8 * n));
        kept  = remainder_q << (8 * n);
      end
    end
  end

  always_comb begin
    feedback = '0;
    for (int i = 0; i < DATA_W; i++) begin
      if (index[i]) begin
        feedback = feedback ^ table_q[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      remainder_q <= '0;
    end else if (data_valid) begin
      remainder_q <= kept ^ feedback;
    end
  end

  assign ready = build_q == 4'(BUILD_STEPS);
  assign zero  = remainder_q == '0;

endmodule
