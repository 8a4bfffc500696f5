interface hk_cmb_if #(
    parameter int LLR_W  = 6,
    parameter int ADDR_W = 12
);
  import hk_pkg::*;

  // one read-modify-write of a soft buffer word, lanes outside the mask untouched
  logic                               valid;
  logic                               ready;
  handle_t                            handle;
  logic    [SB_SLOT_W-1:0]            slot;
  logic    [   ADDR_W-1:0]            addr;
  logic    [          7:0]            mask;
  logic    [          7:0][LLR_W-1:0] llr;

  modport src(
      output valid,
      output handle,
      output slot,
      output addr,
      output mask,
      output llr,
      input ready
  );
  modport dst(
      input valid,
      input handle,
      input slot,
      input addr,
      input mask,
      input llr,
      output ready
  );
endinterface
