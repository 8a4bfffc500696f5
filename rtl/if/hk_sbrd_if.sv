interface hk_sbrd_if #(
    parameter int LLR_W  = 6,
    parameter int ADDR_W = 12
);
  import hk_pkg::*;

  // word reads of the load pass, answered in order
  logic                               req_valid;
  logic                               req_ready;
  logic    [SB_SLOT_W-1:0]            req_slot;
  logic    [   ADDR_W-1:0]            req_addr;

  // rsp_err marks an uncorrectable word
  logic                               rsp_valid;
  logic    [          7:0][LLR_W-1:0] rsp_llr;
  logic                               rsp_err;

  // the load pass is over and the slot is let go
  logic                               end_valid;
  handle_t                            end_handle;
  logic    [SB_SLOT_W-1:0]            end_slot;

  modport src(
      output req_valid,
      output req_slot,
      output req_addr,
      input req_ready,
      input rsp_valid,
      input rsp_llr,
      input rsp_err,
      output end_valid,
      output end_handle,
      output end_slot
  );
  modport dst(
      input req_valid,
      input req_slot,
      input req_addr,
      output req_ready,
      output rsp_valid,
      output rsp_llr,
      output rsp_err,
      input end_valid,
      input end_handle,
      input end_slot
  );
endinterface
