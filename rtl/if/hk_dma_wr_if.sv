interface hk_dma_wr_if;
  import hk_pkg::*;

  logic                  req_valid;
  logic                  req_ready;
  logic [AXI_ADDR_W-1:0] req_addr;
  logic [DMA_LEN_W-1:0]  req_beats;
  handle_t               req_handle;
  logic                  req_spill;
  proc_t                 req_proc;
  logic [3:0]            req_tag;

  logic                  data_valid;
  logic                  data_ready;
  logic [AXI_DATA_W-1:0] data;
  logic [AXI_STRB_W-1:0] data_strb;
  logic                  data_last;

  logic                  done_valid;
  handle_t               done_handle;
  logic                  done_spill;
  proc_t                 done_proc;
  logic [3:0]            done_tag;
  logic                  done_err;

  modport client(output req_valid, output req_addr, output req_beats, output req_handle, output req_spill,
                 output req_proc, output req_tag, input req_ready, output data_valid, output data,
                 output data_strb, output data_last, input data_ready, input done_valid, input done_handle,
                 input done_spill, input done_proc, input done_tag, input done_err);
  modport dma(input req_valid, input req_addr, input req_beats, input req_handle, input req_spill,
              input req_proc, input req_tag, output req_ready, input data_valid, input data, input data_strb,
              input data_last, output data_ready, output done_valid, output done_handle, output done_spill,
              output done_proc, output done_tag, output done_err);
endinterface
