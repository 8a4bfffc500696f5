module hk_cpl_writer_cov
  import hk_pkg::*;
#(
    parameter int RINGS = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                record,
    input status_e             status,
    input logic                waiting,
    input logic    [RINGS-1:0] blocked
);

  // every status a completion record can carry
  c_status_ok :
  cover property (@(posedge clk) disable iff (!rst_n) record && status == ST_OK);
  c_status_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) record && status == ST_INVALID);
  c_status_fetch_err :
  cover property (@(posedge clk) disable iff (!rst_n) record && status == ST_FETCH_ERR);
  c_status_dup_tag :
  cover property (@(posedge clk) disable iff (!rst_n) record && status == ST_DUP_TAG);
  c_status_burst_len :
  cover property (@(posedge clk) disable iff (!rst_n) record && status == ST_BURST_LEN);
  c_status_axi_err :
  cover property (@(posedge clk) disable iff (!rst_n) record && status == ST_AXI_ERR);
  c_status_ecc_err :
  cover property (@(posedge clk) disable iff (!rst_n) record && status == ST_ECC_ERR);
  c_status_buf_lost :
  cover property (@(posedge clk) disable iff (!rst_n) record && status == ST_BUF_LOST);
  c_status_ilv_err :
  cover property (@(posedge clk) disable iff (!rst_n) record && status == ST_ILV_ERR);
  c_status_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) record && status == ST_ABORTED);
  c_status_no_burst :
  cover property (@(posedge clk) disable iff (!rst_n) record && status == ST_NO_BURST);
  c_status_proc_busy :
  cover property (@(posedge clk) disable iff (!rst_n) record && status == ST_PROC_BUSY);

  // a released job waits because its completion queue is full
  c_cq_full :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && |blocked);

endmodule

bind hk_cpl_writer hk_cpl_writer_cov #(
    .RINGS(RINGS)
) u_hk_cpl_writer_cov (
    .clk(clk),
    .rst_n(rst_n),
    .record(state_q == WRITE_INFO),
    .status(result_status),
    .waiting(listed_q != '0 && !found),
    .blocked(cq_blocked & listed_q & ~inflight_q)
);
