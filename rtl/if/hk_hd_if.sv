// read data bit b is the hard decision of natural position WIDTH*addr + b, one
// cycle after rd_en, WIDTH being CHK_W on the check lane and 8 on the output lane
interface hk_hd_if #(
    parameter int BUF_W = 2,
    parameter int BYTE_W = 10,
    parameter int CHK_W = 8
);
  import hk_pkg::*;

  // check lane: CRC of a finished half-iteration's buffer
  logic              chk_valid;
  logic              chk_ready;
  logic [BUF_W-1:0]  chk_buf;
  handle_t           chk_handle;
  logic              chk_rd_en;
  logic [BYTE_W-1:0] chk_rd_addr;
  logic [CHK_W-1:0]  chk_rd_data;
  logic              chk_done;
  logic [BUF_W-1:0]  chk_done_buf;
  logic              chk_pass;

  // output lane: the final buffer of a job, held until written
  logic              out_valid;
  logic              out_ready;
  logic [BUF_W-1:0]  out_buf;
  handle_t           out_handle;
  logic [ITER_W-1:0] out_half_iters;
  logic              out_nonconv;
  logic              out_rd_en;
  logic [BYTE_W-1:0] out_rd_addr;
  logic [7:0]        out_rd_data;
  logic              out_release;
  logic [BUF_W-1:0]  out_release_buf;

  modport iter(output chk_valid, output chk_buf, output chk_handle, input chk_ready, input chk_rd_en,
               input chk_rd_addr, output chk_rd_data, input chk_done, input chk_done_buf, input chk_pass,
               output out_valid, output out_buf, output out_handle, output out_half_iters,
               output out_nonconv, input out_ready, input out_rd_en, input out_rd_addr, output out_rd_data,
               input out_release, input out_release_buf);
  modport crc(input chk_valid, input chk_buf, input chk_handle, output chk_ready, output chk_rd_en,
              output chk_rd_addr, input chk_rd_data, output chk_done, output chk_done_buf, output chk_pass,
              input out_valid, input out_buf, input out_handle, input out_half_iters, input out_nonconv,
              output out_ready, output out_rd_en, output out_rd_addr, input out_rd_data, output out_release,
              output out_release_buf);
endinterface
