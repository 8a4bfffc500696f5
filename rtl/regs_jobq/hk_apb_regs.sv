module hk_apb_regs
  import hk_pkg::*;
  import hk_jobq_pkg::*;
#(
    parameter int NUM_MAP = 8,
    parameter int KMAX = 8192,
    parameter int LLR_W = 6,
    parameter int RADIX = 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    output logic                      live,
    // apb4
    input  logic     [APB_ADDR_W-1:0] paddr,
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic     [APB_DATA_W-1:0] pwdata,
    input  logic     [           3:0] pstrb,
    output logic                      pready,
    output logic     [APB_DATA_W-1:0] prdata,
    output logic                      pslverr,
    // ring blocks
    output logic     [ NUM_RINGS-1:0] ring_wr_en,
    output logic     [ RING_REGS-1:0] ring_word,
    output logic     [APB_DATA_W-1:0] ring_wr_data,
    input  logic     [ NUM_RINGS-1:0] ring_wr_refused,
    input  logic     [APB_DATA_W-1:0] ring_rd_data     [NUM_RINGS],
    // statistics
    output logic                      stat_rd_en,
    output ring_t                     stat_rd_ring,
    output logic     [           2:0] stat_rd_index,
    input  logic     [          31:0] stat_rd_data,
    output logic                      stat_clear,
    output ring_t                     stat_clear_ring,
    // settings and counted events
    output logic     [          15:0] dma_timeout,
    output logic     [          15:0] post_timeout,
    output ecc_mem_e                  ecc_inject_mem,
    output logic                      ecc_inject_double,
    output logic                      ecc_inject_arm,
    output logic                      ecc_inject_write,
    input  logic                      sb_ecc_armed,
    input  logic                      ext_ecc_armed,
    input  logic                      sb_ecc_corr,
    input  logic                      sb_ecc_uncorr,
    input  logic                      ext_ecc_corr,
    input  logic                      ext_ecc_uncorr,
    input  logic                      rd_ids_exhausted,
    input  logic                      wr_ids_exhausted,
    input  logic                      idle,
    input  logic                      dropped,
    input  logic     [ NUM_RINGS-1:0] irq
);

  localparam logic [15:0] TIMEOUT_MIN = 16'd16;
  localparam int GLOBAL_REGS = reg_word(REG_IRQ_PENDING) + 1;
  localparam int STAT_COUNTERS = reg_word(STAT_BITS) + 1;
  localparam int READ_SOURCES = GLOBAL_REGS + NUM_RINGS + 1;
  localparam int COUNTERS = 5;

  // global counters by index
  localparam int CNT_DROPPED = 0;
  localparam int CNT_SB_CORR = 1;
  localparam int CNT_SB_UNCORR = 2;
  localparam int CNT_EXT_CORR = 3;
  localparam int CNT_EXT_UNCORR = 4;

  // one access, decoded from the address
  typedef struct packed {
    logic                   read;
    logic                   write;
    logic                   error;
    logic [GLOBAL_REGS-1:0] global_word;
    logic [NUM_RINGS-1:0]   ring;
    logic [RING_REGS-1:0]   ring_word;
    logic                   stat_counter;
    logic                   stat_clear;
    ring_t                  stat_ring;
  } decode_t;

  logic                       live_q;
  logic                       access;
  logic                       capture;
  logic                       aligned;
  logic                       global_sel;
  logic                       ring_sel;
  logic                       stat_sel;
  ring_t                      ring_index;
  logic    [             4:0] stat_offset;
  decode_t                    decode;
  decode_t                    decode_q;
  logic                       refused;
  logic                       write;
  logic    [            31:0] global_value   [ GLOBAL_REGS];
  logic    [            31:0] read_source    [READ_SOURCES];
  logic    [READ_SOURCES-1:0] read_select;
  logic    [            15:0] dma_timeout_q;
  logic    [            15:0] post_timeout_q;
  logic    [             1:0] ecc_mem_q;
  logic                       ecc_double_q;
  logic                       arm_request_q;
  logic                       ecc_write_q;
  logic    [            31:0] counter_q      [    COUNTERS];
  logic    [    COUNTERS-1:0] counter_event;
  logic    [    COUNTERS-1:0] counter_clear;

  // no transfer completes while in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ready goes low in the first cycle of reset as well
  assign live = live_q && rst_n;
  assign access = psel && penable;
  assign pready = live;

  // address decode
  assign aligned = paddr[1:0] == 2'b00;
  assign global_sel = paddr[APB_ADDR_W-1:8] == '0;
  assign ring_sel = paddr >= RING_REGS_BASE
      && paddr < RING_REGS_BASE + APB_ADDR_W'(NUM_RINGS * RING_REGS_STRIDE);
  assign stat_sel = paddr >= STAT_REGS_BASE
      && paddr < STAT_REGS_BASE + APB_ADDR_W'(NUM_RINGS * STAT_REGS_STRIDE);
  assign ring_index = paddr[6+:RING_W] - RING_W'(RING_REGS_BASE >> 6);
  assign stat_offset = paddr[4:0];

  always_comb begin
    decode = '0;
    decode.read = !pwrite;
    decode.write = pwrite;
    for (int k = 0; k < GLOBAL_REGS; k++) begin
      decode.global_word[k] = global_sel && aligned && paddr[7:2] == 6'(k);
    end
    for (int k = 0; k < RING_REGS; k++) begin
      decode.ring_word[k] = aligned && paddr[5:2] == 4'(k);
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      decode.ring[r] = ring_sel && ring_index == RING_W'(r) && decode.ring_word != '0;
    end
    decode.stat_counter = stat_sel && aligned && stat_offset[4:2] < 3'(STAT_COUNTERS);
    decode.stat_clear = stat_sel && stat_offset == STAT_CLEAR[4:0];
    decode.stat_ring = paddr[5+:RING_W];
    decode.error = (decode.global_word == '0 && decode.ring == '0 && !decode.stat_counter
        && !decode.stat_clear) || (pwrite && pstrb != 4'hF);
  end

  // The decode is registered in the setup phase, and again in every wait state. An access set
  // up in the last cycle of reset, or held at the port across a reset, then still finds it.
  assign capture = psel && !(penable && pready);

  always_ff @(posedge clk) begin
    if (!rst_n || !capture) begin
      decode_q <= '0;
    end else begin
      decode_q <= decode;
    end
  end

  // An unmapped access or a partial write is known in the setup phase. A ring refusal is
  // formed from registers of the access cycle, so pslverr has no path from a data port. It is
  // gated by pready, which keeps it low in reset before the decode register has been cleared.
  assign refused = (decode_q.ring & ring_wr_refused) != '0;
  assign pslverr = pready && (decode_q.error || (decode_q.write && refused));
  assign write = access && pready && decode_q.write && !decode_q.error;

  // only ring registers refuse, and each ring is gated by its own refusal alone
  assign ring_wr_en = {NUM_RINGS{write}} & decode_q.ring & ~ring_wr_refused;
  assign ring_word = decode_q.ring_word;
  assign ring_wr_data = pwdata;

  // The statistics block answers a cycle after its request, so the request goes out from the
  // address in the setup phase and is repeated until the access ends.
  assign stat_rd_en = psel && !pwrite && stat_sel && stat_offset < STAT_CLEAR[4:0]
      && !(penable && pready);
  assign stat_rd_ring = paddr[5+:RING_W];
  assign stat_rd_index = stat_offset[4:2];
  assign stat_clear = write && decode_q.stat_clear;
  assign stat_clear_ring = decode_q.stat_ring;

  // settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dma_timeout_q <= 16'(DMA_TIMEOUT_DEFAULT);
      post_timeout_q <= 16'(POST_TIMEOUT_DEFAULT);
      ecc_mem_q <= '0;
      ecc_double_q <= 1'b0;
      arm_request_q <= 1'b0;
      ecc_write_q <= 1'b0;
    end else begin
      if (write && decode_q.global_word[reg_word(REG_DMA_TIMEOUT)]) begin
        dma_timeout_q <= pwdata[15:0] < TIMEOUT_MIN ? TIMEOUT_MIN : pwdata[15:0];
      end
      if (write && decode_q.global_word[reg_word(REG_POST_TIMEOUT)]) begin
        post_timeout_q <= pwdata[15:0];
      end
      if (write && decode_q.global_word[reg_word(REG_ECC_INJECT)]) begin
        ecc_mem_q <= pwdata[1:0];
        ecc_double_q <= pwdata[2];
        arm_request_q <= pwdata[8];
      end

      // the memory units hold ARM and take each write as a request a cycle later
      ecc_write_q <= write && decode_q.global_word[reg_word(REG_ECC_INJECT)];
    end
  end

  assign dma_timeout = dma_timeout_q;
  assign post_timeout = post_timeout_q;
  assign ecc_inject_mem = ecc_mem_e'(ecc_mem_q);
  assign ecc_inject_double = ecc_double_q;
  assign ecc_inject_arm = arm_request_q;
  assign ecc_inject_write = ecc_write_q;

  // saturating counters, a write clears and drops a count of the same cycle
  assign counter_event[CNT_DROPPED] = dropped;
  assign counter_event[CNT_SB_CORR] = sb_ecc_corr;
  assign counter_event[CNT_SB_UNCORR] = sb_ecc_uncorr;
  assign counter_event[CNT_EXT_CORR] = ext_ecc_corr;
  assign counter_event[CNT_EXT_UNCORR] = ext_ecc_uncorr;
  assign counter_clear[CNT_DROPPED] = decode_q.global_word[reg_word(REG_DROPPED)];
  assign counter_clear[CNT_SB_CORR] = decode_q.global_word[reg_word(REG_ECC_SB_CORR)];
  assign counter_clear[CNT_SB_UNCORR] = decode_q.global_word[reg_word(REG_ECC_SB_UNCORR)];
  assign counter_clear[CNT_EXT_CORR] = decode_q.global_word[reg_word(REG_ECC_EXT_CORR)];
  assign counter_clear[CNT_EXT_UNCORR] = decode_q.global_word[reg_word(REG_ECC_EXT_UNCORR)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < COUNTERS; i++) begin
        counter_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (write && counter_clear[i]) begin
          counter_q[i] <= '0;
        end else if (counter_event[i] && counter_q[i] != '1) begin
          counter_q[i] <= counter_q[i] + 1'b1;
        end
      end
    end
  end

  // global register values
  always_comb begin
    global_value = '{default: '0};
    global_value[reg_word(REG_ID)] = BLOCK_ID;
    global_value[reg_word(REG_CONFIG)][4:0] = 5'(NUM_MAP);
    global_value[reg_word(REG_CONFIG)][11:8] = 4'(LLR_W);
    global_value[reg_word(REG_CONFIG)][19:16] = 4'(KMAX / 1024);
    global_value[reg_word(REG_CONFIG)][27:24] = 4'(RADIX);
    global_value[reg_word(REG_CONFIG)][28] = db_decode(RADIX);
    global_value[reg_word(REG_STATUS)][0] = rd_ids_exhausted;
    global_value[reg_word(REG_STATUS)][1] = wr_ids_exhausted;
    global_value[reg_word(REG_STATUS)][2] = idle;
    global_value[reg_word(REG_DROPPED)] = counter_q[CNT_DROPPED];
    global_value[reg_word(REG_DMA_TIMEOUT)][15:0] = dma_timeout_q;
    global_value[reg_word(REG_POST_TIMEOUT)][15:0] = post_timeout_q;
    global_value[reg_word(REG_ECC_INJECT)][1:0] = ecc_mem_q;
    global_value[reg_word(REG_ECC_INJECT)][2] = ecc_double_q;
    global_value[reg_word(REG_ECC_INJECT)][8] = sb_ecc_armed || ext_ecc_armed;
    global_value[reg_word(REG_VERSION)][15:8] = VERSION_MAJOR;
    global_value[reg_word(REG_VERSION)][7:0] = VERSION_MINOR;
    global_value[reg_word(REG_ECC_SB_CORR)] = counter_q[CNT_SB_CORR];
    global_value[reg_word(REG_ECC_SB_UNCORR)] = counter_q[CNT_SB_UNCORR];
    global_value[reg_word(REG_ECC_EXT_CORR)] = counter_q[CNT_EXT_CORR];
    global_value[reg_word(REG_ECC_EXT_UNCORR)] = counter_q[CNT_EXT_UNCORR];
    global_value[reg_word(REG_IRQ_PENDING)][NUM_RINGS-1:0] = irq;
  end

  // read, from registered selects only
  always_comb begin
    for (int k = 0; k < GLOBAL_REGS; k++) begin
      read_source[k] = global_value[k];
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      read_source[GLOBAL_REGS+r] = ring_rd_data[r];
    end
    read_source[READ_SOURCES-1] = stat_rd_data;
  end

  assign read_select = decode_q.read ? {decode_q.stat_counter, decode_q.ring, decode_q.global_word}
      : '0;

  hk_onehot_mux #(
      .WIDTH(APB_DATA_W),
      .COUNT(READ_SOURCES)
  ) u_read (
      .select(read_select),
      .data  (read_source),
      .out   (prdata)
  );

endmodule
