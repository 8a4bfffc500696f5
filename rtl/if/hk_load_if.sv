interface hk_load_if #(
    parameter int LLR_W = 6,
    parameter int BANK_W = 4,
    parameter int WORD_W = 10
);
  import hk_pkg::*;

  // job handoff, accepted when a channel set is free
  logic                  start_valid;
  logic                  start_ready;
  handle_t               start_handle;

  // natural-order words of 8 LLRs, or one tail LLR in lane 0
  logic                  word_valid;
  logic                  word_ready;
  logic                  word_tail;
  logic [1:0]            word_stream;
  logic [BANK_W-1:0]     word_bank;
  logic [WORD_W-1:0]     word_addr;
  logic [7:0][LLR_W-1:0] word_llr;
  logic                  word_last;

  // the job was killed and the pass is abandoned
  logic                  abort;

  modport src(output start_valid, output start_handle, input start_ready, output word_valid, output word_tail,
              output word_stream, output word_bank, output word_addr, output word_llr, output word_last,
              input word_ready, output abort);
  modport dst(input start_valid, input start_handle, output start_ready, input word_valid, input word_tail,
              input word_stream, input word_bank, input word_addr, input word_llr, input word_last,
              output word_ready, input abort);
endinterface
