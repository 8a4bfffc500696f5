class hk_tb_ring;

  int index;
  hk_tb_apb apb;
  hk_axi_mem mem;
  hk_tb_scoreboard sb;
  virtual hk_tb_ctl_if ctl;

  longint unsigned base;
  longint unsigned cq_base;
  int size;
  int cq_size;
  int cap = CAP_MAX;
  int irq_enable = 3'b111;
  bit configured;

  // software state
  int tail;
  int head_seen;
  int cq_head;
  bit phase;
  hk_tb_job slots[int];

  // leave records unread, so that the queue fills
  bit hold_cq;
  int poll_cycles = 200;
  int records;
  int irq_causes;
  int abort_done_seen;
  int err_seen;

  hk_tb_window desc_window;
  hk_tb_window cq_window;

  function new(int index, hk_tb_apb apb, hk_axi_mem mem, hk_tb_scoreboard sb,
               virtual hk_tb_ctl_if ctl);
    this.index = index;
    this.apb = apb;
    this.mem = mem;
    this.sb = sb;
    this.ctl = ctl;
  endfunction

  function int reg_addr(int offset);
    return int'(RING_REGS_BASE) + RING_REGS_STRIDE * index + offset;
  endfunction

  function int stat_addr(int offset);
    return int'(STAT_REGS_BASE) + STAT_REGS_STRIDE * index + offset;
  endfunction

  function int ctrl_value(bit enable);
    return (cap << 8) | int'(enable);
  endfunction

  function int pending();
    return slots.size();
  endfunction

  function void forget();
    slots.delete();
    configured = 1'b0;
  endfunction

  // ring and queue in memory, registers, then enable
  task setup(longint unsigned ring_base, int ring_size, longint unsigned queue_base, int queue_size,
             int ring_cap = CAP_MAX, int irq_mask = 3'b111);
    base = ring_base;
    size = ring_size;
    cq_base = queue_base;
    cq_size = queue_size;
    cap = ring_cap;
    irq_enable = irq_mask;
    tail = 0;
    head_seen = 0;
    cq_head = 0;
    phase = 1'b1;
    slots.delete();
    for (int i = 0; i < 16 * cq_size; i++) mem.write_byte(cq_base + longint'(i), 8'h00);

    apb.write(reg_addr(RING_BASE_LO), base[31:0]);
    apb.write(reg_addr(RING_BASE_HI), 32'(base[47:32]));
    apb.write(reg_addr(RING_SIZE), size);
    apb.write(reg_addr(RING_CQ_BASE_LO), cq_base[31:0]);
    apb.write(reg_addr(RING_CQ_BASE_HI), 32'(cq_base[47:32]));
    apb.write(reg_addr(RING_CQ_SIZE), cq_size);
    apb.write(reg_addr(RING_IRQ_ENABLE), irq_enable);
    apb.write(reg_addr(RING_CTRL), ctrl_value(1'b1));
    configured = 1'b1;
  endtask

  // Software reuses an entry once the job in it has completed, and keeps one
  // entry free as the ring rules require.
  task post(hk_tb_job job);
    byte_q bytes;
    bit [31:0] head;
    int my_epoch;
    my_epoch = hk_tb_log::epoch;
    forever begin
      if (hk_tb_log::epoch != my_epoch) return;
      if (slots.exists(tail)) begin
        @(posedge ctl.clk);
        continue;
      end
      if ((tail + 1) % size == head_seen) begin
        apb.read(reg_addr(RING_HEAD), head);
        head_seen = int'(head[15:0]);
        if ((tail + 1) % size == head_seen) repeat (16) @(posedge ctl.clk);
        continue;
      end
      break;
    end

    bytes = hk_desc_pack::pack_bytes(job.cfg);
    foreach (bytes[i]) mem.write_byte(base + longint'(DESC_BYTES * tail + i), bytes[i]);
    job.ring = index;
    job.slot = tail;
    job.expected.ring_slot = tail;
    slots[tail] = job;
    tail = (tail + 1) % size;
    job.posted = 1'b1;
    job.post_cycle = hk_tb_log::cycle;
    apb.write(reg_addr(RING_TAIL), tail);
  endtask

  // Interrupt service, or polling when the interrupt is off. Records are
  // taken up to a CQ_TAIL read after the causes were cleared, so a record
  // found later was written after the clear and must have set CPL again.
  task run();
    int my_epoch;
    bit [31:0] tail_before;
    bit [31:0] causes;
    bit [31:0] tail_after;
    my_epoch = hk_tb_log::epoch;
    forever begin
      int waited;
      waited = 0;
      while (!(irq_enable != 0 && ctl.irq[index]) && waited < poll_cycles) begin
        @(posedge ctl.clk);
        waited++;
        if (hk_tb_log::epoch != my_epoch) return;
      end
      if (hk_tb_log::epoch != my_epoch) return;
      if (!configured || hold_cq) begin
        @(posedge ctl.clk);
        continue;
      end

      // a reset ends the service at once, so that no access of the old run starts in reset
      apb.read(reg_addr(RING_CQ_TAIL), tail_before);
      if (hk_tb_log::epoch != my_epoch) return;
      apb.read(reg_addr(RING_IRQ_STATUS), causes);
      if (hk_tb_log::epoch != my_epoch) return;
      hk_tb_log::checks++;
      if (int'(tail_before[15:0]) != cq_head && !causes[0]) begin
        hk_tb_log::error($sformatf(
                         "ring %0d: CQ_TAIL moved from %0d to %0d and IRQ_STATUS.CPL is clear",
                         index,
                         cq_head,
                         tail_before[15:0]
                         ));
      end
      if (causes[1]) err_seen++;
      if (causes[2]) abort_done_seen++;
      if (causes[2:0] != 0) begin
        irq_causes++;
        apb.write(reg_addr(RING_IRQ_STATUS), causes);
        if (hk_tb_log::epoch != my_epoch) return;
      end
      apb.read(reg_addr(RING_CQ_TAIL), tail_after);
      if (hk_tb_log::epoch != my_epoch) return;
      if (int'(tail_after[15:0]) != cq_head) begin
        drain(int'(tail_after[15:0]));
        apb.write(reg_addr(RING_CQ_HEAD), cq_head);
      end
    end
  endtask

  function void drain(int queue_tail);
    int steps;
    steps = 0;
    while (cq_head != queue_tail && steps < cq_size) begin
      byte_q bytes;
      hk_cpl_rec rec;
      longint unsigned addr;
      addr = cq_base + longint'(CPL_BYTES * cq_head);
      for (int b = 0; b < CPL_BYTES; b++) bytes.push_back(mem.read_byte(addr + longint'(b)));
      rec = new();
      rec.parse_bytes(bytes);
      hk_tb_log::checks++;
      if (rec.phase != phase) begin
        hk_tb_log::error(
            $sformatf(
            "ring %0d: record %0d has PHASE %0d, expected %0d", index, cq_head, rec.phase, phase));
      end
      sb.record(this, rec, addr);
      records++;
      cq_head = (cq_head + 1) % cq_size;
      if (cq_head == 0) phase = !phase;
      steps++;
    end
    if (cq_head != queue_tail) begin
      hk_tb_log::error($sformatf("ring %0d: CQ_TAIL %0d is out of range", index, queue_tail));
    end
  endfunction

endclass
