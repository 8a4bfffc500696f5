interface hk_llr_if #(
    parameter int LLR_W = 6
);
  import hk_pkg::*;

  // the LLRs of one symbol, first bit in lane 0
  logic                  valid;
  logic                  ready;
  handle_t               handle;
  logic [SB_SLOT_W-1:0]  slot;
  logic [2:0]            count;
  logic [3:0][LLR_W-1:0] llr;
  logic                  last;

  modport src(output valid, output handle, output slot, output count, output llr, output last, input ready);
  modport dst(input valid, input handle, input slot, input count, input llr, input last, output ready);
endinterface
