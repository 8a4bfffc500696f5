interface hk_post_if;
  import hk_pkg::*;

  // A decode job was posted. The notice holds until taken, except that it ends when the
  // job's kill rises.
  logic    valid;
  logic    ready;
  handle_t handle;
  proc_t   proc;
  logic    new_data;

  // a job of this process passed its crc, so the image is released
  logic    rel_valid;
  proc_t   rel_proc;

  modport jobq(output valid, output handle, output proc, output new_data, input ready, output rel_valid,
               output rel_proc);
  modport softbuf(input valid, input handle, input proc, input new_data, output ready, input rel_valid,
                  input rel_proc);
endinterface
