module hk_out_lane #(
    parameter  int BUF_W      = 2,
    parameter  int BYTE_W     = 10,
    parameter  int JOBS       = 4,
    parameter  int FIFO_DEPTH = 4,
    localparam int SLOT_W     = $clog2(JOBS),
    localparam int HELD_W     = $clog2(FIFO_DEPTH + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic             [ hk_pkg::JOB_SLOTS-1:0] kill,
    // final buffers
    input  logic                                      out_valid,
    output logic                                      out_ready,
    input  logic             [             BUF_W-1:0] out_buf,
    input  hk_pkg::handle_t                           out_handle,
    input  logic             [    hk_pkg::ITER_W-1:0] out_half_iters,
    input  logic                                      out_nonconv,
    output logic                                      out_rd_en,
    output logic             [            BYTE_W-1:0] out_rd_addr,
    input  logic             [                   7:0] out_rd_data,
    output logic                                      out_release,
    output logic             [             BUF_W-1:0] out_release_buf,
    // job context
    output logic                                      ctx_req_valid,
    input  logic                                      ctx_req_ready,
    output hk_pkg::handle_t                           ctx_req_handle,
    input  logic                                      ctx_rsp_valid,
    input  logic             [       hk_pkg::K_W-1:0] ctx_k,
    input  logic             [       hk_pkg::K_W-1:0] ctx_filler,
    input  hk_pkg::crc_sel_e                          ctx_crc_sel,
    input  logic             [                  31:0] ctx_crc_poly,
    input  logic             [hk_pkg::AXI_ADDR_W-1:0] ctx_data_addr,
    // packer
    output logic                                      req_push,
    output logic             [hk_pkg::AXI_ADDR_W-1:0] req_addr,
    output logic             [ hk_pkg::DMA_LEN_W-1:0] req_beats,
    output hk_pkg::handle_t                           req_handle,
    output logic             [            SLOT_W-1:0] req_tag,
    input  logic                                      req_space,
    output logic             [       hk_pkg::K_W-1:0] job_bytes,
    output logic                                      byte_valid,
    output logic             [                   7:0] byte_data,
    output logic                                      pad,
    input  logic                                      pad_done,
    input  logic             [            HELD_W-1:0] beats_held,
    input  logic                                      accepted,
    input  logic             [            SLOT_W-1:0] accepted_tag,
    input  logic                                      finished,
    input  logic             [            SLOT_W-1:0] finished_tag,
    // write completions
    input  logic                                      done_valid,
    input  logic             [            SLOT_W-1:0] done_tag,
    input  logic                                      done_err,
    // job events
    output logic                                      evt_valid,
    output hk_pkg::job_evt_t                          evt
);

  import hk_pkg::*;

  typedef enum logic [2:0] {
    READ_IDLE,
    READ_CTX_REQ,
    READ_CTX_WAIT,
    READ_PUSH,
    READ_TABLE,
    READ_BYTES,
    READ_PAD,
    READ_FINISH
  } read_state_e;

  typedef logic [SLOT_W-1:0] tag_t;

  // jobs held, from the take to the last event
  logic        [  JOBS-1:0]             job_valid_q;
  handle_t     [  JOBS-1:0]             job_handle_q;
  logic        [  JOBS-1:0][ITER_W-1:0] job_half_iters_q;
  logic        [  JOBS-1:0]             job_nonconv_q;
  logic        [  JOBS-1:0]             job_crc_ok_q;
  logic        [  JOBS-1:0]             job_read_done_q;
  logic        [  JOBS-1:0]             job_pushed_q;
  logic        [  JOBS-1:0]             job_sent_q;
  logic        [  JOBS-1:0]             job_accepted_q;
  logic        [  JOBS-1:0]             job_done_q;
  logic        [  JOBS-1:0]             job_err_q;
  logic        [  JOBS-1:0]             job_killed_q;
  logic        [  JOBS-1:0]             job_error_sent_q;
  logic        [  JOBS-1:0]             job_released_q;
  logic        [  JOBS-1:0]             job_killed;
  logic        [  JOBS-1:0]             want_done;
  logic        [  JOBS-1:0]             want_error;
  logic        [  JOBS-1:0]             want_released;
  logic        [  JOBS-1:0]             job_free;

  // reader
  read_state_e                          read_q;
  tag_t                                 read_tag_q;
  logic        [ BUF_W-1:0]             read_buf_q;
  logic        [BYTE_W-1:0]             addr_q;
  logic        [   K_W-1:0]             left_q;
  logic                                 last_in;
  logic                                 data_valid_q;
  logic                                 released_q;
  logic                                 no_crc_q;
  logic                                 read_killed;
  logic                                 take;
  logic                                 free_found;
  tag_t                                 free_tag;
  logic                                 crc_ready;
  logic                                 crc_zero;
  logic                                 room;

  // event choice
  logic                                 entry_event;
  tag_t                                 event_tag;
  evt_kind_e                            event_kind;

  // free slot, lowest first
  always_comb begin
    free_found = 1'b0;
    free_tag   = '0;
    for (int e = JOBS - 1; e >= 0; e--) begin
      if (!job_valid_q[e]) begin
        free_found = 1'b1;
        free_tag   = tag_t'(e);
      end
    end
  end

  assign out_ready = read_q == READ_IDLE && free_found && rst_n;
  assign take = out_valid && out_ready;
  assign read_killed = kill[job_handle_q[read_tag_q]];

  // reader
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= READ_IDLE;
      read_tag_q <= '0;
      data_valid_q <= 1'b0;
      released_q <= 1'b0;
      out_release <= 1'b0;
    end else begin
      data_valid_q <= out_rd_en;
      out_release  <= 1'b0;
      case (read_q)
        READ_IDLE: begin
          if (take) begin
            read_q <= READ_CTX_REQ;
            read_tag_q <= free_tag;
            released_q <= 1'b0;
          end
        end
        READ_CTX_REQ: begin
          if (ctx_req_ready) begin
            read_q <= READ_CTX_WAIT;
          end
        end
        READ_CTX_WAIT: begin
          if (ctx_rsp_valid) begin
            read_q <= READ_PUSH;
          end
        end
        READ_PUSH: begin
          if (read_killed) begin
            read_q <= READ_FINISH;
          end else if (req_space) begin
            read_q <= READ_TABLE;
          end
        end
        READ_TABLE: begin
          if (read_killed) begin
            read_q <= READ_PAD;
          end else if (crc_ready) begin
            read_q <= READ_BYTES;
          end
        end
        READ_BYTES: begin
          if (read_killed) begin
            read_q <= READ_PAD;
          end else if (last_in) begin
            read_q <= READ_FINISH;
          end
        end
        READ_PAD: begin
          if (pad_done) begin
            read_q <= READ_FINISH;
          end
        end
        READ_FINISH: begin
          read_q <= READ_IDLE;
        end
        default: read_q <= READ_IDLE;
      endcase

      // the buffer goes back once its last byte is in, or at once on a kill
      if (read_q != READ_IDLE && read_q != READ_FINISH && !released_q &&
          (read_killed || read_q == READ_BYTES && last_in)) begin
        out_release <= 1'b1;
        released_q  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      read_buf_q <= out_buf;
    end
    if (read_q == READ_CTX_WAIT && ctx_rsp_valid) begin
      no_crc_q <= ctx_crc_sel == CRC_NONE;
      addr_q <= BYTE_W'(ctx_filler >> 3);
      left_q <= (ctx_k - ctx_filler) >> 3;
      job_bytes <= (ctx_k - ctx_filler) >> 3;
      req_addr <= ctx_data_addr;
      req_beats <= DMA_LEN_W'(K_W'(ctx_k - ctx_filler + K_W'(127)) >> 7);
    end else if (out_rd_en) begin
      addr_q <= addr_q + 1'b1;
      left_q <= left_q - 1'b1;
    end
  end

  // one byte per cycle while two beats of room are left
  assign room = beats_held <= HELD_W'(FIFO_DEPTH - 2);
  assign out_rd_en = read_q == READ_BYTES && !read_killed && room && left_q != '0;
  assign last_in = data_valid_q && left_q == '0;
  assign out_rd_addr = addr_q;
  assign out_release_buf = read_buf_q;

  assign byte_valid = data_valid_q && read_q == READ_BYTES && !read_killed;
  assign byte_data = {<<{out_rd_data}};
  assign pad = read_q == READ_PAD;

  assign req_push = read_q == READ_PUSH && !read_killed && req_space;
  assign req_handle = job_handle_q[read_tag_q];
  assign req_tag = read_tag_q;

  assign ctx_req_valid = read_q == READ_CTX_REQ;
  assign ctx_req_handle = job_handle_q[read_tag_q];

  hk_crc_engine u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .load(read_q == READ_CTX_WAIT && ctx_rsp_valid),
      .crc_sel(ctx_crc_sel),
      .crc_poly(ctx_crc_poly),
      .data_valid(byte_valid),
      .data_bytes(1'b1),
      .data(byte_data),
      .ready(crc_ready),
      .zero(crc_zero)
  );

  // events owed by each job; nothing but RELEASED once the kill bit is seen
  for (genvar e = 0; e < JOBS; e++) begin : g_job
    assign job_killed[e] = job_killed_q[e] || kill[job_handle_q[e]];
    assign want_done[e] = job_valid_q[e] && !job_killed[e] && job_done_q[e] && !job_err_q[e];
    assign want_error[e] = job_valid_q[e] && !job_killed[e] && job_done_q[e] && job_err_q[e] &&
        !job_error_sent_q[e];
    assign want_released[e] = job_valid_q[e] && job_killed[e] && job_read_done_q[e] &&
        (!job_pushed_q[e] || job_sent_q[e]) && !job_released_q[e];
    assign job_free[e] = job_released_q[e] && (!job_accepted_q[e] || job_done_q[e]);
  end

  always_comb begin
    entry_event = 1'b0;
    event_tag   = '0;
    event_kind  = EVT_PASS;
    for (int e = JOBS - 1; e >= 0; e--) begin
      if (want_done[e] || want_error[e] || want_released[e]) begin
        entry_event = 1'b1;
        event_tag   = tag_t'(e);
        event_kind  = want_released[e] ? EVT_RELEASED : want_error[e] ? EVT_ERROR : EVT_DONE;
      end
    end
  end

  // the take goes out in its handshake cycle, so the others wait a cycle for it
  always_comb begin
    evt_valid = take || entry_event;
    evt = '0;
    if (take) begin
      evt.kind   = EVT_TAKE;
      evt.handle = out_handle;
      evt.status = ST_OK;
    end else begin
      evt.kind = event_kind;
      evt.handle = job_handle_q[event_tag];
      evt.status = event_kind == EVT_ERROR ? ST_AXI_ERR : ST_OK;
      evt.crc_ok = event_kind == EVT_DONE && job_crc_ok_q[event_tag];
      evt.nonconv = event_kind == EVT_DONE && job_nonconv_q[event_tag];
      evt.half_iters = event_kind == EVT_DONE ? job_half_iters_q[event_tag] : '0;
    end
  end

  // job table
  for (genvar e = 0; e < JOBS; e++) begin : g_table
    logic chosen;
    logic taken;
    logic reading;

    assign chosen  = !take && entry_event && event_tag == tag_t'(e);
    assign taken   = take && free_tag == tag_t'(e);
    assign reading = read_q != READ_IDLE && read_tag_q == tag_t'(e);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        job_valid_q[e] <= 1'b0;
      end else if (taken) begin
        job_valid_q[e] <= 1'b1;
      end else if (chosen && event_kind == EVT_DONE || job_valid_q[e] && job_free[e]) begin
        job_valid_q[e] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (taken) begin
        job_handle_q[e] <= out_handle;
        job_half_iters_q[e] <= out_half_iters;
        job_nonconv_q[e] <= out_nonconv;
        job_crc_ok_q[e] <= 1'b0;
        job_read_done_q[e] <= 1'b0;
        job_pushed_q[e] <= 1'b0;
        job_sent_q[e] <= 1'b0;
        job_accepted_q[e] <= 1'b0;
        job_done_q[e] <= 1'b0;
        job_err_q[e] <= 1'b0;
        job_killed_q[e] <= 1'b0;
        job_error_sent_q[e] <= 1'b0;
        job_released_q[e] <= 1'b0;
      end else begin
        if (job_valid_q[e] && kill[job_handle_q[e]]) begin
          job_killed_q[e] <= 1'b1;
        end
        if (reading && read_q == READ_FINISH) begin
          job_read_done_q[e] <= 1'b1;
          job_crc_ok_q[e] <= !no_crc_q && crc_zero;
        end
        if (reading && req_push) begin
          job_pushed_q[e] <= 1'b1;
        end
        if (accepted && accepted_tag == tag_t'(e)) begin
          job_accepted_q[e] <= 1'b1;
        end
        if (finished && finished_tag == tag_t'(e)) begin
          job_sent_q[e] <= 1'b1;
        end
        if (done_valid && done_tag == tag_t'(e)) begin
          job_done_q[e] <= 1'b1;
          job_err_q[e]  <= done_err;
        end
        if (chosen && event_kind == EVT_ERROR) begin
          job_error_sent_q[e] <= 1'b1;
        end
        if (chosen && event_kind == EVT_RELEASED) begin
          job_released_q[e] <= 1'b1;
        end
      end
    end
  end

endmodule
