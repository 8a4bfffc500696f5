module hk_crc_engine (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    load,
    input  hk_pkg::crc_sel_e        crc_sel,
    input  logic             [31:0] crc_poly,
    input  logic                    byte_valid,
    input  logic             [ 7:0] byte_data,
    output logic                    ready,
    output logic                    zero
);

  import hk_pkg::*;

  localparam int TABLE_STEPS = 8;

  // the register is kept left-aligned, so a 16- or 24-bit CRC sits in its top bits
  logic [31:0] poly_q;
  logic [31:0] remainder_q;
  logic [31:0] table_q      [TABLE_STEPS];
  logic [ 3:0] build_q;
  logic [31:0] poly_aligned;
  logic [ 7:0] index;
  logic [31:0] feedback;
  logic [31:0] table_next;

  always_comb begin
    case (crc_sel)
      CRC_16:  poly_aligned = {crc_poly[15:0], 16'h0000};
      CRC_24:  poly_aligned = {crc_poly[23:0], 8'h00};
      default: poly_aligned = crc_poly;
    endcase
  end

  // row i is the effect of bit i of the leading byte, one bit step after row i - 1
  assign table_next = {table_q[TABLE_STEPS-1][30:0], 1'b0} ^
      (table_q[TABLE_STEPS-1][31] ? poly_q : 32'h0000_0000);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build_q <= '0;
    end else if (load) begin
      build_q <= 4'd1;
    end else if (build_q != '0 && build_q != 4'(TABLE_STEPS)) begin
      build_q <= build_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      poly_q <= poly_aligned;
      for (int i = 0; i < TABLE_STEPS; i++) begin
        table_q[i] <= poly_aligned;
      end
    end else if (!ready) begin
      for (int i = 0; i < TABLE_STEPS - 1; i++) begin
        table_q[i] <= table_q[i+1];
      end
      table_q[TABLE_STEPS-1] <= table_next;
    end
  end

  // eight bits per cycle, first bit in bit 7
  assign index = remainder_q[31:24] ^ byte_data;

  always_comb begin
    feedback = '0;
    for (int i = 0; i < TABLE_STEPS; i++) begin
      if (index[i]) begin
        feedback = feedback ^ table_q[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      remainder_q <= '0;
    end else if (byte_valid) begin
      remainder_q <= {remainder_q[23:0], 8'h00} ^ feedback;
    end
  end

  assign ready = build_q == 4'(TABLE_STEPS);
  assign zero  = remainder_q == '0;

endmodule
