module hk_iter_write #(
    parameter int NUM_MAP = 8,
    parameter int L_MAX = 1024,
    parameter int EXT_W = 7,
    parameter int RADIX = 2,
    localparam int LANES = hk_pkg::radix_steps(RADIX),
    localparam int PORTS = NUM_MAP * LANES,
    localparam int BANK_W = hk_iter_pkg::bank_w(NUM_MAP),
    localparam int OFS_W = $clog2(L_MAX),
    localparam int PORT_W = BANK_W + LANES - 1,
    localparam int PORT_OFS_W = OFS_W - LANES + 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // engine outputs at their replayed addresses
    input logic [NUM_MAP-1:0]                        engine_active,
    input logic                                      wr_adv,
    input logic [NUM_MAP-1:0][LANES-1:0][BANK_W-1:0] wr_bank,
    input logic [NUM_MAP-1:0][LANES-1:0][ OFS_W-1:0] wr_ofs,
    input logic [NUM_MAP-1:0][LANES-1:0][ EXT_W-1:0] le,
    input logic [NUM_MAP-1:0][LANES-1:0]             hd,

    // bank port writes
    output logic [PORTS-1:0]                 bank_valid,
    output logic [PORTS-1:0][PORT_OFS_W-1:0] bank_ofs,
    output logic [PORTS-1:0][     EXT_W-1:0] bank_le,
    output logic [PORTS-1:0]                 bank_hd,
    output logic                             busy
);

  import hk_pkg::*;

  localparam int DATA_W = PORT_OFS_W + EXT_W + 1;

  // capture
  logic                         w1_valid;
  logic [PORTS-1:0][PORT_W-1:0] w1_port;
  logic [PORTS-1:0][DATA_W-1:0] w1_data;
  logic [PORTS-1:0]             port_active;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      w1_valid <= 1'b0;
    end else begin
      w1_valid <= wr_adv;
    end
  end

  for (genvar engine = 0; engine < NUM_MAP; engine++) begin : g_capture
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      localparam int PORT = LANES * engine + lane;

      assign port_active[PORT] = engine_active[engine];

      always_ff @(posedge clk) begin
        w1_port[PORT] <= PORT_W'(port_of(
            P_W'(wr_bank[engine][lane]), wr_ofs[engine][lane][0], LANES
        ));
        w1_data[PORT] <= {
          PORT_OFS_W'(hk_iter_pkg::port_row(K_W'(wr_ofs[engine][lane]), LANES)),
          le[engine][lane],
          hd[engine][lane]
        };
      end
    end
  end

  // crossbar
  logic [PORTS-1:0][DATA_W-1:0] bank_data;

  hk_iter_xbar #(
      .NUM_MAP(PORTS),
      .BANK_W (PORT_W),
      .DATA_W (DATA_W)
  ) u_xbar (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .src_valid({PORTS{w1_valid}} & port_active),
      .src_bank(w1_port),
      .src_data(w1_data),
      .dst_valid(bank_valid),
      .dst_data(bank_data)
  );

  for (genvar port = 0; port < PORTS; port++) begin : g_bank
    assign bank_ofs[port] = bank_data[port][DATA_W-1:EXT_W+1];
    assign bank_le[port]  = bank_data[port][EXT_W:1];
    assign bank_hd[port]  = bank_data[port][0];
  end

  assign busy = w1_valid || |bank_valid;

endmodule
