module hk_ram_sp_chk #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] wdata,
    input logic [ WIDTH-1:0] rdata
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

  // shadow array, compared only on words written since the start of simulation
  always @(posedge clk) begin
    if (en && !we) begin
      known_q <= 32'(addr) < DEPTH && written[addr];
      expected_q <= shadow[addr];
    end
    if (en && we) begin
      shadow[addr]  <= wdata;
      written[addr] <= 1'b1;
    end
  end

  // the logic behind the RAM is unknown until reset has been seen, so no access is allowed in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !en);

  a_addr_range :
  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH);

  // read data, held until the next read
  a_read_data :
  assert property (@(posedge clk) known_q |-> rdata == expected_q);

endmodule

bind hk_ram_sp hk_ram_sp_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_hk_ram_sp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .en(en),
    .we(we),
    .addr(addr),
    .wdata(wdata),
    .rdata(rdata)
);
