module hk_demap_lint
  import hk_pkg::*;
#(
    parameter int LLR_W = 6
) (
    input logic clk,
    input logic rst_n,

    // symbol stream
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,
    input  logic [SYM_TDATA_W-1:0] s_axis_tdata,
    input  logic                   s_axis_tuser,
    input  logic                   s_axis_tlast,

    // tag lookup
    output logic    lookup_valid,
    input  logic    lookup_ready,
    output tag_t    lookup_tag,
    input  logic    lookup_rsp_valid,
    input  logic    lookup_rsp_hit,
    input  handle_t lookup_rsp_handle,
    output logic    dropped,

    // slot binding
    output logic                    bind_req_valid,
    input  logic                    bind_req_ready,
    output handle_t                 bind_req_handle,
    output proc_t                   bind_req_proc,
    output logic                    bind_req_new_data,
    input  logic                    bind_ack_valid,
    input  handle_t                 bind_ack_handle,
    input  logic                    bind_ack_dropped,
    input  logic    [SB_SLOT_W-1:0] bind_ack_slot,
    input  logic                    bind_ack_err,
    input  status_e                 bind_ack_status,

    // LLR stream
    output logic                               llr_valid,
    input  logic                               llr_ready,
    output handle_t                            llr_handle,
    output logic    [SB_SLOT_W-1:0]            llr_slot,
    output logic    [          2:0]            llr_count,
    output logic    [          3:0][LLR_W-1:0] llr_llr,
    output logic                               llr_last,

    // job control
    output logic                     ctx_req_valid,
    input  logic                     ctx_req_ready,
    output handle_t                  ctx_req_handle,
    input  logic                     ctx_rsp_valid,
    input  job_ctx_t                 ctx_rsp_ctx,
    output logic                     evt_valid,
    input  logic                     evt_ready,
    output job_evt_t                 evt,
    input  logic     [JOB_SLOTS-1:0] kill
);

  hk_tag_if tag_bus ();
  hk_bind_if bind_bus ();
  hk_llr_if #(.LLR_W(LLR_W)) llr_bus ();
  hk_ctx_if ctx_bus ();
  hk_evt_if evt_bus ();
  hk_kill_if kill_bus ();

  hk_demap #(
      .LLR_W(LLR_W)
  ) u_demap (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .s_axis_tlast(s_axis_tlast),
      .tag(tag_bus),
      .binding(bind_bus),
      .llr(llr_bus),
      .ctx(ctx_bus),
      .evt(evt_bus),
      .kill(kill_bus)
  );

  assign lookup_valid = tag_bus.lookup_valid;
  assign tag_bus.lookup_ready = lookup_ready;
  assign lookup_tag = tag_bus.lookup_tag;
  assign tag_bus.rsp_valid = lookup_rsp_valid;
  assign tag_bus.rsp_hit = lookup_rsp_hit;
  assign tag_bus.rsp_handle = lookup_rsp_handle;
  assign dropped = tag_bus.dropped;

  assign bind_req_valid = bind_bus.req_valid;
  assign bind_bus.req_ready = bind_req_ready;
  assign bind_req_handle = bind_bus.req_handle;
  assign bind_req_proc = bind_bus.req_proc;
  assign bind_req_new_data = bind_bus.req_new_data;
  assign bind_bus.ack_valid = bind_ack_valid;
  assign bind_bus.ack_handle = bind_ack_handle;
  assign bind_bus.ack_dropped = bind_ack_dropped;
  assign bind_bus.ack_slot = bind_ack_slot;
  assign bind_bus.ack_err = bind_ack_err;
  assign bind_bus.ack_status = bind_ack_status;

  assign llr_valid = llr_bus.valid;
  assign llr_bus.ready = llr_ready;
  assign llr_handle = llr_bus.handle;
  assign llr_slot = llr_bus.slot;
  assign llr_count = llr_bus.count;
  assign llr_llr = llr_bus.llr;
  assign llr_last = llr_bus.last;

  assign ctx_req_valid = ctx_bus.req_valid;
  assign ctx_bus.req_ready = ctx_req_ready;
  assign ctx_req_handle = ctx_bus.req_handle;
  assign ctx_bus.rsp_valid = ctx_rsp_valid;
  assign ctx_bus.rsp_ctx = ctx_rsp_ctx;

  assign evt_valid = evt_bus.valid;
  assign evt_bus.ready = evt_ready;
  assign evt = evt_bus.evt;

  assign kill_bus.kill = kill;

endmodule
