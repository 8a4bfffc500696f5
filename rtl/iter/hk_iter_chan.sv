module hk_iter_chan #(
    parameter int NUM_MAP = 8,
    parameter int L_MAX = 1024,
    parameter int LLR_W = 6,
    parameter int RADIX = 2,
    localparam int LANES = hk_pkg::radix_steps(RADIX),
    localparam int PORTS = NUM_MAP * LANES,
    localparam int BANK_W = hk_iter_pkg::bank_w(NUM_MAP),
    localparam int OFS_W = $clog2(L_MAX),
    localparam int PORT_OFS_W = OFS_W - LANES + 1,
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

    // decode reads, systematic per bank port and parity per engine at the lane 0 position
    input  logic                                          rd_set,
    input  logic [  PORTS-1:0]                            sys_valid,
    input  logic [  PORTS-1:0][PORT_OFS_W-1:0]            sys_ofs,
    input  logic                                          par_valid,
    input  logic                                          par_dec2,
    input  logic [  OFS_W-1:0]                            par_ofs,
    output logic [  PORTS-1:0][     LLR_W-1:0]            sys_llr,
    output logic [NUM_MAP-1:0][     LANES-1:0][LLR_W-1:0] par_llr
);

  localparam int WORDS = L_MAX / 8;
  localparam int WORD_W = $clog2(WORDS);
  localparam int DATA_W = 8 * LLR_W;
  localparam int SYS_LLRS = 8 / LANES;
  localparam int SYS_LANE_W = $clog2(SYS_LLRS);
  localparam int SYS_DATA_W = SYS_LLRS * LLR_W;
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
  logic [PORTS-1:0][SYS_LANE_W-1:0] sys_lane_q;
  logic [      2:0]                 par_lane_q;

  always_ff @(posedge clk) begin
    par_lane_q <= par_ofs[2:0];
    for (int port = 0; port < PORTS; port++) begin
      sys_lane_q[port] <= sys_ofs[port][SYS_LANE_W-1:0];
    end
  end

  // set and parity stream are the low address bits, so one bank holds both sets and the
  // load of one set never takes the port that decoding of the other set reads from
  logic                                  ld_dec2;
  logic [SYS_ADDR_W-1:0]                 sys_waddr;
  logic [PAR_ADDR_W-1:0]                 par_waddr;
  logic [PAR_ADDR_W-1:0]                 par_raddr;
  logic [     PORTS-1:0][SYS_DATA_W-1:0] sys_rdata;
  logic [   NUM_MAP-1:0][    DATA_W-1:0] par_rdata;

  assign ld_dec2   = ld_stream_q == 2'd2;
  assign sys_waddr = {ld_word_q, ld_set_q};
  assign par_waddr = {ld_word_q, ld_set_q, ld_dec2};
  assign par_raddr = {par_ofs[OFS_W-1:3], rd_set, par_dec2};

  for (genvar bank = 0; bank < NUM_MAP; bank++) begin : g_bank
    logic ld_bank_match;
    logic sys_write;
    logic par_write;

    assign ld_bank_match = ld_valid_q && 32'(ld_bank_q) == bank;
    assign sys_write = ld_bank_match && ld_stream_q == 2'd0;
    assign par_write = ld_bank_match && (ld_stream_q == 2'd1 || ld_stream_q == 2'd2);

    // at radix 4 the even and odd positions of a load word go to their own half
    for (genvar half = 0; half < LANES; half++) begin : g_half
      localparam int PORT = LANES * bank + half;

      logic [SYS_ADDR_W-1:0] sys_raddr;
      logic [SYS_DATA_W-1:0] sys_wdata;

      assign sys_raddr = {sys_ofs[PORT][PORT_OFS_W-1:SYS_LANE_W], rd_set};

      for (genvar index = 0; index < SYS_LLRS; index++) begin : g_pick
        assign sys_wdata[LLR_W*index+:LLR_W] = ld_data_q[LLR_W*(LANES*index+half)+:LLR_W];
      end

      hk_ram_1r1w #(
          .DEPTH(SYS_DEPTH),
          .WIDTH(SYS_DATA_W)
      ) u_sys_ram (
          .clk(clk),
          .rst_n(rst_n),
          .re(rst_n && sys_valid[PORT]),
          .raddr(sys_raddr),
          .rdata(sys_rdata[PORT]),
          .we(rst_n && sys_write),
          .waddr(sys_waddr),
          .wdata(sys_wdata)
      );
    end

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
    for (int port = 0; port < PORTS; port++) begin
      sys_llr[port] <= sys_rdata[port][LLR_W*sys_lane_q[port]+:LLR_W];
    end
    for (int bank = 0; bank < NUM_MAP; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        par_llr[bank][lane] <= par_rdata[bank][LLR_W*(32'(par_lane_q)+lane)+:LLR_W];
      end
    end
  end

endmodule
