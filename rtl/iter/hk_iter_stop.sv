module hk_iter_stop #(
    parameter  int HD_BUFS = 2,
    localparam int BUF_W   = hk_iter_pkg::buf_w(HD_BUFS)
) (
    input logic clk,
    input logic rst_n,
    input logic [hk_pkg::JOB_SLOTS-1:0] kill,

    // decoding job
    input  logic                                 job_begin,
    input  hk_pkg::handle_t                      job_handle,
    input  logic                                 stop_crc,
    input  logic                                 stop_stab,
    input  logic                                 crc_on,
    input  logic            [hk_pkg::ITER_W-1:0] max_half,
    input  logic                                 job_drop,
    input  logic                                 job_done,
    input  logic                                 job_end,
    input  logic                                 hi_begin,
    input  logic            [hk_pkg::ITER_W-1:0] hi_number,
    input  logic                                 hi_end,
    input  logic                                 hi_stable,
    output logic                                 alloc_ok,
    output logic            [         BUF_W-1:0] alloc_buf,
    output logic                                 stop,

    // check lane
    output logic                        chk_valid,
    output logic            [BUF_W-1:0] chk_buf,
    output hk_pkg::handle_t             chk_handle,
    input  logic                        chk_ready,
    input  logic                        chk_done,
    input  logic            [BUF_W-1:0] chk_done_buf,
    input  logic                        chk_pass,

    // output lane
    output logic                                 out_valid,
    output logic            [         BUF_W-1:0] out_buf,
    output hk_pkg::handle_t                      out_handle,
    output logic            [hk_pkg::ITER_W-1:0] out_half_iters,
    output logic                                 out_nonconv,
    input  logic                                 out_ready,
    input  logic                                 out_release,
    input  logic            [         BUF_W-1:0] out_release_buf,
    output logic            [         BUF_W-1:0] lane_buf,

    // events
    output logic            pass_req,
    output hk_pkg::handle_t pass_handle,
    input  logic            pass_grant,
    output logic            rel_req,
    output hk_pkg::handle_t rel_handle,
    input  logic            rel_grant
);

  import hk_pkg::*;
  import hk_iter_pkg::*;

  // per buffer
  logic       [HD_BUFS-1:0]             dec_q;
  logic       [HD_BUFS-1:0]             fin_q;
  logic       [HD_BUFS-1:0]             stable_q;
  logic       [HD_BUFS-1:0]             decided_q;
  logic       [HD_BUFS-1:0]             chk_q;
  logic       [HD_BUFS-1:0]             out_q;
  logic       [HD_BUFS-1:0][ITER_W-1:0] h_q;
  crc_state_e [HD_BUFS-1:0]             crc_q;

  // job
  logic                                 active_q;
  logic       [ ITER_W-1:0]             h_dec_q;
  logic       [ ITER_W-1:0]             h_chk_q;
  logic       [ ITER_W-1:0]             h_fin_q;
  logic       [ ITER_W-1:0]             h_run_q;
  logic       [  BUF_W-1:0]             run_buf_q;
  logic       [  BUF_W-1:0]             rot_q;

  // check offer, out slot and lane
  logic                                 offer_q;
  logic       [  BUF_W-1:0]             offer_buf_q;
  handle_t                              offer_handle_q;
  logic                                 slot_q;
  logic                                 slot_ready_q;
  logic       [  BUF_W-1:0]             slot_buf_q;
  handle_t                              slot_handle_q;
  logic       [ ITER_W-1:0]             slot_h_q;
  logic                                 slot_nonconv_q;
  logic                                 lane_q;
  logic       [  BUF_W-1:0]             lane_buf_q;
  logic                                 pass_q;
  handle_t                              pass_handle_q;
  logic                                 rel_q;
  handle_t                              rel_handle_q;

  // free buffer, first one in rotation order
  logic       [HD_BUFS-1:0]             free;

  always_comb begin
    free = ~(dec_q | chk_q | out_q);
    alloc_ok = |free;
    alloc_buf = rot_q;
    for (int step = HD_BUFS - 1; step >= 0; step--) begin
      if (free[wrap_index(32'(rot_q)+step, HD_BUFS)]) begin
        alloc_buf = BUF_W'(wrap_index(32'(rot_q) + step, HD_BUFS));
      end
    end
  end

  // next half-iteration to decide and to check
  logic             dec_hit;
  logic [BUF_W-1:0] dec_buf;
  logic             chk_hit;
  logic [BUF_W-1:0] chk_sel;

  always_comb begin
    dec_hit = 1'b0;
    dec_buf = '0;
    chk_hit = 1'b0;
    chk_sel = '0;
    for (int buffer = 0; buffer < HD_BUFS; buffer++) begin
      if (dec_q[buffer] && fin_q[buffer] && h_q[buffer] == h_dec_q && !decided_q[buffer]) begin
        dec_hit = 1'b1;
        dec_buf = BUF_W'(buffer);
      end
      if (dec_q[buffer] && fin_q[buffer] && h_q[buffer] == h_chk_q) begin
        chk_hit = 1'b1;
        chk_sel = BUF_W'(buffer);
      end
    end
  end

  // stop rules, in order of half-iterations
  logic stab_stop;
  logic at_max;
  logic crc_known;
  logic crc_pass;
  logic decide;
  logic stop_rule;
  logic go_on;
  logic chk_issue;
  logic chk_skip;

  assign stab_stop = stop_stab && stable_q[dec_buf];
  assign at_max = h_dec_q == max_half;
  assign crc_known = crc_q[dec_buf] != CRC_WAIT && crc_q[dec_buf] != CRC_BUSY;
  assign crc_pass = crc_q[dec_buf] == CRC_PASS;
  assign decide = active_q && dec_hit && crc_known && !job_drop;
  assign stop_rule = stab_stop || at_max || (stop_crc && crc_pass);
  assign stop = decide && stop_rule && !slot_q;
  assign go_on = decide && !stop_rule;

  assign chk_issue = active_q && chk_hit && crc_q[chk_sel] == CRC_WAIT && !(|chk_q) && !job_drop;
  assign chk_skip = active_q && chk_hit && crc_q[chk_sel] != CRC_WAIT;

  // A finished half-iteration needs its crc when it can stop on it or to tell non-convergence.
  // The last one stops anyway, and the output lane finds CRC_OK itself, so the decision does
  // not wait for a check there unless NONCONV depends on it.
  function automatic logic need_crc(input logic [ITER_W-1:0] h, input logic stable);
    return crc_on && !(stop_stab && stable) &&
        ((stop_crc && h != max_half) || (h == max_half && !stable));
  endfunction

  // lanes
  logic out_fire;
  logic slot_kill;

  assign chk_valid = rst_n && offer_q && !kill[offer_handle_q];
  assign chk_buf = offer_buf_q;
  assign chk_handle = offer_handle_q;

  assign out_valid = rst_n && slot_q && slot_ready_q && !lane_q && !kill[slot_handle_q];
  assign out_buf = slot_buf_q;
  assign out_handle = slot_handle_q;
  assign out_half_iters = slot_h_q;
  assign out_nonconv = slot_nonconv_q;
  assign out_fire = out_valid && out_ready;
  assign slot_kill = slot_q && slot_ready_q && kill[slot_handle_q];
  assign lane_buf = lane_buf_q;

  assign pass_req = pass_q && !kill[pass_handle_q];
  assign pass_handle = pass_handle_q;
  assign rel_req = rel_q;
  assign rel_handle = rel_handle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_q <= '0;
      fin_q <= '0;
      stable_q <= '0;
      decided_q <= '0;
      chk_q <= '0;
      out_q <= '0;
      h_q <= '0;
      crc_q <= '{default: CRC_NOT_NEEDED};
      active_q <= 1'b0;
      h_dec_q <= '0;
      h_chk_q <= '0;
      h_fin_q <= '0;
      h_run_q <= '0;
      run_buf_q <= '0;
      rot_q <= '0;
      offer_q <= 1'b0;
      offer_buf_q <= '0;
      offer_handle_q <= '0;
      slot_q <= 1'b0;
      slot_ready_q <= 1'b0;
      slot_buf_q <= '0;
      slot_handle_q <= '0;
      slot_h_q <= '0;
      slot_nonconv_q <= 1'b0;
      lane_q <= 1'b0;
      lane_buf_q <= '0;
      pass_q <= 1'b0;
      pass_handle_q <= '0;
      rel_q <= 1'b0;
      rel_handle_q <= '0;
    end else begin
      // job start
      if (job_begin) begin
        active_q <= 1'b1;
        h_dec_q  <= ITER_W'(1);
        h_chk_q  <= ITER_W'(1);
        h_fin_q  <= '0;
      end

      // half-iteration start and end
      if (hi_begin) begin
        dec_q[alloc_buf] <= 1'b1;
        fin_q[alloc_buf] <= 1'b0;
        stable_q[alloc_buf] <= 1'b0;
        decided_q[alloc_buf] <= 1'b0;
        h_q[alloc_buf] <= hi_number;
        crc_q[alloc_buf] <= CRC_NOT_NEEDED;
        h_run_q <= hi_number;
        run_buf_q <= alloc_buf;
        rot_q <= (alloc_buf == BUF_W'(HD_BUFS - 1)) ? '0 : alloc_buf + 1'b1;
      end
      if (hi_end) begin
        fin_q[run_buf_q] <= 1'b1;
        stable_q[run_buf_q] <= hi_stable;
        crc_q[run_buf_q] <= need_crc(h_run_q, hi_stable) ? CRC_WAIT : CRC_NOT_NEEDED;
        h_fin_q <= h_run_q;
      end

      // checks, one in the lane at a time
      if (chk_issue) begin
        offer_q <= 1'b1;
        offer_buf_q <= chk_sel;
        offer_handle_q <= job_handle;
        chk_q[chk_sel] <= 1'b1;
        crc_q[chk_sel] <= CRC_BUSY;
        h_chk_q <= h_chk_q + 1'b1;
      end else if (chk_skip) begin
        h_chk_q <= h_chk_q + 1'b1;
      end
      if (offer_q && chk_ready && !kill[offer_handle_q]) begin
        offer_q <= 1'b0;
      end else if (offer_q && kill[offer_handle_q]) begin
        // never accepted, so no result will come
        offer_q <= 1'b0;
        chk_q[offer_buf_q] <= 1'b0;
      end
      if (chk_done) begin
        chk_q[chk_done_buf] <= 1'b0;
        if (crc_q[chk_done_buf] == CRC_BUSY) begin
          crc_q[chk_done_buf] <= chk_pass ? CRC_PASS : CRC_FAIL;
        end
      end

      // decisions
      if (go_on) begin
        decided_q[dec_buf] <= 1'b1;
        h_dec_q <= h_dec_q + 1'b1;
      end
      for (int buffer = 0; buffer < HD_BUFS; buffer++) begin
        if (dec_q[buffer] && decided_q[buffer] && h_fin_q > h_q[buffer]) begin
          dec_q[buffer] <= 1'b0;
        end
      end

      // buffers still written by an abandoned half-iteration stay held until the job ends
      if (stop) begin
        active_q <= 1'b0;
        dec_q[dec_buf] <= 1'b0;
        out_q[dec_buf] <= 1'b1;
        slot_q <= 1'b1;
        slot_ready_q <= 1'b0;
        slot_buf_q <= dec_buf;
        slot_handle_q <= job_handle;
        slot_h_q <= h_dec_q;
        slot_nonconv_q <= at_max && !stable_q[dec_buf] && !crc_pass;
        for (int buffer = 0; buffer < HD_BUFS; buffer++) begin
          crc_q[buffer] <= CRC_NOT_NEEDED;
        end
      end

      if (job_done && slot_q) begin
        slot_ready_q <= 1'b1;
      end

      // the decoding job is dropped with everything it holds
      if (job_drop) begin
        active_q <= 1'b0;
        for (int buffer = 0; buffer < HD_BUFS; buffer++) begin
          crc_q[buffer] <= CRC_NOT_NEEDED;
        end
        if (slot_q && !slot_ready_q) begin
          slot_q <= 1'b0;
          out_q[slot_buf_q] <= 1'b0;
        end
      end
      if (job_end) begin
        dec_q <= '0;
      end

      // output handoff
      if (out_fire) begin
        slot_q <= 1'b0;
        lane_q <= 1'b1;
        lane_buf_q <= slot_buf_q;
        pass_q <= 1'b1;
        pass_handle_q <= slot_handle_q;
      end
      if (slot_kill) begin
        slot_q <= 1'b0;
        out_q[slot_buf_q] <= 1'b0;
        rel_q <= 1'b1;
        rel_handle_q <= slot_handle_q;
      end
      if (out_release) begin
        out_q[out_release_buf] <= 1'b0;
        if (lane_buf_q == out_release_buf) begin
          lane_q <= 1'b0;
        end
      end

      // a job killed before its pass was reported is released instead
      if (pass_grant) begin
        pass_q <= 1'b0;
      end else if (pass_q && kill[pass_handle_q]) begin
        pass_q <= 1'b0;
        rel_q <= 1'b1;
        rel_handle_q <= pass_handle_q;
      end
      if (rel_grant) begin
        rel_q <= 1'b0;
      end
    end
  end

endmodule
