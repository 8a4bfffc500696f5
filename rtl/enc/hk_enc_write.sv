module hk_enc_write
  import hk_pkg::*;
  import hk_enc_pkg::*;
#(
    parameter  int KMAX       = 8192,
    localparam int BLOCK_W    = $clog2(blocks(KMAX)),
    localparam int BANK_WORDS = bank_words(KMAX),
    localparam int ADDR_W     = $clog2(2 * BANK_WORDS)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // settings, taken with start
    input logic start,
    input logic cfg_bank,

    // stream bits in natural position order
    input  logic               in_valid,
    input  logic [STREAMS-1:0] in_bits,
    input  logic               in_last,
    output logic               done,

    // coded buffer write port
    output logic              we,
    output logic [ADDR_W-1:0] waddr,
    output logic [CODE_W-1:0] wdata
);

  localparam int ROW_SEL_W = $clog2(WORD_ROWS);
  localparam int INDEX_W = BLOCK_W + COL_W;
  localparam logic [ROW_SEL_W-1:0] LAST_ROW = ROW_SEL_W'(WORD_ROWS - 1);
  localparam logic [COL_W-1:0] LAST_COL = COL_W'(COLS - 1);

  typedef enum logic [1:0] {
    WRITE_IDLE,
    WRITE_RUN,
    WRITE_FLUSH
  } write_state_e;

  typedef logic [STREAMS-1:0][WORD_ROWS-2:0] held_t;

  write_state_e                 state_q;
  logic                         bank_q;
  logic         [    COL_W-1:0] col_q;
  logic         [ROW_SEL_W-1:0] row_q;
  logic         [  BLOCK_W-1:0] block_q;
  held_t                        held_q     [COLS];
  logic                         word_full;
  logic                         flush_word;
  logic         [  INDEX_W-1:0] index;
  logic         [   CODE_W-1:0] word;
  logic                         we_q;
  logic         [   ADDR_W-1:0] waddr_q;
  logic         [   CODE_W-1:0] wdata_q;
  logic                         done_q;

  // rows 0 to 6 of every column wait in flops, and row 7 completes the word
  assign word_full = state_q == WRITE_RUN && in_valid && row_q == LAST_ROW;
  assign flush_word = state_q == WRITE_FLUSH;
  assign index = {block_q, col_q};

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      word[s*WORD_ROWS+:WORD_ROWS] = {word_full && in_bits[s], held_q[col_q][s]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state_q <= WRITE_IDLE;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        WRITE_IDLE: begin
          if (start) state_q <= WRITE_RUN;
        end
        WRITE_RUN: begin
          if (in_valid && in_last) begin
            if (row_q == LAST_ROW && col_q == LAST_COL) begin
              state_q <= WRITE_IDLE;
              done_q  <= 1'b1;
            end else begin
              state_q <= WRITE_FLUSH;
            end
          end
        end
        WRITE_FLUSH: begin
          if (col_q == LAST_COL) begin
            state_q <= WRITE_IDLE;
            done_q  <= 1'b1;
          end
        end
        default: state_q <= WRITE_IDLE;
      endcase
    end
  end

  // position counters, with a partial last block written out column by column
  always_ff @(posedge clk) begin
    if (start) begin
      bank_q  <= cfg_bank;
      col_q   <= '0;
      row_q   <= '0;
      block_q <= '0;
    end else if (state_q == WRITE_RUN && in_valid) begin
      if (in_last) begin
        col_q <= row_q == LAST_ROW ? col_q + 1'b1 : '0;
      end else begin
        col_q <= col_q + 1'b1;
        if (col_q == LAST_COL) begin
          row_q <= row_q + 1'b1;
          if (row_q == LAST_ROW) block_q <= block_q + 1'b1;
        end
      end
    end else if (flush_word) begin
      col_q <= col_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == WRITE_RUN && in_valid && row_q != LAST_ROW) begin
      for (int s = 0; s < STREAMS; s++) begin
        held_q[col_q][s][row_q] <= in_bits[s];
      end
    end
  end

  // write register
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      we_q <= 1'b0;
    end else begin
      we_q <= word_full || flush_word;
    end
  end

  always_ff @(posedge clk) begin
    if (word_full || flush_word) begin
      waddr_q <= bank_q ? ADDR_W'(BANK_WORDS) + ADDR_W'(index) : ADDR_W'(index);
      wdata_q <= word;
    end
  end

  assign we = we_q && rst_n;
  assign waddr = waddr_q;
  assign wdata = wdata_q;
  assign done = done_q;

endmodule
