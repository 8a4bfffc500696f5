function bit hk_top_tests::mapped(int addr);
  int offset;
  if (addr % 4 != 0) return 1'b0;
  if (addr < 'h100) begin
    return addr <= 'h030;
  end
  if (addr < 'h300) begin
    offset = addr % RING_REGS_STRIDE;
    return offset <= 'h34;
  end
  if (addr >= 'h400 && addr < 'h500) begin
    offset = addr % STAT_REGS_STRIDE;
    return offset <= 'h18;
  end
  return 1'b0;
endfunction

task hk_top_tests::check_reset_values();
  env.apb.read_check(REG_ID, ID_RESET, '1, "ID");
  env.apb.read_check(REG_CONFIG, env.config_value(), '1, "CONFIG");
  env.apb.read_check(REG_STATUS, 32'h4, '1, "STATUS");
  env.apb.read_check(REG_DROPPED, 32'h0, '1, "DROPPED");
  env.apb.read_check(REG_DMA_TIMEOUT, 32'(DMA_TIMEOUT_DEFAULT), '1, "DMA_TIMEOUT");
  env.apb.read_check(REG_POST_TIMEOUT, 32'(POST_TIMEOUT_DEFAULT), '1, "POST_TIMEOUT");
  env.apb.read_check(REG_ECC_INJECT, 32'h0, '1, "ECC_INJECT");
  env.apb.read_check(REG_ECC_SB_CORR, 32'h0, '1, "ECC_SB_CORR");
  env.apb.read_check(REG_ECC_SB_UNCORR, 32'h0, '1, "ECC_SB_UNCORR");
  env.apb.read_check(REG_ECC_EXT_CORR, 32'h0, '1, "ECC_EXT_CORR");
  env.apb.read_check(REG_ECC_EXT_UNCORR, 32'h0, '1, "ECC_EXT_UNCORR");
  env.apb.read_check(REG_IRQ_PENDING, 32'h0, '1, "IRQ_PENDING");
  for (int r = 0; r < NUM_RINGS; r++) begin
    for (int offset = 0; offset <= 'h34; offset += 4) begin
      env.apb.read_check(env.rings[r].reg_addr(offset), offset == RING_CTRL ? 32'h400 : 32'h0, '1,
                         $sformatf("ring %0d", r));
    end
    for (int offset = 0; offset <= 'h18; offset += 4) begin
      env.apb.read_check(env.rings[r].stat_addr(offset), 32'h0, '1, $sformatf("ring %0d stat", r));
    end
  end
endtask

task hk_top_tests::ring_registers(int ring);
  hk_tb_ring target;
  int refused[4] = '{0, 5, 6, 7};
  int config_regs[6];
  bit [31:0] value;
  int waited;

  target = env.rings[ring];
  config_regs = '{
      RING_BASE_LO,
      RING_BASE_HI,
      RING_SIZE,
      RING_CQ_BASE_LO,
      RING_CQ_BASE_HI,
      RING_CQ_SIZE
  };

  // writable fields and reserved bits
  env.apb.write(target.reg_addr(RING_BASE_LO), 32'hFFFF_FFFF);
  env.apb.read_check(target.reg_addr(RING_BASE_LO), 32'hFFFF_FF80, '1, "RING_BASE_LO");
  env.apb.write(target.reg_addr(RING_BASE_HI), 32'hFFFF_FFFF);
  env.apb.read_check(target.reg_addr(RING_BASE_HI), 32'h0000_FFFF, '1, "RING_BASE_HI");
  env.apb.write(target.reg_addr(RING_CQ_BASE_LO), 32'hFFFF_FFFF);
  env.apb.read_check(target.reg_addr(RING_CQ_BASE_LO), 32'hFFFF_FFF0, '1, "CQ_BASE_LO");
  env.apb.write(target.reg_addr(RING_CQ_BASE_HI), 32'hFFFF_FFFF);
  env.apb.read_check(target.reg_addr(RING_CQ_BASE_HI), 32'h0000_FFFF, '1, "CQ_BASE_HI");
  env.apb.write(target.reg_addr(RING_IRQ_ENABLE), 32'hFFFF_FFFF);
  env.apb.read_check(target.reg_addr(RING_IRQ_ENABLE), 32'h7, '1, "IRQ_ENABLE");

  // ring pointers: a size write clears them, a tail at or past the size is refused
  env.apb.write(target.reg_addr(RING_SIZE), 32'hFFFF_0010);
  env.apb.read_check(target.reg_addr(RING_SIZE), 32'h10, '1, "RING_SIZE");
  env.apb.write(target.reg_addr(RING_TAIL), 32'h5);
  env.apb.read_check(target.reg_addr(RING_TAIL), 32'h5, '1, "RING_TAIL");
  env.apb.write_expect(target.reg_addr(RING_TAIL), 32'h10, 1'b1);
  env.apb.read_check(target.reg_addr(RING_TAIL), 32'h5, '1, "RING_TAIL after a refused write");
  env.apb.write_expect(target.reg_addr(RING_HEAD), 32'h3, 1'b0);
  env.apb.read_check(target.reg_addr(RING_HEAD), 32'h0, '1, "RING_HEAD after a write");
  env.apb.write(target.reg_addr(RING_SIZE), 32'h8);
  env.apb.read_check(target.reg_addr(RING_TAIL), 32'h0, '1, "RING_TAIL after a size write");
  env.apb.read_check(target.reg_addr(RING_HEAD), 32'h0, '1, "RING_HEAD after a size write");

  env.apb.write(target.reg_addr(RING_CQ_SIZE), 32'hABCD_0008);
  env.apb.read_check(target.reg_addr(RING_CQ_SIZE), 32'h8, '1, "CQ_SIZE");
  env.apb.write(target.reg_addr(RING_CQ_HEAD), 32'h3);
  env.apb.read_check(target.reg_addr(RING_CQ_HEAD), 32'h3, '1, "CQ_HEAD");
  env.apb.write_expect(target.reg_addr(RING_CQ_HEAD), 32'h8, 1'b1);
  env.apb.read_check(target.reg_addr(RING_CQ_HEAD), 32'h3, '1, "CQ_HEAD after a refused write");
  env.apb.write_expect(target.reg_addr(RING_CQ_TAIL), 32'h2, 1'b0);
  env.apb.read_check(target.reg_addr(RING_CQ_TAIL), 32'h0, '1, "CQ_TAIL after a write");
  env.apb.write(target.reg_addr(RING_CQ_SIZE), 32'h4);
  env.apb.read_check(target.reg_addr(RING_CQ_HEAD), 32'h0, '1, "CQ_HEAD after a size write");
  env.apb.read_check(target.reg_addr(RING_CQ_TAIL), 32'h0, '1, "CQ_TAIL after a size write");

  // partial strobes are refused
  env.apb.write_expect(target.reg_addr(RING_CQ_SIZE), 32'h6, 1'b1, 4'h1);
  env.apb.read_check(target.reg_addr(RING_CQ_SIZE), 32'h4, '1, "CQ_SIZE after a partial write");

  // posting cap outside 1 to 4
  foreach (refused[i]) begin
    env.apb.write_expect(target.reg_addr(RING_CTRL), 32'(refused[i] << 8), 1'b1);
  end
  env.apb.read_check(target.reg_addr(RING_CTRL), 32'h400, '1, "RING_CTRL after refused caps");
  env.apb.write(target.reg_addr(RING_CTRL), 32'hFFFF_F201 & ~32'h2);
  env.apb.read_check(target.reg_addr(RING_CTRL), 32'h201, '1, "RING_CTRL");

  // configuration is frozen while the ring is enabled
  foreach (config_regs[i]) begin
    bit [31:0] previous;
    env.apb.read(target.reg_addr(config_regs[i]), previous);
    env.apb.write_expect(target.reg_addr(config_regs[i]), 32'h80, 1'b1);
    env.apb.read_check(target.reg_addr(config_regs[i]), previous, '1, $sformatf(
                       "ring %0d register %02h after a write while enabled", ring, config_regs[i]));
  end

  // abort of an idle ring: ENABLE drops, ABORT reads zero, ABORT_DONE and its interrupt follow
  env.apb.write(target.reg_addr(RING_CTRL), 32'h202);
  env.apb.read_check(target.reg_addr(RING_CTRL), 32'h200, '1, "RING_CTRL after ABORT");
  waited = 0;
  do begin
    env.apb.read(target.reg_addr(RING_STATUS), value);
    waited++;
  end while (!value[0] && waited < 400);
  hk_tb_log::check(value == 32'h1, $sformatf(
                   "ring %0d RING_STATUS reads %08h after an idle abort", ring, value));
  env.apb.read_check(target.reg_addr(RING_IRQ_STATUS), 32'h4, '1, "IRQ_STATUS after an abort");
  hk_tb_log::check(env.ctl.irq[ring], $sformatf("ring %0d interrupt low after ABORT_DONE", ring));
  env.apb.read_check(REG_IRQ_PENDING, 32'(1 << ring), '1, "IRQ_PENDING");

  // RO bits ignore writes, W1C bits clear
  env.apb.write(target.reg_addr(RING_STATUS), 32'hFFFF_FFFC);
  env.apb.read_check(target.reg_addr(RING_STATUS), 32'h1, '1, "RING_STATUS after RO writes");
  env.apb.write(target.reg_addr(RING_STATUS), 32'h1);
  env.apb.read_check(target.reg_addr(RING_STATUS), 32'h0, '1, "RING_STATUS after W1C");
  env.apb.read_check(target.reg_addr(RING_IRQ_STATUS), 32'h4, '1, "IRQ_STATUS keeps its cause");
  env.apb.write(target.reg_addr(RING_IRQ_STATUS), 32'h3);
  env.apb.read_check(target.reg_addr(RING_IRQ_STATUS), 32'h4, '1,
                     "IRQ_STATUS after W1C of 0 and 1");
  env.apb.write(target.reg_addr(RING_IRQ_STATUS), 32'h4);
  env.apb.read_check(target.reg_addr(RING_IRQ_STATUS), 32'h0, '1, "IRQ_STATUS after W1C");
  env.wait_cycles(2);
  hk_tb_log::check(!env.ctl.irq[ring], $sformatf("ring %0d interrupt high after W1C", ring));
  env.apb.read_check(REG_IRQ_PENDING, 32'h0, '1, "IRQ_PENDING after W1C");

  // statistics: counters are RO, STAT_CLEAR is WO
  env.apb.write(target.stat_addr(STAT_JOBS_OK), 32'h1234);
  env.apb.read_check(target.stat_addr(STAT_JOBS_OK), 32'h0, '1, "STAT_JOBS_OK after a write");
  env.apb.write(target.stat_addr(STAT_CLEAR), 32'hFFFF_FFFF);
  env.apb.read_check(target.stat_addr(STAT_CLEAR), 32'h0, '1, "STAT_CLEAR");

  // back to the reset state
  env.apb.write(target.reg_addr(RING_CTRL), 32'h400);
  env.apb.write(target.reg_addr(RING_IRQ_ENABLE), 32'h0);
  env.apb.write(target.reg_addr(RING_SIZE), 32'h0);
  env.apb.write(target.reg_addr(RING_CQ_SIZE), 32'h0);
  env.apb.write(target.reg_addr(RING_BASE_LO), 32'h0);
  env.apb.write(target.reg_addr(RING_BASE_HI), 32'h0);
  env.apb.write(target.reg_addr(RING_CQ_BASE_LO), 32'h0);
  env.apb.write(target.reg_addr(RING_CQ_BASE_HI), 32'h0);
endtask

task hk_top_tests::regs();
  int global_ro[4] = '{REG_ID, REG_CONFIG, REG_STATUS, REG_IRQ_PENDING};
  int counters[4] = '{REG_ECC_SB_CORR, REG_ECC_SB_UNCORR, REG_ECC_EXT_CORR, REG_ECC_EXT_UNCORR};
  bit [31:0] value;

  env.power_up();
  check_reset_values();

  // every offset outside the map, and unaligned ones
  for (int addr = 0; addr < 'h1000; addr += 4) begin
    if (!mapped(addr)) begin
      env.apb.read_expect_err(addr, 1'b1, value);
      env.apb.write_expect(addr, $urandom, 1'b1);
    end
  end
  env.apb.read_expect_err('h002, 1'b1, value);
  env.apb.read_expect_err('h101, 1'b1, value);
  env.apb.write_expect('h013, 32'h55, 1'b1);

  // read-only registers ignore writes
  foreach (global_ro[i]) begin
    bit [31:0] previous;
    env.apb.read(global_ro[i], previous);
    env.apb.write_expect(global_ro[i], ~previous, 1'b0);
    env.apb.read_check(global_ro[i], previous, '1, "RO register after a write");
  end

  // DMA_TIMEOUT reads at least 16
  env.apb.write(REG_DMA_TIMEOUT, 32'hABCD_1234);
  env.apb.read_check(REG_DMA_TIMEOUT, 32'h1234, '1, "DMA_TIMEOUT");
  env.apb.write(REG_DMA_TIMEOUT, 32'd5);
  env.apb.read_check(REG_DMA_TIMEOUT, 32'd16, '1, "DMA_TIMEOUT below 16");
  env.apb.write(REG_DMA_TIMEOUT, 32'd0);
  env.apb.read_check(REG_DMA_TIMEOUT, 32'd16, '1, "DMA_TIMEOUT of 0");
  env.apb.write_expect(REG_DMA_TIMEOUT, 32'd900, 1'b1, 4'h3);
  env.apb.read_check(REG_DMA_TIMEOUT, 32'd16, '1, "DMA_TIMEOUT after a partial write");
  env.apb.write(REG_DMA_TIMEOUT, 32'(DMA_TIMEOUT_DEFAULT));

  env.apb.write(REG_POST_TIMEOUT, 32'hFFFF_004D);
  env.apb.read_check(REG_POST_TIMEOUT, 32'h004D, '1, "POST_TIMEOUT");
  env.apb.write(REG_POST_TIMEOUT, 32'h0);
  env.apb.read_check(REG_POST_TIMEOUT, 32'h0, '1, "POST_TIMEOUT of 0");
  env.apb.write(REG_POST_TIMEOUT, 32'(POST_TIMEOUT_DEFAULT));

  // nothing is written to the memories here, so an armed injection stays armed
  env.apb.write(REG_ECC_INJECT, 32'hFFFF_FFFE);
  env.apb.read_check(REG_ECC_INJECT, 32'h106, '1, "ECC_INJECT");
  env.apb.write(REG_ECC_INJECT, 32'h0);
  env.apb.read_check(REG_ECC_INJECT, 32'h0, '1, "ECC_INJECT cleared");

  // DROPPED counts a stray burst and any write clears it
  env.send_stray(env.stray_burst(env.new_tag(), 12));
  env.wait_source();
  env.wait_cycles(20);
  env.apb.read_check(REG_DROPPED, 32'h1, '1, "DROPPED after a stray burst");
  env.apb.write(REG_DROPPED, 32'h0000_0000);
  env.apb.read_check(REG_DROPPED, 32'h0, '1, "DROPPED after a write");
  env.dropped_expected = 0;
  foreach (counters[i]) begin
    env.apb.write(counters[i], 32'hFFFF_FFFF);
    env.apb.read_check(counters[i], 32'h0, '1, "ECC counter after a write");
  end

  for (int r = 0; r < NUM_RINGS; r++) ring_registers(r);

  // nothing above left a trace
  check_reset_values();
  env.finish();
endtask
