module hk_softbuf_evt
  import hk_pkg::*;
  import hk_softbuf_pkg::*;
#(
    localparam int SLOTS  = hk_pkg::SB_SLOTS,
    localparam int SLOT_W = hk_pkg::SB_SLOT_W
) (
    input logic clk,
    input logic rst_n,

    // slot records
    input logic    [SLOTS-1:0]                   is_bound,
    input logic    [SLOTS-1:0]                   is_close,
    input logic    [SLOTS-1:0]                   slot_busy,
    input handle_t [SLOTS-1:0]                   slot_handle_q,
    input logic    [SLOTS-1:0]                   slot_killed_q,
    input logic    [SLOTS-1:0]                   slot_err_q,
    input logic    [SLOTS-1:0][CORR_COUNT_W-1:0] slot_corr_q,
    input logic    [SLOTS-1:0]                   slot_kill,

    // slots with an event due
    output logic              close_any,
    output logic [SLOT_W-1:0] close_slot,
    output logic [ SLOTS-1:0] err_ready,
    output logic [SLOT_W-1:0] err_slot,
    output logic [ SLOTS-1:0] corr_ready,
    output logic [SLOT_W-1:0] corr_slot,

    // operations this cycle
    input logic    op_close,
    input logic    op_bind,
    input logic    fill_take,
    input logic    fill_take_killed,
    input handle_t fill_take_handle,
    input logic    fill_release,
    input logic    op_fill_end,
    input logic    fill_killed,
    input logic    fill_error,
    input handle_t fill_handle,
    input logic    err_due,
    input logic    corr_due,
    input logic    bind_lost,
    input handle_t bind_handle_q,
    input status_e bind_ack_status,

    // ecc findings of the datapath
    input logic cmb_corr,
    input logic cmb_uncorr,
    input logic ld_corr,
    input logic ld_uncorr,

    // job events and ecc counts
    output logic     evt_valid,
    output job_evt_t evt,
    output logic     ecc_corr_pulse,
    output logic     ecc_uncorr_pulse,
    output logic     hold
);

  localparam int HOLD_LEVEL = 8;

  typedef logic [SLOT_W-1:0] slot_t;

  logic [       SLOTS-1:0] close_ready;

  // csr pulses still owed
  logic [CORR_COUNT_W-1:0] corr_owed_q;
  logic [CORR_COUNT_W-1:0] uncorr_owed_q;

  // A slot closes once its accesses have drained and its corrected words have been reported,
  // also when its job was killed, because the job's record counts them.
  always_comb begin
    close_any  = 1'b0;
    close_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      close_ready[s] = is_close[s] && !slot_busy[s] && slot_corr_q[s] == '0
          && (slot_killed_q[s] || !slot_kill[s]);
      if (close_ready[s]) begin
        close_any  = 1'b1;
        close_slot = slot_t'(s);
      end
    end
  end

  // error events of bound jobs, corrected-word events of every job that holds a slot
  always_comb begin
    err_slot  = '0;
    corr_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      err_ready[s]  = is_bound[s] && slot_err_q[s] && !slot_kill[s];
      corr_ready[s] = (is_bound[s] || is_close[s]) && slot_corr_q[s] != '0;
      if (err_ready[s]) err_slot = slot_t'(s);
      if (corr_ready[s]) corr_slot = slot_t'(s);
    end
  end

  // events; a prefetch order that meets the kill of its job is dropped and sends nothing
  always_comb begin
    evt_valid = 1'b1;
    evt = '0;
    if (fill_take) begin
      evt_valid  = !fill_take_killed;
      evt.kind   = EVT_TAKE;
      evt.handle = fill_take_handle;
    end else if (fill_release) begin
      evt.kind   = EVT_RELEASED;
      evt.handle = fill_handle;
    end else if (op_close) begin
      evt.kind   = slot_killed_q[close_slot] ? EVT_RELEASED : EVT_PASS;
      evt.handle = slot_handle_q[close_slot];
    end else if (op_bind) begin
      evt.kind   = bind_lost ? EVT_ERROR : EVT_TAKE;
      evt.handle = bind_handle_q;
      evt.status = bind_ack_status;
    end else if (op_fill_end) begin
      evt.kind   = fill_killed ? EVT_RELEASED : fill_error ? EVT_ERROR : EVT_PASS;
      evt.handle = fill_handle;
      evt.status = fill_error ? ST_AXI_ERR : ST_OK;
    end else if (err_due) begin
      evt.kind   = EVT_ERROR;
      evt.handle = slot_handle_q[err_slot];
      evt.status = ST_ECC_ERR;
    end else if (corr_due) begin
      evt.kind   = EVT_ECC_CORR;
      evt.handle = slot_handle_q[corr_slot];
    end else begin
      evt_valid = 1'b0;
    end
  end

  // csr counts, one per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_owed_q   <= '0;
      uncorr_owed_q <= '0;
    end else begin
      corr_owed_q <= corr_owed_q + CORR_COUNT_W'(cmb_corr) + CORR_COUNT_W'(ld_corr)
          - CORR_COUNT_W'(corr_owed_q != '0);
      uncorr_owed_q <= uncorr_owed_q + CORR_COUNT_W'(cmb_uncorr) + CORR_COUNT_W'(ld_uncorr)
          - CORR_COUNT_W'(uncorr_owed_q != '0);
    end
  end

  assign ecc_corr_pulse   = rst_n && corr_owed_q != '0;
  assign ecc_uncorr_pulse = rst_n && uncorr_owed_q != '0;

  // new reads wait while event or count backlogs are deep
  always_comb begin
    hold = corr_owed_q >= CORR_COUNT_W'(HOLD_LEVEL) || uncorr_owed_q >= CORR_COUNT_W'(HOLD_LEVEL);
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_corr_q[s] >= CORR_COUNT_W'(HOLD_LEVEL)) hold = 1'b1;
    end
  end

endmodule
