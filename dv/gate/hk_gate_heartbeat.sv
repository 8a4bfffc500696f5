module hk_gate_heartbeat
  import hk_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_RINGS-1:0] irq
);

  import "DPI-C" function real hk_gate_seconds();

  longint unsigned cycle = 0;
  int              interval;
  real             start;
  real             last;

  initial begin
    if (!$value$plusargs("HEARTBEAT=%d", interval)) interval = 1000;
    start = hk_gate_seconds();
    last  = start;
  end

  // the run's output goes through a pipe, so every line is flushed at once
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (interval > 0 && cycle > 0 && cycle % longint'(interval) == 0) begin
      real now;
      now = hk_gate_seconds();
      $display("heartbeat: cycle %0d, rst_n %b, irq %b, %0.1f s, %0.1f cycles/s", cycle, rst_n,
               irq, now - start, real'(interval) / (now - last));
      $fflush();
      last = now;
    end
  end

endmodule

bind hk_tb_top hk_gate_heartbeat u_heartbeat (
    .clk  (clk),
    .rst_n(ctl.rst_n),
    .irq  (ctl.irq)
);
