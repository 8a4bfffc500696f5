module hk_stream_tb;

  localparam int CASES = 8;
  localparam int CYCLES = 40000;

  logic clk;
  logic done  [CASES];
  int   errors[CASES];
  int   checks[CASES];

  initial clk = 1'b0;
  always #5 clk = !clk;

  // flop storage at depths 1, 2, 5 and 16, RAM storage at 64 and 150, two skid buffers
  hk_stream_tb_case #(
      .WIDTH(8),
      .DEPTH(1),
      .CYCLES(CYCLES),
      .MIN_RATE_PERMILLE(500)
  ) u_fifo_1 (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  hk_stream_tb_case #(
      .WIDTH (8),
      .DEPTH (2),
      .CYCLES(CYCLES)
  ) u_fifo_2 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  hk_stream_tb_case #(
      .WIDTH (16),
      .DEPTH (5),
      .CYCLES(CYCLES)
  ) u_fifo_5 (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  hk_stream_tb_case #(
      .WIDTH (32),
      .DEPTH (16),
      .CYCLES(CYCLES)
  ) u_fifo_16 (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  hk_stream_tb_case #(
      .WIDTH (128),
      .DEPTH (64),
      .CYCLES(CYCLES)
  ) u_fifo_64 (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  hk_stream_tb_case #(
      .WIDTH (40),
      .DEPTH (150),
      .CYCLES(CYCLES)
  ) u_fifo_150 (
      .clk(clk),
      .done(done[5]),
      .errors(errors[5]),
      .checks(checks[5])
  );

  hk_stream_tb_case #(
      .SKID  (1'b1),
      .WIDTH (8),
      .DEPTH (2),
      .CYCLES(CYCLES)
  ) u_skid_8 (
      .clk(clk),
      .done(done[6]),
      .errors(errors[6]),
      .checks(checks[6])
  );

  hk_stream_tb_case #(
      .SKID  (1'b1),
      .WIDTH (72),
      .DEPTH (2),
      .CYCLES(CYCLES)
  ) u_skid_72 (
      .clk(clk),
      .done(done[7]),
      .errors(errors[7]),
      .checks(checks[7])
  );

  initial begin
    int total_errors;
    int total_checks;
    #1;
    for (int index = 0; index < CASES; index++) begin
      wait (done[index]);
    end
    total_errors = 0;
    total_checks = 0;
    for (int index = 0; index < CASES; index++) begin
      $display("stream case %0d: %0d checks, %0d errors", index, checks[index], errors[index]);
      total_errors += errors[index];
      total_checks += checks[index];
      if (checks[index] < CYCLES / 4) begin
        total_errors++;
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "stream: %0d errors in %0d checks", total_errors, total_checks);
    end
    $display("PASS stream: %0d checks", total_checks);
    $finish;
  end

endmodule
