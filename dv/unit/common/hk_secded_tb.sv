module hk_secded_tb;

  localparam int LANES = 8;
  localparam int DATA_WIDTHS[LANES] = '{6, 7, 8, 9, 40, 48, 56, 64};

  logic done  [LANES];
  int   errors[LANES];
  int   checks[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    hk_secded_tb_width #(
        .DATA_W(DATA_WIDTHS[lane])
    ) u_width (
        .done  (done[lane]),
        .errors(errors[lane]),
        .checks(checks[lane])
    );
  end

  initial begin
    int total_errors;
    int total_checks;
    #2;
    for (int lane = 0; lane < LANES; lane++) begin
      wait (done[lane]);
    end
    total_errors = 0;
    total_checks = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      total_errors += errors[lane];
      total_checks += checks[lane];
      if (checks[lane] == 0) begin
        total_errors++;
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "secded: %0d errors in %0d checks", total_errors, total_checks);
    end
    $display("PASS secded: %0d checks", total_checks);
    $finish;
  end

endmodule
