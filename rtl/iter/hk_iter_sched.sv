module hk_iter_sched #(
    parameter int NUM_MAP = 8,
    parameter int L_MAX = 1024,
    parameter int KMAX = 8192,
    parameter int LLR_W = 6,
    parameter int HD_BUFS = 2,
    parameter int RADIX = 2,
    localparam int LANES = hk_pkg::radix_steps(RADIX),
    localparam int OFS_W = $clog2(L_MAX),
    localparam int BYTE_W = $clog2(KMAX / 8),
    localparam int BUF_W = hk_iter_pkg::buf_w(HD_BUFS),
    localparam int TAIL_LLRS = hk_iter_pkg::TAIL_LLRS
) (
    input logic clk,
    input logic rst_n,
    input logic [hk_pkg::JOB_SLOTS-1:0] kill,

    // loaded jobs
    input  logic                  [1:0]                           set_ready,
    input  logic                                                  set_older,
    input  hk_pkg::handle_t       [1:0]                           set_handle,
    input  hk_iter_pkg::dec_cfg_t [1:0]                           set_cfg,
    input  logic                  [1:0][TAIL_LLRS-1:0][LLR_W-1:0] tails,
    output logic                                                  dec_take,
    output logic                                                  dec_take_set,
    output logic                                                  dec_free,
    output logic                                                  dec_set,

    // interleaver
    output logic [  hk_pkg::K_W-1:0] qpp_k,
    output logic [  hk_pkg::P_W-1:0] qpp_p,
    output logic [  hk_pkg::K_W-1:0] qpp_l,
    output logic [hk_pkg::WIN_W-1:0] qpp_win,
    output logic [  hk_pkg::K_W-2:0] qpp_f1,
    output logic [  hk_pkg::K_W-2:0] qpp_f2,
    output logic                     qpp_db,
    output logic                     qpp_setup,
    input  logic                     qpp_setup_done,
    output logic                     qpp_restart,
    output logic                     qpp_interleaved,
    input  logic                     qpp_conflict,

    // engines
    output logic                                  hi_active,
    output logic                                  flush,
    output logic                                  xchg_load,
    output logic                                  xchg,
    output logic [        NUM_MAP-1:0]            engine_active,
    output logic [                2:0]            cfg_nu,
    output logic [                4:0]            cfg_fb,
    output logic [                4:0]            cfg_ff,
    output logic [    hk_pkg::K_W-1:0]            cfg_seg_len,
    output logic [  hk_pkg::WIN_W-1:0]            cfg_win,
    output logic                                  cfg_dec,
    output logic                                  cfg_uniform,
    output logic                                  cfg_term,
    output logic [hk_pkg::SCALE_W-1:0]            cfg_ext_scale,
    output logic [ hk_pkg::MAX_NU-1:0][LLR_W-1:0] cfg_tail_ls,
    output logic [ hk_pkg::MAX_NU-1:0][LLR_W-1:0] cfg_tail_lp,
    output logic                                  cfg_db,
    output logic                                  cfg_swap,
    output logic [                4:0]            cfg_fb2,
    output logic [                5:0]            cfg_fy,
    output logic [                5:0]            cfg_fw,
    input  logic                                  hi_done,

    // read issue, one step per engine lane
    output logic             rd_adv,
    output logic             rd_first,
    output logic [OFS_W-1:0] rd_step,
    output logic             la_zero,

    // write side
    input  logic                         wr_busy,
    input  logic                         cmp_diff,
    output logic [  BUF_W-1:0]           hd_buf,
    output logic [  BUF_W-1:0]           cmp_buf,
    output logic                         cmp_en,
    output logic                         bound_load,
    output logic [NUM_MAP-1:0][BYTE_W:0] bound,

    // errors
    input  logic ecc_double,
    input  logic ecc_pending,
    output logic ecc_clear,

    // hard decision buffers and stop rules
    output logic                                 job_begin,
    output hk_pkg::handle_t                      job_handle,
    output logic                                 job_stop_crc,
    output logic                                 job_stop_stab,
    output logic                                 job_crc_on,
    output logic            [hk_pkg::ITER_W-1:0] job_max_half,
    output logic                                 job_drop,
    output logic                                 job_done,
    output logic                                 job_end,
    output logic                                 hi_begin,
    output logic            [hk_pkg::ITER_W-1:0] hi_number,
    output logic                                 hi_end,
    output logic                                 hi_stable,
    input  logic                                 alloc_ok,
    input  logic            [         BUF_W-1:0] alloc_buf,
    input  logic                                 stop,

    // events
    output logic            error_req,
    output hk_pkg::status_e error_status,
    input  logic            error_grant,
    output logic            rel_req,
    input  logic            rel_grant
);

  import hk_pkg::*;
  import hk_iter_pkg::*;

  // with a restart in cycle t the interleaver presents step 0 from cycle t + 1
  localparam int RESTART_GAP = 1;
  localparam int SETUP_HOLD = 2;
  localparam int GAP_W = 3;

  typedef enum logic [2:0] {
    D_IDLE   = 3'd0,
    D_SETUP  = 3'd1,
    D_RUN    = 3'd2,
    D_FINISH = 3'd3,
    D_ERROR  = 3'd4,
    D_KILL   = 3'd5
  } dec_state_e;

  typedef enum logic [2:0] {
    H_IDLE  = 3'd0,
    H_GAP   = 3'd1,
    H_READ  = 3'd2,
    H_WAIT  = 3'd3,
    H_DRAIN = 3'd4,
    H_XCHG  = 3'd5
  } hi_state_e;

  dec_state_e                         dstate_q;
  hi_state_e                          hstate_q;
  handle_t                            handle_q;
  dec_cfg_t                           cfg_q;
  logic                               set_q;
  logic       [           ITER_W-1:0] h_q;
  logic       [            GAP_W-1:0] gap_q;
  logic       [            OFS_W-1:0] step_q;
  logic                               diff_q;
  logic                               conflict_q;
  logic                               ecc_double_q;
  logic                               error_pend_q;
  logic                               rel_pend_q;
  logic       [            BUF_W-1:0] buf_q;
  logic       [            BUF_W-1:0] prev_buf_q;
  logic                               setup_seen_q;
  logic       [$clog2(NUM_MAP+1)-1:0] bound_index_q;
  logic       [             BYTE_W:0] bound_acc_q;
  logic                               bounds_done_q;

  logic                               take;
  logic                               take_set;
  logic                               job_db;
  logic       [                  3:0] tail_base;
  logic                               killed;
  logic                               fault;
  logic                               start_hi;
  logic                               stopping;

  // job pick, oldest loaded set first
  assign take_set = (set_ready == 2'b11) ? set_older : set_ready[1];
  assign take = dstate_q == D_IDLE && |set_ready;
  assign dec_take = take;
  assign dec_take_set = take_set;
  assign dec_set = set_q;

  assign killed = dstate_q != D_IDLE && dstate_q != D_KILL && kill[handle_q];
  assign fault = (dstate_q == D_SETUP || dstate_q == D_RUN || dstate_q == D_FINISH)
      && (conflict_q || ecc_double_q);
  assign stopping = dstate_q == D_RUN && stop;

  assign start_hi = dstate_q == D_RUN && hstate_q == H_IDLE && !stop && !fault && !killed
      && h_q < cfg_q.max_half && alloc_ok && !wr_busy;

  // sticky error inputs of the running job
  always_ff @(posedge clk) begin
    if (!rst_n || dstate_q == D_IDLE) begin
      conflict_q   <= 1'b0;
      ecc_double_q <= 1'b0;
    end else begin
      if (qpp_conflict && hi_active && qpp_interleaved) begin
        conflict_q <= 1'b1;
      end
      if (ecc_double) begin
        ecc_double_q <= 1'b1;
      end
    end
  end

  // job state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dstate_q <= D_IDLE;
      handle_q <= '0;
      set_q <= 1'b0;
      error_pend_q <= 1'b0;
      rel_pend_q <= 1'b0;
      setup_seen_q <= 1'b0;
      error_status <= ST_OK;
    end else begin
      if (error_grant) begin
        error_pend_q <= 1'b0;
      end
      if (rel_grant) begin
        rel_pend_q <= 1'b0;
      end

      case (dstate_q)
        D_IDLE: begin
          if (take) begin
            dstate_q <= D_SETUP;
            handle_q <= set_handle[take_set];
            set_q <= take_set;
            setup_seen_q <= 1'b0;
          end
        end
        D_SETUP: begin
          if (gap_q == '0) begin
            setup_seen_q <= 1'b1;
          end
          if (setup_seen_q && qpp_setup_done && bounds_done_q) begin
            dstate_q <= D_RUN;
          end
        end
        D_RUN: begin
          if (stopping) begin
            dstate_q <= D_FINISH;
          end
        end
        D_FINISH: begin
          if (job_done) begin
            dstate_q <= D_IDLE;
          end
        end
        D_ERROR: ;
        D_KILL: begin
          if (rel_grant || !rel_pend_q) begin
            dstate_q <= D_IDLE;
          end
        end
        default: dstate_q <= D_IDLE;
      endcase

      if (fault && !killed) begin
        dstate_q <= D_ERROR;
        error_pend_q <= 1'b1;
        error_status <= conflict_q ? ST_ILV_ERR : ST_ECC_ERR;
      end

      if (killed) begin
        dstate_q <= D_KILL;
        rel_pend_q <= 1'b1;
        error_pend_q <= 1'b0;
      end
    end
  end

  assign error_req = error_pend_q && !kill[handle_q];
  assign rel_req   = rel_pend_q;

  always_ff @(posedge clk) begin
    if (take) begin
      cfg_q <= set_cfg[take_set];
    end
  end

  // job outputs
  assign job_begin = take;
  assign job_handle = handle_q;
  assign job_stop_crc = cfg_q.stop_crc;
  assign job_stop_stab = cfg_q.stop_stab;
  assign job_crc_on = cfg_q.crc_on;
  assign job_max_half = cfg_q.max_half;
  assign job_drop = killed || fault;
  assign job_done = dstate_q == D_FINISH && !wr_busy && !ecc_pending && !killed && !fault;
  assign dec_free = job_done || killed;
  assign job_end = job_done || (dstate_q == D_KILL && (rel_grant || !rel_pend_q));
  assign ecc_clear = dstate_q == D_IDLE;

  assign qpp_k = cfg_q.k;
  assign qpp_p = cfg_q.p;
  assign qpp_l = cfg_q.l;
  assign qpp_win = cfg_q.win;
  assign qpp_f1 = cfg_q.f1;
  assign qpp_f2 = cfg_q.f2;
  assign qpp_db = job_db;

  // double-binary jobs decode on the radix-4 engines only
  assign job_db = RADIX == 4 && cfg_q.db;

  // bank bounds for the read lanes, one bank per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bound_index_q <= '0;
      bound_acc_q <= '0;
      bounds_done_q <= 1'b0;
      bound <= '0;
    end else if (take) begin
      bound_index_q <= '0;
      bound_acc_q   <= '0;
      bounds_done_q <= 1'b0;
    end else if (dstate_q == D_SETUP && !bounds_done_q) begin
      if (32'(bound_index_q) < 32'(cfg_q.p)) begin
        bound[bound_index_q] <= bound_acc_q;
      end else begin
        bound[bound_index_q] <= '1;
      end
      bound_acc_q   <= bound_acc_q + (BYTE_W + 1)'(cfg_q.l >> 3);
      bound_index_q <= bound_index_q + 1'b1;
      bounds_done_q <= 32'(bound_index_q) == NUM_MAP - 1;
    end
  end

  // half-iterations
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hstate_q <= H_IDLE;
      h_q <= '0;
      gap_q <= '0;
      step_q <= '0;
      diff_q <= 1'b0;
      buf_q <= '0;
      prev_buf_q <= '0;
      hi_active <= 1'b0;
      flush <= 1'b0;
      xchg <= 1'b0;
      xchg_load <= 1'b0;
      rd_adv <= 1'b0;
      rd_first <= 1'b0;
      qpp_setup <= 1'b0;
      qpp_restart <= 1'b0;
      qpp_interleaved <= 1'b0;
      cfg_dec <= 1'b0;
      cfg_db <= 1'b0;
      cfg_swap <= 1'b0;
      cfg_uniform <= 1'b0;
      la_zero <= 1'b0;
      cmp_en <= 1'b0;
      hi_end <= 1'b0;
      hi_stable <= 1'b0;
    end else begin
      qpp_setup <= 1'b0;
      qpp_restart <= 1'b0;
      xchg <= 1'b0;
      xchg_load <= 1'b0;
      flush <= 1'b0;
      hi_end <= 1'b0;
      rd_first <= 1'b0;

      if (take) begin
        h_q <= '0;
        qpp_setup <= 1'b1;
        gap_q <= GAP_W'(SETUP_HOLD);
      end else if (dstate_q == D_SETUP && gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end

      case (hstate_q)
        H_IDLE: begin
          if (start_hi) begin
            hstate_q <= H_GAP;
            h_q <= h_q + 1'b1;
            gap_q <= GAP_W'(RESTART_GAP);
            prev_buf_q <= buf_q;
            buf_q <= alloc_buf;
            hi_active <= 1'b1;
            qpp_restart <= 1'b1;
            qpp_interleaved <= h_q[0];
            cfg_dec <= h_q[0];
            cfg_db <= job_db;
            cfg_swap <= job_db && cfg_q.swap;
            cfg_uniform <= h_q < ITER_W'(2);
            la_zero <= h_q == '0;
            cmp_en <= h_q != '0;
            diff_q <= 1'b0;
          end
        end
        H_GAP: begin
          if (gap_q == GAP_W'(1)) begin
            hstate_q <= H_READ;
            rd_adv   <= 1'b1;
            rd_first <= 1'b1;
            step_q   <= '0;
          end
          gap_q <= gap_q - 1'b1;
        end
        H_READ: begin
          step_q <= step_q + 1'b1;
          if (32'(step_q) == (32'(cfg_q.l) >> (LANES - 1)) - 1) begin
            rd_adv   <= 1'b0;
            hstate_q <= H_WAIT;
          end
        end
        H_WAIT: begin
          if (hi_done) begin
            hstate_q <= H_DRAIN;
          end
        end
        H_DRAIN: begin
          if (!wr_busy) begin
            hstate_q  <= H_XCHG;
            xchg_load <= 1'b1;
          end
        end
        H_XCHG: begin
          hstate_q <= H_IDLE;
          xchg <= 1'b1;
          hi_active <= 1'b0;
          hi_end <= 1'b1;
          hi_stable <= cmp_en && !diff_q;
        end
        default: hstate_q <= H_IDLE;
      endcase

      if (cmp_diff) begin
        diff_q <= 1'b1;
      end

      // abandon the running half-iteration
      if (stopping || fault || killed) begin
        if (hstate_q != H_IDLE) begin
          flush <= 1'b1;
        end
        hstate_q <= H_IDLE;
        hi_active <= 1'b0;
        rd_adv <= 1'b0;
      end
    end
  end

  assign rd_step = step_q;
  assign hd_buf = buf_q;
  assign cmp_buf = prev_buf_q;
  assign hi_begin = start_hi;
  assign bound_load = start_hi;
  assign hi_number = h_q + 1'b1;

  // decoder 2 tails start after the 2 nu LLRs of decoder 1, or after its 4 ceil(nu / 2) in a
  // double-binary job
  always_comb begin
    if (!job_db) begin
      tail_base = {cfg_q.nu, 1'b0};
    end else if (cfg_q.nu == 3'd2) begin
      tail_base = 4'd4;
    end else begin
      tail_base = 4'd8;
    end
  end

  // engine settings
  always_ff @(posedge clk) begin
    if (start_hi) begin
      cfg_nu <= cfg_q.nu;
      cfg_fb <= cfg_q.fb;
      cfg_ff <= cfg_q.ff;
      cfg_seg_len <= cfg_q.l;
      cfg_win <= cfg_q.win;
      cfg_term <= cfg_q.term;
      cfg_ext_scale <= cfg_q.ext_scale;
      cfg_fb2 <= cfg_q.fb2;
      cfg_fy <= cfg_q.fy;
      cfg_fw <= cfg_q.fw;
      for (int i = 0; i < MAX_NU; i++) begin
        if (h_q[0]) begin
          cfg_tail_ls[i] <= tails[set_q][wrap_index(32'(tail_base)+2*i, TAIL_LLRS)];
          cfg_tail_lp[i] <= tails[set_q][wrap_index(32'(tail_base)+2*i+1, TAIL_LLRS)];
        end else begin
          cfg_tail_ls[i] <= tails[set_q][2*i];
          cfg_tail_lp[i] <= tails[set_q][2*i+1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_active <= '0;
    end else if (take) begin
      for (int engine = 0; engine < NUM_MAP; engine++) begin
        engine_active[engine] <= engine < 32'(set_cfg[take_set].p);
      end
    end
  end

endmodule
