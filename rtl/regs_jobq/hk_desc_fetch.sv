module hk_desc_fetch
  import hk_pkg::*;
  import hk_jobq_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // rings that may fetch
    input  logic        [         NUM_RINGS-1:0] ring_ready,
    input  logic        [        AXI_ADDR_W-1:0] ring_desc_base [NUM_RINGS],
    input  logic        [        RING_IDX_W-1:0] ring_head      [NUM_RINGS],
    output logic                                 issue_valid,
    output ring_t                                issue_ring,
    // job slot
    input  logic                                 free_valid,
    input  handle_t                              free_handle,
    output logic                                 alloc_valid,
    output handle_t                              alloc_handle,
    output ring_t                                alloc_ring,
    // descriptor reads
    output logic                                 rd_req_valid,
    input  logic                                 rd_req_ready,
    output logic        [        AXI_ADDR_W-1:0] rd_req_addr,
    output logic        [         DMA_LEN_W-1:0] rd_req_beats,
    output logic        [         DMA_OFS_W-1:0] rd_req_ofs,
    output handle_t                              rd_req_handle,
    output logic        [                   3:0] rd_req_tag,
    input  logic                                 rd_data_valid,
    input  logic        [        AXI_DATA_W-1:0] rd_data,
    input  logic        [         DMA_OFS_W-1:0] rd_data_ofs,
    input  logic        [                   3:0] rd_data_tag,
    input  logic                                 rd_data_err,
    input  logic                                 rd_done_valid,
    input  logic        [                   3:0] rd_done_tag,
    input  logic                                 rd_done_err,
    // fetched descriptors to validation
    output logic                                 done_valid,
    input  logic                                 done_ready,
    output fetch_done_t                          done_entry,
    input  logic                                 stage_read,
    input  logic        [FETCH_BUF_W+BEAT_W-1:0] stage_addr,
    output logic        [        AXI_DATA_W-1:0] stage_data,
    input  logic                                 buffer_release,
    input  logic        [       FETCH_BUF_W-1:0] buffer_released
);

  localparam int STAGE_DEPTH = FETCH_BUFS * DESC_BEATS;
  localparam int STAGE_ADDR_W = FETCH_BUF_W + BEAT_W;
  localparam int DESC_SHIFT = $clog2(DESC_BYTES);

  logic    [ FETCH_BUFS-1:0] buffer_busy_q;
  logic    [ FETCH_BUFS-1:0] buffer_err_q;
  handle_t                   buffer_handle_q[FETCH_BUFS];
  ring_t                     buffer_ring_q  [FETCH_BUFS];
  logic    [ RING_IDX_W-1:0] buffer_slot_q  [FETCH_BUFS];
  logic                      buffer_free;
  logic    [FETCH_BUF_W-1:0] buffer_pick;
  logic    [  NUM_RINGS-1:0] eligible;
  logic                      ring_found;
  ring_t                     ring_pick;
  ring_t                     last_ring_q;
  logic                      load;
  logic                      req_valid_q;
  ring_t                     req_ring_q;
  logic    [ AXI_ADDR_W-1:0] req_base_q;
  logic    [ RING_IDX_W-1:0] req_head_q;
  handle_t                   req_handle_q;
  logic    [FETCH_BUF_W-1:0] req_buffer_q;
  logic    [ FETCH_BUFS-1:0] buffer_done_q;
  logic    [FETCH_BUF_W-1:0] alloc_ptr_q;
  logic    [FETCH_BUF_W-1:0] consume_ptr_q;
  logic    [FETCH_BUF_W-1:0] done_buffer;
  logic                      consume;
  logic                      unused_bits;

  // buffers are taken and validated in fetch order
  assign buffer_free = !buffer_busy_q[alloc_ptr_q];
  assign buffer_pick = alloc_ptr_q;

  // the ring of the request on the port waits until its head has moved
  always_comb begin
    eligible = ring_ready;
    if (req_valid_q) begin
      eligible[req_ring_q] = 1'b0;
    end
  end

  // round robin from the ring after the last fetch
  always_comb begin
    ring_found = 1'b0;
    ring_pick  = '0;
    for (int step = NUM_RINGS; step >= 1; step--) begin
      ring_t ring;
      ring = last_ring_q + RING_W'(step);
      if (eligible[ring]) begin
        ring_found = 1'b1;
        ring_pick  = ring;
      end
    end
  end

  assign load = ring_found && free_valid && buffer_free && (!req_valid_q || rd_req_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      last_ring_q <= RING_W'(NUM_RINGS - 1);
    end else begin
      if (load) begin
        req_valid_q <= 1'b1;
        last_ring_q <= ring_pick;
      end else if (rd_req_ready) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      req_ring_q   <= ring_pick;
      req_base_q   <= ring_desc_base[ring_pick];
      req_head_q   <= ring_head[ring_pick];
      req_handle_q <= free_handle;
      req_buffer_q <= buffer_pick;
    end
  end

  assign alloc_valid = load;
  assign alloc_handle = free_handle;
  assign alloc_ring = ring_pick;
  assign issue_valid = req_valid_q && rd_req_ready;
  assign issue_ring = req_ring_q;

  assign rd_req_valid = req_valid_q;
  // the entry offset is added after the pick, so that one adder serves every ring
  assign rd_req_addr = req_base_q + AXI_ADDR_W'({req_head_q, DESC_SHIFT'(0)});
  assign rd_req_beats = DMA_LEN_W'(DESC_BEATS);
  assign rd_req_ofs = DMA_OFS_W'({req_buffer_q, BEAT_W'(0)});
  assign rd_req_handle = req_handle_q;
  assign rd_req_tag = 4'(req_buffer_q);

  // staging buffers
  assign done_buffer = rd_done_tag[FETCH_BUF_W-1:0];

  assign consume = done_valid && done_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_busy_q <= '0;
      buffer_done_q <= '0;
      buffer_err_q  <= '0;
      alloc_ptr_q   <= '0;
      consume_ptr_q <= '0;
    end else begin
      if (load) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (consume) begin
        consume_ptr_q <= consume_ptr_q + 1'b1;
      end
      for (int b = 0; b < FETCH_BUFS; b++) begin
        if (load && buffer_pick == FETCH_BUF_W'(b)) begin
          buffer_busy_q[b] <= 1'b1;
          buffer_done_q[b] <= 1'b0;
          buffer_err_q[b]  <= 1'b0;
        end else begin
          if (buffer_release && buffer_released == FETCH_BUF_W'(b)) begin
            buffer_busy_q[b] <= 1'b0;
          end
          if (rd_done_valid && done_buffer == FETCH_BUF_W'(b)) begin
            buffer_done_q[b] <= 1'b1;
          end else if (consume && consume_ptr_q == FETCH_BUF_W'(b)) begin
            buffer_done_q[b] <= 1'b0;
          end
          if ((rd_data_valid && rd_data_err && rd_data_tag[FETCH_BUF_W-1:0] == FETCH_BUF_W'(b))
              || (rd_done_valid && rd_done_err && done_buffer == FETCH_BUF_W'(b))) begin
            buffer_err_q[b] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      buffer_handle_q[buffer_pick] <= free_handle;
      buffer_ring_q[buffer_pick]   <= ring_pick;
      buffer_slot_q[buffer_pick]   <= ring_head[ring_pick];
    end
  end

  hk_ram_1r1w #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_stage_ram (
      .clk(clk),
      .rst_n(rst_n),
      .re(rst_n && stage_read),
      .raddr(stage_addr),
      .rdata(stage_data),
      .we(rst_n && rd_data_valid),
      .waddr(rd_data_ofs[STAGE_ADDR_W-1:0]),
      .wdata(rd_data)
  );

  // head buffer goes to validation once its read has ended
  assign done_valid = buffer_done_q[consume_ptr_q];
  assign done_entry.err = buffer_err_q[consume_ptr_q];
  assign done_entry.handle = buffer_handle_q[consume_ptr_q];
  assign done_entry.buffer = consume_ptr_q;
  assign done_entry.ring = buffer_ring_q[consume_ptr_q];
  assign done_entry.ring_slot = buffer_slot_q[consume_ptr_q];

  assign unused_bits = ^{rd_data_ofs[DMA_OFS_W-1:STAGE_ADDR_W], rd_data_tag[3], rd_done_tag[3]};

endmodule
