module hk_job_end #(
    parameter  int SLOTS   = hk_pkg::JOB_SLOTS,
    parameter  int SOURCES = hk_jobq_pkg::END_SOURCES,
    localparam int SLOT_W  = $clog2(SLOTS),
    localparam int COUNT_W = $clog2(SLOTS + 1),
    localparam int PUSH_W  = $clog2(SOURCES + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [SOURCES-1:0] src_valid,
    input  logic [ SLOT_W-1:0] src_handle    [SOURCES],
    input  logic [  SLOTS-1:0] busy,
    input  logic [  SLOTS-1:0] ended,
    output logic [SOURCES-1:0] effective,
    output logic               ordered_valid,
    output logic [ SLOT_W-1:0] ordered_handle
);

  logic [ SLOT_W-1:0] order_q          [  SLOTS];
  logic [ SLOT_W-1:0] head_q;
  logic [ SLOT_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;
  logic [ PUSH_W-1:0] offset           [SOURCES];
  logic [ PUSH_W-1:0] pushes;
  logic               pop;
  logic               ordered_valid_q;
  logic [ SLOT_W-1:0] ordered_handle_q;

  // first request per handle, only for a live job that has not ended
  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      effective[i] = src_valid[i] && busy[src_handle[i]] && !ended[src_handle[i]];
      for (int j = 0; j < i; j++) begin
        if (src_valid[j] && src_handle[j] == src_handle[i]) begin
          effective[i] = 1'b0;
        end
      end
    end
  end

  // ends of one cycle go in source order
  always_comb begin
    pushes = '0;
    for (int i = 0; i < SOURCES; i++) begin
      offset[i] = pushes;
      pushes = pushes + PUSH_W'(effective[i]);
    end
  end

  assign pop = count_q != '0;

  // each handle is queued at most once, so the queue never overflows
  always_ff @(posedge clk) begin
    for (int i = 0; i < SOURCES; i++) begin
      if (effective[i]) begin
        order_q[tail_q+SLOT_W'(offset[i])] <= src_handle[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      ordered_valid_q <= 1'b0;
      ordered_handle_q <= '0;
    end else begin
      tail_q <= tail_q + SLOT_W'(pushes);
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(pushes) - COUNT_W'(pop);
      ordered_valid_q <= pop;
      if (pop) begin
        ordered_handle_q <= order_q[head_q];
      end
    end
  end

  assign ordered_valid  = ordered_valid_q;
  assign ordered_handle = ordered_handle_q;

endmodule
