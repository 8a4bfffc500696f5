module hk_job_sweep
  import hk_pkg::*;
  import hk_jobq_pkg::*;
#(
    parameter int SLOTS = JOB_SLOTS,
    parameter int RINGS = NUM_RINGS,
    localparam int SLOT_W = $clog2(SLOTS),
    localparam int RING_SEL_W = $clog2(RINGS)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic    [     RINGS-1:0] aborting,
    input  logic    [     SLOTS-1:0] busy,
    input  logic    [     SLOTS-1:0] ended,
    input  logic    [RING_SEL_W-1:0] ring_of          [SLOTS],
    input  logic    [     SLOTS-1:0] posted,
    input  logic    [     SLOTS-1:0] bind_match,
    input  logic    [          15:0] post_timeout,
    input  logic                     post_valid,
    input  logic    [    SLOT_W-1:0] post_handle,
    output logic                     end_valid,
    output logic    [    SLOT_W-1:0] end_handle,
    output status_e                  end_status,
    output logic                     abort_kill_valid,
    output logic    [    SLOT_W-1:0] abort_kill_handle
);

  localparam int PRESCALE_W = $clog2(POST_TICK);

  logic [     SLOTS-1:0] doomed;
  logic                  walk_valid;
  logic [    SLOT_W-1:0] walk_handle;
  logic [PRESCALE_W-1:0] prescale_q;
  logic [    TICK_W-1:0] tick_q;
  logic [    TICK_W-1:0] stamp_q     [SLOTS];
  logic [    SLOT_W-1:0] scan_q;
  logic [    TICK_W-1:0] waited;
  logic                  expiry_due;
  logic                  expire;

  // abort walk, one job per cycle
  always_comb begin
    for (int h = 0; h < SLOTS; h++) begin
      doomed[h] = busy[h] && !ended[h] && aborting[ring_of[h]];
    end
  end

  always_comb begin
    walk_valid  = 1'b0;
    walk_handle = '0;
    for (int h = SLOTS - 1; h >= 0; h--) begin
      if (doomed[h]) begin
        walk_valid  = 1'b1;
        walk_handle = SLOT_W'(h);
      end
    end
  end

  // posting time in units of 1024 cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prescale_q <= '0;
      tick_q <= '0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
      if (prescale_q == '1) begin
        tick_q <= tick_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (post_valid) begin
      stamp_q[post_handle] <= tick_q;
    end
  end

  // expiry scan, paused while an abort walks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_q <= '0;
    end else if (!walk_valid) begin
      scan_q <= scan_q + 1'b1;
    end
  end

  // whole ticks are counted from the posting tick, so a job expires up to one tick past
  // the limit, plus one scan round
  assign waited = tick_q - stamp_q[scan_q];
  assign expiry_due = posted[scan_q] && post_timeout != '0 && waited > TICK_W'(post_timeout);

  // a lookup in the same cycle binds the job instead
  assign expire = !walk_valid && expiry_due && !bind_match[scan_q];

  assign end_valid = walk_valid || expire;
  assign end_handle = walk_valid ? walk_handle : scan_q;
  assign end_status = walk_valid ? ST_ABORTED : ST_NO_BURST;
  assign abort_kill_valid = walk_valid;
  assign abort_kill_handle = walk_handle;

endmodule
