module hk_fifo_chk #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  logic               push;
  logic               pop;
  logic               stalled;
  logic [COUNT_W-1:0] count_next;
  logic [  WIDTH-1:0] last_data;
  logic [  WIDTH-1:0] shadow      [DEPTH];
  int                 shadow_head;
  int                 shadow_tail;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign stalled = out_valid && !out_ready;
  assign count_next = count + COUNT_W'(push) - COUNT_W'(pop);

  always_ff @(posedge clk) begin
    last_data <= out_data;
  end

  // shadow queue of accepted words
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_head <= 0;
      shadow_tail <= 0;
    end else begin
      if (push) begin
        shadow[shadow_tail] <= in_data;
        shadow_tail <= shadow_tail == DEPTH - 1 ? 0 : shadow_tail + 1;
      end
      if (pop) begin
        shadow_head <= shadow_head == DEPTH - 1 ? 0 : shadow_head + 1;
      end
    end
  end

  // no transfer in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !in_ready && !out_valid);

  a_reset_empty :
  assert property (@(posedge clk) !rst_n |=> count == '0);

  // occupancy
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == COUNT_W'(DEPTH) |-> !in_ready);

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !out_valid);

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) count < COUNT_W'(DEPTH) |-> in_ready);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(count_next));

  // output stays put while stalled
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> out_valid && out_data == last_data);

  // words leave in the order they came
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == shadow[shadow_head]);

endmodule

bind hk_fifo hk_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_hk_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count)
);
