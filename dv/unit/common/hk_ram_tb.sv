module hk_ram_tb;

  localparam int SP_SHAPES = 7;
  localparam int SP_DEPTHS[SP_SHAPES] = '{16, 100, 128, 1024, 3168, 200, 2500};
  localparam int SP_WIDTHS[SP_SHAPES] = '{8, 40, 48, 12, 55, 300, 72};
  localparam int RF_SHAPES = 6;
  localparam int RF_DEPTHS[RF_SHAPES] = '{32, 64, 200, 1024, 48, 300};
  localparam int RF_WIDTHS[RF_SHAPES] = '{20, 160, 46, 12, 100, 130};
  localparam int CYCLES = 20000;
  localparam int LANES = SP_SHAPES + RF_SHAPES;

  logic clk;
  logic done  [LANES];
  int   errors[LANES];
  int   checks[LANES];

  initial clk = 1'b0;
  always #5 clk = !clk;

  for (genvar shape = 0; shape < SP_SHAPES; shape++) begin : g_sp
    hk_ram_sp_tb_shape #(
        .DEPTH (SP_DEPTHS[shape]),
        .WIDTH (SP_WIDTHS[shape]),
        .CYCLES(CYCLES)
    ) u_shape (
        .clk(clk),
        .done(done[shape]),
        .errors(errors[shape]),
        .checks(checks[shape])
    );
  end

  for (genvar shape = 0; shape < RF_SHAPES; shape++) begin : g_rf
    hk_ram_1r1w_tb_shape #(
        .DEPTH (RF_DEPTHS[shape]),
        .WIDTH (RF_WIDTHS[shape]),
        .CYCLES(CYCLES)
    ) u_shape (
        .clk(clk),
        .done(done[SP_SHAPES+shape]),
        .errors(errors[SP_SHAPES+shape]),
        .checks(checks[SP_SHAPES+shape])
    );
  end

  initial begin
    int total_errors;
    int total_checks;
    #1;
    for (int lane = 0; lane < LANES; lane++) begin
      wait (done[lane]);
    end
    total_errors = 0;
    total_checks = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      $display("ram lane %0d: %0d checks, %0d errors", lane, checks[lane], errors[lane]);
      total_errors += errors[lane];
      total_checks += checks[lane];
      if (checks[lane] < CYCLES / 4) begin
        total_errors++;
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "ram: %0d errors in %0d checks", total_errors, total_checks);
    end
    $display("PASS ram: %0d checks", total_checks);
    $finish;
  end

endmodule
