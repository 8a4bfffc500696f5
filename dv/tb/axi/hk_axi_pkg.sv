package hk_axi_pkg;

  import hk_pkg::*;

  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef logic [AXI_DATA_W-1:0] beat_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;

  typedef enum int {
    REGION_OKAY,
    REGION_SLVERR,
    REGION_DECERR,
    REGION_SILENT,
    REGION_LATE,
    REGION_SLOW_B,
    REGION_READ_SLVERR
  } region_kind_e;

  // xorshift64*, so that a run depends on its seed only
  class hk_axi_rng;
    local longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) begin
        state = 64'd1;
      end
    endfunction

    function int unsigned next();
      longint unsigned product;
      state   = state ^ (state >> 12);
      state   = state ^ (state << 25);
      state   = state ^ (state >> 27);
      product = state * 64'h2545_F491_4F6C_DD1D;
      return product[63:32];
    endfunction

    function int range(int low, int high);
      if (high <= low) begin
        return low;
      end
      return low + int'(next() % (high - low + 1));
    endfunction

    function bit chance(int percent);
      return int'(next() % 100) < percent;
    endfunction
  endclass

  // sparse byte memory; bytes never written read as a pattern of their address
  class hk_axi_mem;
    local byte unsigned bytes[longint unsigned];

    static function byte unsigned background(longint unsigned addr);
      longint unsigned mixed;
      mixed = (addr ^ (addr >> 13)) * 64'h0000_0100_0000_01B3;
      return mixed[23:16] ^ mixed[7:0];
    endfunction

    function byte unsigned read_byte(longint unsigned addr);
      if (bytes.exists(addr)) begin
        return bytes[addr];
      end
      return background(addr);
    endfunction

    function void write_byte(longint unsigned addr, byte unsigned value);
      bytes[addr] = value;
    endfunction

    function beat_t read_beat(longint unsigned addr);
      beat_t value;
      for (int i = 0; i < BEAT_BYTES; i++) begin
        value[8*i+:8] = read_byte(addr + longint'(i));
      end
      return value;
    endfunction

    function void write_beat(longint unsigned addr, beat_t value, strb_t strb);
      for (int i = 0; i < BEAT_BYTES; i++) begin
        if (strb[i]) begin
          write_byte(addr + longint'(i), value[8*i+:8]);
        end
      end
    endfunction
  endclass

  class hk_axi_region;
    longint unsigned base;
    longint unsigned size;
    region_kind_e kind;
    int delay_min;
    int delay_max;
    // write responses of the region wait while this is set
    bit hold_b;

    function new(longint unsigned base, longint unsigned size, region_kind_e kind,
                 int delay_min = 0, int delay_max = 0);
      this.base = base;
      this.size = size;
      this.kind = kind;
      this.delay_min = delay_min;
      this.delay_max = delay_max;
    endfunction

    function bit holds(longint unsigned addr);
      return addr >= base && addr < base + size;
    endfunction
  endclass

  class hk_axi_slave_cfg;
    longint unsigned seed = 1;
    // cycles from the address (read) or the last data beat (write) to the first response
    int latency_min = 1;
    int latency_max = 40;
    // chance in percent, per cycle, of a ready or of presenting a response
    int ar_ready_pct = 70;
    int aw_ready_pct = 70;
    int w_ready_pct = 80;
    int r_valid_pct = 80;
    int b_valid_pct = 80;
    // read data of different IDs interleave, switching with this chance per beat
    bit interleave = 1'b1;
    int switch_pct = 20;
  endclass

  class hk_axi_txn;
    int id;
    longint unsigned addr;
    int beats;
    int sent;
    longint unsigned accept_cycle;
    longint unsigned ready_cycle;
    region_kind_e kind;
    bit data_done;
    int order;
    bit write;
    int b_delay;
    hk_axi_region region;
  endclass

  class hk_axi_slave;
    virtual hk_axi_bus_if.slave vif;
    hk_axi_slave_cfg cfg;
    hk_axi_mem mem;
    hk_axi_region regions[$];

    longint unsigned cycle;

    // counters
    int reads;
    int writes;
    int read_beats;
    int write_beats;
    int slverr;
    int decerr;
    int silent;
    int late;
    int slow_b;
    int read_slverr;
    int interleaved;
    int reordered;
    int max_reads_open;
    int max_writes_open;
    int protocol_errors;

    local hk_axi_rng rng;
    local hk_axi_txn reads_open[$];
    local hk_axi_txn writes_open[$];
    local hk_axi_txn read_current;
    local hk_axi_txn write_current;
    local int last_read_id;
    local bit last_read_open;
    local int order_in;
    local int read_order_out;
    local int write_order_out;

    function new(virtual hk_axi_bus_if.slave vif, hk_axi_slave_cfg cfg, hk_axi_mem mem);
      this.vif = vif;
      this.cfg = cfg;
      this.mem = mem;
      rng = new(cfg.seed);
      clear();
    endfunction

    function void add_region(hk_axi_region region);
      regions.push_back(region);
    endfunction

    function hk_axi_region find_region(longint unsigned addr);
      foreach (regions[i]) begin
        if (regions[i].holds(addr)) begin
          return regions[i];
        end
      end
      return null;
    endfunction

    function region_kind_e kind_of(longint unsigned addr);
      hk_axi_region region;
      region = find_region(addr);
      return region == null ? REGION_OKAY : region.kind;
    endfunction

    function int open_reads();
      return reads_open.size();
    endfunction

    function int open_writes();
      return writes_open.size();
    endfunction

    function void report(string name);
      $display("%s: %0d reads (%0d beats), %0d writes (%0d beats), %0d SLVERR, %0d DECERR,", name,
               reads, read_beats, writes, write_beats, slverr, decerr);
      $display("%s: %0d silent, %0d late, %0d interleaved beats, %0d reordered, open max %0d/%0d",
               name, silent, late, interleaved, reordered, max_reads_open, max_writes_open);
    endfunction

    function void dump();
      foreach (reads_open[i]) begin
        $display(
            "  slave read id %0d addr %h sent %0d of %0d ready %0d done %0d kind %0d order %0d",
            reads_open[i].id, reads_open[i].addr, reads_open[i].sent, reads_open[i].beats,
            reads_open[i].ready_cycle, reads_open[i].data_done, reads_open[i].kind,
            reads_open[i].order);
      end
      $display("  slave cycle %0d current %0d", cycle, read_current == null ? -1 : read_current.id);
    endfunction

    local function void clear();
      reads_open.delete();
      writes_open.delete();
      read_current   = null;
      write_current  = null;
      last_read_open = 1'b0;
      last_read_id   = -1;
    endfunction

    local function hk_axi_txn start(int id, longint unsigned addr, int beats, bit write);
      hk_axi_txn txn;
      hk_axi_region region;
      txn = new();
      txn.write = write;
      txn.id = id;
      txn.addr = addr;
      txn.beats = beats;
      txn.sent = 0;
      txn.accept_cycle = cycle;
      txn.data_done = 1'b0;
      txn.order = order_in++;
      region = find_region(addr);
      txn.region = region;
      txn.kind = region == null ? REGION_OKAY : region.kind;
      if (txn.kind == REGION_LATE) begin
        txn.ready_cycle = cycle + longint'(rng.range(region.delay_min, region.delay_max));
      end else if (txn.kind == REGION_SLOW_B && write) begin
        txn.b_delay = rng.range(region.delay_min, region.delay_max);
      end else begin
        txn.ready_cycle = cycle + longint'(rng.range(cfg.latency_min, cfg.latency_max));
      end
      case (txn.kind)
        REGION_SLVERR: slverr++;
        REGION_DECERR: decerr++;
        REGION_SILENT: silent++;
        REGION_LATE: late++;
        REGION_SLOW_B: if (write) slow_b++;
        REGION_READ_SLVERR: if (!write) read_slverr++;
        default: ;
      endcase
      return txn;
    endfunction

    local function logic [1:0] resp_of(hk_axi_txn txn);
      case (txn.kind)
        REGION_SLVERR: return RESP_SLVERR;
        REGION_DECERR: return RESP_DECERR;
        REGION_READ_SLVERR: return txn.write ? RESP_OKAY : RESP_SLVERR;
        default: return RESP_OKAY;
      endcase
    endfunction

    // a transaction may answer once it is ready and no older one of its ID is open
    local function bit may_answer(hk_axi_txn txn, ref hk_axi_txn open[$]);
      if (txn.kind == REGION_SILENT || txn.ready_cycle > cycle || !txn.data_done) begin
        return 1'b0;
      end
      if (txn.write && txn.region != null && txn.region.hold_b) begin
        return 1'b0;
      end
      foreach (open[i]) begin
        if (open[i] == txn) begin
          return 1'b1;
        end
        if (open[i].id == txn.id) begin
          return 1'b0;
        end
      end
      return 1'b0;
    endfunction

    local function hk_axi_txn pick(ref hk_axi_txn open[$]);
      hk_axi_txn ready[$];
      foreach (open[i]) begin
        if (may_answer(open[i], open)) begin
          ready.push_back(open[i]);
        end
      end
      if (ready.size() == 0) begin
        return null;
      end
      // half the time the oldest goes first, so that no transaction starves
      if (rng.chance(50)) begin
        return ready[0];
      end
      return ready[rng.range(0, ready.size()-1)];
    endfunction

    local function void remove(ref hk_axi_txn open[$], input hk_axi_txn txn);
      foreach (open[i]) begin
        if (open[i] == txn) begin
          open.delete(i);
          return;
        end
      end
    endfunction

    local function void sample ();
      // address channels
      if (vif.arvalid && vif.arready) begin
        hk_axi_txn txn;
        txn = start(int'(vif.arid), longint'(vif.araddr), int'(vif.arlen) + 1, 1'b0);
        txn.data_done = 1'b1;
        reads_open.push_back(txn);
        reads++;
        if (reads_open.size() > max_reads_open) begin
          max_reads_open = reads_open.size();
        end
      end
      if (vif.awvalid && vif.awready) begin
        hk_axi_txn txn;
        txn = start(int'(vif.awid), longint'(vif.awaddr), int'(vif.awlen) + 1, 1'b1);
        writes_open.push_back(txn);
        writes++;
        if (writes_open.size() > max_writes_open) begin
          max_writes_open = writes_open.size();
        end
      end

      // write data goes to the oldest write still owed data
      if (vif.wvalid && vif.wready) begin
        hk_axi_txn txn;
        txn = null;
        foreach (writes_open[i]) begin
          if (txn == null && !writes_open[i].data_done) begin
            txn = writes_open[i];
          end
        end
        write_beats++;
        if (txn == null) begin
          protocol_errors++;
          $display("ERROR axi slave: write data without an address");
        end else begin
          longint unsigned addr;
          addr = txn.addr + longint'(BEAT_BYTES * txn.sent);
          if (resp_of(txn) == RESP_OKAY && txn.kind != REGION_SILENT) begin
            mem.write_beat(addr, vif.wdata, vif.wstrb);
          end
          txn.sent++;
          if (vif.wlast != (txn.sent == txn.beats)) begin
            protocol_errors++;
            $display("ERROR axi slave: WLAST on beat %0d of %0d", txn.sent, txn.beats);
          end
          if (txn.sent == txn.beats) begin
            txn.data_done = 1'b1;
            if (txn.kind == REGION_LATE) begin
              txn.ready_cycle = cycle + (txn.ready_cycle - txn.accept_cycle);
            end else if (txn.kind == REGION_SLOW_B) begin
              txn.ready_cycle = cycle + longint'(txn.b_delay);
            end else begin
              txn.ready_cycle = cycle + longint'(rng.range(cfg.latency_min, cfg.latency_max));
            end
          end
        end
      end

      // responses taken
      if (vif.rvalid && vif.rready && read_current != null) begin
        read_beats++;
        read_current.sent++;
        if (read_current.sent == read_current.beats) begin
          if (read_current.order != read_order_out) begin
            reordered++;
          end
          read_order_out = read_current.order + 1;
          remove(reads_open, read_current);
          read_current = null;
        end
      end
      if (vif.bvalid && vif.bready && write_current != null) begin
        if (write_current.order != write_order_out) begin
          reordered++;
        end
        write_order_out = write_current.order + 1;
        remove(writes_open, write_current);
        write_current = null;
      end
    endfunction

    local function void drive();
      vif.arready <= rng.chance(cfg.ar_ready_pct);
      vif.awready <= rng.chance(cfg.aw_ready_pct);
      vif.wready  <= rng.chance(cfg.w_ready_pct);

      // read data: a presented beat stays until taken
      if (!(vif.rvalid && !vif.rready)) begin
        hk_axi_txn txn;
        bit keep;
        keep = read_current != null && read_current.sent > 0 &&
            (!cfg.interleave || !rng.chance(cfg.switch_pct));
        txn = keep ? read_current : pick(reads_open);
        if (txn != null && rng.chance(cfg.r_valid_pct)) begin
          longint unsigned addr;
          beat_t data;
          addr = txn.addr + longint'(BEAT_BYTES * txn.sent);
          data = {AXI_DATA_W / 32{32'hDEAD_BEEF}};
          if (resp_of(txn) == RESP_OKAY) begin
            data = mem.read_beat(addr);
          end
          if (last_read_open && last_read_id != txn.id) begin
            interleaved++;
          end
          read_current = txn;
          vif.rvalid <= 1'b1;
          vif.rid <= AXI_ID_W'(txn.id);
          vif.rresp <= resp_of(txn);
          vif.rlast <= txn.sent == txn.beats - 1;
          vif.rdata <= data;
          last_read_id   = txn.id;
          last_read_open = txn.sent != txn.beats - 1;
        end else begin
          vif.rvalid <= 1'b0;
        end
      end

      if (!(vif.bvalid && !vif.bready)) begin
        hk_axi_txn txn;
        txn = pick(writes_open);
        if (txn != null && rng.chance(cfg.b_valid_pct)) begin
          write_current = txn;
          vif.bvalid <= 1'b1;
          vif.bid <= AXI_ID_W'(txn.id);
          vif.bresp <= resp_of(txn);
        end else begin
          write_current = null;
          vif.bvalid <= 1'b0;
        end
      end
    endfunction

    local function void drive_idle();
      vif.arready <= 1'b0;
      vif.awready <= 1'b0;
      vif.wready  <= 1'b0;
      vif.rvalid  <= 1'b0;
      vif.bvalid  <= 1'b0;
      vif.rid     <= '0;
      vif.rdata   <= '0;
      vif.rresp   <= '0;
      vif.rlast   <= 1'b0;
      vif.bid     <= '0;
      vif.bresp   <= '0;
    endfunction

    // outstanding transactions are forgotten in reset, as the block's are
    task run();
      drive_idle();
      forever begin
        @(posedge vif.clk);
        cycle++;
        if (!vif.rst_n) begin
          clear();
          drive_idle();
        end else begin
          sample ();
          drive();
        end
      end
    endtask
  endclass

endpackage
