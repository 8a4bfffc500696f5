module hk_mutant20_side
  import hk_pkg::*;
#(
    parameter  int BUF_W      = 2,
    parameter  int BYTE_W     = 4,
    parameter  int JOBS       = 4,
    parameter  int FIFO_DEPTH = 4,
    localparam int SLOT_W     = $clog2(JOBS),
    localparam int HELD_W     = $clog2(FIFO_DEPTH + 1)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic     [ JOB_SLOTS-1:0] kill,
    input  logic                      out_valid,
    input  logic     [     BUF_W-1:0] out_buf,
    input  handle_t                   out_handle,
    input  logic     [    ITER_W-1:0] out_half_iters,
    input  logic                      out_nonconv,
    input  logic     [           7:0] out_rd_data,
    input  logic                      ctx_req_ready,
    input  logic                      ctx_rsp_valid,
    input  logic     [       K_W-1:0] ctx_k,
    input  logic     [       K_W-1:0] ctx_filler,
    input  crc_sel_e                  ctx_crc_sel,
    input  logic     [          31:0] ctx_crc_poly,
    input  logic     [AXI_ADDR_W-1:0] ctx_data_addr,
    input  logic                      req_space,
    input  logic                      pad_done,
    input  logic     [    HELD_W-1:0] beats_held,
    input  logic                      accepted,
    input  logic     [    SLOT_W-1:0] accepted_tag,
    input  logic                      finished,
    input  logic     [    SLOT_W-1:0] finished_tag,
    input  logic                      done_valid,
    input  logic     [    SLOT_W-1:0] done_tag,
    input  logic                      done_err,
    output logic     [         511:0] seen,
    output logic                      rd_en,
    output logic     [    BYTE_W-1:0] rd_addr,
    output logic                      push,
    output logic     [         127:0] pushed
);

  logic                      out_ready;
  logic                      out_release;
  logic     [     BUF_W-1:0] out_release_buf;
  logic                      ctx_req_valid;
  handle_t                   ctx_req_handle;
  logic     [AXI_ADDR_W-1:0] req_addr;
  logic     [ DMA_LEN_W-1:0] req_beats;
  handle_t                   req_handle;
  logic     [    SLOT_W-1:0] req_tag;
  logic     [       K_W-1:0] job_bytes;
  logic                      byte_valid;
  logic     [           7:0] byte_data;
  logic                      pad;
  logic                      evt_valid;
  job_evt_t                  evt;

  hk_out_lane #(
      .BUF_W     (BUF_W),
      .BYTE_W    (BYTE_W),
      .JOBS      (JOBS),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_lane (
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
      .out_ready(out_ready),
      .out_rd_en(rd_en),
      .out_rd_addr(rd_addr),
      .out_release(out_release),
      .out_release_buf(out_release_buf),
      .ctx_req_valid(ctx_req_valid),
      .ctx_req_handle(ctx_req_handle),
      .req_push(push),
      .req_addr(req_addr),
      .req_beats(req_beats),
      .req_handle(req_handle),
      .req_tag(req_tag),
      .job_bytes(job_bytes),
      .byte_valid(byte_valid),
      .byte_data(byte_data),
      .pad(pad),
      .evt_valid(evt_valid),
      .evt(evt)
  );

  // the outputs compared in every cycle, and the request fields that a push hands on
  assign seen = 512'({
    out_ready,
    out_release,
    out_release_buf,
    ctx_req_valid,
    ctx_req_handle,
    req_handle,
    req_tag,
    byte_valid,
    byte_data,
    pad,
    evt_valid,
    evt
  });

  assign pushed = 128'({req_addr, req_beats, job_bytes});

endmodule
