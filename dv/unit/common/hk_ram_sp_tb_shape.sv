module hk_ram_sp_tb_shape #(
    parameter int DEPTH  = 16,
    parameter int WIDTH  = 8,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int RESET_CYCLES = 4;
  localparam int MID_RESET = CYCLES / 2;

  logic              rst_n;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  hk_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // behavioural array
  logic [WIDTH-1:0] model    [DEPTH];
  bit               written  [DEPTH];
  bit               known;
  logic [WIDTH-1:0] expected;
  int               cycle;
  int               hot_base;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      word[bit_index] = 1'($urandom);
    end
    return word;
  endfunction

  // the contents and the last read word must survive the reset in mid-run
  always @(negedge clk) begin
    rst_n <= !(cycle < RESET_CYCLES || cycle >= MID_RESET && cycle < MID_RESET + RESET_CYCLES);
  end

  // traffic: a write sweep, then random reads and writes, some near a moving hot spot
  always @(negedge clk) begin
    if (cycle < RESET_CYCLES || cycle >= MID_RESET && cycle < MID_RESET + RESET_CYCLES) begin
      en <= 1'b0;
    end else if (cycle < RESET_CYCLES + DEPTH) begin
      en   <= 1'b1;
      we   <= 1'b1;
      addr <= ADDR_W'(cycle - RESET_CYCLES);
    end else begin
      en <= $urandom_range(99) < 80;
      we <= $urandom_range(99) < 40;
      if ($urandom_range(99) < 50) begin
        addr <= ADDR_W'((hot_base + $urandom_range(7)) % DEPTH);
      end else begin
        addr <= ADDR_W'($urandom_range(DEPTH - 1));
      end
      if ($urandom_range(99) < 2) begin
        hot_base <= $urandom_range(DEPTH - 1);
      end
    end
    wdata <= random_word();
  end

  always @(posedge clk) begin
    if (cycle > 0 && known) begin
      checks++;
      if (rdata !== expected) begin
        errors++;
        if (errors < 10) begin
          $display("FAIL ram_sp %0dx%0d cycle %0d: rdata %h, expected %h", DEPTH, WIDTH, cycle,
                   rdata, expected);
        end
      end
    end
    if (en && !we) begin
      known = written[addr];
      expected = model[addr];
    end
    if (en && we) begin
      model[addr]   = wdata;
      written[addr] = 1'b1;
    end
    cycle++;
    if (cycle == CYCLES) begin
      done = 1'b1;
    end
  end

  initial begin
    done = 1'b0;
    errors = 0;
    checks = 0;
    cycle = 0;
    rst_n = 1'b0;
    known = 1'b0;
    hot_base = 0;
    en = 1'b0;
    for (int index = 0; index < DEPTH; index++) begin
      written[index] = 1'b0;
    end
  end

endmodule
