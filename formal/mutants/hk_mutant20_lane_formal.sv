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
      assume (ctx_rsp_valid == (u_gold.u_lane.read_q == READ_CTX_WAIT));
    end
  end

  logic [     511:0] seen_gold;
  logic              rd_en_gold;
  logic [BYTE_W-1:0] rd_addr_gold;
  logic              push_gold;
  logic [     127:0] pushed_gold;
  logic [     511:0] seen_mutant;
  logic              rd_en_mutant;
  logic [BYTE_W-1:0] rd_addr_mutant;
  logic              push_mutant;
  logic [     127:0] pushed_mutant;

  hk_mutant20_side #(
      .BUF_W     (BUF_W),
      .BYTE_W    (BYTE_W),
      .JOBS      (JOBS),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_gold (
      .*,
      .seen(seen_gold),
      .rd_en(rd_en_gold),
      .rd_addr(rd_addr_gold),
      .push(push_gold),
      .pushed(pushed_gold)
  );

  hk_mutant20_side_mutant #(
      .BUF_W     (BUF_W),
      .BYTE_W    (BYTE_W),
      .JOBS      (JOBS),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_mutant (
      .*,
      .seen(seen_mutant),
      .rd_en(rd_en_mutant),
      .rd_addr(rd_addr_mutant),
      .push(push_mutant),
      .pushed(pushed_mutant)
  );

  // both lanes power up in the same state, then take the reset together
  always_comb begin
    if (first_q) begin
      assume (u_mutant.u_lane.read_q == u_gold.u_lane.read_q);
      assume (u_mutant.u_lane.read_tag_q == u_gold.u_lane.read_tag_q);
      assume (u_mutant.u_lane.data_valid_q == u_gold.u_lane.data_valid_q);
      assume (u_mutant.u_lane.released_q == u_gold.u_lane.released_q);
      assume (u_mutant.u_lane.out_release == u_gold.u_lane.out_release);
      assume (u_mutant.u_lane.read_buf_q == u_gold.u_lane.read_buf_q);
      assume (u_mutant.u_lane.no_crc_q == u_gold.u_lane.no_crc_q);
      assume (u_mutant.u_lane.addr_q == u_gold.u_lane.addr_q);
      assume (u_mutant.u_lane.left_q == u_gold.u_lane.left_q);
      assume (u_mutant.u_lane.job_bytes == u_gold.u_lane.job_bytes);
      assume (u_mutant.u_lane.req_addr == u_gold.u_lane.req_addr);
      assume (u_mutant.u_lane.req_beats == u_gold.u_lane.req_beats);
      assume (u_mutant.u_lane.job_valid_q == u_gold.u_lane.job_valid_q);
      assume (u_mutant.u_lane.job_handle_q == u_gold.u_lane.job_handle_q);
      assume (u_mutant.u_lane.job_half_iters_q == u_gold.u_lane.job_half_iters_q);
      assume (u_mutant.u_lane.job_nonconv_q == u_gold.u_lane.job_nonconv_q);
      assume (u_mutant.u_lane.job_crc_ok_q == u_gold.u_lane.job_crc_ok_q);
      assume (u_mutant.u_lane.job_read_done_q == u_gold.u_lane.job_read_done_q);
      assume (u_mutant.u_lane.job_pushed_q == u_gold.u_lane.job_pushed_q);
      assume (u_mutant.u_lane.job_sent_q == u_gold.u_lane.job_sent_q);
      assume (u_mutant.u_lane.job_accepted_q == u_gold.u_lane.job_accepted_q);
      assume (u_mutant.u_lane.job_done_q == u_gold.u_lane.job_done_q);
      assume (u_mutant.u_lane.job_err_q == u_gold.u_lane.job_err_q);
      assume (u_mutant.u_lane.job_killed_q == u_gold.u_lane.job_killed_q);
      assume (u_mutant.u_lane.job_error_sent_q == u_gold.u_lane.job_error_sent_q);
      assume (u_mutant.u_lane.job_released_q == u_gold.u_lane.job_released_q);
      assume (u_mutant.u_lane.u_engine.build_q == u_gold.u_lane.u_engine.build_q);
      assume (u_mutant.u_lane.u_engine.poly_q == u_gold.u_lane.u_engine.poly_q);
      assume (u_mutant.u_lane.u_engine.table_q == u_gold.u_lane.u_engine.table_q);
      assume (u_mutant.u_lane.u_engine.remainder_q == u_gold.u_lane.u_engine.remainder_q);
    end
  end

  // the read address counts only with its enable, and the request fields and block length
  // only with the push that hands them to the packer
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_same_outputs : assert (seen_mutant == seen_gold);
      a_same_rd_en : assert (rd_en_mutant == rd_en_gold);
      a_same_rd_addr : assert (!rd_en_gold || rd_addr_mutant == rd_addr_gold);
      a_same_push : assert (push_mutant == push_gold);
      a_same_pushed : assert (!push_gold || pushed_mutant == pushed_gold);
    end
  end

  // Induction strengthening, proved with the rest: the lanes differ only in the registers that
  // a context response loads, and only before the lane has taken its context. The reset
  // cycle can load them from the state before reset, differently in the two lanes.
  logic before_context;

  assign before_context = u_gold.u_lane.read_q == READ_IDLE || u_gold.u_lane.read_q == READ_CTX_REQ
      || u_gold.u_lane.read_q == READ_CTX_WAIT;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_same_state_read_q : assert (u_mutant.u_lane.read_q == u_gold.u_lane.read_q);
      a_same_state_read_tag_q : assert (u_mutant.u_lane.read_tag_q == u_gold.u_lane.read_tag_q);
      a_same_state_data_valid_q :
      assert (u_mutant.u_lane.data_valid_q == u_gold.u_lane.data_valid_q);
      a_same_state_released_q : assert (u_mutant.u_lane.released_q == u_gold.u_lane.released_q);
      a_same_state_out_release : assert (u_mutant.u_lane.out_release == u_gold.u_lane.out_release);
      a_same_state_read_buf_q : assert (u_mutant.u_lane.read_buf_q == u_gold.u_lane.read_buf_q);
      a_same_state_job_valid_q : assert (u_mutant.u_lane.job_valid_q == u_gold.u_lane.job_valid_q);
      a_same_state_job_handle_q :
      assert (u_mutant.u_lane.job_handle_q == u_gold.u_lane.job_handle_q);
      a_same_state_job_half_iters_q :
      assert (u_mutant.u_lane.job_half_iters_q == u_gold.u_lane.job_half_iters_q);
      a_same_state_job_nonconv_q :
      assert (u_mutant.u_lane.job_nonconv_q == u_gold.u_lane.job_nonconv_q);
      a_same_state_job_crc_ok_q :
      assert (u_mutant.u_lane.job_crc_ok_q == u_gold.u_lane.job_crc_ok_q);
      a_same_state_job_read_done_q :
      assert (u_mutant.u_lane.job_read_done_q == u_gold.u_lane.job_read_done_q);
      a_same_state_job_pushed_q :
      assert (u_mutant.u_lane.job_pushed_q == u_gold.u_lane.job_pushed_q);
      a_same_state_job_sent_q : assert (u_mutant.u_lane.job_sent_q == u_gold.u_lane.job_sent_q);
      a_same_state_job_accepted_q :
      assert (u_mutant.u_lane.job_accepted_q == u_gold.u_lane.job_accepted_q);
      a_same_state_job_done_q : assert (u_mutant.u_lane.job_done_q == u_gold.u_lane.job_done_q);
      a_same_state_job_err_q : assert (u_mutant.u_lane.job_err_q == u_gold.u_lane.job_err_q);
      a_same_state_job_killed_q :
      assert (u_mutant.u_lane.job_killed_q == u_gold.u_lane.job_killed_q);
      a_same_state_job_error_sent_q :
      assert (u_mutant.u_lane.job_error_sent_q == u_gold.u_lane.job_error_sent_q);
      a_same_state_job_released_q :
      assert (u_mutant.u_lane.job_released_q == u_gold.u_lane.job_released_q);
      a_same_state_build_q :
      assert (u_mutant.u_lane.u_engine.build_q == u_gold.u_lane.u_engine.build_q);
      a_same_state_poly_q :
      assert (u_mutant.u_lane.u_engine.poly_q == u_gold.u_lane.u_engine.poly_q);
      a_same_state_table_q :
      assert (u_mutant.u_lane.u_engine.table_q == u_gold.u_lane.u_engine.table_q);
      a_same_state_remainder_q :
      assert (u_mutant.u_lane.u_engine.remainder_q == u_gold.u_lane.u_engine.remainder_q);
      a_same_state_no_crc_q :
      assert (before_context || u_mutant.u_lane.no_crc_q == u_gold.u_lane.no_crc_q);
      a_same_state_addr_q :
      assert (before_context || u_mutant.u_lane.addr_q == u_gold.u_lane.addr_q);
      a_same_state_left_q :
      assert (before_context || u_mutant.u_lane.left_q == u_gold.u_lane.left_q);
      a_same_state_job_bytes :
      assert (before_context || u_mutant.u_lane.job_bytes == u_gold.u_lane.job_bytes);
      a_same_state_req_addr :
      assert (before_context || u_mutant.u_lane.req_addr == u_gold.u_lane.req_addr);
      a_same_state_req_beats :
      assert (before_context || u_mutant.u_lane.req_beats == u_gold.u_lane.req_beats);
      a_no_data_before_context : assert (!before_context || !u_gold.u_lane.data_valid_q);
    end
  end

  // a block goes out through the lane
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_block_pushed : cover (push_gold);
    end
  end

endmodule
