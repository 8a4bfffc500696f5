module hk_dma_wr_intake
  import hk_pkg::*;
  import hk_dma_pkg::*;
#(
    parameter  int BUFS       = 2,
    parameter  int CTX        = 12,
    parameter  bit JOB_WRITES = 1'b1,
    localparam int CTX_W      = $clog2(CTX),
    localparam int BUF_W      = BUFS > 1 ? $clog2(BUFS) : 1,
    localparam int WORD_W     = AXI_DATA_W + AXI_STRB_W
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic    [  JOB_SLOTS-1:0] kill,
    // client
    input  logic                      req_valid,
    output logic                      req_ready,
    input  logic    [BEAT_ADDR_W-1:0] req_addr,
    input  logic    [  DMA_LEN_W-1:0] req_beats,
    input  handle_t                   req_handle,
    input  logic                      req_spill,
    input  logic                      data_valid,
    output logic                      data_ready,
    input  logic    [ AXI_DATA_W-1:0] data,
    input  logic    [ AXI_STRB_W-1:0] data_strb,
    // context table
    input  logic                      alloc_ready,
    input  logic    [      CTX_W-1:0] alloc_index,
    output logic                      alloc_valid,
    output logic                      create_valid,
    output logic    [      CTX_W-1:0] create_index,
    output logic                      close_valid,
    output logic    [      CTX_W-1:0] close_index,
    output logic                      close_err,
    output logic                      fill_drop_valid,
    output logic    [      CTX_W-1:0] fill_drop_index,
    output logic                      head_drop_valid,
    output logic    [      CTX_W-1:0] head_drop_index,
    input  logic    [        CTX-1:0] ctx_failed,
    // oldest burst whose data is complete
    output logic                      cand_valid,
    output logic    [BEAT_ADDR_W-1:0] cand_addr,
    output logic    [      LEN_W-1:0] cand_len,
    output logic    [      BUF_W-1:0] cand_buf,
    output logic    [      CTX_W-1:0] cand_ctx,
    output handle_t                   cand_handle,
    output logic                      cand_job,
    input  logic                      cand_take,
    // write data read-out
    input  logic                      read_valid,
    input  logic    [      BUF_W-1:0] read_buf,
    input  logic    [     BEAT_W-1:0] read_beat,
    input  logic                      read_final,
    output logic    [     WORD_W-1:0] read_data
);

  localparam int DEPTH = BUFS * BURST_MAX;
  localparam int QUEUE_W = $clog2(BUFS + 1);

  // request being received
  logic                         active_q;
  logic                         drop_q;
  logic                         job_q;
  logic       [BEAT_ADDR_W-1:0] addr_q;
  logic       [  DMA_LEN_W-1:0] remaining_q;
  handle_t                      handle_q;
  logic       [      CTX_W-1:0] ctx_q;

  // burst being filled
  logic                         fill_open_q;
  logic       [      BUF_W-1:0] fill_buf_q;
  logic       [     BEAT_W-1:0] fill_beat_q;
  logic       [      LEN_W-1:0] fill_len_q;

  // buffers and the queue of complete bursts in fill order
  buf_state_e                   buf_state_q   [BUFS];
  logic       [BEAT_ADDR_W-1:0] buf_addr_q    [BUFS];
  logic       [      LEN_W-1:0] buf_len_q     [BUFS];
  logic       [      CTX_W-1:0] buf_ctx_q     [BUFS];
  handle_t                      buf_handle_q  [BUFS];
  logic                         buf_job_q     [BUFS];
  logic       [      BUF_W-1:0] queue_q       [BUFS];
  logic       [      BUF_W-1:0] queue_head_q;
  logic       [      BUF_W-1:0] queue_tail_q;
  logic       [    QUEUE_W-1:0] queue_count_q;

  logic                         buf_avail;
  logic       [      BUF_W-1:0] buf_pick;
  logic                         beat;
  logic                         stop;
  logic                         dropping;
  logic                         keep;
  logic                         open;
  logic       [      LEN_W-1:0] open_len;
  logic                         complete;
  logic       [      BUF_W-1:0] complete_buf;
  logic       [      BUF_W-1:0] write_buf;
  logic       [     BEAT_W-1:0] write_beat;
  logic                         final_beat;
  logic       [      BUF_W-1:0] head;
  logic                         head_drop;
  logic                         pop;

  always_comb begin
    buf_avail = 1'b0;
    buf_pick  = '0;
    for (int b = BUFS - 1; b >= 0; b--) begin
      if (buf_state_q[b] == BUF_FREE) begin
        buf_avail = 1'b1;
        buf_pick  = BUF_W'(b);
      end
    end
  end

  // request
  assign req_ready = rst_n && !active_q && alloc_ready;
  assign alloc_valid = req_valid && req_ready;

  assign data_ready = rst_n && active_q && (drop_q || fill_open_q || buf_avail);
  assign beat = data_valid && data_ready;

  // a kill or a failed burst turns the rest of the request into discarded beats
  assign stop = active_q && !drop_q && ((job_q && kill[handle_q]) || ctx_failed[ctx_q]);
  assign dropping = drop_q || stop;
  assign keep = beat && !dropping;
  assign final_beat = beat && remaining_q == DMA_LEN_W'(1);

  assign open = keep && !fill_open_q;
  assign open_len = burst_beats(addr_q[PAGE_BEATS_W-1:0], remaining_q);
  assign write_buf = fill_open_q ? fill_buf_q : buf_pick;
  assign write_beat = fill_open_q ? fill_beat_q : '0;
  assign complete = keep && (fill_open_q ? fill_beat_q == BEAT_W'(fill_len_q - 1'b1) :
      open_len == LEN_W'(1));
  assign complete_buf = write_buf;

  assign create_valid = open;
  assign create_index = ctx_q;
  assign close_valid = final_beat;
  assign close_index = ctx_q;
  assign close_err = dropping;
  assign fill_drop_valid = stop && fill_open_q;
  assign fill_drop_index = ctx_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      drop_q      <= 1'b0;
      fill_open_q <= 1'b0;
    end else begin
      if (alloc_valid) begin
        active_q <= 1'b1;
        drop_q   <= 1'b0;
      end else if (final_beat) begin
        active_q <= 1'b0;
      end else if (stop) begin
        drop_q <= 1'b1;
      end
      if (stop) begin
        fill_open_q <= 1'b0;
      end else if (open) begin
        fill_open_q <= !complete;
      end else if (complete) begin
        fill_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      addr_q      <= req_addr;
      remaining_q <= req_beats;
      handle_q    <= req_handle;
      job_q       <= JOB_WRITES && !req_spill;
      ctx_q       <= alloc_index;
    end else begin
      if (beat) begin
        remaining_q <= remaining_q - 1'b1;
      end
      if (open) begin
        addr_q <= next_burst(addr_q, open_len);
      end
    end
    if (open) begin
      fill_buf_q  <= buf_pick;
      fill_beat_q <= BEAT_W'(1);
      fill_len_q  <= open_len;
    end else if (keep) begin
      fill_beat_q <= fill_beat_q + 1'b1;
    end
  end

  // oldest complete burst, dropped here when its job is killed or its request failed
  assign head = queue_q[queue_head_q];
  assign head_drop = queue_count_q != '0 &&
      ((buf_job_q[head] && kill[buf_handle_q[head]]) || ctx_failed[buf_ctx_q[head]]);
  assign cand_valid = queue_count_q != '0 && !head_drop;
  assign cand_addr = buf_addr_q[head];
  assign cand_len = buf_len_q[head];
  assign cand_buf = head;
  assign cand_ctx = buf_ctx_q[head];
  assign cand_handle = buf_handle_q[head];
  assign cand_job = buf_job_q[head];
  assign head_drop_valid = head_drop;
  assign head_drop_index = buf_ctx_q[head];
  assign pop = head_drop || cand_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (pop) begin
        queue_head_q <= queue_head_q == BUF_W'(BUFS - 1) ? '0 : queue_head_q + 1'b1;
      end
      if (complete) begin
        queue_tail_q <= queue_tail_q == BUF_W'(BUFS - 1) ? '0 : queue_tail_q + 1'b1;
      end
      queue_count_q <= queue_count_q + QUEUE_W'(complete) - QUEUE_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      queue_q[queue_tail_q] <= complete_buf;
    end
  end

  // buffer states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BUFS; b++) begin
        buf_state_q[b] <= BUF_FREE;
      end
    end else begin
      for (int b = 0; b < BUFS; b++) begin
        if (complete && complete_buf == BUF_W'(b)) begin
          buf_state_q[b] <= BUF_READY;
        end else if (open && buf_pick == BUF_W'(b)) begin
          buf_state_q[b] <= BUF_FILLING;
        end else if (stop && fill_open_q && fill_buf_q == BUF_W'(b)) begin
          buf_state_q[b] <= BUF_FREE;
        end else if (head_drop && head == BUF_W'(b)) begin
          buf_state_q[b] <= BUF_FREE;
        end else if (cand_take && head == BUF_W'(b)) begin
          buf_state_q[b] <= BUF_SENT;
        end else if (read_valid && read_final && read_buf == BUF_W'(b)) begin
          buf_state_q[b] <= BUF_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BUFS; b++) begin
      if (open && buf_pick == BUF_W'(b)) begin
        buf_addr_q[b]   <= addr_q;
        buf_len_q[b]    <= open_len;
        buf_ctx_q[b]    <= ctx_q;
        buf_handle_q[b] <= handle_q;
        buf_job_q[b]    <= job_q;
      end
    end
  end

  // The beat is written one cycle after it is taken, so that the buffer macro's data pins are
  // driven from a flop and not from the client. A burst is read no sooner than three cycles
  // after its last beat is taken, which leaves the extra cycle unseen.
  logic                   write_q;
  logic [      BUF_W-1:0] write_buf_q;
  logic [     BEAT_W-1:0] write_beat_q;
  logic [     WORD_W-1:0] write_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= keep;
    end
  end

  always_ff @(posedge clk) begin
    if (keep) begin
      write_buf_q  <= write_buf;
      write_beat_q <= write_beat;
      write_word_q <= {data_strb, data};
    end
  end

  hk_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .re(rst_n && read_valid),
      .raddr({read_buf, read_beat}),
      .rdata(read_data),
      .we(rst_n && write_q),
      .waddr({write_buf_q, write_beat_q}),
      .wdata(write_word_q)
  );

endmodule
