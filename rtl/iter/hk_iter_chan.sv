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
  localparam int TAIL_W = $clog2(TAIL_LLRS);
  localparam int SYS_DEPTH = 2 * WORDS;
  localparam int PAR_DEPTH = 4 * WORDS;
  localparam int SYS_ADDR_W = $clog2(SYS_DEPTH);
  localparam int PAR_ADDR_W = $clog2(PAR_DEPTH);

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
  logic [NUM_MAP-1:0][2:0] sys_lane_q;
  logic [        2:0]      par_lane_q;

  always_ff @(posedge clk) begin
    par_lane_q <= par_ofs[2:0];
    for (int bank = 0; bank < NUM_MAP; bank++) begin
      sys_lane_q[bank] <= sys_ofs[bank][2:0];
    end
  end

  // set and parity stream are the low address bits, so one bank holds both sets and the
  // load of one set never takes the port that decoding of the other set reads from
  logic                              ld_dec2;
  logic [SYS_ADDR_W-1:0]             sys_waddr;
  logic [PAR_ADDR_W-1:0]             par_waddr;
  logic [PAR_ADDR_W-1:0]             par_raddr;
  logic [   NUM_MAP-1:0][DATA_W-1:0] sys_rdata;
  logic [   NUM_MAP-1:0][DATA_W-1:0] par_rdata;

  assign ld_dec2   = ld_stream_q == 2'd2;
  assign sys_waddr = {ld_word_q, ld_set_q};
  assign par_waddr = {ld_word_q, ld_set_q, ld_dec2};
  assign par_raddr = {par_ofs[OFS_W-1:3], rd_set, par_dec2};

  for (genvar bank = 0; bank < NUM_MAP; bank++) begin : g_bank
    logic                  ld_bank_match;
    logic                  sys_write;
    logic                  par_write;
    logic [SYS_ADDR_W-1:0] sys_raddr;

    assign ld_bank_match = ld_valid_q && 32'(ld_bank_q) == bank;
    assign sys_write = ld_bank_match && ld_stream_q == 2'd0;
    assign par_write = ld_bank_match && (ld_stream_q == 2'd1 || ld_stream_q == 2'd2);
    assign sys_raddr = {sys_ofs[bank][OFS_W-1:3], rd_set};

    hk_ram_1r1w #(
        .DEPTH(SYS_DEPTH),
        .WIDTH(DATA_W)
    ) u_sys_ram (
        .clk(clk),
        .rst_n(rst_n),
        .re(rst_n && sys_valid[bank]),
        .raddr(sys_raddr),
        .rdata(sys_rdata[bank]),
        .we(rst_n && sys_write),
        .waddr(sys_waddr),
        .wdata(ld_data_q)
    );

    hk_ram_1r1w #(
        .DEPTH(PAR_DEPTH),
        .WIDTH(DATA_W)
    ) u_par_ram (
        .clk(clk),
        .rst_n(rst_n),
        .re(rst_n && par_valid),
        .raddr(par_raddr),
        .rdata(par_rdata[bank]),
        .we(rst_n && par_write),
        .waddr(par_waddr),
        .wdata(ld_data_q)
    );
  end

  // lane select
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NUM_MAP; bank++) begin
      sys_llr[bank] <= sys_rdata[bank][LLR_W*sys_lane_q[bank]+:LLR_W];
      par_llr[bank] <= par_rdata[bank][LLR_W*par_lane_q+:LLR_W];
    end
  end

endmodule
