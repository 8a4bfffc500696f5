interface hk_bind_if;
  import hk_pkg::*;

  // A burst header bound job asks for its soft buffer slot. Every request taken is answered
  // exactly once, with its handle, before the next one is taken, and req_ready says nothing about
  // the end of a request. A killed job's request may be answered with ack_dropped set, which binds
  // no slot and leaves ack_err low.
  logic                    req_valid;
  logic                    req_ready;
  handle_t                 req_handle;
  proc_t                   req_proc;
  logic                    req_new_data;

  // the slot is ready for combining, the job fails (BUF_LOST, AXI_ERR) or the request is dropped
  logic                    ack_valid;
  handle_t                 ack_handle;
  logic                    ack_dropped;
  logic    [SB_SLOT_W-1:0] ack_slot;
  logic                    ack_err;
  status_e                 ack_status;

  modport demap(
      output req_valid,
      output req_handle,
      output req_proc,
      output req_new_data,
      input req_ready,
      input ack_valid,
      input ack_handle,
      input ack_dropped,
      input ack_slot,
      input ack_err,
      input ack_status
  );
  modport softbuf(
      input req_valid,
      input req_handle,
      input req_proc,
      input req_new_data,
      output req_ready,
      output ack_valid,
      output ack_handle,
      output ack_dropped,
      output ack_slot,
      output ack_err,
      output ack_status
  );
endinterface
