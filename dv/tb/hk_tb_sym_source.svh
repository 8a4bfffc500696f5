class hk_tb_sym_source;

  virtual hk_tb_sym_if vif;
  hk_tb_burst queue[$];
  hk_tb_burst current;

  // chance in percent of an idle cycle before a beat
  int gap_pct = 0;

  // idle cycles before every beat, which a test may lower while the source waits
  int gap_cycles = 0;

  int bursts_sent;
  int beats_sent;

  function new(virtual hk_tb_sym_if vif);
    this.vif = vif;
    drive_idle();
  endfunction

  function void drive_idle();
    vif.tvalid <= 1'b0;
    vif.tuser  <= 1'b0;
    vif.tlast  <= 1'b0;
    vif.tdata  <= '0;
  endfunction

  function void push(hk_tb_burst burst);
    queue.push_back(burst);
  endfunction

  function bit idle();
    return queue.size() == 0 && current == null;
  endfunction

  function void flush();
    queue.delete();
    current = null;
  endfunction

  // bits other than the fields carry noise, because the block must ignore them
  static function logic [SYM_TDATA_W-1:0] header_beat(hk_tb_burst burst);
    return {8'($urandom), 24'(burst.nv), 16'(burst.tag)};
  endfunction

  static function logic [SYM_TDATA_W-1:0] symbol_beat(int i, int q);
    return {20'($urandom), 12'(q), 4'($urandom), 12'(i)};
  endfunction

  task run();
    int my_epoch;
    my_epoch = hk_tb_log::epoch;
    drive_idle();
    forever begin
      if (queue.size() == 0) begin
        @(posedge vif.clk);
        if (hk_tb_log::epoch != my_epoch) break;
        continue;
      end
      current = queue.pop_front();
      send(current, 1'b1);
      current = null;
      if (hk_tb_log::epoch != my_epoch) break;
    end
    drive_idle();
  endtask

  // The caller is at a clock edge, so the first beat can go out in the
  // current timestep. A reset cuts the burst short.
  task send(hk_tb_burst burst, bit at_edge);
    int my_epoch;
    int total;
    my_epoch = hk_tb_log::epoch;
    total = burst.beats();
    burst.started = 1'b1;
    if (!at_edge) @(posedge vif.clk);
    for (int beat = 0; beat < total; beat++) begin
      for (int idle = 0; idle < gap_cycles; idle++) begin
        vif.tvalid <= 1'b0;
        @(posedge vif.clk);
        if (hk_tb_log::epoch != my_epoch || !vif.rst_n) begin
          cut(burst);
          return;
        end
      end
      while (gap_pct > 0 && $urandom_range(
          99
      ) < gap_pct) begin
        vif.tvalid <= 1'b0;
        @(posedge vif.clk);
        if (hk_tb_log::epoch != my_epoch || !vif.rst_n) begin
          cut(burst);
          return;
        end
      end

      vif.tvalid <= 1'b1;
      vif.tlast  <= (beat == total - 1);
      if (beat == 0) begin
        vif.tdata <= header_beat(burst);
        vif.tuser <= burst.header_user;
      end else begin
        vif.tdata <= symbol_beat(burst.sym_i[beat-1], burst.sym_q[beat-1]);
        vif.tuser <= 1'($urandom);
      end

      do begin
        @(posedge vif.clk);
        if (hk_tb_log::epoch != my_epoch || !vif.rst_n) begin
          cut(burst);
          return;
        end
      end while (!vif.tready);

      beats_sent++;
      if (beat == 0) burst.header_cycle = hk_tb_log::cycle;
      else burst.symbols_sent++;
    end
    vif.tvalid <= 1'b0;
    burst.done = 1'b1;
    burst.end_cycle = hk_tb_log::cycle;
    bursts_sent++;
  endtask

  local function void cut(hk_tb_burst burst);
    burst.cut = 1'b1;
    drive_idle();
  endfunction

endclass
