module hk_iter_hd #(
    parameter int NUM_MAP = 8,
    parameter int L_MAX = 1024,
    parameter int KMAX = 8192,
    parameter int HD_BUFS = 2,
    parameter int RADIX = 2,
    parameter int CHK_W = 8,
    localparam int LANES = hk_pkg::radix_steps(RADIX),
    localparam int PORTS = NUM_MAP * LANES,
    localparam int OFS_W = $clog2(L_MAX),
    localparam int PORT_OFS_W = OFS_W - LANES + 1,
    localparam int BYTE_W = $clog2(KMAX / 8),
    localparam int BUF_W = hk_iter_pkg::buf_w(HD_BUFS)
) (
    input logic clk,
    input logic rst_n,

    // hard decision writes, one per bank port
    input logic [BUF_W-1:0]                 wr_buf,
    input logic [PORTS-1:0]                 wr_valid,
    input logic [PORTS-1:0][PORT_OFS_W-1:0] wr_ofs,
    input logic [PORTS-1:0]                 wr_bit,

    // stability against the previous buffer
    input  logic             cmp_en,
    input  logic [BUF_W-1:0] cmp_buf,
    output logic             cmp_busy,
    output logic             cmp_diff,

    // first byte of every bank, per buffer
    input logic                         bound_load,
    input logic [  BUF_W-1:0]           bound_buf,
    input logic [NUM_MAP-1:0][BYTE_W:0] bound,

    // read lanes, data one cycle after the address
    input  logic [ BUF_W-1:0] chk_buf,
    input  logic              chk_rd_en,
    input  logic [BYTE_W-1:0] chk_rd_addr,
    output logic [ CHK_W-1:0] chk_rd_data,
    input  logic [ BUF_W-1:0] out_buf,
    input  logic              out_rd_en,
    input  logic [BYTE_W-1:0] out_rd_addr,
    output logic [       7:0] out_rd_data
);

  localparam int BYTES = L_MAX / 8;
  localparam int LOCAL_W = $clog2(BYTES);
  localparam int CHK_BYTES = CHK_W / 8;

  // packed, so that synthesis keeps the buffers in flops and never infers a memory
  logic [HD_BUFS-1:0][NUM_MAP-1:0][L_MAX-1:0] hd_q;
  logic [NUM_MAP-1:0][   BYTE_W:0]            bound_q  [HD_BUFS];

  // the half of a port is the low bit of the segment offset
  logic [  PORTS-1:0][  OFS_W-1:0]            position;

  for (genvar port = 0; port < PORTS; port++) begin : g_position
    if (LANES == 1) begin : g_whole
      assign position[port] = wr_ofs[port];
    end else begin : g_half
      assign position[port] = {wr_ofs[port], 1'(port % LANES)};
    end
  end

  // writes
  always_ff @(posedge clk) begin
    for (int buffer = 0; buffer < HD_BUFS; buffer++) begin
      for (int port = 0; port < PORTS; port++) begin
        if (wr_valid[port] && 32'(wr_buf) == buffer) begin
          hd_q[buffer][port>>(LANES-1)][position[port]] <= wr_bit[port];
        end
      end
    end
  end

  // stability compare
  logic [PORTS-1:0] diff;
  logic [PORTS-1:0] diff_q;
  logic             cmp_valid_q;

  always_comb begin
    diff = '0;
    for (int port = 0; port < PORTS; port++) begin
      diff[port] = wr_valid[port] && cmp_en
          && hd_q[cmp_buf][port>>(LANES - 1)][position[port]] != wr_bit[port];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_q <= '0;
      cmp_valid_q <= 1'b0;
    end else begin
      diff_q <= diff;
      cmp_valid_q <= |wr_valid;
    end
  end

  assign cmp_busy = cmp_valid_q;
  assign cmp_diff = |diff_q;

  // bank bounds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int buffer = 0; buffer < HD_BUFS; buffer++) begin
        bound_q[buffer] <= '0;
      end
    end else if (bound_load) begin
      bound_q[bound_buf] <= bound;
    end
  end

  // byte read: the bank is the last one whose first byte is not above the address
  function automatic logic [7:0] read_byte(input logic [BUF_W-1:0] buffer,
                                           input logic [BYTE_W-1:0] addr);
    logic [NUM_MAP-1:0] at_or_above;
    logic [NUM_MAP-1:0] select;
    logic [BYTE_W:0]    first;
    logic [LOCAL_W-1:0] offset;
    logic [L_MAX-1:0]   bits;
    for (int bank = 0; bank < NUM_MAP; bank++) begin
      at_or_above[bank] = {1'b0, addr} >= bound_q[buffer][bank];
    end
    first = '0;
    bits  = '0;
    for (int bank = 0; bank < NUM_MAP; bank++) begin
      select[bank] = at_or_above[bank] && (bank == NUM_MAP - 1 || !at_or_above[(bank+1)%NUM_MAP]);
      if (select[bank]) begin
        first = first | bound_q[buffer][bank];
        bits  = bits | hd_q[buffer][bank];
      end
    end
    offset = LOCAL_W'({1'b0, addr} - first);
    return bits[8*offset+:8];
  endfunction

  // a check word can span two banks, so each of its bytes finds its own bank
  always_ff @(posedge clk) begin
    if (chk_rd_en) begin
      for (int index = 0; index < CHK_BYTES; index++) begin
        chk_rd_data[8*index+:8] <= read_byte(chk_buf, BYTE_W'(CHK_BYTES * chk_rd_addr + index));
      end
    end
    if (out_rd_en) begin
      out_rd_data <= read_byte(out_buf, out_rd_addr);
    end
  end

endmodule
