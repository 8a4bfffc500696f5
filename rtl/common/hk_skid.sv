module hk_skid #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             load;

  // ready is the inverse of the skid entry, so it depends on no input
  assign in_ready = !skid_valid_q && rst_n;
  assign out_valid = out_valid_q && rst_n;
  assign out_data = out_data_q;
  assign load = !out_valid_q || out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q  <= skid_valid_q || in_valid;
      skid_valid_q <= 1'b0;
    end else if (in_valid && in_ready) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (!load && in_valid && in_ready) begin
      skid_data_q <= in_data;
    end
  end

endmodule
