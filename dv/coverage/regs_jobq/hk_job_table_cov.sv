module hk_job_table_cov
  import hk_pkg::*;
  import hk_jobq_pkg::*;
#(
    parameter int SLOTS = 64
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   abort,
    input phase_e                 phase,
    input logic   [NUM_UNITS-1:0] holders
);

  // a ring abort meets a job in every stage
  c_abort_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) abort && phase == PHASE_FETCH);
  c_abort_posted :
  cover property (@(posedge clk) disable iff (!rst_n) abort && phase == PHASE_POSTED);
  c_abort_queued :
  cover property (@(posedge clk) disable iff (!rst_n) abort && phase == PHASE_QUEUED);
  c_abort_demap :
  cover property (@(posedge clk) disable iff (!rst_n) abort && holders[UNIT_DEMAP]);
  c_abort_ratematch :
  cover property (@(posedge clk) disable iff (!rst_n) abort && holders[UNIT_RATEMATCH]);
  c_abort_softbuf :
  cover property (@(posedge clk) disable iff (!rst_n) abort && holders[UNIT_SOFTBUF]);
  c_abort_iter :
  cover property (@(posedge clk) disable iff (!rst_n) abort && holders[UNIT_ITER]);
  c_abort_crc_out :
  cover property (@(posedge clk) disable iff (!rst_n) abort && holders[UNIT_CRC_OUT]);
  c_abort_enc :
  cover property (@(posedge clk) disable iff (!rst_n) abort && holders[UNIT_ENC]);

endmodule

bind hk_job_table hk_job_table_cov #(
    .SLOTS(SLOTS)
) u_hk_job_table_cov (
    .clk(clk),
    .rst_n(rst_n),
    .abort(abort_kill_valid && busy_q[abort_kill_handle] && !ended_q[abort_kill_handle]),
    .phase(phase_q[abort_kill_handle]),
    .holders(hold_q[abort_kill_handle])
);
