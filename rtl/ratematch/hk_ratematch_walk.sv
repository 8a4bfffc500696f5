module hk_ratematch_walk
  import hk_pkg::*;
#(
    parameter  int LLR_W  = 6,
    parameter  int KMAX   = 8192,
    localparam int ROW_W  = $clog2(rows_max(KMAX) + 1),
    localparam int ADDR_W = $clog2(ncb_max(KMAX) / 8),
    localparam int REQ_W  = ADDR_W + 8 + 8 * LLR_W + 1
) (
    input logic clk,
    input logic rst_n,

    // start at the column table's start position, or drop everything held
    input  logic start,
    input  logic drop,
    output logic idle,

    // LLR beats of the job in transmission order
    input  logic                  beat_valid,
    output logic                  beat_ready,
    input  logic [2:0]            beat_count,
    input  logic [3:0][LLR_W-1:0] beat_llr,
    input  logic                  beat_last,

    // column table
    input  logic [       1:0] start_stream,
    input  logic [ COL_W-1:0] start_col,
    input  logic [ ROW_W-1:0] start_row,
    output logic [       1:0] info_stream,
    output logic [ COL_W-1:0] info_col,
    input  logic [ ROW_W-1:0] info_first,
    input  logic [ ROW_W-1:0] info_end,
    input  logic [ADDR_W-1:0] info_base,
    output logic [       1:0] after_stream,
    output logic [ COL_W-1:0] after_col,
    input  logic [       1:0] next_stream,
    input  logic [ COL_W-1:0] next_col,
    input  logic [ ROW_W-1:0] next_first,
    input  logic [ ROW_W-1:0] next_len,
    input  logic [ADDR_W-1:0] next_base,

    // word requests {last, addr, mask, llr}
    output logic             req_valid,
    input  logic             req_ready,
    output logic [REQ_W-1:0] req
);

  typedef logic [7:0][LLR_W-1:0] word_t;

  typedef struct packed {
    logic              last;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        mask;
    word_t             llr;
  } req_t;

  // column being read and the one after it; the current one may be used up
  logic  [ ROW_W-1:0] cur_row_q;
  logic  [ ROW_W-1:0] cur_avail_q;
  logic  [ADDR_W-1:0] cur_base_q;
  logic  [       1:0] nxt_stream_q;
  logic  [ COL_W-1:0] nxt_col_q;
  logic  [ ROW_W-1:0] nxt_first_q;
  logic  [ ROW_W-1:0] nxt_len_q;
  logic  [ADDR_W-1:0] nxt_base_q;

  // word being filled and the staged requests
  logic               open_valid_q;
  logic  [ADDR_W-1:0] open_addr_q;
  logic  [       7:0] open_mask_q;
  word_t              open_llr_q;
  req_t               stage_q         [2];
  logic  [       1:0] stage_count_q;
  logic               flush_q;
  logic  [       1:0] used_q;

  // positions of this cycle
  logic  [       2:0] left;
  logic  [       2:0] avail;
  logic  [       3:0] in_cur;
  logic  [       3:0] pos_valid;
  logic  [ADDR_W-1:0] pos_addr        [4];
  logic  [       2:0] pos_lane        [4];
  logic  [ LLR_W-1:0] pos_llr         [4];
  logic  [       2:0] pos_group       [4];
  logic  [       3:0] take;
  logic  [       2:0] taken;
  logic  [       2:0] over;
  logic  [       2:0] group_base;
  logic  [       2:0] group_top;
  logic  [       1:0] room;
  logic  [       1:0] emit_count;
  logic               stage_pop;
  req_t               emit_word       [2];
  logic               open_next_valid;
  logic  [ADDR_W-1:0] open_next_addr;
  logic  [       7:0] open_next_mask;
  word_t              open_next_llr;
  logic               open_first;
  logic               flush_now;
  logic               crossing;
  req_t               flush_word;
  req_t               push_word       [2];
  logic  [       1:0] push_count;
  req_t               stage_next      [2];

  assign info_stream = start_stream;
  assign info_col = start_col;
  assign after_stream = start ? start_stream : nxt_stream_q;
  assign after_col = start ? start_col : nxt_col_q;

  // up to four positions, from the current column and then the next one
  always_comb begin
    left  = beat_valid && !flush_q ? beat_count - 3'(used_q) : 3'd0;
    avail = cur_avail_q > ROW_W'(4) ? 3'd4 : 3'(cur_avail_q);
    for (int i = 0; i < 4; i++) begin
      logic [      2:0] step;
      logic [ROW_W-1:0] row;
      step = 3'(i) - avail;
      in_cur[i] = 3'(i) < avail;
      pos_valid[i] = 3'(i) < left && (in_cur[i] || ROW_W'(step) < nxt_len_q);
      pos_lane[i] = in_cur[i] ? cur_row_q[2:0] + 3'(i) : nxt_first_q[2:0] + step;
      row = in_cur[i] ? cur_row_q + ROW_W'(i) : nxt_first_q + ROW_W'(step);
      pos_addr[i] = (in_cur[i] ? cur_base_q : nxt_base_q) + ADDR_W'(row >> 3);
      pos_llr[i] = beat_llr[2'(3'(used_q)+3'(i))];
    end
  end

  // runs of positions in one word form groups, group 0 being the open word; a word
  // ends at a row that is a multiple of 8 or at the end of a column
  always_comb begin
    pos_group[0] = open_valid_q && in_cur[0] && cur_row_q[2:0] != '0 ? 3'd0 : 3'd1;
    for (int i = 1; i < 4; i++) begin
      pos_group[i] = pos_group[i-1] + 3'(in_cur[i] != in_cur[i-1] || pos_lane[i] == '0);
    end
  end

  // each finished group is one request, at most as many as the stage can take
  assign stage_pop = stage_count_q != '0 && req_ready;
  assign room = 2'd2 - stage_count_q + 2'(stage_pop);
  assign group_base = open_valid_q ? 3'd0 : 3'd1;

  always_comb begin
    take = '0;
    taken = '0;
    group_top = group_base;
    for (int i = 0; i < 4; i++) begin
      if (pos_valid[i] && pos_group[i] <= group_base + 3'(room)) begin
        take[i] = 1'b1;
        taken = taken + 1'b1;
        group_top = pos_group[i];
      end
    end
    emit_count = taken != '0 ? 2'(group_top - group_base) : 2'd0;
  end

  // finished words and the new open word
  always_comb begin
    for (int w = 0; w < 2; w++) begin
      logic [2:0] group;
      logic       first;
      group = group_base + 3'(w);
      first = 1'b1;
      emit_word[w].last = 1'b0;
      emit_word[w].addr = open_addr_q;
      emit_word[w].mask = group == 3'd0 ? open_mask_q : '0;
      emit_word[w].llr = group == 3'd0 ? open_llr_q : '0;
      for (int i = 0; i < 4; i++) begin
        if (take[i] && pos_group[i] == group) begin
          if (first && group != 3'd0) emit_word[w].addr = pos_addr[i];
          first = 1'b0;
          emit_word[w].mask[pos_lane[i]] = 1'b1;
          emit_word[w].llr[pos_lane[i]] = pos_llr[i];
        end
      end
    end

    open_next_valid = open_valid_q;
    open_next_addr = open_addr_q;
    open_next_mask = open_mask_q;
    open_next_llr = open_llr_q;
    open_first = 1'b1;
    if (taken != '0) begin
      open_next_valid = 1'b1;
      if (group_top != 3'd0) begin
        open_next_mask = '0;
        open_next_llr  = '0;
      end
      for (int i = 0; i < 4; i++) begin
        if (take[i] && pos_group[i] == group_top) begin
          if (open_first && group_top != 3'd0) open_next_addr = pos_addr[i];
          open_first = 1'b0;
          open_next_mask[pos_lane[i]] = 1'b1;
          open_next_llr[pos_lane[i]] = pos_llr[i];
        end
      end
    end
  end

  // the open word of the last beat leaves as the job's last request
  assign flush_now = flush_q && room != '0;
  assign beat_ready = beat_valid && !flush_q && taken == left;
  assign crossing = taken > avail;
  assign over = taken - avail;

  // walker
  always_ff @(posedge clk) begin
    if (start) begin
      logic [ROW_W-1:0] row;
      row = start_row < info_first ? info_first : start_row;
      row = row > info_end ? info_end : row;
      cur_row_q <= row;
      cur_avail_q <= info_end - row;
      cur_base_q <= info_base;
      nxt_stream_q <= next_stream;
      nxt_col_q <= next_col;
      nxt_first_q <= next_first;
      nxt_len_q <= next_len;
      nxt_base_q <= next_base;
    end else if (crossing) begin
      cur_row_q <= nxt_first_q + ROW_W'(over);
      cur_avail_q <= nxt_len_q - ROW_W'(over);
      cur_base_q <= nxt_base_q;
      nxt_stream_q <= next_stream;
      nxt_col_q <= next_col;
      nxt_first_q <= next_first;
      nxt_len_q <= next_len;
      nxt_base_q <= next_base;
    end else begin
      cur_row_q   <= cur_row_q + ROW_W'(taken);
      cur_avail_q <= cur_avail_q - ROW_W'(taken);
    end
  end

  // beat position, open word and flush
  always_ff @(posedge clk) begin
    if (!rst_n || start || drop) begin
      used_q <= '0;
      open_valid_q <= 1'b0;
      flush_q <= 1'b0;
    end else if (flush_now) begin
      open_valid_q <= 1'b0;
      flush_q <= 1'b0;
    end else begin
      if (beat_ready) begin
        used_q  <= '0;
        flush_q <= beat_last;
      end else begin
        used_q <= used_q + 2'(taken);
      end
      open_valid_q <= open_next_valid;
    end
  end

  always_ff @(posedge clk) begin
    open_addr_q <= open_next_addr;
    open_mask_q <= open_next_mask;
    open_llr_q  <= open_next_llr;
  end

  // stage of two requests in front of the queue
  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      stage_count_q <= '0;
    end else begin
      stage_count_q <= stage_count_q - 2'(stage_pop) + push_count;
    end
  end

  // room guarantees that the pushes fit behind what stays
  always_comb begin
    logic [1:0] kept;
    kept = stage_count_q - 2'(stage_pop);
    push_word[0] = flush_now ? flush_word : emit_word[0];
    push_word[1] = emit_word[1];
    push_count = flush_now ? 2'd1 : emit_count;
    stage_next[0] = stage_pop ? stage_q[1] : stage_q[0];
    stage_next[1] = stage_q[1];
    if (kept == 2'd0) begin
      if (push_count != '0) stage_next[0] = push_word[0];
      if (push_count == 2'd2) stage_next[1] = push_word[1];
    end else if (kept == 2'd1 && push_count != '0) begin
      stage_next[1] = push_word[0];
    end
  end

  assign flush_word = '{last: 1'b1, addr: open_addr_q, mask: open_mask_q, llr: open_llr_q};

  always_ff @(posedge clk) begin
    stage_q[0] <= stage_next[0];
    stage_q[1] <= stage_next[1];
  end

  assign req_valid = stage_count_q != '0;
  assign req = stage_q[0];
  assign idle = !open_valid_q && !flush_q && stage_count_q == '0;

endmodule
