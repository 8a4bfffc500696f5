module hk_mutant20_lane_formal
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
    input logic [JOB_SLOTS-1:0] kill,
    input logic out_valid,
    input logic [BUF_W-1:0] out_buf,
    input handle_t out_handle,
    input logic [ITER_W-1:0] out_half_iters,
    input logic out_nonconv,
    input logic [7:0] out_rd_data,
    input logic ctx_req_ready,
    input logic ctx_rsp_valid,
    input logic [K_W-1:0] ctx_k,
    input logic [K_W-1:0] ctx_filler,
    input crc_sel_e ctx_crc_sel,
    input logic [31:0] ctx_crc_poly,
    input logic [AXI_ADDR_W-1:0] ctx_data_addr,
    input logic req_space,
    input logic pad_done,
    input logic [HELD_W-1:0] beats_held,
    input logic accepted,
    input logic [SLOT_W-1:0] accepted_tag,
    input logic finished,
    input logic [SLOT_W-1:0] finished_tag,
    input logic done_valid,
    input logic [SLOT_W-1:0] done_tag,
    input logic done_err
);

  // reset in the first cycle
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q;

  // the first states of read_state_e in hk_out_lane, which a hierarchical name cannot reach
  localparam logic [2:0] READ_IDLE = 3'd0;
  localparam logic [2:0] READ_CTX_REQ = 3'd1;
  localparam logic [2:0] READ_CTX_WAIT = 3'd2;

  // responses come exactly while the lane waits, as a_response_when_waiting proves in hk_crc_out
  always_comb begin
    if (rst_n) begin
      assume (ctx_rsp_valid == (u_gold.read_q == READ_CTX_WAIT));
    end
  end

  logic gold_out_ready;
  logic gold_out_rd_en;
  logic [BYTE_W-1:0] gold_out_rd_addr;
  logic gold_out_release;
  logic [BUF_W-1:0] gold_out_release_buf;
  logic gold_ctx_req_valid;
  handle_t gold_ctx_req_handle;
  logic gold_req_push;
  logic [AXI_ADDR_W-1:0] gold_req_addr;
  logic [DMA_LEN_W-1:0] gold_req_beats;
  handle_t gold_req_handle;
  logic [SLOT_W-1:0] gold_req_tag;
  logic [K_W-1:0] gold_job_bytes;
  logic gold_byte_valid;
  logic [7:0] gold_byte_data;
  logic gold_pad;
  logic gold_evt_valid;
  job_evt_t gold_evt;

  logic mutant_out_ready;
  logic mutant_out_rd_en;
  logic [BYTE_W-1:0] mutant_out_rd_addr;
  logic mutant_out_release;
  logic [BUF_W-1:0] mutant_out_release_buf;
  logic mutant_ctx_req_valid;
  handle_t mutant_ctx_req_handle;
  logic mutant_req_push;
  logic [AXI_ADDR_W-1:0] mutant_req_addr;
  logic [DMA_LEN_W-1:0] mutant_req_beats;
  handle_t mutant_req_handle;
  logic [SLOT_W-1:0] mutant_req_tag;
  logic [K_W-1:0] mutant_job_bytes;
  logic mutant_byte_valid;
  logic [7:0] mutant_byte_data;
  logic mutant_pad;
  logic mutant_evt_valid;
  job_evt_t mutant_evt;

  hk_out_lane #(
      .BUF_W     (BUF_W),
      .BYTE_W    (BYTE_W),
      .JOBS      (JOBS),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill),
      .out_valid(out_valid),
      .out_buf(out_buf),
      .out_handle(out_handle),
      .out_half_iters(out_half_iters),
      .out_nonconv(out_nonconv),
      .out_rd_data(out_rd_data),
      .ctx_req_ready(ctx_req_ready),
      .ctx_rsp_valid(ctx_rsp_valid),
      .ctx_k(ctx_k),
      .ctx_filler(ctx_filler),
      .ctx_crc_sel(ctx_crc_sel),
      .ctx_crc_poly(ctx_crc_poly),
      .ctx_data_addr(ctx_data_addr),
      .req_space(req_space),
      .pad_done(pad_done),
      .beats_held(beats_held),
      .accepted(accepted),
      .accepted_tag(accepted_tag),
      .finished(finished),
      .finished_tag(finished_tag),
      .done_valid(done_valid),
      .done_tag(done_tag),
      .done_err(done_err),
      .out_ready(gold_out_ready),
      .out_rd_en(gold_out_rd_en),
      .out_rd_addr(gold_out_rd_addr),
      .out_release(gold_out_release),
      .out_release_buf(gold_out_release_buf),
      .ctx_req_valid(gold_ctx_req_valid),
      .ctx_req_handle(gold_ctx_req_handle),
      .req_push(gold_req_push),
      .req_addr(gold_req_addr),
      .req_beats(gold_req_beats),
      .req_handle(gold_req_handle),
      .req_tag(gold_req_tag),
      .job_bytes(gold_job_bytes),
      .byte_valid(gold_byte_valid),
      .byte_data(gold_byte_data),
      .pad(gold_pad),
      .evt_valid(gold_evt_valid),
      .evt(gold_evt)
  );

  hk_out_lane_mutant #(
      .BUF_W     (BUF_W),
      .BYTE_W    (BYTE_W),
      .JOBS      (JOBS),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill),
      .out_valid(out_valid),
      .out_buf(out_buf),
      .out_handle(out_handle),
      .out_half_iters(out_half_iters),
      .out_nonconv(out_nonconv),
      .out_rd_data(out_rd_data),
      .ctx_req_ready(ctx_req_ready),
      .ctx_rsp_valid(ctx_rsp_valid),
      .ctx_k(ctx_k),
      .ctx_filler(ctx_filler),
      .ctx_crc_sel(ctx_crc_sel),
      .ctx_crc_poly(ctx_crc_poly),
      .ctx_data_addr(ctx_data_addr),
      .req_space(req_space),
      .pad_done(pad_done),
      .beats_held(beats_held),
      .accepted(accepted),
      .accepted_tag(accepted_tag),
      .finished(finished),
      .finished_tag(finished_tag),
      .done_valid(done_valid),
      .done_tag(done_tag),
      .done_err(done_err),
      .out_ready(mutant_out_ready),
      .out_rd_en(mutant_out_rd_en),
      .out_rd_addr(mutant_out_rd_addr),
      .out_release(mutant_out_release),
      .out_release_buf(mutant_out_release_buf),
      .ctx_req_valid(mutant_ctx_req_valid),
      .ctx_req_handle(mutant_ctx_req_handle),
      .req_push(mutant_req_push),
      .req_addr(mutant_req_addr),
      .req_beats(mutant_req_beats),
      .req_handle(mutant_req_handle),
      .req_tag(mutant_req_tag),
      .job_bytes(mutant_job_bytes),
      .byte_valid(mutant_byte_valid),
      .byte_data(mutant_byte_data),
      .pad(mutant_pad),
      .evt_valid(mutant_evt_valid),
      .evt(mutant_evt)
  );

  // both lanes power up in the same state, then take the reset together
  always_comb begin
    if (first_q) begin
      assume (u_mutant.read_q == u_gold.read_q);
      assume (u_mutant.read_tag_q == u_gold.read_tag_q);
      assume (u_mutant.data_valid_q == u_gold.data_valid_q);
      assume (u_mutant.released_q == u_gold.released_q);
      assume (u_mutant.out_release == u_gold.out_release);
      assume (u_mutant.read_buf_q == u_gold.read_buf_q);
      assume (u_mutant.no_crc_q == u_gold.no_crc_q);
      assume (u_mutant.addr_q == u_gold.addr_q);
      assume (u_mutant.left_q == u_gold.left_q);
      assume (u_mutant.job_bytes == u_gold.job_bytes);
      assume (u_mutant.req_addr == u_gold.req_addr);
      assume (u_mutant.req_beats == u_gold.req_beats);
      assume (u_mutant.job_valid_q == u_gold.job_valid_q);
      assume (u_mutant.job_handle_q == u_gold.job_handle_q);
      assume (u_mutant.job_half_iters_q == u_gold.job_half_iters_q);
      assume (u_mutant.job_nonconv_q == u_gold.job_nonconv_q);
      assume (u_mutant.job_crc_ok_q == u_gold.job_crc_ok_q);
      assume (u_mutant.job_read_done_q == u_gold.job_read_done_q);
      assume (u_mutant.job_pushed_q == u_gold.job_pushed_q);
      assume (u_mutant.job_sent_q == u_gold.job_sent_q);
      assume (u_mutant.job_accepted_q == u_gold.job_accepted_q);
      assume (u_mutant.job_done_q == u_gold.job_done_q);
      assume (u_mutant.job_err_q == u_gold.job_err_q);
      assume (u_mutant.job_killed_q == u_gold.job_killed_q);
      assume (u_mutant.job_error_sent_q == u_gold.job_error_sent_q);
      assume (u_mutant.job_released_q == u_gold.job_released_q);
      assume (u_mutant.u_engine.build_q == u_gold.u_engine.build_q);
      assume (u_mutant.u_engine.poly_q == u_gold.u_engine.poly_q);
      assume (u_mutant.u_engine.table_q == u_gold.u_engine.table_q);
      assume (u_mutant.u_engine.remainder_q == u_gold.u_engine.remainder_q);
    end
  end

  // the read address counts only with its enable, and the request fields and block length
  // only with the push that hands them to the packer
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_same_out_ready : assert (mutant_out_ready == gold_out_ready);
      a_same_out_rd_en : assert (mutant_out_rd_en == gold_out_rd_en);
      a_same_out_rd_addr : assert (!gold_out_rd_en || mutant_out_rd_addr == gold_out_rd_addr);
      a_same_out_release : assert (mutant_out_release == gold_out_release);
      a_same_out_release_buf : assert (mutant_out_release_buf == gold_out_release_buf);
      a_same_ctx_req_valid : assert (mutant_ctx_req_valid == gold_ctx_req_valid);
      a_same_ctx_req_handle : assert (mutant_ctx_req_handle == gold_ctx_req_handle);
      a_same_req_push : assert (mutant_req_push == gold_req_push);
      a_same_req_addr : assert (!gold_req_push || mutant_req_addr == gold_req_addr);
      a_same_req_beats : assert (!gold_req_push || mutant_req_beats == gold_req_beats);
      a_same_req_handle : assert (mutant_req_handle == gold_req_handle);
      a_same_req_tag : assert (mutant_req_tag == gold_req_tag);
      a_same_job_bytes : assert (!gold_req_push || mutant_job_bytes == gold_job_bytes);
      a_same_byte_valid : assert (mutant_byte_valid == gold_byte_valid);
      a_same_byte_data : assert (mutant_byte_data == gold_byte_data);
      a_same_pad : assert (mutant_pad == gold_pad);
      a_same_evt_valid : assert (mutant_evt_valid == gold_evt_valid);
      a_same_evt : assert (mutant_evt == gold_evt);
    end
  end

  // Induction strengthening, proved with the rest: the lanes differ only in the registers that
  // a context response loads, and only before the lane has taken its context. The reset
  // cycle can load them from the state before reset, differently in the two lanes.
  logic before_context;

  assign before_context = u_gold.read_q == READ_IDLE || u_gold.read_q == READ_CTX_REQ
      || u_gold.read_q == READ_CTX_WAIT;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_same_state_read_q : assert (u_mutant.read_q == u_gold.read_q);
      a_same_state_read_tag_q : assert (u_mutant.read_tag_q == u_gold.read_tag_q);
      a_same_state_data_valid_q : assert (u_mutant.data_valid_q == u_gold.data_valid_q);
      a_same_state_released_q : assert (u_mutant.released_q == u_gold.released_q);
      a_same_state_out_release : assert (u_mutant.out_release == u_gold.out_release);
      a_same_state_read_buf_q : assert (u_mutant.read_buf_q == u_gold.read_buf_q);
      a_same_state_job_valid_q : assert (u_mutant.job_valid_q == u_gold.job_valid_q);
      a_same_state_job_handle_q : assert (u_mutant.job_handle_q == u_gold.job_handle_q);
      a_same_state_job_half_iters_q : assert (u_mutant.job_half_iters_q == u_gold.job_half_iters_q);
      a_same_state_job_nonconv_q : assert (u_mutant.job_nonconv_q == u_gold.job_nonconv_q);
      a_same_state_job_crc_ok_q : assert (u_mutant.job_crc_ok_q == u_gold.job_crc_ok_q);
      a_same_state_job_read_done_q : assert (u_mutant.job_read_done_q == u_gold.job_read_done_q);
      a_same_state_job_pushed_q : assert (u_mutant.job_pushed_q == u_gold.job_pushed_q);
      a_same_state_job_sent_q : assert (u_mutant.job_sent_q == u_gold.job_sent_q);
      a_same_state_job_accepted_q : assert (u_mutant.job_accepted_q == u_gold.job_accepted_q);
      a_same_state_job_done_q : assert (u_mutant.job_done_q == u_gold.job_done_q);
      a_same_state_job_err_q : assert (u_mutant.job_err_q == u_gold.job_err_q);
      a_same_state_job_killed_q : assert (u_mutant.job_killed_q == u_gold.job_killed_q);
      a_same_state_job_error_sent_q : assert (u_mutant.job_error_sent_q == u_gold.job_error_sent_q);
      a_same_state_job_released_q : assert (u_mutant.job_released_q == u_gold.job_released_q);
      a_same_state_build_q : assert (u_mutant.u_engine.build_q == u_gold.u_engine.build_q);
      a_same_state_poly_q : assert (u_mutant.u_engine.poly_q == u_gold.u_engine.poly_q);
      a_same_state_table_q : assert (u_mutant.u_engine.table_q == u_gold.u_engine.table_q);
      a_same_state_remainder_q :
      assert (u_mutant.u_engine.remainder_q == u_gold.u_engine.remainder_q);
      a_same_state_no_crc_q : assert (before_context || u_mutant.no_crc_q == u_gold.no_crc_q);
      a_same_state_addr_q : assert (before_context || u_mutant.addr_q == u_gold.addr_q);
      a_same_state_left_q : assert (before_context || u_mutant.left_q == u_gold.left_q);
      a_same_state_job_bytes : assert (before_context || u_mutant.job_bytes == u_gold.job_bytes);
      a_same_state_req_addr : assert (before_context || u_mutant.req_addr == u_gold.req_addr);
      a_same_state_req_beats : assert (before_context || u_mutant.req_beats == u_gold.req_beats);
      a_no_data_before_context : assert (!before_context || !u_gold.data_valid_q);
    end
  end

  // a block goes out through the lane
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_block_pushed : cover (gold_req_push);
    end
  end

endmodule
