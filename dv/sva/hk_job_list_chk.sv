module hk_job_list_chk #(
    parameter  int SLOTS       = 64,
    // a killed member leaves within the 200 cycles in which the units let a killed job go
    parameter  int STALE_LIMIT = 200,
    localparam int SLOT_W      = $clog2(SLOTS)
) (
    input logic              clk,
    input logic              rst_n,
    input logic [ SLOTS-1:0] live,
    input logic [ SLOTS-1:0] kill,
    input logic              push_valid,
    input logic [SLOT_W-1:0] push_handle,
    input logic              head_valid,
    input logic              head_ready,
    input logic [SLOT_W-1:0] head_handle,
    input logic              leave_valid,
    input logic [SLOT_W-1:0] leave_handle,
    input logic [ SLOTS-1:0] listed
);

  localparam int AGE_W = $clog2(STALE_LIMIT + 2);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // shadow list, in the order of the pushes
  int                order         [    $];
  logic [ SLOTS-1:0] member_q;
  logic              shadow_any;
  logic [SLOT_W-1:0] shadow_head;
  logic [SLOT_W-1:0] head_handle_q;
  logic              take;
  logic [ SLOTS-1:0] offered;
  logic [ AGE_W-1:0] stale_age_q   [SLOTS];

  assign take = head_valid && head_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order.delete();
      member_q <= '0;
    end else begin
      if (leave_valid) begin
        for (int i = 0; i < order.size(); i++) begin
          if (order[i] == int'(leave_handle)) begin
            order.delete(i);
            break;
          end
        end
        member_q[leave_handle] <= 1'b0;
      end
      if (push_valid) begin
        order.push_back(int'(push_handle));
        member_q[push_handle] <= 1'b1;
      end
    end
    head_handle_q <= head_handle;
  end

  always_comb begin
    shadow_any  = order.size() > 0;
    shadow_head = shadow_any ? SLOT_W'(order[0]) : '0;
  end

  // cycles for which a member has been neither live nor offered
  always_comb begin
    offered = '0;
    offered[head_handle] = head_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int h = 0; h < SLOTS; h++) stale_age_q[h] <= '0;
    end else begin
      for (int h = 0; h < SLOTS; h++) begin
        if (!listed[h] || live[h] || offered[h]) begin
          stale_age_q[h] <= '0;
        end else if (stale_age_q[h] != AGE_MAX) begin
          stale_age_q[h] <= stale_age_q[h] + 1'b1;
        end
      end
    end
  end

  a_reset_empty :
  assert property (@(posedge clk) !rst_n |=> listed == '0 && !head_valid);

  // membership and order
  a_push_new :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !member_q[push_handle]);

  a_members :
  assert property (@(posedge clk) disable iff (!rst_n) listed == member_q);

  a_leave_member :
  assert property (@(posedge clk) disable iff (!rst_n) leave_valid |-> member_q[leave_handle]);

  a_offer_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid |-> shadow_any && head_handle == shadow_head);

  // a take leaves at the head, and anything else leaves only once it can no longer be offered
  a_take_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> leave_valid && leave_handle == head_handle);

  a_unlink_dead :
  assert property (@(posedge clk) disable iff (!rst_n)
      leave_valid && !take |-> !live[leave_handle] && !offered[leave_handle]);

  // An offer stays until it is taken, unless its job is killed. A killed job is never offered.
  a_offer_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && !head_ready |=> (head_valid && head_handle == head_handle_q)
      || kill[head_handle_q]);

  a_offer_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> !kill[head_handle]);

  // a live head is offered
  a_live_head_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_any && live[shadow_head] |-> head_valid);

  for (genvar h = 0; h < SLOTS; h++) begin : g_slot
    a_stale_leaves :
    assert property (@(posedge clk) disable iff (!rst_n) stale_age_q[h] <= AGE_W'(STALE_LIMIT));
  end

  c_unlink_behind_head :
  cover property (@(posedge clk) disable iff (!rst_n)
      leave_valid && !take && leave_handle != shadow_head);

  c_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) head_valid && !head_ready ##1 !head_valid);

endmodule

bind hk_job_list hk_job_list_chk #(
    .SLOTS(SLOTS)
) u_hk_job_list_chk (
    .clk(clk),
    .rst_n(rst_n),
    .live(live),
    .kill(kill),
    .push_valid(push_valid),
    .push_handle(push_handle),
    .head_valid(head_valid),
    .head_ready(head_ready),
    .head_handle(head_handle),
    .leave_valid(leave_valid),
    .leave_handle(leave_handle),
    .listed(listed_q)
);
