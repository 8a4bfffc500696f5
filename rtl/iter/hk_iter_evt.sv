module hk_iter_evt #(
    parameter int NUM_MAP = 8
) (
    input logic clk,
    input logic rst_n,

    hk_evt_if.unit evt,
    input logic    flush,

    // requests, highest priority first
    input  logic                  take_valid,
    input  hk_pkg::handle_t       take_handle,
    input  logic                  pass_req,
    input  hk_pkg::handle_t       pass_handle,
    output logic                  pass_grant,
    input  logic                  dec_rel_req,
    input  hk_pkg::handle_t       dec_handle,
    output logic                  dec_rel_grant,
    input  logic                  out_rel_req,
    input  hk_pkg::handle_t       out_rel_handle,
    output logic                  out_rel_grant,
    input  logic            [1:0] set_rel_req,
    input  hk_pkg::handle_t [1:0] set_handle,
    output logic            [1:0] set_rel_grant,
    input  logic                  error_req,
    input  hk_pkg::status_e       error_status,
    output logic                  error_grant,

    // corrected and uncorrectable reads of the decoding job
    input  logic [NUM_MAP-1:0] ecc_single,
    input  logic [NUM_MAP-1:0] ecc_double,
    input  logic               ecc_clear,
    output logic               ecc_pending,
    output logic               csr_corr,
    output logic               csr_uncorr
);

  import hk_pkg::*;

  localparam int COUNT_W = 16;
  localparam int ADD_W = $clog2(NUM_MAP + 1);

  // ecc counts
  logic [  ADD_W-1:0] single_count_q;
  logic [  ADD_W-1:0] double_count_q;
  logic [COUNT_W-1:0] job_corr_q;
  logic [COUNT_W-1:0] csr_corr_q;
  logic [COUNT_W-1:0] csr_uncorr_q;
  logic               corr_req;
  logic               corr_grant;
  logic               corr_idle;

  function automatic logic [ADD_W-1:0] popcount(input logic [NUM_MAP-1:0] flags);
    logic [ADD_W-1:0] count;
    count = '0;
    for (int bank = 0; bank < NUM_MAP; bank++) begin
      count = count + ADD_W'(flags[bank]);
    end
    return count;
  endfunction

  function automatic logic [COUNT_W-1:0] sat_add(input logic [COUNT_W-1:0] count,
                                                 input logic [ADD_W-1:0] add, input logic take);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(add) - (COUNT_W + 1)'(take);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      single_count_q <= '0;
      double_count_q <= '0;
      job_corr_q <= '0;
      csr_corr_q <= '0;
      csr_uncorr_q <= '0;
    end else begin
      single_count_q <= popcount(ecc_single);
      double_count_q <= popcount(ecc_double);
      csr_corr_q <= sat_add(csr_corr_q, single_count_q, csr_corr_q != '0);
      csr_uncorr_q <= sat_add(csr_uncorr_q, double_count_q, csr_uncorr_q != '0);
      if (ecc_clear) begin
        job_corr_q <= '0;
      end else begin
        job_corr_q <= sat_add(job_corr_q, single_count_q, corr_grant);
      end
    end
  end

  assign csr_corr = csr_corr_q != '0;
  assign csr_uncorr = csr_uncorr_q != '0;
  assign ecc_pending = job_corr_q != '0 || single_count_q != '0 || |ecc_single;
  assign corr_req = job_corr_q != '0;

  // A killed job is released only after its corrected reads have been reported. The flush stops
  // its reads, but the finding of the last read in flight comes in the flush cycle, so the
  // release also waits out that cycle.
  assign corr_idle = !flush && single_count_q == '0 && job_corr_q == '0;

  // fixed priority, a take must go out in its handshake cycle
  job_evt_t event_word;
  logic     any;

  always_comb begin
    pass_grant = 1'b0;
    dec_rel_grant = 1'b0;
    out_rel_grant = 1'b0;
    set_rel_grant = '0;
    error_grant = 1'b0;
    corr_grant = 1'b0;
    any = 1'b1;
    event_word = '0;
    event_word.status = ST_OK;
    if (take_valid) begin
      event_word.kind   = EVT_TAKE;
      event_word.handle = take_handle;
    end else if (pass_req) begin
      event_word.kind = EVT_PASS;
      event_word.handle = pass_handle;
      pass_grant = evt.ready;
    end else if (dec_rel_req && corr_idle) begin
      event_word.kind = EVT_RELEASED;
      event_word.handle = dec_handle;
      dec_rel_grant = evt.ready;
    end else if (out_rel_req) begin
      event_word.kind = EVT_RELEASED;
      event_word.handle = out_rel_handle;
      out_rel_grant = evt.ready;
    end else if (set_rel_req[0]) begin
      event_word.kind   = EVT_RELEASED;
      event_word.handle = set_handle[0];
      set_rel_grant[0]  = evt.ready;
    end else if (set_rel_req[1]) begin
      event_word.kind   = EVT_RELEASED;
      event_word.handle = set_handle[1];
      set_rel_grant[1]  = evt.ready;
    end else if (error_req) begin
      event_word.kind = EVT_ERROR;
      event_word.handle = dec_handle;
      event_word.status = error_status;
      error_grant = evt.ready;
    end else if (corr_req) begin
      event_word.kind = EVT_ECC_CORR;
      event_word.handle = dec_handle;
      corr_grant = evt.ready;
    end else begin
      any = 1'b0;
    end
  end

  assign evt.valid = rst_n && any;
  assign evt.evt   = event_word;

endmodule
