module hk_demap
  import hk_pkg::*;
  import hk_demap_pkg::*;
#(
    parameter int LLR_W = 6
) (
    input logic clk,
    input logic rst_n,

    // symbol stream
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,
    input  logic [SYM_TDATA_W-1:0] s_axis_tdata,
    input  logic                   s_axis_tuser,
    input  logic                   s_axis_tlast,

    // job side
    hk_tag_if.demap tag,
    hk_bind_if.demap binding,
    hk_llr_if.src llr,
    hk_ctx_if.unit ctx,
    hk_evt_if.unit evt,
    hk_kill_if.unit kill
);

  localparam int QUEUE_DEPTH = 16;

  // header and symbol fields
  localparam int TAG_LSB = 0;
  localparam int NV_LSB = 16;
  localparam int I_LSB = 0;
  localparam int Q_LSB = 16;

  // burst framing
  typedef enum logic [2:0] {
    BURST_IDLE,
    BURST_LOOKUP,
    BURST_RESPONSE,
    BURST_CTX_REQ,
    BURST_CTX_WAIT,
    BURST_SETUP,
    BURST_RUN,
    BURST_DRAIN
  } burst_state_e;

  // the one job held, from the tag hit to its pass or release
  typedef enum logic [2:0] {
    HOLD_FREE,
    HOLD_ACTIVE,
    HOLD_ERROR,
    HOLD_FAILED,
    HOLD_ENDING
  } hold_state_e;

  burst_state_e                               burst_q;
  hold_state_e                                hold_q;
  handle_t                                    handle_q;
  logic                                       job_killed;
  logic                                       live;

  // header
  tag_t                                       tag_q;
  logic         [     NV_W-1:0]               nv_q;
  logic                                       header_last_q;
  logic                                       dropped_q;

  // job fields
  logic         [      E_W-1:0]               e_q;
  logic         [          2:0]               qm_q;
  mod_e                                       modulation_q;
  logic         [    AMP_W-1:0]               amp_q;
  logic         [          7:0]               ring_ratio_q;
  logic         [   POINTS-1:0][         3:0] labels_q;
  logic         [          1:0]               frac_q;
  proc_t                                      proc_q;
  logic                                       new_data_q;
  logic         [SB_SLOT_W-1:0]               slot_q;
  logic         [      E_W-1:0]               bits_q;
  logic         [      E_W-1:0]               bits_next;

  // setup
  logic                                       setup_start_q;
  logic                                       bind_sent_q;
  logic                                       bind_done_q;
  logic                                       bind_answer;
  logic                                       bind_ack;
  logic                                       bind_granted;
  logic                                       bind_ended;
  logic                                       bind_owed_q;
  logic                                       points_done;
  logic                                       recip_done;
  logic                                       setup_ready;

  // symbols
  logic                                       beat;
  logic                                       symbol_beat;
  logic                                       final_symbol;
  logic                                       length_error;
  logic                                       push;
  logic                                       flush;
  logic                                       llr_in_ready;
  logic                                       out_valid;
  logic                                       out_last;
  logic                                       pop;
  logic         [    LANES-1:0][   LLR_W-1:0] out_llr;

  // job constants
  logic         [     MAGS-1:0][   MAG_W-1:0] mag;
  logic         [     MAGS-1:0][ENERGY_W-1:0] energy;
  label_ctrl_t  [   POINTS-1:0]               label_ctrl;
  logic         [     MU_W-1:0]               mu;
  logic         [  SHIFT_W-1:0]               shift;

  // events
  logic                                       evt_valid;
  job_evt_t                                   evt_data;
  logic                                       evt_done;

  // context fields of other units, tdata bits above NV, and the failure status hk_softbuf reports
  logic                                       unused_inputs;
  assign unused_inputs = ^{ctx.rsp_ctx, binding.ack_status, s_axis_tdata[SYM_TDATA_W-1:NV_LSB+NV_W]};

  assign job_killed = kill.kill[handle_q];
  assign live = hold_q == HOLD_ACTIVE && !job_killed;

  // input stream
  always_comb begin
    case (burst_q)
      BURST_IDLE: s_axis_tready = hold_q == HOLD_FREE;
      BURST_RUN: s_axis_tready = llr_in_ready;
      BURST_DRAIN: s_axis_tready = 1'b1;
      default: s_axis_tready = 1'b0;
    endcase
    s_axis_tready = s_axis_tready && rst_n;
  end

  assign beat = s_axis_tvalid && s_axis_tready;
  assign symbol_beat = beat && burst_q == BURST_RUN && live;
  assign bits_next = bits_q + E_W'(qm_q);
  assign final_symbol = bits_next == e_q;

  // a burst must end exactly on symbol E/Qm
  assign length_error = symbol_beat && (s_axis_tlast != final_symbol);
  assign push = symbol_beat && !length_error;
  assign flush = hold_q != HOLD_FREE && job_killed;

  // the slot request ends with its answer, which for a killed job may be a drop
  assign bind_answer = binding.ack_valid && binding.ack_handle == handle_q && bind_sent_q && bind_owed_q
      && burst_q == BURST_SETUP;
  assign bind_ended = bind_answer || (bind_sent_q && !bind_owed_q);

  // setup is complete once the slot is granted and both constant units are done
  assign bind_ack = bind_answer && !binding.ack_dropped && live;
  assign bind_granted = bind_done_q || (bind_ack && !binding.ack_err);
  assign setup_ready = bind_done_q && points_done && recip_done && !setup_start_q;

  // burst framing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_q <= BURST_IDLE;
      dropped_q <= 1'b0;
      setup_start_q <= 1'b0;
      bind_sent_q <= 1'b0;
      bind_done_q <= 1'b0;
    end else begin
      dropped_q <= 1'b0;
      setup_start_q <= 1'b0;
      case (burst_q)
        BURST_IDLE: begin
          if (beat) begin
            if (s_axis_tuser) begin
              burst_q <= BURST_LOOKUP;
            end else begin
              dropped_q <= 1'b1;
              if (!s_axis_tlast) burst_q <= BURST_DRAIN;
            end
          end
        end
        BURST_LOOKUP: begin
          if (tag.lookup_ready) burst_q <= BURST_RESPONSE;
        end
        BURST_RESPONSE: begin
          if (tag.rsp_valid) begin
            if (tag.rsp_hit) begin
              burst_q <= BURST_CTX_REQ;
            end else if (header_last_q) begin
              burst_q <= BURST_IDLE;
            end else begin
              burst_q <= BURST_DRAIN;
            end
            if (!tag.rsp_hit) dropped_q <= 1'b1;
          end
        end

        // Every bound job asks for its slot, also once killed or after a header without symbols,
        // because only the request lets the soft buffer invalidate the process image.
        BURST_CTX_REQ: begin
          if (ctx.req_ready) burst_q <= BURST_CTX_WAIT;
        end
        BURST_CTX_WAIT: begin
          if (ctx.rsp_valid) begin
            burst_q <= BURST_SETUP;
            setup_start_q <= 1'b1;
            bind_sent_q <= 1'b0;
            bind_done_q <= 1'b0;
          end
        end
        BURST_SETUP: begin
          if (binding.req_valid && binding.req_ready) bind_sent_q <= 1'b1;
          if (bind_ack) bind_done_q <= !binding.ack_err;
          if (live && setup_ready) begin
            burst_q <= BURST_RUN;
          end else if (bind_ended && !(live && bind_granted)) begin
            burst_q <= header_last_q ? BURST_IDLE : BURST_DRAIN;
          end
        end
        BURST_RUN: begin
          if (beat && s_axis_tlast) begin
            burst_q <= BURST_IDLE;
          end else if (beat && length_error) begin
            burst_q <= BURST_DRAIN;
          end else if (!live) begin
            burst_q <= BURST_DRAIN;
          end
        end
        BURST_DRAIN: begin
          if (beat && s_axis_tlast) burst_q <= BURST_IDLE;
        end
        default: burst_q <= BURST_IDLE;
      endcase
    end
  end

  // header fields, job fields and the symbol count
  always_ff @(posedge clk) begin
    if (burst_q == BURST_IDLE && beat) begin
      tag_q <= s_axis_tdata[TAG_LSB+:TAG_W];
      nv_q <= s_axis_tdata[NV_LSB+:NV_W];
      header_last_q <= s_axis_tlast;
    end

    if (burst_q == BURST_CTX_WAIT && ctx.rsp_valid) begin
      e_q <= ctx.rsp_ctx.e;
      qm_q <= ctx.rsp_ctx.qm;
      modulation_q <= ctx.rsp_ctx.modulation;
      amp_q <= ctx.rsp_ctx.amp;
      ring_ratio_q <= ctx.rsp_ctx.ring_ratio;
      labels_q <= ctx.rsp_ctx.labels;
      frac_q <= ctx.rsp_ctx.llr_frac;
      proc_q <= ctx.rsp_ctx.proc;
      new_data_q <= ctx.rsp_ctx.new_data;
    end

    if (bind_ack) begin
      slot_q <= binding.ack_slot;
    end

    if (burst_q != BURST_RUN) begin
      bits_q <= '0;
    end else if (symbol_beat) begin
      bits_q <= bits_next;
    end
  end

  // held job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= HOLD_FREE;
      bind_owed_q <= 1'b0;
    end else begin
      if (hold_q == HOLD_FREE && burst_q == BURST_RESPONSE && tag.rsp_valid && tag.rsp_hit) begin
        bind_owed_q <= 1'b1;
      end else if (bind_answer) begin
        bind_owed_q <= 1'b0;
      end

      case (hold_q)
        HOLD_FREE: begin
          if (burst_q == BURST_RESPONSE && tag.rsp_valid && tag.rsp_hit) begin
            hold_q <= header_last_q ? HOLD_ERROR : HOLD_ACTIVE;
          end
        end
        HOLD_ACTIVE: begin
          if (job_killed) begin
            if (evt_done) hold_q <= HOLD_FREE;
          end else if (length_error) begin
            hold_q <= HOLD_ERROR;
          end else if (bind_ack && binding.ack_err) begin
            hold_q <= HOLD_FAILED;
          end else if (pop && out_last) begin
            hold_q <= HOLD_ENDING;
          end
        end
        HOLD_ERROR: begin
          if (evt_done) hold_q <= job_killed ? HOLD_FREE : HOLD_FAILED;
        end
        HOLD_FAILED: begin
          if (evt_done) hold_q <= HOLD_FREE;
        end
        HOLD_ENDING: begin
          if (evt_done) hold_q <= HOLD_FREE;
        end
        default: hold_q <= HOLD_FREE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (hold_q == HOLD_FREE && tag.rsp_valid) begin
      handle_q <= tag.rsp_handle;
    end
  end

  // tag lookup
  assign tag.lookup_valid = rst_n && burst_q == BURST_LOOKUP;
  assign tag.lookup_tag = tag_q;
  assign tag.dropped = dropped_q;

  // context read
  assign ctx.req_valid = rst_n && burst_q == BURST_CTX_REQ;
  assign ctx.req_handle = handle_q;

  // slot request
  assign binding.req_valid = rst_n && burst_q == BURST_SETUP && !bind_sent_q;
  assign binding.req_handle = handle_q;
  assign binding.req_proc = proc_q;
  assign binding.req_new_data = new_data_q;

  // job constants
  hk_demap_points u_points (
      .clk(clk),
      .rst_n(rst_n),
      .start(setup_start_q),
      .modulation(modulation_q),
      .amp(amp_q),
      .ring_ratio(ring_ratio_q),
      .labels(labels_q),
      .done(points_done),
      .mag(mag),
      .energy(energy),
      .label_ctrl(label_ctrl)
  );

  hk_demap_recip u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .start(setup_start_q),
      .nv(nv_q),
      .frac(frac_q),
      .done(recip_done),
      .mu(mu),
      .shift(shift)
  );

  // per-symbol pipeline
  hk_demap_llr #(
      .LLR_W(LLR_W),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_llr (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .qm(qm_q),
      .mag(mag),
      .energy(energy),
      .label_ctrl(label_ctrl),
      .mu(mu),
      .shift(shift),
      .in_valid(push),
      .in_ready(llr_in_ready),
      .in_i(s_axis_tdata[I_LSB+:SAMPLE_W]),
      .in_q(s_axis_tdata[Q_LSB+:SAMPLE_W]),
      .in_last(final_symbol),
      .out_valid(out_valid),
      .out_ready(llr.ready),
      .out_llr(out_llr),
      .out_last(out_last)
  );

  // LLR stream, never offered for a killed job; after a length error the LLRs
  // already taken keep flowing until the kill, so that no offered beat is withdrawn
  assign llr.valid = out_valid && hold_q != HOLD_FREE && !job_killed;
  assign llr.handle = handle_q;
  assign llr.slot = slot_q;
  assign llr.count = qm_q;
  assign llr.llr = out_llr;
  assign llr.last = out_last;
  assign pop = llr.valid && llr.ready;

  // events; a kill turns any owed event into a release, which waits for the slot answer
  always_comb begin
    evt_data = '0;
    evt_data.handle = handle_q;
    evt_data.status = ST_OK;
    evt_valid = 1'b0;
    case (hold_q)
      HOLD_ACTIVE, HOLD_FAILED: begin
        evt_valid = job_killed;
        evt_data.kind = EVT_RELEASED;
      end
      HOLD_ERROR: begin
        evt_valid = 1'b1;
        evt_data.kind = job_killed ? EVT_RELEASED : EVT_ERROR;
        evt_data.status = job_killed ? ST_OK : ST_BURST_LEN;
      end
      HOLD_ENDING: begin
        evt_valid = 1'b1;
        evt_data.kind = job_killed ? EVT_RELEASED : EVT_PASS;
      end
      default: ;
    endcase
    if (evt_data.kind == EVT_RELEASED && bind_owed_q) evt_valid = 1'b0;
  end

  assign evt.valid = evt_valid && rst_n;
  assign evt.evt   = evt_data;
  assign evt_done  = evt.valid && evt.ready;

endmodule
