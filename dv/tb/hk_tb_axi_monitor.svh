class hk_tb_write;
  longint unsigned addr;
  int beats;
  int sent;
  hk_tb_window window;
  bit waited;
endclass

class hk_tb_axi_monitor;

  virtual hk_axi_bus_if vif;
  hk_tb_window windows[$];
  hk_tb_ring rings[NUM_RINGS];
  hk_tb_lbl_sink sink;

  // outstanding transactions stay within the live limits unless one may time out
  bit live_limits = 1'b1;
  int llr_w = 6;

  int reads;
  int writes;
  int max_reads;
  int max_writes;
  int desc_reads;

  // cycle of the data beat that wrote each completion record address
  longint unsigned record_cycle[longint unsigned];

  local hk_tb_job desc_owner[int];
  local bit read_open[int];
  local bit write_open[int];
  local hk_tb_write owed[$];
  local int w_idle;
  local bit first_edge;

  // bytes of the largest image that a job fetched since reset may spill, by SPILL_ADDR
  local longint unsigned spill_limit[longint unsigned];

  function new(virtual hk_axi_bus_if vif);
    this.vif = vif;
  endfunction

  function void clear();
    desc_owner.delete();
    read_open.delete();
    write_open.delete();
    owed.delete();
    w_idle = 0;
    spill_limit.delete();
  endfunction

  function hk_tb_window find(longint unsigned addr);
    foreach (windows[i]) if (windows[i].open && windows[i].holds(addr)) return windows[i];
    return null;
  endfunction

  function void add(hk_tb_window window);
    windows.push_back(window);
  endfunction

  function void remove(hk_tb_window window);
    foreach (windows[i]) begin
      if (windows[i] == window) begin
        windows.delete(i);
        return;
      end
    end
  endfunction

  function int open_reads();
    return read_open.size();
  endfunction

  function int open_writes();
    return write_open.size();
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      sample ();
    end
  endtask

  local function void sample ();
    // the logic is still in reset at the first edge after rst_n rises
    if (!vif.rst_n || first_edge) begin
      if (vif.arvalid || vif.awvalid || vif.wvalid || vif.rready || vif.bready) begin
        hk_tb_log::error($sformatf(
                         "AXI %s: arvalid %0d awvalid %0d wvalid %0d rready %0d bready %0d",
                         vif.rst_n ? "in the first cycle after reset" : "in reset",
                         vif.arvalid,
                         vif.awvalid,
                         vif.wvalid,
                         vif.rready,
                         vif.bready
                         ));
      end
      if (!vif.rst_n) clear();
      first_edge = !vif.rst_n;
      return;
    end
    if (!vif.rready || !vif.bready) begin
      hk_tb_log::error($sformatf(
                       "AXI out of reset with rready %0d bready %0d", vif.rready, vif.bready));
    end

    // data owed for an issued address is never held back more than four cycles
    if (owed.size() > 0 && !vif.wvalid) w_idle++;
    else w_idle = 0;
    if (w_idle > 4 && !owed[0].waited) begin
      owed[0].waited = 1'b1;
      hk_tb_log::error($sformatf(
                       "AXI write to %h: wvalid low while %0d beats are owed",
                       owed[0].addr,
                       owed[0].beats - owed[0].sent
                       ));
    end

    if (vif.arvalid && vif.arready) address_read();
    if (vif.awvalid && vif.awready) address_write();
    if (vif.wvalid && vif.wready) data_write();
    if (vif.rvalid && vif.rready) data_read();
    if (vif.bvalid && vif.bready) response_write();
  endfunction

  local function void attributes(string channel, longint unsigned addr, int len, int size,
                                 int burst, int lock, int cache, int prot, int qos);
    longint unsigned bytes;
    bytes = longint'(16 * (len + 1));
    hk_tb_log::checks++;
    if (size != 4 || burst != 1 || lock != 0 || cache != 4'b0011 || prot != 0 || qos != 0 ||
        len > 15 || addr[3:0] != 0 || (addr[11:0] + bytes) > 4096) begin
      hk_tb_log::error($sformatf(
                       "AXI %s %h: len %0d size %0d burst %0d lock %0d cache %b prot %0d qos %0d",
                       channel,
                       addr,
                       len,
                       size,
                       burst,
                       lock,
                       cache,
                       prot,
                       qos
                       ));
    end
  endfunction

  local function void address_read();
    longint unsigned addr;
    int id;
    hk_tb_window window;
    addr = longint'(vif.araddr);
    id   = int'(vif.arid);
    reads++;
    attributes("read", addr, int'(vif.arlen), int'(vif.arsize), int'(vif.arburst), int'(vif.arlock),
               int'(vif.arcache), int'(vif.arprot), int'(vif.arqos));
    if (read_open.exists(id)) hk_tb_log::error($sformatf("AXI read ID %0d reused while open", id));
    read_open[id] = 1'b1;
    if (read_open.size() > max_reads) max_reads = read_open.size();
    if (live_limits && read_open.size() > AXI_RD_LIVE) begin
      hk_tb_log::error($sformatf("%0d reads outstanding", read_open.size()));
    end

    window = find(addr);
    if (window == null || !window.holds_beat(addr + 16 * (longint'(vif.arlen) + 1) - 1)) begin
      hk_tb_log::error(
          $sformatf("AXI read of %h, %0d beats, outside every buffer", addr, int'(vif.arlen) + 1));
      return;
    end
    case (window.kind)
      hk_tb_window::WIN_DESC: descriptor_read(window, addr, id);
      hk_tb_window::WIN_DATA: begin
        if (window.job.is_decode()) begin
          hk_tb_log::error($sformatf(
                           "AXI read of %h in the output buffer of %s", addr, window.job.name()));
        end
      end
      hk_tb_window::WIN_SPILL: spill_range("read", window, addr, int'(vif.arlen) + 1);
      default: hk_tb_log::error($sformatf("AXI read of %h in %s", addr, window.name()));
    endcase
  endfunction

  local function void descriptor_read(hk_tb_window window, longint unsigned addr, int id);
    int slot;
    hk_tb_job job;
    slot = int'((addr - window.base) / DESC_BYTES);
    desc_reads++;
    if ((addr - window.base) % DESC_BYTES != 0 || int'(vif.arlen) != DESC_BEATS - 1) begin
      hk_tb_log::error(
          $sformatf(
          "descriptor read of ring %0d at %h with %0d beats", window.ring, addr, int'(vif.arlen) + 1
          ));
      return;
    end
    if (!rings[window.ring].slots.exists(slot)) begin
      hk_tb_log::error(
          $sformatf("descriptor read of ring %0d entry %0d, which holds no job", window.ring, slot
          ));
      return;
    end
    job = rings[window.ring].slots[slot];
    if (job.fetch_issued) begin
      hk_tb_log::error($sformatf("%s: descriptor read twice", job.name()));
    end
    job.fetch_issued = 1'b1;
    desc_owner[id]   = job;
    if (job.is_decode() && job.expected.status != ST_INVALID) note_spill(job.cfg);
    if (job.expect_labels) sink.expected.push_back(job);
  endfunction

  local function void note_spill(hk_job_cfg cfg);
    hk_tb_window window;
    longint unsigned bytes;
    window = find(longint'(cfg.spill_addr));
    if (window == null || window.kind != hk_tb_window::WIN_SPILL) return;
    if (window.base != longint'(cfg.spill_addr)) return;
    bytes = hk_softbuf_model::image_bytes(cfg.ncb(), llr_w);
    if (!spill_limit.exists(window.base) || spill_limit[window.base] < bytes) begin
      spill_limit[window.base] = bytes;
    end
  endfunction

  // A spill or refill stays within the image of a job of its process. Reset
  // leaves no image, so before such a job every access is outside.
  local function void spill_range(string what, hk_tb_window window, longint unsigned addr,
                                  int beats);
    longint unsigned limit;
    limit = spill_limit.exists(window.base) ? spill_limit[window.base] : 0;
    hk_tb_log::checks++;
    if (addr + longint'(16 * beats) > window.base + limit) begin
      hk_tb_log::error($sformatf(
                       "spill %s of %h, %0d beats, beyond the %0d image bytes at %h",
                       what,
                       addr,
                       beats,
                       limit,
                       window.base
                       ));
    end
  endfunction

  local function void data_read();
    int id;
    id = int'(vif.rid);
    if (!read_open.exists(id)) begin
      hk_tb_log::error($sformatf("AXI read data with ID %0d, which is not open", id));
      return;
    end
    if (desc_owner.exists(id) && vif.rresp != 0) desc_owner[id].fetch_failed = 1'b1;
    if (vif.rlast) begin
      if (desc_owner.exists(id)) begin
        desc_owner[id].fetched = 1'b1;
        desc_owner[id].fetch_cycle = hk_tb_log::cycle;
        desc_owner.delete(id);
      end
      read_open.delete(id);
    end
  endfunction

  local function void address_write();
    longint unsigned addr;
    int id;
    hk_tb_window window;
    hk_tb_write write;
    addr = longint'(vif.awaddr);
    id   = int'(vif.awid);
    writes++;
    attributes("write", addr, int'(vif.awlen), int'(vif.awsize), int'(vif.awburst),
               int'(vif.awlock), int'(vif.awcache), int'(vif.awprot), int'(vif.awqos));
    if (id >= AXI_WR_IDS) hk_tb_log::error($sformatf("AXI write ID %0d out of range", id));
    if (write_open.exists(id))
      hk_tb_log::error($sformatf("AXI write ID %0d reused while open", id));
    write_open[id] = 1'b1;
    if (write_open.size() > max_writes) max_writes = write_open.size();
    if (live_limits && write_open.size() > AXI_WR_LIVE) begin
      hk_tb_log::error($sformatf("%0d writes outstanding", write_open.size()));
    end

    window = find(addr);
    write = new();
    write.addr = addr;
    write.beats = int'(vif.awlen) + 1;
    write.window = window;
    owed.push_back(write);
    if (window == null) begin
      hk_tb_log::error($sformatf(
                       "AXI write to %h, %0d beats, outside every buffer", addr, write.beats));
      return;
    end
    if (window.kind == hk_tb_window::WIN_DESC ||
        (window.kind == hk_tb_window::WIN_DATA && !window.job.is_decode())) begin
      hk_tb_log::error($sformatf("AXI write to %h in %s", addr, window.name()));
    end
    if (window.kind == hk_tb_window::WIN_SPILL) spill_range("write", window, addr, write.beats);
    if (window.writes == 0) window.first_write_cycle = hk_tb_log::cycle;
    window.last_write_cycle = hk_tb_log::cycle;
    window.writes++;
  endfunction

  local function void data_write();
    hk_tb_write write;
    longint unsigned beat_addr;
    if (owed.size() == 0) begin
      hk_tb_log::error("AXI write data before its address");
      return;
    end
    write = owed[0];
    beat_addr = write.addr + longint'(16 * write.sent);
    write.sent++;
    if (vif.wlast != (write.sent == write.beats)) begin
      hk_tb_log::error($sformatf(
                       "AXI write to %h: WLAST %0d on beat %0d of %0d",
                       write.addr,
                       vif.wlast,
                       write.sent,
                       write.beats
                       ));
    end
    if (write.window != null) begin
      for (int b = 0; b < AXI_STRB_W; b++) begin
        if (vif.wstrb[b] && !write.window.holds(beat_addr + longint'(b))) begin
          hk_tb_log::error(
              $sformatf("AXI write strobe of byte %h outside %s", beat_addr + b, write.window.name()
              ));
          break;
        end
      end
      if (write.window.kind == hk_tb_window::WIN_CQ) record_cycle[beat_addr] = hk_tb_log::cycle;
    end
    if (write.sent == write.beats) void'(owed.pop_front());
  endfunction

  local function void response_write();
    int id;
    id = int'(vif.bid);
    if (!write_open.exists(id)) begin
      hk_tb_log::error($sformatf("AXI write response with ID %0d, which is not open", id));
      return;
    end
    write_open.delete(id);
  endfunction

endclass
