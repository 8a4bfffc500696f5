module hk_job_list #(
    parameter  int SLOTS  = hk_pkg::JOB_SLOTS,
    localparam int SLOT_W = $clog2(SLOTS)
) (
    input  logic              clk,
    input  logic              rst_n,
    // members that may still be offered, and killed jobs
    input  logic [ SLOTS-1:0] live,
    input  logic [ SLOTS-1:0] kill,
    // new member at the tail
    input  logic              push_valid,
    input  logic [SLOT_W-1:0] push_handle,
    // offer of the head
    output logic              head_valid,
    input  logic              head_ready,
    output logic [SLOT_W-1:0] head_handle,
    // member leaving, taken at the head or unlinked
    output logic              leave_valid,
    output logic [SLOT_W-1:0] leave_handle
);

  typedef logic [SLOTS-1:0] slots_t;

  function automatic slots_t decode(input logic valid, input logic [SLOT_W-1:0] handle);
    decode = '0;
    decode[handle] = valid;
  endfunction

  slots_t              listed_q;
  logic   [SLOT_W-1:0] head_q;
  logic   [SLOT_W-1:0] tail_q;
  logic   [SLOT_W-1:0] next_q       [SLOTS];
  logic   [SLOT_W-1:0] prev_q       [SLOTS];
  logic                presenting_q;
  logic                pick_valid_q;
  logic   [SLOT_W-1:0] pick_q;

  logic                any;
  logic                pop;
  logic                unlink;
  slots_t              stale;
  slots_t              stale_pick;
  logic   [SLOT_W-1:0] stale_handle;

  assign any = listed_q != '0;

  // An offer is kept until it is taken, unless its job is killed. A member that is no longer
  // live is offered only while that offer stands.
  assign head_valid = any && (live[head_q] || (presenting_q && !kill[head_q]));
  assign head_handle = head_q;
  assign pop = head_valid && head_ready;

  // one member that can never be offered again leaves per cycle, in a cycle without a push or a
  // take, so that only one change meets the links
  assign unlink = pick_valid_q && !push_valid && !pop;
  assign leave_valid = pop || unlink;
  assign leave_handle = pop ? head_q : pick_q;

  // Next member to unlink. The head is left out while it is offered, and the pick of this cycle
  // is left out and kept while its unlink waits, so that the unit's ready reaches only the
  // select of the pick register.
  assign stale = listed_q & ~live & ~decode(pick_valid_q, pick_q) & ~decode(head_valid, head_q);

  hk_lowest_set #(
      .WIDTH(SLOTS)
  ) u_stale_pick (
      .bits  (stale),
      .lowest(stale_pick)
  );

  always_comb begin
    stale_handle = '0;
    for (int h = 0; h < SLOTS; h++) begin
      stale_handle = stale_handle | (stale_pick[h] ? SLOT_W'(h) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      listed_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      presenting_q <= 1'b0;
      pick_valid_q <= 1'b0;
      pick_q <= '0;
    end else begin
      listed_q <= (listed_q & ~decode(leave_valid, leave_handle)) | decode(push_valid, push_handle);
      presenting_q <= head_valid && !head_ready;
      if (!pick_valid_q || unlink) begin
        pick_valid_q <= stale != '0;
        pick_q <= stale_handle;
      end

      // ends of the list
      if (push_valid) begin
        tail_q <= push_handle;
        if (!any || (pop && head_q == tail_q)) begin
          head_q <= push_handle;
        end else if (pop) begin
          head_q <= next_q[head_q];
        end
      end else if (pop) begin
        head_q <= next_q[head_q];
      end else if (unlink) begin
        if (pick_q == head_q) begin
          head_q <= next_q[pick_q];
        end
        if (pick_q == tail_q) begin
          tail_q <= prev_q[pick_q];
        end
      end
    end
  end

  // The link of the head to its predecessor and of the tail to its successor are never read,
  // so they are left stale.
  always_ff @(posedge clk) begin
    if (push_valid && any) begin
      next_q[tail_q] <= push_handle;
      prev_q[push_handle] <= tail_q;
    end
    if (unlink && pick_q != head_q) begin
      next_q[prev_q[pick_q]] <= next_q[pick_q];
    end
    if (unlink && pick_q != tail_q) begin
      prev_q[next_q[pick_q]] <= prev_q[pick_q];
    end
  end

endmodule
