module hk_ring_ctrl
  import hk_pkg::*;
  import hk_jobq_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // register access, offset within the ring block
    input  logic                  wr_en,
    input  logic [           5:0] offset,
    input  logic [          31:0] wr_data,
    output logic                  wr_refused,
    output logic                  offset_valid,
    output logic [          31:0] rd_data,
    // job state of the ring
    input  logic                  active,
    input  logic                  pending,
    input  logic [    JOBS_W-1:0] jobs,
    input  logic [    JOBS_W-1:0] reserved,
    input  logic                  reserved_settled,
    // descriptor fetch
    output logic                  fetch_ready,
    output logic [AXI_ADDR_W-1:0] desc_base,
    output logic [RING_IDX_W-1:0] head,
    input  logic                  issue,
    // completions
    input  logic                  cpl_ok,
    input  logic                  cpl_err,
    output logic                  cq_blocked,
    output logic [AXI_ADDR_W-1:0] cq_addr,
    output logic                  cq_phase,
    output logic                  aborting,
    output logic                  irq
);

  localparam int DESC_SHIFT = 7;
  localparam int CPL_SHIFT = 4;
  localparam int IRQ_CAUSES = 3;

  // offsets within the ring block
  localparam logic [5:0] OFS_BASE_LO = 6'h00;
  localparam logic [5:0] OFS_BASE_HI = 6'h04;
  localparam logic [5:0] OFS_SIZE = 6'h08;
  localparam logic [5:0] OFS_HEAD = 6'h0C;
  localparam logic [5:0] OFS_TAIL = 6'h10;
  localparam logic [5:0] OFS_CQ_BASE_LO = 6'h14;
  localparam logic [5:0] OFS_CQ_BASE_HI = 6'h18;
  localparam logic [5:0] OFS_CQ_SIZE = 6'h1C;
  localparam logic [5:0] OFS_CQ_HEAD = 6'h20;
  localparam logic [5:0] OFS_CQ_TAIL = 6'h24;
  localparam logic [5:0] OFS_CTRL = 6'h28;
  localparam logic [5:0] OFS_STATUS = 6'h2C;
  localparam logic [5:0] OFS_IRQ_STATUS = 6'h30;
  localparam logic [5:0] OFS_IRQ_ENABLE = 6'h34;

  // interrupt causes
  localparam int IRQ_CPL = 0;
  localparam int IRQ_ERR = 1;
  localparam int IRQ_ABORT_DONE = 2;

  logic [AXI_ADDR_W-1:DESC_SHIFT] base_q;
  logic [RING_IDX_W-1:0] size_q;
  logic [RING_IDX_W-1:0] head_q;
  logic [RING_IDX_W-1:0] tail_q;
  logic [AXI_ADDR_W-1:CPL_SHIFT] cq_base_q;
  logic [RING_IDX_W-1:0] cq_size_q;
  logic [RING_IDX_W-1:0] cq_head_q;
  logic [RING_IDX_W-1:0] cq_tail_q;
  logic phase_q;
  logic enable_q;
  logic [2:0] cap_q;
  logic aborting_q;
  logic abort_done_q;
  logic cpl_err_q;
  logic [IRQ_CAUSES-1:0] irq_status_q;
  logic [IRQ_CAUSES-1:0] irq_enable_q;
  logic [RING_IDX_W-1:0] head_next;
  logic [RING_IDX_W-1:0] cq_tail_next;
  logic [RING_IDX_W-1:0] value;
  logic [2:0] cap_value;
  logic tail_over_q;
  logic cq_head_over_q;
  logic config_locked;
  logic cq_full;
  logic abort_finish;
  logic [IRQ_CAUSES-1:0] irq_set;

  assign value = wr_data[RING_IDX_W-1:0];
  assign cap_value = wr_data[10:8];
  assign config_locked = enable_q || active;

  // The index compares are taken a cycle early, in the APB setup phase, to keep them
  // off the path from pwdata to pslverr. pwdata is stable through the access and a size
  // changes only by an earlier access, so the registered result is current.
  always_ff @(posedge clk) begin
    tail_over_q <= value >= size_q;
    cq_head_over_q <= value >= cq_size_q;
  end

  // refused writes change nothing
  always_comb begin
    case (offset)
      OFS_BASE_LO, OFS_BASE_HI, OFS_SIZE, OFS_CQ_BASE_LO, OFS_CQ_BASE_HI, OFS_CQ_SIZE:
      wr_refused = config_locked;
      OFS_TAIL: wr_refused = tail_over_q;
      OFS_CQ_HEAD: wr_refused = cq_head_over_q;
      OFS_CTRL: wr_refused = cap_value == 3'd0 || cap_value > 3'(CAP_MAX);
      default: wr_refused = 1'b0;
    endcase
  end

  always_comb begin
    offset_valid = offset[1:0] == 2'b00 && offset <= OFS_IRQ_ENABLE;
  end

  assign head_next = head_q + 1'b1 == size_q ? '0 : head_q + 1'b1;
  assign cq_tail_next = cq_tail_q + 1'b1 == cq_size_q ? '0 : cq_tail_q + 1'b1;
  // a queue of no entries never takes a record but does not read as full
  assign cq_full = cq_size_q != '0 && cq_tail_next == cq_head_q;
  assign cq_blocked = cq_size_q == '0 || cq_full;
  assign abort_finish = aborting_q && !pending;

  assign irq_set[IRQ_CPL] = cpl_ok;
  assign irq_set[IRQ_ERR] = cpl_err;
  assign irq_set[IRQ_ABORT_DONE] = abort_finish;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_q <= '0;
      size_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      cq_base_q <= '0;
      cq_size_q <= '0;
      cq_head_q <= '0;
      cq_tail_q <= '0;
      phase_q <= 1'b1;
      enable_q <= 1'b0;
      cap_q <= 3'(CAP_MAX);
      aborting_q <= 1'b0;
      abort_done_q <= 1'b0;
      cpl_err_q <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      // descriptor ring
      if (wr_en && offset == OFS_BASE_LO) begin
        base_q[31:DESC_SHIFT] <= wr_data[31:DESC_SHIFT];
      end
      if (wr_en && offset == OFS_BASE_HI) begin
        base_q[AXI_ADDR_W-1:32] <= wr_data[AXI_ADDR_W-33:0];
      end
      if (wr_en && offset == OFS_SIZE) begin
        size_q <= value;
        head_q <= '0;
        tail_q <= '0;
      end else begin
        if (issue) begin
          head_q <= head_next;
        end
        if (wr_en && offset == OFS_TAIL) begin
          tail_q <= value;
        end
      end

      // completion queue
      if (wr_en && offset == OFS_CQ_BASE_LO) begin
        cq_base_q[31:CPL_SHIFT] <= wr_data[31:CPL_SHIFT];
      end
      if (wr_en && offset == OFS_CQ_BASE_HI) begin
        cq_base_q[AXI_ADDR_W-1:32] <= wr_data[AXI_ADDR_W-33:0];
      end
      if (wr_en && offset == OFS_CQ_SIZE) begin
        cq_size_q <= value;
        cq_head_q <= '0;
        cq_tail_q <= '0;
        phase_q   <= 1'b1;
      end else begin
        if (cpl_ok) begin
          cq_tail_q <= cq_tail_next;
          if (cq_tail_next == '0) begin
            phase_q <= !phase_q;
          end
        end
        if (wr_en && offset == OFS_CQ_HEAD) begin
          cq_head_q <= value;
        end
      end

      // control and abort
      if (wr_en && offset == OFS_CTRL) begin
        enable_q <= wr_data[0] && !wr_data[1];
        cap_q <= cap_value;
      end
      if (wr_en && offset == OFS_CTRL && wr_data[1]) begin
        aborting_q <= 1'b1;
      end else if (abort_finish) begin
        aborting_q <= 1'b0;
      end

      // status, a hardware set wins over a clear in the same cycle
      if (abort_finish) begin
        abort_done_q <= 1'b1;
      end else if (wr_en && offset == OFS_STATUS && wr_data[0]) begin
        abort_done_q <= 1'b0;
      end
      if (cpl_err) begin
        cpl_err_q <= 1'b1;
      end else if (wr_en && offset == OFS_STATUS && wr_data[1]) begin
        cpl_err_q <= 1'b0;
      end
      if (wr_en && offset == OFS_IRQ_STATUS) begin
        irq_status_q <= (irq_status_q & ~wr_data[IRQ_CAUSES-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      if (wr_en && offset == OFS_IRQ_ENABLE) begin
        irq_enable_q <= wr_data[IRQ_CAUSES-1:0];
      end
    end
  end

  // register read
  always_comb begin
    rd_data = '0;
    case (offset)
      OFS_BASE_LO: rd_data[31:DESC_SHIFT] = base_q[31:DESC_SHIFT];
      OFS_BASE_HI: rd_data[AXI_ADDR_W-33:0] = base_q[AXI_ADDR_W-1:32];
      OFS_SIZE: rd_data[RING_IDX_W-1:0] = size_q;
      OFS_HEAD: rd_data[RING_IDX_W-1:0] = head_q;
      OFS_TAIL: rd_data[RING_IDX_W-1:0] = tail_q;
      OFS_CQ_BASE_LO: rd_data[31:CPL_SHIFT] = cq_base_q[31:CPL_SHIFT];
      OFS_CQ_BASE_HI: rd_data[AXI_ADDR_W-33:0] = cq_base_q[AXI_ADDR_W-1:32];
      OFS_CQ_SIZE: rd_data[RING_IDX_W-1:0] = cq_size_q;
      OFS_CQ_HEAD: rd_data[RING_IDX_W-1:0] = cq_head_q;
      OFS_CQ_TAIL: rd_data[RING_IDX_W-1:0] = cq_tail_q;
      OFS_CTRL: begin
        rd_data[0] = enable_q;
        rd_data[10:8] = cap_q;
      end
      OFS_STATUS: begin
        rd_data[0] = abort_done_q;
        rd_data[1] = cpl_err_q;
        rd_data[2] = cq_full;
        rd_data[3] = active;
        rd_data[8+:JOBS_W] = jobs;
      end
      OFS_IRQ_STATUS: rd_data[IRQ_CAUSES-1:0] = irq_status_q;
      OFS_IRQ_ENABLE: rd_data[IRQ_CAUSES-1:0] = irq_enable_q;
      default: ;
    endcase
  end

  // fetch while the ring has work, room for its records and posts below the cap
  assign fetch_ready = enable_q && !aborting_q && size_q >= RING_IDX_W'(2) && head_q != tail_q
      && !cpl_err_q && !cq_blocked && reserved_settled && reserved < JOBS_W'(cap_q);
  assign desc_base = {base_q, DESC_SHIFT'(0)};
  assign cq_addr = {cq_base_q + (AXI_ADDR_W - CPL_SHIFT)'(cq_tail_q), CPL_SHIFT'(0)};
  assign head = head_q;
  assign cq_phase = phase_q;
  assign aborting = aborting_q;
  // the line is low from the first cycle of reset
  assign irq = rst_n && |(irq_status_q & irq_enable_q);

endmodule
