module hk_enc
  import hk_pkg::*;
  import hk_enc_pkg::*;
#(
    parameter int KMAX = 8192
) (
    input logic clk,
    input logic rst_n,

    // label stream
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [LBL_TDATA_W-1:0] m_axis_tdata,
    output logic                   m_axis_tuser,
    output logic                   m_axis_tlast,

    // job side
    hk_job_if.dst       job,
    hk_ctx_if.unit      ctx,
    hk_evt_if.unit      evt,
    hk_kill_if.unit     kill,
    hk_dma_rd_if.client payload
);

  localparam int PAY_WORDS = KMAX / AXI_DATA_W;
  localparam int PAY_ADDR_W = $clog2(PAY_WORDS);
  localparam int PAY_SHIFT = $clog2(AXI_DATA_W);
  localparam int ROW_W = row_w(KMAX);
  localparam int BANK_WORDS = bank_words(KMAX);
  localparam int CODE_WORDS = 2 * BANK_WORDS;
  localparam int CODE_ADDR_W = $clog2(CODE_WORDS);
  localparam int DMA_TAG_W = 4;

  // job in intake and encoding
  typedef enum logic [3:0] {
    FRONT_IDLE,
    FRONT_CTX,
    FRONT_CTX_WAIT,
    FRONT_FETCH_REQ,
    FRONT_FETCH,
    FRONT_ERROR,
    FRONT_FAILED,
    FRONT_ENCODE,
    FRONT_HANDOFF
  } front_state_e;

  // job in label output
  typedef enum logic [1:0] {
    BACK_IDLE,
    BACK_SETUP,
    BACK_RUN,
    BACK_END
  } back_state_e;

  front_state_e                                front_q;
  handle_t                                     front_handle_q;
  logic                                        front_killed;
  logic                                        front_evt;
  logic                                        front_grant;
  logic                                        front_release;
  logic                                        front_flush;
  logic         [    DMA_TAG_W-1:0]            fetch_tag_q;
  logic                                        fetch_end;
  logic                                        beat;
  logic                                        beat_error;
  logic                                        fill;
  logic         [          K_W-1:0]            payload_len;
  logic         [          K_W-1:0]            payload_beats;
  logic                                        fetch_done;
  logic                                        encode_start_q;
  logic                                        write_bank_q;

  // settings of the front job
  logic         [          K_W-1:0]            k_q;
  logic         [          K_W-1:0]            filler_q;
  logic         [          K_W-2:0]            f1_q;
  logic         [          K_W-2:0]            f2_q;
  logic         [              2:0]            nu_q;
  logic         [       MAX_NU-1:0]            fb_q;
  logic         [              4:0]            ff_q;
  logic                                        term_q;
  logic                                        db_q;
  logic                                        swap_q;
  logic         [       MAX_NU-1:0]            fb2_q;
  logic         [              5:0]            fy_q;
  logic         [              5:0]            fw_q;
  logic         [          K_W-1:0]            stream_len_q;
  logic         [        ROW_W-1:0]            rows_q;
  logic         [         K0_W-1:0]            k0_q;
  logic         [          E_W-1:0]            e_q;
  logic         [              2:0]            qm_q;
  logic         [         COLS-1:0][COL_W-1:0] perm_q;
  logic         [   AXI_ADDR_W-1:0]            data_addr_q;

  back_state_e                                 back_q;
  handle_t                                     back_handle_q;
  logic                                        back_killed;
  logic                                        back_evt;
  logic                                        back_grant;
  logic                                        back_flush;
  logic                                        detach;
  logic                                        done_q;
  logic                                        done_killed;
  logic                                        handoff;
  logic                                        setup_start_q;
  logic                                        run_start_q;
  logic                                        live;
  logic                                        last_taken;

  // settings of the back job
  logic                                        read_bank_q;
  logic         [          K_W-1:0]            out_filler_q;
  logic         [          K_W-1:0]            out_stream_len_q;
  logic         [              2:0]            out_nu_q;
  logic                                        out_term_q;
  logic                                        out_db_q;
  logic         [        ROW_W-1:0]            out_rows_q;
  logic         [         K0_W-1:0]            out_k0_q;
  logic         [          E_W-1:0]            out_e_q;
  logic         [              2:0]            out_qm_q;
  logic         [         COLS-1:0][COL_W-1:0] out_perm_q;

  // encoder
  logic                                        step_valid;
  logic                                        step_ready;
  logic         [              1:0]            step_u1;
  logic         [              1:0]            step_u2;
  logic                                        pos_valid;
  logic         [      STREAMS-1:0]            pos_bits;
  logic                                        pos_last;
  logic                                        write_done;
  logic                                        code_we;
  logic         [  CODE_ADDR_W-1:0]            code_waddr;
  logic         [       CODE_W-1:0]            code_wdata;

  // read-out
  logic                                        cols_done;
  logic         [              1:0]            start_stream;
  logic         [        COL_W-1:0]            start_col;
  logic         [        ROW_W-1:0]            start_row;
  logic         [              1:0]            look_stream;
  logic         [        COL_W-1:0]            look_col;
  logic         [        COL_W-1:0]            look_natural;
  logic         [        ROW_W-1:0]            look_first;
  logic         [        ROW_W-1:0]            look_end;
  logic         [              1:0]            next_stream;
  logic         [        COL_W-1:0]            next_col;
  logic                                        code_re;
  logic         [  CODE_ADDR_W-1:0]            code_raddr;
  logic         [       CODE_W-1:0]            code_rdata;
  logic                                        chunk_valid;
  logic                                        chunk_ready;
  logic         [      CHUNK_W-1:0]            chunk_bits;
  logic         [CHUNK_COUNT_W-1:0]            chunk_count;

  // events
  job_evt_t                                    evt_data;

  // descriptor fields that decode jobs use, and the DMA offset, which is not needed
  // because every beat of the single request is numbered from zero
  logic                                        unused_inputs;
  assign unused_inputs = ^{ctx.rsp_ctx, payload.data_ofs[DMA_OFS_W-1:PAY_ADDR_W]};

  assign front_killed = kill.kill[front_handle_q];
  assign back_killed = kill.kill[back_handle_q];

  // intake, payload and encoding

  assign job.ready = rst_n && front_q == FRONT_IDLE;

  assign ctx.req_valid = rst_n && front_q == FRONT_CTX && !front_killed;
  assign ctx.req_handle = front_handle_q;

  assign payload.req_valid = rst_n && front_q == FRONT_FETCH_REQ && !front_killed;
  assign payload.req_addr = data_addr_q;
  assign payload_len = k_q - filler_q;
  assign payload_beats = (payload_len + K_W'(AXI_DATA_W - 1)) >> PAY_SHIFT;
  assign payload.req_beats = DMA_LEN_W'(payload_beats);
  assign payload.req_ofs = '0;
  assign payload.req_handle = front_handle_q;
  assign payload.req_tag = fetch_tag_q;

  // A killed or failed job is let go while its read may still run, and the beats and done of that
  // read are dropped here by handle. The job table gives the handle to no later job before
  // hk_dma has ended the read, so they can never match the front job.
  assign beat = payload.data_valid && front_q == FRONT_FETCH && !front_killed
      && payload.data_tag == fetch_tag_q && payload.data_handle == front_handle_q;
  assign beat_error = beat && payload.data_err;
  assign fill = beat && !payload.data_err;
  assign fetch_end = payload.done_valid && payload.done_tag == fetch_tag_q
      && payload.done_handle == front_handle_q;
  assign fetch_done = fetch_end && front_q == FRONT_FETCH && !front_killed;

  assign handoff = front_q == FRONT_HANDOFF && !front_killed && back_q == BACK_IDLE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_q <= FRONT_IDLE;
      encode_start_q <= 1'b0;
      fetch_tag_q <= '0;
      write_bank_q <= 1'b0;
    end else begin
      encode_start_q <= 1'b0;
      if (front_release) begin
        front_q <= FRONT_IDLE;
      end else begin
        case (front_q)
          FRONT_IDLE: begin
            if (job.valid) front_q <= FRONT_CTX;
          end
          FRONT_CTX: begin
            if (ctx.req_valid && ctx.req_ready) front_q <= FRONT_CTX_WAIT;
          end
          FRONT_CTX_WAIT: begin
            if (ctx.rsp_valid) begin
              front_q <= FRONT_FETCH_REQ;
              fetch_tag_q <= fetch_tag_q + 1'b1;
            end
          end
          FRONT_FETCH_REQ: begin
            if (payload.req_valid && payload.req_ready) front_q <= FRONT_FETCH;
          end
          FRONT_FETCH: begin
            if (beat_error || (fetch_done && payload.done_err)) begin
              front_q <= FRONT_ERROR;
            end else if (fetch_done) begin
              front_q <= FRONT_ENCODE;
              encode_start_q <= 1'b1;
            end
          end
          FRONT_ERROR: begin
            if (front_grant) front_q <= FRONT_FAILED;
          end
          FRONT_ENCODE: begin
            if (write_done) front_q <= FRONT_HANDOFF;
          end
          FRONT_HANDOFF: begin
            if (handoff) begin
              front_q <= FRONT_IDLE;
              write_bank_q <= !write_bank_q;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // The handles select the job's kill bit in every state, so they are reset to keep the kill
  // selects known from reset on.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_handle_q <= '0;
    end else if (job.valid && job.ready) begin
      front_handle_q <= job.handle;
    end
  end

  always_ff @(posedge clk) begin
    if (front_q == FRONT_CTX_WAIT && ctx.rsp_valid) begin
      k_q <= ctx.rsp_ctx.k;
      filler_q <= ctx.rsp_ctx.filler;
      f1_q <= ctx.rsp_ctx.f1;
      f2_q <= ctx.rsp_ctx.f2;
      nu_q <= ctx.rsp_ctx.nu;
      fb_q <= ctx.rsp_ctx.fb[MAX_NU-1:0];
      ff_q <= ctx.rsp_ctx.ff;
      term_q <= ctx.rsp_ctx.term;
      db_q <= ctx.rsp_ctx.db;
      swap_q <= ctx.rsp_ctx.swap;
      fb2_q <= ctx.rsp_ctx.fb2[MAX_NU-1:0];
      fy_q <= ctx.rsp_ctx.fy;
      fw_q <= ctx.rsp_ctx.fw;
      stream_len_q <= ctx.rsp_ctx.stream_len;
      rows_q <= ROW_W'(ctx.rsp_ctx.rows);
      k0_q <= ctx.rsp_ctx.k0;
      e_q <= ctx.rsp_ctx.e;
      qm_q <= ctx.rsp_ctx.qm;
      perm_q <= ctx.rsp_ctx.col_perm;
      data_addr_q <= ctx.rsp_ctx.data_addr;
    end
  end

  hk_enc_payload #(
      .KMAX(KMAX)
  ) u_payload (
      .clk(clk),
      .rst_n(rst_n),
      .flush(front_flush),
      .fill_valid(fill),
      .fill_addr(payload.data_ofs[PAY_ADDR_W-1:0]),
      .fill_data(payload.data),
      .start(encode_start_q),
      .cfg_k(k_q),
      .cfg_filler(filler_q),
      .cfg_f1(f1_q),
      .cfg_f2(f2_q),
      .cfg_db(db_q),
      .cfg_swap(swap_q),
      .step_valid(step_valid),
      .step_ready(step_ready),
      .step_u1(step_u1),
      .step_u2(step_u2)
  );

  hk_enc_rsc u_rsc (
      .clk(clk),
      .rst_n(rst_n),
      .flush(front_flush),
      .start(encode_start_q),
      .cfg_k(k_q),
      .cfg_nu(nu_q),
      .cfg_fb(fb_q),
      .cfg_ff(ff_q),
      .cfg_term(term_q),
      .cfg_db(db_q),
      .cfg_fb2(fb2_q),
      .cfg_fy(fy_q),
      .cfg_fw(fw_q),
      .step_valid(step_valid),
      .step_ready(step_ready),
      .step_u1(step_u1),
      .step_u2(step_u2),
      .out_valid(pos_valid),
      .out_bits(pos_bits),
      .out_last(pos_last)
  );

  hk_enc_write #(
      .KMAX(KMAX)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .flush(front_flush),
      .start(encode_start_q),
      .cfg_bank(write_bank_q),
      .in_valid(pos_valid),
      .in_bits(pos_bits),
      .in_last(pos_last),
      .done(write_done),
      .we(code_we),
      .waddr(code_waddr),
      .wdata(code_wdata)
  );

  // coded bits of two blocks, one being written while the other is read
  hk_ram_1r1w #(
      .DEPTH(CODE_WORDS),
      .WIDTH(CODE_W)
  ) u_code (
      .clk(clk),
      .rst_n(rst_n),
      .re(rst_n && code_re),
      .raddr(code_raddr),
      .rdata(code_rdata),
      .we(rst_n && code_we),
      .waddr(code_waddr),
      .wdata(code_wdata)
  );

  // label output

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      back_q <= BACK_IDLE;
      setup_start_q <= 1'b0;
      run_start_q <= 1'b0;
    end else begin
      setup_start_q <= handoff;
      run_start_q   <= 1'b0;
      if (back_grant) begin
        back_q <= BACK_IDLE;
      end else begin
        case (back_q)
          BACK_IDLE: begin
            if (handoff) back_q <= BACK_SETUP;
          end
          BACK_SETUP: begin
            if (cols_done && !setup_start_q) begin
              back_q <= BACK_RUN;
              run_start_q <= 1'b1;
            end
          end
          BACK_RUN: begin
            if (last_taken) back_q <= BACK_END;
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      back_handle_q <= '0;
    end else if (handoff) begin
      back_handle_q <= front_handle_q;
    end
  end

  always_ff @(posedge clk) begin
    if (handoff) begin
      read_bank_q <= write_bank_q;
      out_filler_q <= filler_q;
      out_stream_len_q <= stream_len_q;
      out_nu_q <= nu_q;
      out_term_q <= term_q;
      out_db_q <= db_q;
      out_rows_q <= rows_q;
      out_k0_q <= k0_q;
      out_e_q <= e_q;
      out_qm_q <= qm_q;
      out_perm_q <= perm_q;
    end
  end

  assign live   = back_q != BACK_IDLE && !back_killed;
  assign detach = back_grant && back_killed;

  // A done event that arrives after the abort write of the job's ring is recorded ABORTED, and a
  // kill of the job in the next cycle says so and closes its block. The back handle still names
  // the job in that cycle, because a handoff loads it a cycle later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= back_grant && !back_killed;
    end
  end

  assign done_killed = done_q && back_killed;

  hk_enc_cols #(
      .KMAX(KMAX)
  ) u_cols (
      .clk(clk),
      .rst_n(rst_n),
      .start(setup_start_q),
      .cfg_filler(out_filler_q),
      .cfg_stream_len(out_stream_len_q),
      .cfg_nu(out_nu_q),
      .cfg_term(out_term_q),
      .cfg_db(out_db_q),
      .cfg_rows(out_rows_q),
      .cfg_k0(out_k0_q),
      .cfg_perm(out_perm_q),
      .done(cols_done),
      .start_stream(start_stream),
      .start_col(start_col),
      .start_row(start_row),
      .look_stream(look_stream),
      .look_col(look_col),
      .look_natural(look_natural),
      .look_first(look_first),
      .look_end(look_end),
      .next_stream(next_stream),
      .next_col(next_col)
  );

  hk_enc_walk #(
      .KMAX(KMAX)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .flush(back_flush),
      .start(run_start_q),
      .cfg_bank(read_bank_q),
      .cfg_e(out_e_q),
      .start_stream(start_stream),
      .start_col(start_col),
      .start_row(start_row),
      .look_stream(look_stream),
      .look_col(look_col),
      .look_natural(look_natural),
      .look_first(look_first),
      .look_end(look_end),
      .next_stream(next_stream),
      .next_col(next_col),
      .re(code_re),
      .raddr(code_raddr),
      .rdata(code_rdata),
      .chunk_valid(chunk_valid),
      .chunk_ready(chunk_ready),
      .chunk_bits(chunk_bits),
      .chunk_count(chunk_count)
  );

  hk_enc_label u_label (
      .clk(clk),
      .rst_n(rst_n),
      .flush(back_flush),
      .start(run_start_q),
      .cfg_qm(out_qm_q),
      .cfg_e(out_e_q),
      .live(live),
      .detach(detach),
      .done_killed(done_killed),
      .chunk_valid(chunk_valid),
      .chunk_ready(chunk_ready),
      .chunk_bits(chunk_bits),
      .chunk_count(chunk_count),
      .last_taken(last_taken),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tuser(m_axis_tuser),
      .m_axis_tlast(m_axis_tlast)
  );

  // events, the output job first, and a kill turns an owed event into a release

  assign back_evt = back_q != BACK_IDLE && (back_killed || back_q == BACK_END);

  // A context read in flight is answered before the job is let go. The error event leaves the job
  // held, so it goes out at once and the status is recorded then.
  assign front_evt = (front_q == FRONT_ERROR && !front_killed)
      || (front_killed && front_q != FRONT_IDLE && front_q != FRONT_CTX_WAIT);

  assign back_grant = back_evt && evt.ready && rst_n;
  assign front_grant = front_evt && !back_evt && evt.ready && rst_n;
  assign front_release = front_grant && front_killed;
  assign front_flush = front_release;
  assign back_flush = back_grant;

  always_comb begin
    evt_data = '0;
    evt_data.status = ST_OK;
    if (back_evt) begin
      evt_data.kind   = back_killed ? EVT_RELEASED : EVT_DONE;
      evt_data.handle = back_handle_q;
    end else begin
      evt_data.kind   = front_killed ? EVT_RELEASED : EVT_ERROR;
      evt_data.handle = front_handle_q;
      evt_data.status = front_killed ? ST_OK : ST_AXI_ERR;
    end
  end

  assign evt.valid = rst_n && (back_evt || front_evt);
  assign evt.evt   = evt_data;

endmodule
