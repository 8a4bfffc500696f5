module hk_softbuf_data #(
    parameter  int LLR_W  = 6,
    parameter  int WORDS  = 3168,
    localparam int ADDR_W = $clog2(WORDS),
    localparam int SLOTS  = hk_pkg::SB_SLOTS,
    localparam int SLOT_W = hk_pkg::SB_SLOT_W,
    localparam int DATA_W = 8 * LLR_W,
    localparam int CODE_W = DATA_W + hk_secded_pkg::secded_check_w(DATA_W)
) (
    input logic clk,
    input logic rst_n,

    // combine requests
    input  logic                         cmb_valid,
    output logic                         cmb_ready,
    input  logic [SLOT_W-1:0]            cmb_slot,
    input  logic [ADDR_W-1:0]            cmb_addr,
    input  logic [       7:0]            cmb_mask,
    input  logic [       7:0][LLR_W-1:0] cmb_llr,

    // load reads
    input  logic                         rd_valid,
    output logic                         rd_ready,
    input  logic [SLOT_W-1:0]            rd_slot,
    input  logic [ADDR_W-1:0]            rd_addr,
    output logic                         rsp_valid,
    output logic [       7:0][LLR_W-1:0] rsp_llr,
    output logic                         rsp_err,

    // slot control
    input  logic [SLOTS-1:0] slot_clear,
    input  logic             cmb_discard,
    input  logic             hold,
    output logic [SLOTS-1:0] slot_busy,

    // ecc findings
    output logic              cmb_corr,
    output logic              cmb_uncorr,
    output logic [SLOT_W-1:0] cmb_ecc_slot,
    output logic              ld_corr,
    output logic              ld_uncorr,
    output logic [SLOT_W-1:0] ld_ecc_slot,

    // error injection, a request with ARM for this memory
    input  logic inject_write,
    input  logic inject_arm,
    input  logic inject_double,
    output logic inject_armed,

    // spill reads with data two cycles later, and refill writes, each on a slot no other
    // client uses
    input  logic              sp_valid,
    input  logic [SLOT_W-1:0] sp_slot,
    input  logic [ADDR_W-1:0] sp_addr,
    output logic [CODE_W-1:0] sp_code,
    input  logic              fill_valid,
    input  logic [SLOT_W-1:0] fill_slot,
    input  logic [ADDR_W-1:0] fill_addr,
    input  logic [CODE_W-1:0] fill_code
);

  localparam logic signed [LLR_W:0] LLR_MAX = (LLR_W + 1)'((1 << (LLR_W - 1)) - 1);

  typedef logic [7:0][LLR_W-1:0] word_t;
  typedef logic [CODE_W-1:0] code_t;

  // bank ports
  logic  [ SLOTS-1:0]             bank_en;
  logic  [ SLOTS-1:0]             bank_we;
  logic  [ SLOTS-1:0][ADDR_W-1:0] bank_addr;
  code_t [ SLOTS-1:0]             bank_wdata;
  code_t [ SLOTS-1:0]             bank_rdata;

  // combine pipeline of read, data, decode and write
  logic                           cmb_fire;
  logic                           c1_valid_q;
  logic  [SLOT_W-1:0]             c1_slot_q;
  logic  [ADDR_W-1:0]             c1_addr_q;
  logic  [       7:0]             c1_mask_q;
  word_t                          c1_llr_q;
  logic                           c2_valid_q;
  logic  [SLOT_W-1:0]             c2_slot_q;
  logic  [ADDR_W-1:0]             c2_addr_q;
  logic  [       7:0]             c2_mask_q;
  word_t                          c2_llr_q;
  code_t                          c2_code_q;
  logic                           c3_valid_q;
  logic  [SLOT_W-1:0]             c3_slot_q;
  logic  [ADDR_W-1:0]             c3_addr_q;
  logic  [       7:0]             c3_mask_q;
  word_t                          c3_llr_q;
  word_t                          c3_data_q;
  logic                           c3_single_q;
  logic                           c3_double_q;
  logic                           c4_valid_q;
  logic  [SLOT_W-1:0]             c4_slot_q;
  logic  [ADDR_W-1:0]             c4_addr_q;
  code_t                          c4_code_q;
  logic                           c4_inject_q;
  word_t                          c2_data;
  logic                           c2_single;
  logic                           c2_double;
  word_t                          c3_sum;
  code_t                          c3_code;

  // load pipeline of read, data, decode and scrub write
  logic                           rd_fire;
  logic                           l1_valid_q;
  logic  [SLOT_W-1:0]             l1_slot_q;
  logic  [ADDR_W-1:0]             l1_addr_q;
  logic                           l2_valid_q;
  logic  [SLOT_W-1:0]             l2_slot_q;
  logic  [ADDR_W-1:0]             l2_addr_q;
  code_t                          l2_code_q;
  logic                           l3_valid_q;
  logic  [SLOT_W-1:0]             l3_slot_q;
  logic  [ADDR_W-1:0]             l3_addr_q;
  word_t                          l3_data_q;
  logic                           l3_single_q;
  logic                           l3_double_q;
  logic                           l4_valid_q;
  logic  [SLOT_W-1:0]             l4_slot_q;
  logic  [ADDR_W-1:0]             l4_addr_q;
  code_t                          l4_code_q;
  logic                           l4_inject_q;
  word_t                          l2_data;
  logic                           l2_single;
  logic                           l2_double;
  code_t                          l3_code;

  // injection
  logic                           armed;
  logic                           armed_double;
  logic                           armed_next;
  logic                           unused_next_target;
  logic                           unused_armed_target;
  logic                           double_next;
  logic                           inject_taken;
  logic                           c3_writes;
  logic                           c3_inject;
  logic                           l3_inject;
  code_t                          inject_mask;
  code_t                          fill_mask;

  // hazards and port use
  logic  [ SLOTS-1:0]             port_write;
  logic  [ SLOTS-1:0]             cmb_inflight;
  logic  [ SLOTS-1:0]             ld_inflight;
  logic                           cmb_hazard;
  logic  [ SLOTS-1:0]             cmb_claim;
  // bank ports after spill and refill
  logic  [ SLOTS-1:0]             ram_en;
  logic  [ SLOTS-1:0]             ram_we;
  logic  [ SLOTS-1:0][ADDR_W-1:0] ram_addr;
  code_t [ SLOTS-1:0]             ram_wdata;
  logic                           fill_inject;
  logic  [SLOT_W-1:0]             sp_slot_q;
  code_t                          sp_code_q;

  // slots with work in flight
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      cmb_inflight[s] = (c1_valid_q && c1_slot_q == SLOT_W'(s))
          || (c2_valid_q && c2_slot_q == SLOT_W'(s))
          || (c3_valid_q && c3_slot_q == SLOT_W'(s))
          || (c4_valid_q && c4_slot_q == SLOT_W'(s));
      ld_inflight[s] = (l1_valid_q && l1_slot_q == SLOT_W'(s))
          || (l2_valid_q && l2_slot_q == SLOT_W'(s))
          || (l3_valid_q && l3_slot_q == SLOT_W'(s))
          || (l4_valid_q && l4_slot_q == SLOT_W'(s));
      port_write[s] = (c4_valid_q && c4_slot_q == SLOT_W'(s))
          || (l4_valid_q && l4_slot_q == SLOT_W'(s));
    end
  end

  assign slot_busy = cmb_inflight | ld_inflight;

  // a word may be combined again only after its last write has left the pipeline
  assign cmb_hazard = (c1_valid_q && c1_slot_q == cmb_slot && c1_addr_q == cmb_addr)
      || (c2_valid_q && c2_slot_q == cmb_slot && c2_addr_q == cmb_addr)
      || (c3_valid_q && c3_slot_q == cmb_slot && c3_addr_q == cmb_addr);

  // request acceptance
  always_comb begin
    if (!rst_n) begin
      cmb_ready = 1'b0;
    end else if (cmb_discard) begin
      cmb_ready = 1'b1;
    end else begin
      cmb_ready = !hold && !port_write[cmb_slot] && !cmb_hazard && !ld_inflight[cmb_slot]
          && !slot_clear[cmb_slot];
    end
  end

  assign cmb_fire = cmb_valid && cmb_ready && !cmb_discard;

  assign rd_ready = rst_n && !hold && !port_write[rd_slot] && !cmb_inflight[rd_slot] && !slot_clear[rd_slot]
      && !(cmb_fire && cmb_slot == rd_slot);
  assign rd_fire = rd_valid && rd_ready;

  // The read address does not wait for cmb_fire, whose hazard compare comes late from the
  // cmb_addr port. Whatever holds back a claiming request also holds back a load on its slot, so
  // a read that fires always gets its own address.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      cmb_claim[s] = cmb_valid && !cmb_discard && cmb_slot == SLOT_W'(s) && !ld_inflight[s];
    end
  end

  // bank port selection, writes first, nothing in reset
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      bank_en[s] = 1'b0;
      bank_we[s] = 1'b0;
      bank_addr[s] = '0;
      bank_wdata[s] = c4_code_q;
      if (!rst_n) begin
        bank_en[s] = 1'b0;
      end else if (c4_valid_q && c4_slot_q == SLOT_W'(s)) begin
        bank_en[s]   = 1'b1;
        bank_we[s]   = 1'b1;
        bank_addr[s] = c4_addr_q;
      end else if (l4_valid_q && l4_slot_q == SLOT_W'(s)) begin
        bank_en[s] = 1'b1;
        bank_we[s] = 1'b1;
        bank_addr[s] = l4_addr_q;
        bank_wdata[s] = l4_code_q;
      end else begin
        bank_en[s]   = (cmb_fire && cmb_slot == SLOT_W'(s)) || (rd_fire && rd_slot == SLOT_W'(s));
        bank_addr[s] = cmb_claim[s] ? cmb_addr : rd_addr;
      end
    end
  end

  // combine stage 1, bank read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
      c2_valid_q <= 1'b0;
      c3_valid_q <= 1'b0;
      c4_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= cmb_fire;
      c2_valid_q <= c1_valid_q;
      c3_valid_q <= c2_valid_q;
      c4_valid_q <= c3_valid_q && !c3_double_q;
    end
  end

  // Stage registers load in every cycle and carry no enable, because the pipelines never stall
  // and every use of them is qualified by its valid bit.
  always_ff @(posedge clk) begin
    c1_slot_q <= cmb_slot;
    c1_addr_q <= cmb_addr;
    c1_mask_q <= cmb_mask;
    c1_llr_q  <= cmb_llr;
  end

  // combine stage 2, stored code word
  always_ff @(posedge clk) begin
    c2_slot_q <= c1_slot_q;
    c2_addr_q <= c1_addr_q;
    c2_mask_q <= c1_mask_q;
    c2_llr_q  <= c1_llr_q;
    c2_code_q <= bank_rdata[c1_slot_q];
  end

  hk_secded_dec #(
      .DATA_W(DATA_W)
  ) u_cmb_dec (
      .code(c2_code_q),
      .data(c2_data),
      .single_err(c2_single),
      .double_err(c2_double)
  );

  // combine stage 3, corrected word
  always_ff @(posedge clk) begin
    c3_slot_q   <= c2_slot_q;
    c3_addr_q   <= c2_addr_q;
    c3_mask_q   <= c2_mask_q;
    c3_llr_q    <= c2_llr_q;
    c3_data_q   <= c2_data;
    c3_single_q <= c2_single;
    c3_double_q <= c2_double;
  end

  // saturating addition per lane
  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      logic signed [LLR_W:0] sum;
      sum = (LLR_W + 1)'($signed(c3_data_q[lane])) + (LLR_W + 1)'($signed(c3_llr_q[lane]));
      if (!c3_mask_q[lane]) begin
        c3_sum[lane] = c3_data_q[lane];
      end else if (sum > LLR_MAX) begin
        c3_sum[lane] = LLR_W'(LLR_MAX);
      end else if (sum < -LLR_MAX) begin
        c3_sum[lane] = LLR_W'(-LLR_MAX);
      end else begin
        c3_sum[lane] = LLR_W'(sum);
      end
    end
  end

  hk_secded_enc #(
      .DATA_W(DATA_W)
  ) u_cmb_enc (
      .data(c3_sum),
      .code(c3_code)
  );

  // armed covers the words written in this cycle. Combine and scrub words are chosen a cycle
  // before their write, so they look at the next state, which a request overrides.
  assign inject_taken = (c4_valid_q && c4_inject_q) || (l4_valid_q && l4_inject_q) || fill_inject;

  hk_ecc_arm u_arm (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(inject_write),
      .req_arm(inject_arm),
      .req_double(inject_double),
      .req_target(1'b0),
      .taken(inject_taken),
      .next_armed(armed_next),
      .next_double(double_next),
      .next_target(unused_next_target),
      .armed(armed),
      .armed_double(armed_double),
      .armed_target(unused_armed_target)
  );

  assign inject_mask = double_next ? CODE_W'(2'b11) : CODE_W'(1'b1);
  assign fill_mask = armed_double ? CODE_W'(2'b11) : CODE_W'(1'b1);
  assign c3_writes = c3_valid_q && !c3_double_q;
  assign c3_inject = armed_next && c3_writes;
  assign l3_inject = armed_next && !c3_writes && l3_valid_q && l3_single_q;
  assign inject_armed = armed;

  // combine stage 4, write back
  always_ff @(posedge clk) begin
    c4_slot_q   <= c3_slot_q;
    c4_addr_q   <= c3_addr_q;
    c4_code_q   <= c3_inject ? c3_code ^ inject_mask : c3_code;
    c4_inject_q <= c3_inject;
  end

  // load stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l1_valid_q <= 1'b0;
      l2_valid_q <= 1'b0;
      l3_valid_q <= 1'b0;
      l4_valid_q <= 1'b0;
    end else begin
      l1_valid_q <= rd_fire;
      l2_valid_q <= l1_valid_q;
      l3_valid_q <= l2_valid_q;
      l4_valid_q <= l3_valid_q && l3_single_q;
    end
  end

  always_ff @(posedge clk) begin
    l1_slot_q <= rd_slot;
    l1_addr_q <= rd_addr;
    l2_slot_q <= l1_slot_q;
    l2_addr_q <= l1_addr_q;
    l2_code_q <= bank_rdata[l1_slot_q];
  end

  hk_secded_dec #(
      .DATA_W(DATA_W)
  ) u_ld_dec (
      .code(l2_code_q),
      .data(l2_data),
      .single_err(l2_single),
      .double_err(l2_double)
  );

  always_ff @(posedge clk) begin
    l3_slot_q   <= l2_slot_q;
    l3_addr_q   <= l2_addr_q;
    l3_data_q   <= l2_data;
    l3_single_q <= l2_single;
    l3_double_q <= l2_double;
  end

  hk_secded_enc #(
      .DATA_W(DATA_W)
  ) u_ld_enc (
      .data(l3_data_q),
      .code(l3_code)
  );

  // a corrected word is written back so the error does not linger
  always_ff @(posedge clk) begin
    l4_slot_q   <= l3_slot_q;
    l4_addr_q   <= l3_addr_q;
    l4_code_q   <= l3_inject ? l3_code ^ inject_mask : l3_code;
    l4_inject_q <= l3_inject;
  end

  // responses and findings
  assign rsp_valid = rst_n && l3_valid_q;
  assign rsp_llr = l3_data_q;
  assign rsp_err = l3_double_q;

  assign cmb_corr = c3_valid_q && c3_single_q;
  assign cmb_uncorr = c3_valid_q && c3_double_q;
  assign cmb_ecc_slot = c3_slot_q;
  assign ld_corr = l3_valid_q && l3_single_q;
  assign ld_uncorr = l3_valid_q && l3_double_q;
  assign ld_ecc_slot = l3_slot_q;

  // a refill word takes the error only when neither pipeline writes one in its cycle
  assign fill_inject = armed && !(c4_valid_q && c4_inject_q) && !(l4_valid_q && l4_inject_q)
      && rst_n && fill_valid;

  // spill and refill own their slot, so they only take idle ports
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      ram_en[s] = bank_en[s];
      ram_we[s] = bank_we[s];
      ram_addr[s] = bank_addr[s];
      ram_wdata[s] = bank_wdata[s];
      if (!rst_n) begin
        ram_en[s] = 1'b0;
      end else if (sp_valid && sp_slot == SLOT_W'(s)) begin
        ram_en[s]   = 1'b1;
        ram_we[s]   = 1'b0;
        ram_addr[s] = sp_addr;
      end else if (fill_valid && fill_slot == SLOT_W'(s)) begin
        ram_en[s] = 1'b1;
        ram_we[s] = 1'b1;
        ram_addr[s] = fill_addr;
        ram_wdata[s] = fill_inject ? fill_code ^ fill_mask : fill_code;
      end
    end
  end

  // spill read data leave from a register
  always_ff @(posedge clk) begin
    sp_slot_q <= sp_slot;
    sp_code_q <= bank_rdata[sp_slot_q];
  end

  assign sp_code = sp_code_q;

  for (genvar s = 0; s < SLOTS; s++) begin : g_bank
    hk_softbuf_bank #(
        .WORDS(WORDS),
        .WIDTH(CODE_W)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .clear(slot_clear[s]),
        .en(ram_en[s]),
        .we(ram_we[s]),
        .addr(ram_addr[s]),
        .wdata(ram_wdata[s]),
        .rdata(bank_rdata[s])
    );
  end

endmodule
