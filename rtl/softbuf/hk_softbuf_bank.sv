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

  logic [ WORDS-1:0] written_q;
  logic              set_q;
  logic [ADDR_W-1:0] set_addr_q;
  logic [ADDR_W-1:0] read_addr_q;
  logic [ WIDTH-1:0] ram_rdata;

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

  // the flag of a write is set one cycle late, because the write enable comes late in the cycle and
  // reaches every flag
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      set_q <= 1'b0;
    end else begin
      set_q <= en && we;
    end
  end

  always_ff @(posedge clk) begin
    if (en && we) begin
      set_addr_q <= addr;
    end
  end

  // a word not written since the last clear reads as the all-zero code word, which is data 0
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      written_q <= '0;
    end else if (set_q) begin
      written_q[set_addr_q] <= 1'b1;
    end
  end

  // the flag is picked beside the RAM output by the registered address, because the address comes
  // late in its cycle and the select spans every word, and a write before the read has set it
  // by then
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_addr_q <= '0;
    end else if (en && !we) begin
      read_addr_q <= addr;
    end
  end

  assign rdata = written_q[read_addr_q] ? ram_rdata : '0;

endmodule
