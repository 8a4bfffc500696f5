interface hk_job_if;
  import hk_pkg::*;

  // an offer holds until taken, except that it ends when the job's kill rises
  logic    valid;
  logic    ready;
  handle_t handle;

  modport src(output valid, output handle, input ready);
  modport dst(input valid, input handle, output ready);
endinterface
