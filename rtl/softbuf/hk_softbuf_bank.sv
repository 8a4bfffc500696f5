module hk_softbuf_bank #(
    parameter  int WORDS  = 3168,
    parameter  int WIDTH  = 55,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  logic [WORDS-1:0] written_q;
  logic             read_written_q;
  logic [WIDTH-1:0] ram_rdata;

  hk_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(ram_rdata)
  );

  // a word not written since the last clear reads as the all-zero code word, which is data 0
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      written_q <= '0;
    end else if (en && we) begin
      written_q[addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_written_q <= 1'b0;
    end else if (en && !we) begin
      read_written_q <= written_q[addr];
    end
  end

  assign rdata = read_written_q ? ram_rdata : '0;

endmodule
