module hk_dma
  import hk_pkg::*;
  import hk_dma_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // clients
           hk_dma_rd_if.dma                  rd           [DMA_RD_CLIENTS],
           hk_dma_wr_if.dma                  wr           [DMA_WR_CLIENTS],
           hk_kill_if.unit                   kill,
           hk_csr_if.dma                     csr,
    // write address channel
    output logic            [  AXI_ID_W-1:0] m_axi_awid,
    output logic            [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic            [           7:0] m_axi_awlen,
    output logic            [           2:0] m_axi_awsize,
    output logic            [           1:0] m_axi_awburst,
    output logic                             m_axi_awlock,
    output logic            [           3:0] m_axi_awcache,
    output logic            [           2:0] m_axi_awprot,
    output logic            [           3:0] m_axi_awqos,
    output logic                             m_axi_awvalid,
    input  logic                             m_axi_awready,
    // write data channel
    output logic            [AXI_DATA_W-1:0] m_axi_wdata,
    output logic            [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                             m_axi_wlast,
    output logic                             m_axi_wvalid,
    input  logic                             m_axi_wready,
    // write response channel
    input  logic            [  AXI_ID_W-1:0] m_axi_bid,
    input  logic            [           1:0] m_axi_bresp,
    input  logic                             m_axi_bvalid,
    output logic                             m_axi_bready,
    // read address channel
    output logic            [  AXI_ID_W-1:0] m_axi_arid,
    output logic            [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic            [           7:0] m_axi_arlen,
    output logic            [           2:0] m_axi_arsize,
    output logic            [           1:0] m_axi_arburst,
    output logic                             m_axi_arlock,
    output logic            [           3:0] m_axi_arcache,
    output logic            [           2:0] m_axi_arprot,
    output logic            [           3:0] m_axi_arqos,
    output logic                             m_axi_arvalid,
    input  logic                             m_axi_arready,
    // read data channel
    input  logic            [  AXI_ID_W-1:0] m_axi_rid,
    input  logic            [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic            [           1:0] m_axi_rresp,
    input  logic                             m_axi_rlast,
    input  logic                             m_axi_rvalid,
    output logic                             m_axi_rready
);

  localparam logic [TIMER_W-1:0] TIMEOUT_MIN = TIMER_W'(16);
  localparam logic [2:0] AXI_SIZE_16B = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [2:0] AXI_PROT = 3'b000;
  localparam logic [3:0] AXI_QOS = 4'd0;

  logic    [    TIMER_W-1:0] limit_q;
  logic                      rd_quiet;
  logic                      wr_quiet;
  logic                      requested;
  logic                      idle_q;

  logic                      rd_req_valid   [DMA_RD_CLIENTS];
  logic                      rd_req_ready   [DMA_RD_CLIENTS];
  logic    [BEAT_ADDR_W-1:0] rd_req_addr    [DMA_RD_CLIENTS];
  logic    [  DMA_LEN_W-1:0] rd_req_beats   [DMA_RD_CLIENTS];
  logic    [  DMA_OFS_W-1:0] rd_req_ofs     [DMA_RD_CLIENTS];
  handle_t                   rd_req_handle  [DMA_RD_CLIENTS];
  logic    [            3:0] rd_req_tag     [DMA_RD_CLIENTS];
  logic                      rd_data_valid  [DMA_RD_CLIENTS];
  logic    [ AXI_DATA_W-1:0] rd_data;
  logic    [  DMA_OFS_W-1:0] rd_data_ofs;
  handle_t                   rd_data_handle;
  logic    [            3:0] rd_data_tag;
  logic                      rd_data_err;
  logic                      rd_done_valid  [DMA_RD_CLIENTS];
  handle_t                   rd_done_handle [DMA_RD_CLIENTS];
  logic    [            3:0] rd_done_tag    [DMA_RD_CLIENTS];
  logic                      rd_done_err    [DMA_RD_CLIENTS];

  logic                      wr_req_valid   [DMA_WR_CLIENTS];
  logic                      wr_req_ready   [DMA_WR_CLIENTS];
  logic    [BEAT_ADDR_W-1:0] wr_req_addr    [DMA_WR_CLIENTS];
  logic    [  DMA_LEN_W-1:0] wr_req_beats   [DMA_WR_CLIENTS];
  handle_t                   wr_req_handle  [DMA_WR_CLIENTS];
  logic                      wr_req_spill   [DMA_WR_CLIENTS];
  proc_t                     wr_req_proc    [DMA_WR_CLIENTS];
  logic    [            3:0] wr_req_tag     [DMA_WR_CLIENTS];
  logic                      wr_data_valid  [DMA_WR_CLIENTS];
  logic                      wr_data_ready  [DMA_WR_CLIENTS];
  logic    [ AXI_DATA_W-1:0] wr_data        [DMA_WR_CLIENTS];
  logic    [ AXI_STRB_W-1:0] wr_data_strb   [DMA_WR_CLIENTS];
  logic                      wr_done_valid  [DMA_WR_CLIENTS];
  handle_t                   wr_done_handle [DMA_WR_CLIENTS];
  logic                      wr_done_spill  [DMA_WR_CLIENTS];
  proc_t                     wr_done_proc   [DMA_WR_CLIENTS];
  logic    [            3:0] wr_done_tag    [DMA_WR_CLIENTS];
  logic                      wr_done_err    [DMA_WR_CLIENTS];

  // time limit, with the register floor applied
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_q <= TIMER_W'(DMA_TIMEOUT_DEFAULT);
    end else begin
      limit_q <= csr.dma_timeout < TIMEOUT_MIN ? TIMEOUT_MIN : csr.dma_timeout;
    end
  end

  // client ports
  for (genvar c = 0; c < DMA_RD_CLIENTS; c++) begin : g_rd
    assign rd_req_valid[c]   = rd[c].req_valid;
    assign rd_req_addr[c]    = rd[c].req_addr[AXI_ADDR_W-1:BEAT_SHIFT];
    assign rd_req_beats[c]   = rd[c].req_beats;
    assign rd_req_ofs[c]     = rd[c].req_ofs;
    assign rd_req_handle[c]  = rd[c].req_handle;
    assign rd_req_tag[c]     = rd[c].req_tag;
    assign rd[c].req_ready   = rd_req_ready[c];
    assign rd[c].data_valid  = rd_data_valid[c];
    assign rd[c].data        = rd_data;
    assign rd[c].data_ofs    = rd_data_ofs;
    assign rd[c].data_handle = rd_data_handle;
    assign rd[c].data_tag    = rd_data_tag;
    assign rd[c].data_err    = rd_data_err;
    assign rd[c].done_valid  = rd_done_valid[c];
    assign rd[c].done_handle = rd_done_handle[c];
    assign rd[c].done_tag    = rd_done_tag[c];
    assign rd[c].done_err    = rd_done_err[c];
  end

  for (genvar c = 0; c < DMA_WR_CLIENTS; c++) begin : g_wr
    assign wr_req_valid[c]   = wr[c].req_valid;
    assign wr_req_addr[c]    = wr[c].req_addr[AXI_ADDR_W-1:BEAT_SHIFT];
    assign wr_req_beats[c]   = wr[c].req_beats;
    assign wr_req_handle[c]  = wr[c].req_handle;
    assign wr_req_spill[c]   = wr[c].req_spill;
    assign wr_req_proc[c]    = wr[c].req_proc;
    assign wr_req_tag[c]     = wr[c].req_tag;
    assign wr_data_valid[c]  = wr[c].data_valid;
    assign wr_data[c]        = wr[c].data;
    assign wr_data_strb[c]   = wr[c].data_strb;
    assign wr[c].req_ready   = wr_req_ready[c];
    assign wr[c].data_ready  = wr_data_ready[c];
    assign wr[c].done_valid  = wr_done_valid[c];
    assign wr[c].done_handle = wr_done_handle[c];
    assign wr[c].done_spill  = wr_done_spill[c];
    assign wr[c].done_proc   = wr_done_proc[c];
    assign wr[c].done_tag    = wr_done_tag[c];
    assign wr[c].done_err    = wr_done_err[c];
  end

  hk_dma_rd u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .limit(limit_q),
      .kill(kill.kill),
      .ids_exhausted(csr.rd_ids_exhausted),
      .quiet(rd_quiet),
      .job_pending(csr.job_rd_pending),
      .req_valid(rd_req_valid),
      .req_ready(rd_req_ready),
      .req_addr(rd_req_addr),
      .req_beats(rd_req_beats),
      .req_ofs(rd_req_ofs),
      .req_handle(rd_req_handle),
      .req_tag(rd_req_tag),
      .data_valid(rd_data_valid),
      .data(rd_data),
      .data_ofs(rd_data_ofs),
      .data_handle(rd_data_handle),
      .data_tag(rd_data_tag),
      .data_err(rd_data_err),
      .done_valid(rd_done_valid),
      .done_handle(rd_done_handle),
      .done_tag(rd_done_tag),
      .done_err(rd_done_err),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );

  hk_dma_wr u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .limit(limit_q),
      .kill(kill.kill),
      .ids_exhausted(csr.wr_ids_exhausted),
      .quiet(wr_quiet),
      .job_pending(csr.job_wr_pending),
      .req_valid(wr_req_valid),
      .req_ready(wr_req_ready),
      .req_addr(wr_req_addr),
      .req_beats(wr_req_beats),
      .req_handle(wr_req_handle),
      .req_spill(wr_req_spill),
      .req_proc(wr_req_proc),
      .req_tag(wr_req_tag),
      .data_valid(wr_data_valid),
      .data_ready(wr_data_ready),
      .data(wr_data),
      .data_strb(wr_data_strb),
      .done_valid(wr_done_valid),
      .done_handle(wr_done_handle),
      .done_spill(wr_done_spill),
      .done_proc(wr_done_proc),
      .done_tag(wr_done_tag),
      .done_err(wr_done_err),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready)
  );

  // nothing requested, queued, split or awaiting a response
  always_comb begin
    requested = 1'b0;
    for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
      requested = requested || rd_req_valid[c];
    end
    for (int c = 0; c < DMA_WR_CLIENTS; c++) begin
      requested = requested || wr_req_valid[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= rd_quiet && wr_quiet && !requested;
    end
  end

  assign csr.dma_idle  = idle_q;

  // fixed attributes
  assign m_axi_awsize  = AXI_SIZE_16B;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = AXI_PROT;
  assign m_axi_awqos   = AXI_QOS;
  assign m_axi_arsize  = AXI_SIZE_16B;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot  = AXI_PROT;
  assign m_axi_arqos   = AXI_QOS;

endmodule
