module hk_dma_timer
  import hk_dma_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  logic               stop,
    input  logic [TIMER_W-1:0] limit,
    output logic               expire
);

  logic               running_q;
  logic [TIMER_W-1:0] count_q;

  // the count is the number of cycles since the address handshake, and a
  // response in the cycle where it equals the limit is still in time
  assign expire = running_q && !stop && count_q >= limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      count_q   <= '0;
    end else if (start) begin
      running_q <= 1'b1;
      count_q   <= TIMER_W'(1);
    end else if (stop || expire) begin
      running_q <= 1'b0;
      count_q   <= '0;
    end else if (running_q) begin
      count_q <= count_q + 1'b1;
    end
  end

endmodule
