module hk_stats (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               upd_valid,
    input  hk_pkg::ring_t                      upd_ring,
    input  logic                               upd_ok,
    input  logic                               upd_decode,
    input  logic                               upd_crc_fail,
    input  logic                               upd_nonconv,
    input  logic          [hk_pkg::ITER_W-1:0] upd_half_iters,
    input  logic          [   hk_pkg::K_W-1:0] upd_bits,
    input  logic                               rd_en,
    input  hk_pkg::ring_t                      rd_ring,
    input  logic          [               2:0] rd_index,
    output logic          [              31:0] rd_data,
    input  logic                               clear,
    input  hk_pkg::ring_t                      clear_ring
);

  import hk_pkg::*;

  localparam int COUNTERS = 6;

  // counter index is the register offset over four
  localparam int JOBS_OK = int'(STAT_JOBS_OK) / 4;
  localparam int JOBS_ERR = int'(STAT_JOBS_ERR) / 4;
  localparam int CRC_FAIL = int'(STAT_CRC_FAIL) / 4;
  localparam int NONCONV = int'(STAT_NONCONV) / 4;
  localparam int HALF_ITERS = int'(STAT_HALF_ITERS) / 4;
  localparam int BITS = int'(STAT_BITS) / 4;

  typedef logic [31:0] count_t;

  count_t [NUM_RINGS-1:0][COUNTERS-1:0] count_q;

  // update record, one cycle after it arrives
  logic                                 pending_q;
  ring_t                                ring_q;
  count_t [ COUNTERS-1:0]               addend_q;
  count_t [ COUNTERS-1:0]               addend;
  count_t [ COUNTERS-1:0]               current;
  count_t [ COUNTERS-1:0]               updated;
  logic                                 ok_decode;

  function automatic count_t add_sat(input count_t value, input count_t addend_value);
    logic [32:0] sum;
    sum = {1'b0, value} + {1'b0, addend_value};
    return sum[32] ? '1 : sum[31:0];
  endfunction

  assign ok_decode = upd_ok && upd_decode;

  always_comb begin
    addend = '0;
    addend[JOBS_OK] = count_t'(upd_ok);
    addend[JOBS_ERR] = count_t'(!upd_ok);
    addend[CRC_FAIL] = count_t'(ok_decode && upd_crc_fail);
    addend[NONCONV] = count_t'(ok_decode && upd_nonconv);
    addend[HALF_ITERS] = ok_decode ? count_t'(upd_half_iters) : '0;
    addend[BITS] = ok_decode ? count_t'(upd_bits) : '0;
  end

  // a clear of the ring drops a count that arrives with it or just before it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= upd_valid && !(clear && clear_ring == upd_ring);
    end
  end

  always_ff @(posedge clk) begin
    if (upd_valid) begin
      ring_q   <= upd_ring;
      addend_q <= addend;
    end
  end

  assign current = count_q[ring_q];

  for (genvar c = 0; c < COUNTERS; c++) begin : g_add
    assign updated[c] = add_sat(current[c], addend_q[c]);
  end

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    always_ff @(posedge clk) begin
      if (!rst_n || clear && clear_ring == ring_t'(r)) begin
        count_q[r] <= '0;
      end else if (pending_q && ring_q == ring_t'(r)) begin
        count_q[r] <= updated;
      end
    end
  end

  // register reads, data the cycle after rd_en
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_data <= '0;
    end else if (rd_en) begin
      rd_data <= rd_index < 3'(COUNTERS) ? count_q[rd_ring][rd_index] : '0;
    end
  end

endmodule
