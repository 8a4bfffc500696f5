module hk_jobq_live_chk
  import hk_pkg::*;
#(
    parameter int ABORT_LIMIT = 2000
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic    [JOB_SLOTS-1:0] busy,
    input ring_t                   ring_of        [JOB_SLOTS],
    input logic    [NUM_RINGS-1:0] aborting,
    input logic    [NUM_RINGS-1:0] cq_blocked,
    input logic                    alloc_valid,
    input handle_t                 alloc_handle,
    input logic                    cpl_done_valid,
    input handle_t                 cpl_done_handle,
    input logic    [         15:0] dma_timeout
);

  // A DMA_TIMEOUT above its reset value lets the reads and writes of a killed job, which its
  // record waits for, run that much longer, so the bound grows by the largest excess since reset.
  localparam int AGE_W = $clog2(ABORT_LIMIT + 2 + 65536);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  logic [JOB_SLOTS-1:0] recorded_q;
  logic [JOB_SLOTS-1:0] waiting;
  logic [JOB_SLOTS-1:0] counting;
  logic [    AGE_W-1:0] abort_age_q[JOB_SLOTS];
  logic [         15:0] timeout_max_q;
  logic [    AGE_W-1:0] limit;

  // a job of an aborting ring whose record is not yet written
  always_comb begin
    for (int h = 0; h < JOB_SLOTS; h++) begin
      waiting[h] = busy[h] && !recorded_q[h] && aborting[ring_of[h]]
          && !(cpl_done_valid && cpl_done_handle == HANDLE_W'(h));
      counting[h] = waiting[h] && !cq_blocked[ring_of[h]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_max_q <= 16'(DMA_TIMEOUT_DEFAULT);
    end else if (dma_timeout > timeout_max_q) begin
      timeout_max_q <= dma_timeout;
    end
  end

  assign limit = AGE_W'(ABORT_LIMIT) + AGE_W'(timeout_max_q) - AGE_W'(DMA_TIMEOUT_DEFAULT);

  // cycles of the abort while the queue has space
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recorded_q <= '0;
      for (int h = 0; h < JOB_SLOTS; h++) abort_age_q[h] <= '0;
    end else begin
      for (int h = 0; h < JOB_SLOTS; h++) begin
        if (alloc_valid && alloc_handle == HANDLE_W'(h)) begin
          recorded_q[h] <= 1'b0;
        end else if (cpl_done_valid && cpl_done_handle == HANDLE_W'(h)) begin
          recorded_q[h] <= 1'b1;
        end
        if (!waiting[h]) begin
          abort_age_q[h] <= '0;
        end else if (counting[h] && abort_age_q[h] != AGE_MAX) begin
          abort_age_q[h] <= abort_age_q[h] + 1'b1;
        end
      end
    end
  end

  for (genvar h = 0; h < JOB_SLOTS; h++) begin : g_slot
    a_abort_record_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) abort_age_q[h] <= limit);
  end

endmodule

bind hk_regs_jobq hk_jobq_live_chk u_hk_jobq_live_chk (
    .clk(clk),
    .rst_n(rst_n),
    .busy(busy),
    .ring_of(ring_of),
    .aborting(ring_aborting),
    .cq_blocked(ring_cq_blocked),
    .alloc_valid(alloc_valid),
    .alloc_handle(alloc_handle),
    .cpl_done_valid(cpl_done_valid),
    .cpl_done_handle(cpl_done_handle),
    .dma_timeout(csr.dma_timeout)
);
