module hk_mutant20_formal
  import hk_pkg::*;
#(
    parameter  int BUF_W      = 2,
    parameter  int BYTE_W     = 4,
    localparam int JOBS       = 4,
    localparam int FIFO_DEPTH = 4,
    localparam int SLOT_W     = $clog2(JOBS),
    localparam int HELD_W     = $clog2(FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic hd_chk_valid,
    input logic [BUF_W-1:0] hd_chk_buf,
    input handle_t hd_chk_handle,
    input logic [7:0] hd_chk_rd_data,
    input logic hd_out_valid,
    input logic [BUF_W-1:0] hd_out_buf,
    input handle_t hd_out_handle,
    input logic [ITER_W-1:0] hd_out_half_iters,
    input logic hd_out_nonconv,
    input logic [7:0] hd_out_rd_data,
    input logic ctx_req_ready,
    input logic ctx_rsp_valid,
    input job_ctx_t ctx_rsp_ctx,
    input logic evt_ready,
    input logic [JOB_SLOTS-1:0] kill_kill,
    input logic dma_req_ready,
    input logic dma_data_ready,
    input logic dma_done_valid,
    input handle_t dma_done_handle,
    input logic dma_done_spill,
    input proc_t dma_done_proc,
    input logic [3:0] dma_done_tag,
    input logic dma_done_err,
    input logic stat_upd_valid,
    input ring_t stat_upd_ring,
    input logic stat_upd_ok,
    input logic stat_upd_decode,
    input logic stat_upd_crc_fail,
    input logic stat_upd_nonconv,
    input logic [ITER_W-1:0] stat_upd_half_iters,
    input logic [K_W-1:0] stat_upd_bits,
    input logic stat_rd_en,
    input ring_t stat_rd_ring,
    input logic [2:0] stat_rd_index,
    input logic stat_clear,
    input ring_t stat_clear_ring
);

  // reset in the first cycle
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q;

  // the wait state of read_state_e in hk_out_lane, which a hierarchical name cannot reach
  localparam logic [2:0] READ_CTX_WAIT = 3'd2;

  // hk_crc_out with every input free but the context responses
  hk_hd_if #(
      .BUF_W (BUF_W),
      .BYTE_W(BYTE_W)
  ) hd ();
  hk_ctx_if ctx ();
  hk_evt_if evt ();
  hk_kill_if kill ();
  hk_dma_wr_if dma ();
  hk_stat_if stat ();

  // inputs of the unit
  assign hd.chk_valid = hd_chk_valid;
  assign hd.chk_buf = hd_chk_buf;
  assign hd.chk_handle = hd_chk_handle;
  assign hd.chk_rd_data = hd_chk_rd_data;
  assign hd.out_valid = hd_out_valid;
  assign hd.out_buf = hd_out_buf;
  assign hd.out_handle = hd_out_handle;
  assign hd.out_half_iters = hd_out_half_iters;
  assign hd.out_nonconv = hd_out_nonconv;
  assign hd.out_rd_data = hd_out_rd_data;
  assign ctx.req_ready = ctx_req_ready;
  assign ctx.rsp_valid = ctx_rsp_valid;
  assign ctx.rsp_ctx = ctx_rsp_ctx;
  assign evt.ready = evt_ready;
  assign kill.kill = kill_kill;
  assign dma.req_ready = dma_req_ready;
  assign dma.data_ready = dma_data_ready;
  assign dma.done_valid = dma_done_valid;
  assign dma.done_handle = dma_done_handle;
  assign dma.done_spill = dma_done_spill;
  assign dma.done_proc = dma_done_proc;
  assign dma.done_tag = dma_done_tag;
  assign dma.done_err = dma_done_err;
  assign stat.upd_valid = stat_upd_valid;
  assign stat.upd_ring = stat_upd_ring;
  assign stat.upd_ok = stat_upd_ok;
  assign stat.upd_decode = stat_upd_decode;
  assign stat.upd_crc_fail = stat_upd_crc_fail;
  assign stat.upd_nonconv = stat_upd_nonconv;
  assign stat.upd_half_iters = stat_upd_half_iters;
  assign stat.upd_bits = stat_upd_bits;
  assign stat.rd_en = stat_rd_en;
  assign stat.rd_ring = stat_rd_ring;
  assign stat.rd_index = stat_rd_index;
  assign stat.clear = stat_clear;
  assign stat.clear_ring = stat_clear_ring;

  hk_crc_out #(
      .BUF_W (BUF_W),
      .BYTE_W(BYTE_W)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .hd   (hd.crc),
      .ctx  (ctx.unit),
      .evt  (evt.unit),
      .kill (kill.unit),
      .dma  (dma.client),
      .stat (stat.stats)
  );

  // hk_regs_jobq answers each accepted context request in the next cycle, and only then
  logic granted_q;

  always_ff @(posedge clk) begin
    granted_q <= rst_n && ctx.req_valid && ctx.req_ready;
  end

  always_comb begin
    if (rst_n) begin
      assume (ctx.rsp_valid == granted_q);
    end
  end

  // the output lane hears a context response exactly in the cycles where it waits for one
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_response_when_waiting :
      assert (u_dut.u_output.ctx_rsp_valid == (u_dut.u_output.read_q == READ_CTX_WAIT));
    end
  end

  // a block goes out through the lane
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_block_pushed : cover (u_dut.u_output.req_push);
    end
  end

endmodule
