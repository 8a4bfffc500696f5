interface hk_kill_if;
  import hk_pkg::*;

  logic [JOB_SLOTS-1:0] kill;

  modport unit(input kill);
  modport jobq(output kill);
endinterface
