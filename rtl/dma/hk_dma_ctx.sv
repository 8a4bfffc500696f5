module hk_dma_ctx
  import hk_pkg::*;
#(
    parameter  int CLIENTS = 3,
    parameter  int DEPTH   = 4,
    parameter  int INFO_W  = 4,
    parameter  int COUNT_W = 5,
    parameter  int ENDS    = 2,
    localparam int CTX     = CLIENTS * DEPTH,
    localparam int CTX_W   = $clog2(CTX)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // a client takes a context when it accepts a request
    output logic                    alloc_ready [CLIENTS],
    output logic    [    CTX_W-1:0] alloc_index [CLIENTS],
    input  logic                    alloc_valid [CLIENTS],
    input  handle_t                 alloc_handle[CLIENTS],
    input  logic                    alloc_job   [CLIENTS],
    input  logic    [   INFO_W-1:0] alloc_info  [CLIENTS],
    // bursts created, and the end of creation
    input  logic                    create_valid[CLIENTS],
    input  logic    [    CTX_W-1:0] create_index[CLIENTS],
    input  logic                    close_valid [CLIENTS],
    input  logic    [    CTX_W-1:0] close_index [CLIENTS],
    input  logic                    close_err   [CLIENTS],
    // bursts ended by response, time-out or drop
    input  logic                    end_valid   [   ENDS],
    input  logic    [    CTX_W-1:0] end_index   [   ENDS],
    input  logic                    end_err     [   ENDS],
    output logic    [      CTX-1:0] failed,
    output logic    [JOB_SLOTS-1:0] job_pending,
    output logic                    empty,
    output logic                    done_valid  [CLIENTS],
    output handle_t                 done_handle [CLIENTS],
    output logic    [   INFO_W-1:0] done_info   [CLIENTS],
    output logic                    done_err    [CLIENTS]
);

  localparam int DEPTH_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int ENDS_W = $clog2(ENDS + 1);

  logic    [      CTX-1:0] busy_q;
  logic    [      CTX-1:0] open_q;
  logic    [      CTX-1:0] err_q;
  logic    [      CTX-1:0] job_q;
  logic    [  COUNT_W-1:0] count_q       [    CTX];
  handle_t                 handle_q      [    CTX];
  logic    [   INFO_W-1:0] info_q        [    CTX];
  logic                    done_valid_q  [CLIENTS];
  handle_t                 done_handle_q [CLIENTS];
  logic    [   INFO_W-1:0] done_info_q   [CLIENTS];
  logic                    done_err_q    [CLIENTS];
  logic    [JOB_SLOTS-1:0] pending_q;
  logic    [      CTX-1:0] finished;
  logic    [      CTX-1:0] retire;
  logic    [      CTX-1:0] take;
  logic    [      CTX-1:0] pending_job;
  handle_t                 pending_handle[    CTX];

  assign failed = err_q;
  assign job_pending = pending_q;
  assign empty = busy_q == '0;

  // a context is finished once no burst can be created and none is outstanding
  always_comb begin
    for (int i = 0; i < CTX; i++) begin
      finished[i] = busy_q[i] && !open_q[i] && count_q[i] == '0;
    end
  end

  // lowest free and lowest finished context of each client
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client

    logic [  DEPTH-1:0] free_set;
    logic [  DEPTH-1:0] finished_set;
    logic [DEPTH_W-1:0] free_pick;
    logic [DEPTH_W-1:0] retire_pick;
    logic [  DEPTH-1:0] retire_set;
    logic [  DEPTH-1:0] take_set;

    assign free_set = ~busy_q[c*DEPTH+:DEPTH];
    assign finished_set = finished[c*DEPTH+:DEPTH];

    always_comb begin
      free_pick   = '0;
      retire_pick = '0;
      for (int i = DEPTH - 1; i >= 0; i--) begin
        if (free_set[i]) begin
          free_pick = DEPTH_W'(i);
        end
        if (finished_set[i]) begin
          retire_pick = DEPTH_W'(i);
        end
      end
    end

    assign alloc_ready[c] = |free_set;
    assign alloc_index[c] = CTX_W'(c * DEPTH) + CTX_W'(free_pick);

    always_comb begin
      retire_set = '0;
      take_set   = '0;
      if (|finished_set) begin
        retire_set[retire_pick] = 1'b1;
      end
      if (alloc_valid[c] && |free_set) begin
        take_set[free_pick] = 1'b1;
      end
    end

    assign retire[c*DEPTH+:DEPTH] = retire_set;
    assign take[c*DEPTH+:DEPTH]   = take_set;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        done_valid_q[c] <= 1'b0;
      end else begin
        done_valid_q[c] <= |finished_set;
      end
    end

    always_ff @(posedge clk) begin
      done_handle_q[c] <= handle_q[c*DEPTH+int'(retire_pick)];
      done_info_q[c]   <= info_q[c*DEPTH+int'(retire_pick)];
      done_err_q[c]    <= err_q[c*DEPTH+int'(retire_pick)];
    end

    assign done_valid[c]  = done_valid_q[c] && rst_n;
    assign done_handle[c] = done_handle_q[c];
    assign done_info[c]   = done_info_q[c];
    assign done_err[c]    = done_err_q[c];

  end

  // events are decoded and registered before they reach the counters, to keep
  // the arbitration off the counter path
  for (genvar i = 0; i < CTX; i++) begin : g_ctx

    localparam int CLIENT = i / DEPTH;

    logic              created;
    logic              closed;
    logic              fail;
    logic [ENDS_W-1:0] ended;
    logic              created_q;
    logic              closed_q;
    logic              fail_q;
    logic [ENDS_W-1:0] ended_q;

    always_comb begin
      created = create_valid[CLIENT] && create_index[CLIENT] == CTX_W'(i);
      closed  = close_valid[CLIENT] && close_index[CLIENT] == CTX_W'(i);
      fail    = closed && close_err[CLIENT];
      ended   = '0;
      for (int e = 0; e < ENDS; e++) begin
        if (end_valid[e] && end_index[e] == CTX_W'(i)) begin
          ended = ended + 1'b1;
          fail  = fail || end_err[e];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        created_q <= 1'b0;
        closed_q  <= 1'b0;
        fail_q    <= 1'b0;
        ended_q   <= '0;
      end else begin
        created_q <= created;
        closed_q  <= closed;
        fail_q    <= fail;
        ended_q   <= ended;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy_q[i]  <= 1'b0;
        open_q[i]  <= 1'b0;
        err_q[i]   <= 1'b0;
        job_q[i]   <= 1'b0;
        count_q[i] <= '0;
      end else if (take[i]) begin
        busy_q[i]  <= 1'b1;
        open_q[i]  <= 1'b1;
        err_q[i]   <= 1'b0;
        job_q[i]   <= alloc_job[CLIENT];
        count_q[i] <= '0;
      end else if (retire[i]) begin
        busy_q[i] <= 1'b0;
      end else if (busy_q[i]) begin
        if (closed_q) begin
          open_q[i] <= 1'b0;
        end
        err_q[i]   <= err_q[i] || fail_q;
        count_q[i] <= count_q[i] + COUNT_W'(created_q) - COUNT_W'(ended_q);
      end
    end

    always_ff @(posedge clk) begin
      if (take[i]) begin
        handle_q[i] <= alloc_handle[CLIENT];
        info_q[i]   <= alloc_info[CLIENT];
      end
    end

  end

  // requests of each job not yet finished, from the next state so that it
  // rises with the request and falls with its done
  always_comb begin
    for (int i = 0; i < CTX; i++) begin
      if (take[i]) begin
        pending_job[i] = alloc_job[i/DEPTH];
        pending_handle[i] = alloc_handle[i/DEPTH];
      end else begin
        pending_job[i] = busy_q[i] && !retire[i] && job_q[i];
        pending_handle[i] = handle_q[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int h = 0; h < JOB_SLOTS; h++) begin
        pending_q[h] <= 1'b0;
        for (int i = 0; i < CTX; i++) begin
          if (pending_job[i] && pending_handle[i] == HANDLE_W'(h)) begin
            pending_q[h] <= 1'b1;
          end
        end
      end
    end
  end

endmodule
