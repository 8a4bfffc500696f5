module hk_qpp_wrbuf #(
    parameter  int DATA_W  = 64,
    parameter  int COUNT_W = 14,
    parameter  int WIN_MAX = 64,
    parameter  int SLOTS   = 3,
    localparam int POS_W   = $clog2(WIN_MAX)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     restart,
    input  logic [      COUNT_W-1:0] seg_len,
    input  logic [hk_pkg::WIN_W-1:0] win,
    input  logic                     rec_valid,
    input  logic [       DATA_W-1:0] rec_data,
    input  logic                     wr_adv,
    output logic [       DATA_W-1:0] wr_data
);

  localparam int ADDR_W = POS_W + 2;

  logic [COUNT_W-1:0] win_len;

  // record side
  logic [COUNT_W-1:0] rec_count_q;
  logic [  POS_W-1:0] rec_pos_q;
  logic [        1:0] rec_slot_q;
  logic [COUNT_W-1:0] rec_windows_q;
  logic               rec_window_end;
  logic               rec_en;

  // replay side
  logic [COUNT_W-1:0] replay_count_q;
  logic [COUNT_W-1:0] replay_windows_q;
  logic [        1:0] replay_slot_q;
  logic [  POS_W-1:0] replay_pos_q;
  logic [COUNT_W-1:0] replay_left_q;
  logic [COUNT_W-1:0] replay_left_next;
  logic [COUNT_W-1:0] replay_len_next;
  logic               replay_room;
  logic               replay_read;
  logic               read_pending_q;
  logic [ DATA_W-1:0] ram_rdata;

  // output queue of two
  logic [        1:0] queue_count_q;
  logic [ DATA_W-1:0] queue_head_q;
  logic [ DATA_W-1:0] queue_next_q;
  logic               pop;
  logic [        1:0] queue_after_pop;

  assign win_len = COUNT_W'(win);

  function automatic logic [1:0] next_slot(input logic [1:0] slot);
    return slot == 2'(SLOTS - 1) ? 2'd0 : slot + 2'd1;
  endfunction

  // record side
  assign rec_en = rst_n && rec_valid && rec_count_q < seg_len;
  assign rec_window_end = COUNT_W'(rec_pos_q) == win_len - 1'b1 || rec_count_q == seg_len - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      rec_count_q <= '0;
      rec_pos_q <= '0;
      rec_slot_q <= '0;
      rec_windows_q <= '0;
    end else if (rec_en) begin
      rec_count_q <= rec_count_q + 1'b1;
      if (rec_window_end) begin
        rec_pos_q <= '0;
        rec_slot_q <= next_slot(rec_slot_q);
        rec_windows_q <= rec_windows_q + 1'b1;
      end else begin
        rec_pos_q <= rec_pos_q + 1'b1;
      end
    end
  end

  // replay side, each window from its end
  assign replay_left_next = replay_left_q - win_len;
  assign replay_len_next = replay_left_next < win_len ? replay_left_next : win_len;
  assign pop = wr_adv && queue_count_q != '0;
  assign queue_after_pop = queue_count_q + 2'(read_pending_q) - 2'(pop);
  assign replay_room = queue_after_pop < 2'd2;
  assign replay_read = rst_n && replay_room && replay_count_q < seg_len &&
      replay_windows_q < rec_windows_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      replay_count_q <= '0;
      replay_windows_q <= '0;
      replay_slot_q <= '0;
      replay_pos_q <= POS_W'((seg_len < win_len ? seg_len : win_len) - 1'b1);
      replay_left_q <= seg_len;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= replay_read;
      if (replay_read) begin
        replay_count_q <= replay_count_q + 1'b1;
        if (replay_pos_q == '0) begin
          replay_windows_q <= replay_windows_q + 1'b1;
          replay_slot_q <= next_slot(replay_slot_q);
          replay_pos_q <= POS_W'(replay_len_next - 1'b1);
          replay_left_q <= replay_left_next;
        end else begin
          replay_pos_q <= replay_pos_q - 1'b1;
        end
      end
    end
  end

  // window slots: the one being read, the one written back, and the pipeline tail, which
  // spans two windows at RADIX = 4 because a window is then only W/2 cycles
  hk_ram_1r1w #(
      .DEPTH(SLOTS * WIN_MAX),
      .WIDTH(DATA_W)
  ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .re(replay_read),
      .raddr(ADDR_W'({replay_slot_q, replay_pos_q})),
      .rdata(ram_rdata),
      .we(rec_en),
      .waddr(ADDR_W'({rec_slot_q, rec_pos_q})),
      .wdata(rec_data)
  );

  // output queue
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_after_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      queue_head_q <= queue_next_q;
    end
    if (read_pending_q) begin
      if (queue_count_q == '0 || queue_count_q == 2'd1 && pop) begin
        queue_head_q <= ram_rdata;
      end else begin
        queue_next_q <= ram_rdata;
      end
    end
  end

  assign wr_data = queue_head_q;

endmodule
