module hk_ram_1r1w_chk #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              re,
    input logic [ADDR_W-1:0] raddr,
    input logic [ WIDTH-1:0] rdata,
    input logic              we,
    input logic [ADDR_W-1:0] waddr,
    input logic [ WIDTH-1:0] wdata
);

  logic [WIDTH-1:0] shadow     [DEPTH];
  logic             written    [DEPTH];
  logic             known_q;
  logic [WIDTH-1:0] expected_q;

  initial begin
    for (int index = 0; index < DEPTH; index++) begin
      written[index] = 1'b0;
    end
    known_q = 1'b0;
  end

  // a read on the edge of a write to the same word expects the old word
  always @(posedge clk) begin
    if (re) begin
      known_q <= 32'(raddr) < DEPTH && written[raddr];
      expected_q <= shadow[raddr];
    end
    if (we) begin
      shadow[waddr]  <= wdata;
      written[waddr] <= 1'b1;
    end
  end

  // the logic behind the RAM is unknown until reset has been seen, so no access is allowed in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !re && !we);

  a_read_addr_range :
  assert property (@(posedge clk) re |-> 32'(raddr) < DEPTH);

  a_write_addr_range :
  assert property (@(posedge clk) we |-> 32'(waddr) < DEPTH);

  // read data, held until the next read
  a_read_data :
  assert property (@(posedge clk) known_q |-> rdata == expected_q);

endmodule

bind hk_ram_1r1w hk_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_hk_ram_1r1w_chk (
    .clk(clk),
    .rst_n(rst_n),
    .re(re),
    .raddr(raddr),
    .rdata(rdata),
    .we(we),
    .waddr(waddr),
    .wdata(wdata)
);
