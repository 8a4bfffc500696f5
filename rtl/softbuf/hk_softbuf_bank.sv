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

  localparam int LOW_W = 5;
  localparam int GROUP = 1 << LOW_W;
  localparam int GROUPS = (WORDS + GROUP - 1) / GROUP;

  logic [ WORDS-1:0]            written_q;
  logic                         set_q;
  logic [ADDR_W-1:0]            set_addr_q;
  logic [ GROUP-1:0]            set_group;
  logic [GROUPS-1:0][GROUP-1:0] written_groups;
  logic [ GROUP-1:0]            read_group_q;
  logic [ LOW_W-1:0]            read_low_q;
  logic [ WIDTH-1:0]            ram_rdata;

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
  // reaches every flag, and a read in that cycle takes it from set_q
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

  // the flag is picked in two steps, a group of 32 by the high address bits in the address cycle
  // and the bit beside the RAM output, because one wide select does not fit the address cycle
  assign written_groups = (GROUPS * GROUP)'(written_q);
  assign set_group = set_q && set_addr_q[ADDR_W-1:LOW_W] == addr[ADDR_W-1:LOW_W]
      ? GROUP'(1) << set_addr_q[LOW_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_group_q <= '0;
      read_low_q   <= '0;
    end else if (en && !we) begin
      read_group_q <= written_groups[addr[ADDR_W-1:LOW_W]] | set_group;
      read_low_q   <= addr[LOW_W-1:0];
    end
  end

  assign rdata = read_group_q[read_low_q] ? ram_rdata : '0;

endmodule
