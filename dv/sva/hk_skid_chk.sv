module hk_skid_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  localparam int ENTRIES = 2;

  logic             push;
  logic             pop;
  logic             stalled;
  logic [WIDTH-1:0] last_data;
  logic [WIDTH-1:0] shadow      [ENTRIES];
  int               shadow_head;
  int               shadow_tail;
  int               held;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign stalled = out_valid && !out_ready;

  always_ff @(posedge clk) begin
    last_data <= out_data;
  end

  // shadow of the two entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_head <= 0;
      shadow_tail <= 0;
      held <= 0;
    end else begin
      if (push) begin
        shadow[shadow_tail] <= in_data;
        shadow_tail <= 1 - shadow_tail;
      end
      if (pop) begin
        shadow_head <= 1 - shadow_head;
      end
      held <= held + int'(push) - int'(pop);
    end
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !in_ready && !out_valid);

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) held >= 0 && held <= ENTRIES);

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) held == ENTRIES |-> !in_ready);

  // ready comes from a register, so it can only fall after a stalled output
  a_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) held < ENTRIES |-> in_ready);

  a_valid_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) held > 0 |-> out_valid);

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> out_valid && out_data == last_data);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == shadow[shadow_head]);

endmodule

bind hk_skid hk_skid_chk #(
    .WIDTH(WIDTH)
) u_hk_skid_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data)
);
