module hk_out_pack #(
    parameter  int SLOT_W     = 2,
    parameter  int FIFO_DEPTH = 4,
    localparam int COUNT_W    = $clog2(FIFO_DEPTH + 1)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic            [ hk_pkg::JOB_SLOTS-1:0] kill,
    // block requests, one per job, in reading order
    input  logic                                     req_push,
    input  logic            [hk_pkg::AXI_ADDR_W-1:0] req_addr,
    input  logic            [ hk_pkg::DMA_LEN_W-1:0] req_beats,
    input  hk_pkg::handle_t                          req_handle,
    input  logic            [            SLOT_W-1:0] req_tag,
    output logic                                     req_space,
    // bytes of the job being read
    input  logic                                     job_start,
    input  logic            [       hk_pkg::K_W-1:0] job_bytes,
    input  logic                                     byte_valid,
    input  logic            [                   7:0] byte_data,
    input  logic                                     pad,
    output logic                                     pad_done,
    output logic            [           COUNT_W-1:0] beats_held,
    // progress of the sender
    output logic                                     accepted,
    output logic            [            SLOT_W-1:0] accepted_tag,
    output logic                                     finished,
    output logic            [            SLOT_W-1:0] finished_tag,
    // dma write client
    output logic                                     dma_req_valid,
    input  logic                                     dma_req_ready,
    output logic            [hk_pkg::AXI_ADDR_W-1:0] dma_req_addr,
    output logic            [ hk_pkg::DMA_LEN_W-1:0] dma_req_beats,
    output hk_pkg::handle_t                          dma_req_handle,
    output logic            [            SLOT_W-1:0] dma_req_tag,
    output logic                                     dma_data_valid,
    input  logic                                     dma_data_ready,
    output logic            [hk_pkg::AXI_DATA_W-1:0] dma_data,
    output logic            [hk_pkg::AXI_STRB_W-1:0] dma_data_strb,
    output logic                                     dma_data_last
);

  import hk_pkg::*;

  localparam int LANE_W = $clog2(AXI_STRB_W);
  localparam int REQ_W = AXI_ADDR_W + DMA_LEN_W + HANDLE_W + SLOT_W;
  localparam int BEAT_W = AXI_DATA_W + AXI_STRB_W;

  typedef enum logic [1:0] {
    SEND_IDLE,
    SEND_REQ,
    SEND_DATA,
    SEND_DROP
  } send_state_e;

  // request queue
  logic                         req_out_valid;
  logic                         req_pop;
  logic        [     REQ_W-1:0] req_out;
  logic        [           1:0] req_count_unused;

  // beat assembly
  logic        [       K_W-1:0] bytes_left_q;
  logic        [ DMA_LEN_W-1:0] asm_beats_q;
  logic        [ DMA_LEN_W-1:0] asm_pushed_q;
  logic        [    LANE_W-1:0] lane_q;
  logic        [AXI_DATA_W-1:0] beat_q;
  logic        [AXI_STRB_W-1:0] strb_q;
  logic        [AXI_DATA_W-1:0] beat_next;
  logic        [AXI_STRB_W-1:0] strb_next;
  logic                         beat_full;
  logic                         pad_push;
  logic                         beat_push;
  logic                         fifo_in_ready;
  logic        [    BEAT_W-1:0] fifo_in;
  logic                         fifo_out_valid;
  logic                         fifo_out_ready;
  logic        [    BEAT_W-1:0] fifo_out;

  // sender
  send_state_e                  send_q;
  logic        [AXI_ADDR_W-1:0] send_addr_q;
  logic        [ DMA_LEN_W-1:0] send_beats_q;
  handle_t                      send_handle_q;
  logic        [    SLOT_W-1:0] send_tag_q;
  logic        [ DMA_LEN_W-1:0] send_count_q;
  logic                         send_last;
  logic                         beat_leaves;

  hk_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(2)
  ) u_req_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(req_push),
      .in_ready(req_space),
      .in_data({req_addr, req_beats, req_handle, req_tag}),
      .out_valid(req_out_valid),
      .out_ready(req_pop),
      .out_data(req_out),
      .count(req_count_unused)
  );

  // byte i of the block goes to lane i mod 16
  always_comb begin
    beat_next = beat_q;
    strb_next = strb_q;
    beat_next[lane_q*8+:8] = byte_data;
    strb_next[lane_q] = 1'b1;
  end

  assign beat_full = lane_q == LANE_W'(AXI_STRB_W - 1) || bytes_left_q == K_W'(1);
  assign beat_push = byte_valid && !pad && beat_full;

  // a killed job still owes its whole request, so the rest is made up of empty beats
  assign pad_done  = asm_pushed_q == asm_beats_q;
  assign pad_push  = pad && !pad_done && fifo_in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_q <= '0;
      strb_q <= '0;
      asm_pushed_q <= '0;
      asm_beats_q <= '0;
      bytes_left_q <= '0;
    end else if (job_start) begin
      lane_q <= '0;
      strb_q <= '0;
      asm_pushed_q <= '0;
      asm_beats_q <= req_beats;
      bytes_left_q <= job_bytes;
    end else if (pad) begin
      if (pad_push) begin
        asm_pushed_q <= asm_pushed_q + 1'b1;
      end
    end else if (byte_valid) begin
      bytes_left_q <= bytes_left_q - 1'b1;
      if (beat_full) begin
        lane_q <= '0;
        strb_q <= '0;
        asm_pushed_q <= asm_pushed_q + 1'b1;
      end else begin
        lane_q <= lane_q + 1'b1;
        strb_q <= strb_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (byte_valid && !pad) begin
      beat_q <= beat_next;
    end
  end

  assign fifo_in = pad ? '0 : {beat_next, strb_next};

  hk_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_beat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_push || pad_push),
      .in_ready(fifo_in_ready),
      .in_data(fifo_in),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data(fifo_out),
      .count(beats_held)
  );

  // sender: the request, then exactly its beats; a job killed before its request
  // is accepted has its beats dropped here
  assign req_pop = send_q == SEND_IDLE && req_out_valid;
  assign send_last = send_count_q == send_beats_q - 1'b1;
  assign beat_leaves = fifo_out_valid && fifo_out_ready;
  assign fifo_out_ready = send_q == SEND_DROP || send_q == SEND_DATA && dma_data_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_q <= SEND_IDLE;
      send_count_q <= '0;
    end else begin
      case (send_q)
        SEND_IDLE: begin
          if (req_out_valid) begin
            send_q <= SEND_REQ;
          end
        end
        SEND_REQ: begin
          send_count_q <= '0;
          if (kill[send_handle_q]) begin
            send_q <= SEND_DROP;
          end else if (dma_req_ready) begin
            send_q <= SEND_DATA;
          end
        end
        SEND_DATA, SEND_DROP: begin
          if (beat_leaves) begin
            send_count_q <= send_count_q + 1'b1;
            if (send_last) begin
              send_q <= SEND_IDLE;
            end
          end
        end
        default: send_q <= SEND_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (req_pop) begin
      {send_addr_q, send_beats_q, send_handle_q, send_tag_q} <= req_out;
    end
  end

  assign dma_req_valid = send_q == SEND_REQ && !kill[send_handle_q];
  assign dma_req_addr = send_addr_q;
  assign dma_req_beats = send_beats_q;
  assign dma_req_handle = send_handle_q;
  assign dma_req_tag = send_tag_q;

  assign dma_data_valid = send_q == SEND_DATA && fifo_out_valid;
  assign {dma_data, dma_data_strb} = fifo_out;
  assign dma_data_last = send_last;

  assign accepted = dma_req_valid && dma_req_ready;
  assign accepted_tag = send_tag_q;
  assign finished = (send_q == SEND_DATA || send_q == SEND_DROP) && beat_leaves && send_last;
  assign finished_tag = send_tag_q;

endmodule
