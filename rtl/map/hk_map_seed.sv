module hk_map_seed
  import hk_pkg::*;
  import hk_map_pkg::*;
#(
    parameter int MET_W = 10,
    parameter int L_MAX = 1024,
    parameter int RADIX = 2
) (
    input logic clk,
    input logic rst_n,

    // half-iteration settings
    input logic dec,
    input logic uniform,
    input logic first,
    input logic last,
    input logic term,

    // boundary metrics from the neighbours
    input logic                             xchg,
    input logic                             xchg_dec,
    input logic [  WINDOW_W-1:0]            xchg_slot,
    input logic [MAX_STATES-1:0][MET_W-1:0] alpha_in,
    input logic [MAX_STATES-1:0][MET_W-1:0] beta_in,

    // forward start vector, registered here at RADIX = 2 and in the recursion at RADIX = 4
    output logic [MAX_STATES-1:0][MET_W-1:0] fwd_start,
    output logic [MAX_STATES-1:0]            fwd_start_reach,

    // backward seed, read one tick ahead of the select and registered like the start vector
    input  logic                             seed_read,
    input  logic [  WINDOW_W-1:0]            seed_read_slot,
    input  logic                             seed_load,
    input  logic                             seed_tail,
    input  logic                             seed_last_window,
    output logic [MAX_STATES-1:0][MET_W-1:0] seed,
    output logic [MAX_STATES-1:0]            seed_reach,

    // metrics at window starts and segment ends
    input  logic                             bwd_capture,
    input  logic                             bwd_capture_tail,
    input  logic [  WINDOW_W-1:0]            bwd_capture_window,
    input  logic [MAX_STATES-1:0][MET_W-1:0] bwd_metric,
    input  logic                             fwd_capture,
    input  logic [MAX_STATES-1:0][MET_W-1:0] fwd_metric,
    output logic [MAX_STATES-1:0][MET_W-1:0] alpha_out_q,
    output logic [MAX_STATES-1:0][MET_W-1:0] beta_out_q
);

  localparam int SLOTS = L_MAX / WIN_MIN;
  localparam int STORE_DEPTH = 2 * SLOTS;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int VECTOR_W = MAX_STATES * MET_W;
  localparam logic [MAX_STATES-1:0] ALL_REACHABLE = '1;
  localparam logic [MAX_STATES-1:0] KNOWN_STATE = MAX_STATES'(1);

  // window indexes stay below SLOTS
  logic unused_slot_high;
  assign unused_slot_high = ^{xchg_slot[WINDOW_W-1:SLOT_W], seed_read_slot[WINDOW_W-1:SLOT_W]};

  // alpha start per decoder
  logic [1:0][MAX_STATES-1:0][MET_W-1:0] alpha_start_q;

  always_ff @(posedge clk) begin
    if (xchg) begin
      alpha_start_q[xchg_dec] <= alpha_in;
    end
  end

  // settings are stable for the half-iteration, so this settles before the first step
  logic [MAX_STATES-1:0][MET_W-1:0] fwd_start_next;
  logic [MAX_STATES-1:0]            fwd_start_reach_next;

  assign fwd_start_next = (first || uniform) ? '0 : alpha_start_q[dec];
  assign fwd_start_reach_next = first ? KNOWN_STATE : ALL_REACHABLE;

  if (RADIX == 4) begin : g_fwd_start
    assign fwd_start = fwd_start_next;
    assign fwd_start_reach = fwd_start_reach_next;
  end else begin : g_fwd_start
    always_ff @(posedge clk) begin
      fwd_start <= fwd_start_next;
      fwd_start_reach <= fwd_start_reach_next;
    end
  end

  // next-iteration seed store, one vector per decoder and window
  logic                    store_write;
  logic                    store_access;
  logic [      SLOT_W-1:0] store_slot;
  logic                    store_dec;
  logic [STORE_ADDR_W-1:0] store_addr;
  logic [    VECTOR_W-1:0] store_wdata;
  logic [    VECTOR_W-1:0] store_rdata;
  logic                    window_capture;

  // beta at the start of window w seeds window w - 1, beta_in seeds the last window
  assign window_capture = bwd_capture && !bwd_capture_tail && bwd_capture_window != '0;
  assign store_write = window_capture || xchg;
  assign store_access = rst_n && (store_write || seed_read);

  always_comb begin
    if (xchg) begin
      store_dec   = xchg_dec;
      store_slot  = SLOT_W'(xchg_slot);
      store_wdata = beta_in;
    end else if (window_capture) begin
      store_dec   = dec;
      store_slot  = SLOT_W'(bwd_capture_window - WINDOW_W'(1));
      store_wdata = bwd_metric;
    end else begin
      store_dec   = dec;
      store_slot  = SLOT_W'(seed_read_slot);
      store_wdata = bwd_metric;
    end
  end

  assign store_addr = store_dec ? STORE_ADDR_W'(SLOTS) + STORE_ADDR_W'(store_slot)
                                : STORE_ADDR_W'(store_slot);

  hk_ram_sp #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(VECTOR_W)
  ) u_store (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (store_access),
      .we   (store_write),
      .addr (store_addr),
      .wdata(store_wdata),
      .rdata(store_rdata)
  );

  // tail recursion result
  logic [MAX_STATES-1:0][MET_W-1:0] tail_seed_q;

  always_ff @(posedge clk) begin
    if (bwd_capture && bwd_capture_tail) begin
      tail_seed_q <= bwd_metric;
    end
  end

  // seed select
  logic [MAX_STATES-1:0][MET_W-1:0] seed_next;
  logic [MAX_STATES-1:0]            seed_reach_next;

  always_comb begin
    if (seed_tail) begin
      seed_next = '0;
      seed_reach_next = KNOWN_STATE;
    end else if (seed_last_window && last) begin
      seed_next = term ? tail_seed_q : '0;
      seed_reach_next = ALL_REACHABLE;
    end else if (uniform) begin
      seed_next = '0;
      seed_reach_next = ALL_REACHABLE;
    end else begin
      seed_next = store_rdata;
      seed_reach_next = ALL_REACHABLE;
    end
  end

  if (RADIX == 4) begin : g_seed
    logic unused_seed_load;
    assign unused_seed_load = seed_load;

    assign seed = seed_next;
    assign seed_reach = seed_reach_next;
  end else begin : g_seed
    always_ff @(posedge clk) begin
      if (seed_load) begin
        seed <= seed_next;
        seed_reach <= seed_reach_next;
      end
    end
  end

  // segment boundary metrics
  always_ff @(posedge clk) begin
    if (fwd_capture) begin
      alpha_out_q <= fwd_metric;
    end
    if (bwd_capture && !bwd_capture_tail && bwd_capture_window == '0) begin
      beta_out_q <= bwd_metric;
    end
  end

endmodule
