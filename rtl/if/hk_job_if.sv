interface hk_job_if;
  import hk_pkg::*;

  logic    valid;
  logic    ready;
  handle_t handle;

  modport src(output valid, output handle, input ready);
  modport dst(input valid, input handle, output ready);
endinterface
