interface hk_ctx_if;
  import hk_pkg::*;

  logic     req_valid;
  logic     req_ready;
  handle_t  req_handle;
  logic     rsp_valid;
  job_ctx_t rsp_ctx;

  modport unit(output req_valid, output req_handle, input req_ready, input rsp_valid, input rsp_ctx);
  modport jobq(input req_valid, input req_handle, output req_ready, output rsp_valid, output rsp_ctx);
endinterface
