interface hk_evt_if;
  import hk_pkg::*;

  logic     valid;
  logic     ready;
  job_evt_t evt;

  modport unit(output valid, output evt, input ready);
  modport jobq(input valid, input evt, output ready);
endinterface
