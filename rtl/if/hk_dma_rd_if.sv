interface hk_dma_rd_if;
  import hk_pkg::*;

  logic                  req_valid;
  logic                  req_ready;
  logic [AXI_ADDR_W-1:0] req_addr;
  logic [DMA_LEN_W-1:0]  req_beats;
  logic [DMA_OFS_W-1:0]  req_ofs;
  handle_t               req_handle;
  logic [3:0]            req_tag;

  logic                  data_valid;
  logic [AXI_DATA_W-1:0] data;
  logic [DMA_OFS_W-1:0]  data_ofs;
  handle_t               data_handle;
  logic [3:0]            data_tag;
  logic                  data_err;

  logic                  done_valid;
  handle_t               done_handle;
  logic [3:0]            done_tag;
  logic                  done_err;

  modport client(output req_valid, output req_addr, output req_beats, output req_ofs, output req_handle,
                 output req_tag, input req_ready, input data_valid, input data, input data_ofs,
                 input data_handle, input data_tag, input data_err, input done_valid, input done_handle,
                 input done_tag, input done_err);
  modport dma(input req_valid, input req_addr, input req_beats, input req_ofs, input req_handle,
              input req_tag, output req_ready, output data_valid, output data, output data_ofs,
              output data_handle, output data_tag, output data_err, output done_valid, output done_handle,
              output done_tag, output done_err);
endinterface
