module hk_enc_walk
  import hk_pkg::*;
  import hk_enc_pkg::*;
#(
    parameter  int KMAX       = 8192,
    localparam int ROW_W      = row_w(KMAX),
    localparam int BLOCK_W    = $clog2(blocks(KMAX)),
    localparam int BANK_WORDS = bank_words(KMAX),
    localparam int ADDR_W     = $clog2(2 * BANK_WORDS)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // settings, taken with start
    input logic           start,
    input logic           cfg_bank,
    input logic [E_W-1:0] cfg_e,

    // column tables
    input  logic [      1:0] start_stream,
    input  logic [COL_W-1:0] start_col,
    input  logic [ROW_W-1:0] start_row,
    output logic [      1:0] look_stream,
    output logic [COL_W-1:0] look_col,
    input  logic [COL_W-1:0] look_natural,
    input  logic [ROW_W-1:0] look_first,
    input  logic [ROW_W-1:0] look_end,
    input  logic [      1:0] next_stream,
    input  logic [COL_W-1:0] next_col,

    // coded buffer read port
    output logic              re,
    output logic [ADDR_W-1:0] raddr,
    input  logic [CODE_W-1:0] rdata,

    // transmitted bits, first bit in the top bit
    output logic                     chunk_valid,
    input  logic                     chunk_ready,
    output logic [      CHUNK_W-1:0] chunk_bits,
    output logic [CHUNK_COUNT_W-1:0] chunk_count
);

  localparam int ROW_SEL_W = $clog2(WORD_ROWS);
  localparam int INDEX_W = BLOCK_W + COL_W;
  localparam int COLUMN_W = 2 + COL_W + 2 * ROW_W;
  localparam int COLUMN_DEPTH = 4;
  localparam int CHUNK_DEPTH = 8;
  localparam int CREDIT_W = $clog2(CHUNK_DEPTH + 1);
  localparam int CHUNK_DATA_W = CHUNK_W + CHUNK_COUNT_W;

  typedef struct packed {
    logic [1:0]       stream;
    logic [COL_W-1:0] natural;
    logic [ROW_W-1:0] first;
    logic [ROW_W-1:0] last_end;
  } column_t;

  // column sequence
  logic                                 seq_run_q;
  logic                                 seq_first_q;
  logic    [                       1:0] seq_stream_q;
  logic    [                 COL_W-1:0] seq_col_q;
  logic    [                 ROW_W-1:0] start_row_q;
  logic    [                 ROW_W-1:0] seq_row;
  logic                                 seq_step;
  column_t                              column_in;
  logic                                 column_push;
  logic                                 column_in_ready;
  logic                                 column_valid;
  logic                                 column_pop;
  column_t                              column_out;
  logic    [$clog2(COLUMN_DEPTH+1)-1:0] column_count;
  logic                                 queue_rst_n;

  // row walk, at most one coded word per cycle
  logic                                 cur_valid_q;
  logic    [                       1:0] cur_stream_q;
  logic    [                 COL_W-1:0] cur_natural_q;
  logic    [                 ROW_W-1:0] cur_row_q;
  logic    [                 ROW_W-1:0] cur_end_q;
  logic    [                   E_W-1:0] bits_left_q;
  logic    [              CREDIT_W-1:0] credit_q;
  logic                                 bank_q;
  logic    [                   ROW_W:0] word_end;
  logic    [                 ROW_W-1:0] seg_end;
  logic    [         CHUNK_COUNT_W-1:0] span;
  logic    [         CHUNK_COUNT_W-1:0] count;
  logic                                 leave;
  logic                                 issue;
  logic    [               INDEX_W-1:0] index;

  // read and extract
  logic                                 seg_valid_q;
  logic    [                       1:0] seg_stream_q;
  logic    [             ROW_SEL_W-1:0] seg_lo_q;
  logic    [         CHUNK_COUNT_W-1:0] seg_count_q;
  logic    [                ADDR_W-1:0] seg_addr_q;
  logic                                 rd_valid_q;
  logic    [                       1:0] rd_stream_q;
  logic    [             ROW_SEL_W-1:0] rd_lo_q;
  logic    [         CHUNK_COUNT_W-1:0] rd_count_q;
  logic    [             WORD_ROWS-1:0] rd_rows;
  logic    [               CHUNK_W-1:0] extract;
  logic                                 chunk_in_ready;
  logic    [          CHUNK_DATA_W-1:0] chunk_out;
  logic    [              CREDIT_W-1:0] chunk_fill;
  logic                                 chunk_pop;

  assign queue_rst_n = rst_n && !flush;

  // column sequence: the first column starts at row K0 mod R, and may hold nothing from there
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      seq_run_q <= 1'b0;
    end else if (start) begin
      seq_run_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      seq_first_q  <= 1'b1;
      seq_stream_q <= start_stream;
      seq_col_q    <= start_col;
      start_row_q  <= start_row;
      bank_q       <= cfg_bank;
    end else if (seq_step) begin
      seq_first_q  <= 1'b0;
      seq_stream_q <= next_stream;
      seq_col_q    <= next_col;
    end
  end

  assign look_stream = seq_stream_q;
  assign look_col = seq_col_q;
  assign seq_row = seq_first_q && start_row_q > look_first ? start_row_q : look_first;
  assign seq_step = seq_run_q && column_in_ready;
  assign column_push = seq_step && seq_row < look_end;

  assign column_in.stream = seq_stream_q;
  assign column_in.natural = look_natural;
  assign column_in.first = seq_row;
  assign column_in.last_end = look_end;

  hk_fifo #(
      .WIDTH(COLUMN_W),
      .DEPTH(COLUMN_DEPTH)
  ) u_columns (
      .clk(clk),
      .rst_n(queue_rst_n),
      .in_valid(column_push),
      .in_ready(column_in_ready),
      .in_data(column_in),
      .out_valid(column_valid),
      .out_ready(column_pop),
      .out_data(column_out),
      .count(column_count)
  );

  // row walk
  assign word_end = {1'b0, cur_row_q[ROW_W-1:ROW_SEL_W] + 1'b1, ROW_SEL_W'(0)};
  assign seg_end = word_end < {1'b0, cur_end_q} ? ROW_W'(word_end) : cur_end_q;
  assign span = CHUNK_COUNT_W'(seg_end - cur_row_q);
  assign leave = seg_end == cur_end_q;
  assign count = bits_left_q < E_W'(span) ? CHUNK_COUNT_W'(bits_left_q) : span;
  assign issue = cur_valid_q && credit_q != '0 && bits_left_q != '0;
  assign column_pop = column_valid && (!cur_valid_q || (issue && leave));
  assign index = {cur_row_q[ROW_W-1:ROW_SEL_W], cur_natural_q};

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cur_valid_q <= 1'b0;
    end else if (column_pop) begin
      cur_valid_q <= 1'b1;
    end else if (issue && leave) begin
      cur_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (column_pop) begin
      cur_stream_q  <= column_out.stream;
      cur_natural_q <= column_out.natural;
      cur_row_q     <= column_out.first;
      cur_end_q     <= column_out.last_end;
    end else if (issue) begin
      cur_row_q <= seg_end;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      bits_left_q <= cfg_e;
    end else if (issue) begin
      bits_left_q <= bits_left_q - E_W'(count);
    end
  end

  // credits cover the two read stages and the chunk queue
  assign chunk_pop = chunk_valid && chunk_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      credit_q <= CREDIT_W'(CHUNK_DEPTH);
    end else begin
      credit_q <= credit_q + CREDIT_W'(chunk_pop) - CREDIT_W'(issue);
    end
  end

  // read
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      seg_valid_q <= 1'b0;
      rd_valid_q  <= 1'b0;
    end else begin
      seg_valid_q <= issue;
      rd_valid_q  <= seg_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      seg_stream_q <= cur_stream_q;
      seg_lo_q     <= cur_row_q[ROW_SEL_W-1:0];
      seg_count_q  <= count;
      seg_addr_q   <= bank_q ? ADDR_W'(BANK_WORDS) + ADDR_W'(index) : ADDR_W'(index);
    end
    rd_stream_q <= seg_stream_q;
    rd_lo_q     <= seg_lo_q;
    rd_count_q  <= seg_count_q;
  end

  assign re = seg_valid_q && rst_n;
  assign raddr = seg_addr_q;

  // extract rows lo .. lo + count - 1 of the stream, lowest row first
  assign rd_rows = rdata[rd_stream_q*WORD_ROWS+:WORD_ROWS] >> rd_lo_q;

  always_comb begin
    for (int i = 0; i < CHUNK_W; i++) begin
      extract[CHUNK_W-1-i] = rd_rows[i] && CHUNK_COUNT_W'(i) < rd_count_q;
    end
  end

  hk_fifo #(
      .WIDTH(CHUNK_DATA_W),
      .DEPTH(CHUNK_DEPTH)
  ) u_chunks (
      .clk(clk),
      .rst_n(queue_rst_n),
      .in_valid(rd_valid_q),
      .in_ready(chunk_in_ready),
      .in_data({extract, rd_count_q}),
      .out_valid(chunk_valid),
      .out_ready(chunk_ready),
      .out_data(chunk_out),
      .count(chunk_fill)
  );

  assign chunk_bits  = chunk_out[CHUNK_DATA_W-1:CHUNK_COUNT_W];
  assign chunk_count = chunk_out[CHUNK_COUNT_W-1:0];

  logic unused_queue;
  assign unused_queue = ^{column_count, chunk_in_ready, chunk_fill};

endmodule
