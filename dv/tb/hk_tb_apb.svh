class hk_tb_apb;

  virtual hk_tb_apb_if vif;
  int wait_limit = 64;
  int accesses;
  bit reset_hit;

  local bit busy;

  function new(virtual hk_tb_apb_if vif);
    this.vif = vif;
    idle();
  endfunction

  function void idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endfunction

  // The setup phase goes out at the next clock edge, or in the current
  // timestep when the caller is at an edge already (first cycle after reset).
  task access (bit write, int addr, bit [31:0] wdata, bit [3:0] strb, output bit [31:0] rdata,
               output bit err, input bit at_edge = 1'b0);
    int waits;
    int my_epoch;
    my_epoch = hk_tb_log::epoch;
    while (busy) @(posedge vif.clk);
    busy = 1'b1;
    reset_hit = 1'b0;
    if (!at_edge) @(posedge vif.clk);

    // A request made before a reset that came while it waited is dropped, because its setup
    // phase would fall in the reset.
    if (hk_tb_log::epoch != my_epoch) begin
      reset_hit = 1'b1;
      rdata = '0;
      err = 1'b1;
      busy = 1'b0;
      return;
    end

    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= APB_ADDR_W'(addr);
    vif.pwdata  <= write ? wdata : $urandom;
    vif.pstrb   <= write ? strb : 4'h0;
    vif.pprot   <= 3'($urandom);
    @(posedge vif.clk);
    vif.penable <= 1'b1;

    waits = 0;
    rdata = '0;
    err   = 1'b1;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        reset_hit = 1'b1;
        break;
      end
      if (vif.pready) begin
        rdata = vif.prdata;
        err   = vif.pslverr;
        break;
      end
      waits++;
      if (waits == wait_limit) begin
        hk_tb_log::error($sformatf("APB access to %03h has waited %0d cycles", addr, waits));
      end
    end
    accesses++;
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    busy = 1'b0;
  endtask

  task write(int addr, bit [31:0] data);
    bit [31:0] unused;
    bit err;
    access (1'b1, addr, data, 4'hF, unused, err);
    if (err && !reset_hit)
      hk_tb_log::error($sformatf("APB write %08h to %03h: PSLVERR", data, addr));
  endtask

  task read(int addr, output bit [31:0] data);
    bit err;
    access (1'b0, addr, '0, 4'h0, data, err);
    if (err && !reset_hit) hk_tb_log::error($sformatf("APB read of %03h: PSLVERR", addr));
  endtask

  // write that must complete with or without PSLVERR as given
  task write_expect(int addr, bit [31:0] data, bit expect_err, bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    bit err;
    access (1'b1, addr, data, strb, unused, err);
    hk_tb_log::check(err == expect_err, $sformatf(
                     "APB write %08h to %03h strobes %h: PSLVERR %0d, expected %0d",
                     data,
                     addr,
                     strb,
                     err,
                     expect_err
                     ));
  endtask

  task read_expect_err(int addr, bit expect_err, output bit [31:0] data);
    bit err;
    access (1'b0, addr, '0, 4'h0, data, err);
    hk_tb_log::check(err == expect_err, $sformatf(
                     "APB read of %03h: PSLVERR %0d, expected %0d", addr, err, expect_err));
  endtask

  // read and compare under a mask
  task read_check(int addr, bit [31:0] expected, bit [31:0] mask = '1, string what = "");
    bit [31:0] data;
    read(addr, data);
    hk_tb_log::check((data & mask) == (expected & mask), $sformatf(
                     "%s register %03h reads %08h, expected %08h under mask %08h",
                     what,
                     addr,
                     data,
                     expected,
                     mask
                     ));
  endtask

endclass
