interface hk_post_if;
  import hk_pkg::*;

  logic    valid;
  logic    ready;
  handle_t handle;
  proc_t   proc;
  logic    new_data;

  modport jobq(output valid, output handle, output proc, output new_data, input ready);
  modport softbuf(input valid, input handle, input proc, input new_data, output ready);
endinterface
