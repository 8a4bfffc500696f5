module hk_enc_lint
  import hk_pkg::*;
#(
    parameter int KMAX = 8192
) (
    input logic clk,
    input logic rst_n,

    // label stream
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [LBL_TDATA_W-1:0] m_axis_tdata,
    output logic                   m_axis_tuser,
    output logic                   m_axis_tlast,

    // encode jobs
    input  logic    job_valid,
    output logic    job_ready,
    input  handle_t job_handle,

    // job control
    output logic                     ctx_req_valid,
    input  logic                     ctx_req_ready,
    output handle_t                  ctx_req_handle,
    input  logic                     ctx_rsp_valid,
    input  job_ctx_t                 ctx_rsp_ctx,
    output logic                     evt_valid,
    input  logic                     evt_ready,
    output job_evt_t                 evt,
    input  logic     [JOB_SLOTS-1:0] kill,

    // payload reads
    output logic                     rd_req_valid,
    input  logic                     rd_req_ready,
    output logic    [AXI_ADDR_W-1:0] rd_req_addr,
    output logic    [ DMA_LEN_W-1:0] rd_req_beats,
    output logic    [ DMA_OFS_W-1:0] rd_req_ofs,
    output handle_t                  rd_req_handle,
    output logic    [           3:0] rd_req_tag,
    input  logic                     rd_data_valid,
    input  logic    [AXI_DATA_W-1:0] rd_data,
    input  logic    [ DMA_OFS_W-1:0] rd_data_ofs,
    input  handle_t                  rd_data_handle,
    input  logic    [           3:0] rd_data_tag,
    input  logic                     rd_data_err,
    input  logic                     rd_done_valid,
    input  handle_t                  rd_done_handle,
    input  logic    [           3:0] rd_done_tag,
    input  logic                     rd_done_err
);

  hk_job_if job_bus ();
  hk_ctx_if ctx_bus ();
  hk_evt_if evt_bus ();
  hk_kill_if kill_bus ();
  hk_dma_rd_if rd_bus ();

  hk_enc #(
      .KMAX(KMAX)
  ) u_enc (
      .clk(clk),
      .rst_n(rst_n),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tuser(m_axis_tuser),
      .m_axis_tlast(m_axis_tlast),
      .job(job_bus),
      .ctx(ctx_bus),
      .evt(evt_bus),
      .kill(kill_bus),
      .payload(rd_bus)
  );

  assign job_bus.valid = job_valid;
  assign job_ready = job_bus.ready;
  assign job_bus.handle = job_handle;

  assign ctx_req_valid = ctx_bus.req_valid;
  assign ctx_bus.req_ready = ctx_req_ready;
  assign ctx_req_handle = ctx_bus.req_handle;
  assign ctx_bus.rsp_valid = ctx_rsp_valid;
  assign ctx_bus.rsp_ctx = ctx_rsp_ctx;

  assign evt_valid = evt_bus.valid;
  assign evt_bus.ready = evt_ready;
  assign evt = evt_bus.evt;

  assign kill_bus.kill = kill;

  assign rd_req_valid = rd_bus.req_valid;
  assign rd_bus.req_ready = rd_req_ready;
  assign rd_req_addr = rd_bus.req_addr;
  assign rd_req_beats = rd_bus.req_beats;
  assign rd_req_ofs = rd_bus.req_ofs;
  assign rd_req_handle = rd_bus.req_handle;
  assign rd_req_tag = rd_bus.req_tag;
  assign rd_bus.data_valid = rd_data_valid;
  assign rd_bus.data = rd_data;
  assign rd_bus.data_ofs = rd_data_ofs;
  assign rd_bus.data_handle = rd_data_handle;
  assign rd_bus.data_tag = rd_data_tag;
  assign rd_bus.data_err = rd_data_err;
  assign rd_bus.done_valid = rd_done_valid;
  assign rd_bus.done_handle = rd_done_handle;
  assign rd_bus.done_tag = rd_done_tag;
  assign rd_bus.done_err = rd_done_err;

endmodule
