module hk_iter_chan #(
    parameter int NUM_MAP = 8,
    parameter int L_MAX = 1024,
    parameter int LLR_W = 6,
    localparam int BANK_W = hk_iter_pkg::bank_w(NUM_MAP),
    localparam int OFS_W = $clog2(L_MAX),
    localparam int LOAD_WORD_W = hk_iter_pkg::load_word_w(L_MAX),
    localparam int TAIL_LLRS = hk_iter_pkg::TAIL_LLRS
) (
    input logic clk,
    input logic rst_n,

    // load words
    input logic                              ld_valid,
    input logic                              ld_set,
    input logic                              ld_tail,
    input logic [            1:0]            ld_stream,
    input logic [     BANK_W-1:0]            ld_bank,
    input logic [LOAD_WORD_W-1:0]            ld_addr,
    input logic [            7:0][LLR_W-1:0] ld_llr,
    input logic                              tail_clear,
    input logic                              tail_clear_set,

    output logic [1:0][TAIL_LLRS-1:0][LLR_W-1:0] tails,

    // decode reads, systematic per bank and parity per engine
    input  logic                          rd_set,
    input  logic [NUM_MAP-1:0]            sys_valid,
    input  logic [NUM_MAP-1:0][OFS_W-1:0] sys_ofs,
    input  logic                          par_valid,
    input  logic                          par_dec2,
    input  logic [  OFS_W-1:0]            par_ofs,
    output logic [NUM_MAP-1:0][LLR_W-1:0] sys_llr,
    output logic [NUM_MAP-1:0][LLR_W-1:0] par_llr
);

  localparam int WORDS = L_MAX / 8;
  localparam int WORD_W = $clog2(WORDS);
  localparam int DATA_W = 8 * LLR_W;
  localparam int STREAMS = 3;
  localparam int TAIL_W = $clog2(TAIL_LLRS);

  // load stage
  logic              ld_valid_q;
  logic              ld_set_q;
  logic [       1:0] ld_stream_q;
  logic [BANK_W-1:0] ld_bank_q;
  logic [WORD_W-1:0] ld_word_q;
  logic [DATA_W-1:0] ld_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ld_valid_q <= 1'b0;
    end else begin
      ld_valid_q <= ld_valid && !ld_tail;
    end
  end

  always_ff @(posedge clk) begin
    ld_set_q    <= ld_set;
    ld_stream_q <= ld_stream;
    ld_bank_q   <= ld_bank;
    ld_word_q   <= ld_addr[WORD_W-1:0];
    ld_data_q   <= ld_llr;
  end

  // tail registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tails <= '0;
    end else begin
      if (tail_clear) begin
        tails[tail_clear_set] <= '0;
      end
      if (ld_valid && ld_tail) begin
        tails[ld_set][ld_addr[TAIL_W-1:0]] <= ld_llr[0];
      end
    end
  end

  // read stage
  logic                    rd_set_q;
  logic [NUM_MAP-1:0][2:0] sys_lane_q;
  logic [        2:0]      par_lane_q;
  logic                    par_dec2_q;

  always_ff @(posedge clk) begin
    rd_set_q   <= rd_set;
    par_lane_q <= par_ofs[2:0];
    par_dec2_q <= par_dec2;
    for (int bank = 0; bank < NUM_MAP; bank++) begin
      sys_lane_q[bank] <= sys_ofs[bank][2:0];
    end
  end

  logic [1:0][NUM_MAP-1:0][STREAMS-1:0][DATA_W-1:0] rdata;

  for (genvar set = 0; set < 2; set++) begin : g_set
    for (genvar bank = 0; bank < NUM_MAP; bank++) begin : g_bank
      for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
        logic              write;
        logic              read;
        logic [WORD_W-1:0] addr;

        assign write = ld_valid_q && ld_set_q == 1'(set) && 32'(ld_bank_q) == bank
            && 32'(ld_stream_q) == stream;

        if (stream == 0) begin : g_sys
          assign read = sys_valid[bank] && rd_set == 1'(set);
          assign addr = write ? ld_word_q : sys_ofs[bank][OFS_W-1:3];
        end else begin : g_par
          assign read = par_valid && rd_set == 1'(set) && par_dec2 == (stream == 2);
          assign addr = write ? ld_word_q : par_ofs[OFS_W-1:3];
        end

        hk_ram_sp #(
            .DEPTH(WORDS),
            .WIDTH(DATA_W)
        ) u_ram (
            .clk(clk),
            .rst_n(rst_n),
            .en(rst_n && (write || read)),
            .we(write),
            .addr(addr),
            .wdata(ld_data_q),
            .rdata(rdata[set][bank][stream])
        );
      end
    end
  end

  // lane select
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NUM_MAP; bank++) begin
      sys_llr[bank] <= rdata[rd_set_q][bank][0][LLR_W*sys_lane_q[bank]+:LLR_W];
      par_llr[bank] <= rdata[rd_set_q][bank][par_dec2_q?2 : 1][LLR_W*par_lane_q+:LLR_W];
    end
  end

endmodule
