class hk_tb_lbl_sink;

  virtual hk_tb_lbl_if vif;

  // chance in percent of tready in a cycle
  int ready_pct = 100;

  // tready stays low from the beat that finds this many labels of the open
  // block taken, until the test clears holding
  int hold_at = -1;
  bit holding;

  // encode jobs in fetch order that will send a block
  hk_tb_job expected[$];
  int current[$];
  int blocks;
  int beats;

  // the last block closed by its own tlast beat, which a closing beat may follow
  hk_tb_job last_complete;

  local bit held;
  local logic [LBL_TDATA_W-1:0] held_data;
  local logic held_last;
  local logic held_user;

  function new(virtual hk_tb_lbl_if vif);
    this.vif = vif;
    vif.tready <= 1'b0;
  endfunction

  function void flush();
    expected.delete();
    current.delete();
    held = 1'b0;
    holding = 1'b0;
    hold_at = -1;
    last_complete = null;
  endfunction

  function bit idle();
    return expected.size() == 0 && current.size() == 0;
  endfunction

  task run();
    int my_epoch;
    my_epoch = hk_tb_log::epoch;
    forever begin
      @(posedge vif.clk);
      if (hk_tb_log::epoch != my_epoch) break;
      if (!vif.rst_n) begin
        current.delete();
        held = 1'b0;
        vif.tready <= 1'b0;
        continue;
      end

      // a presented beat stays until it is taken
      if (held) begin
        if (!vif.tvalid || vif.tdata != held_data || vif.tlast != held_last ||
            vif.tuser != held_user) begin
          hk_tb_log::error($sformatf(
                           "label beat %02h last %0d user %0d changed before it was taken",
                           held_data,
                           held_last,
                           held_user
                           ));
        end
      end
      if (vif.tvalid && vif.tready) take(vif.tdata, vif.tlast, vif.tuser);
      held = vif.tvalid && !vif.tready;
      held_data = vif.tdata;
      held_last = vif.tlast;
      held_user = vif.tuser;

      if (hold_at >= 0 && current.size() == hold_at) begin
        holding = 1'b1;
        hold_at = -1;
      end
      vif.tready <= !holding && ($urandom_range(99) < ready_pct);
    end
    vif.tready <= 1'b0;
  endtask

  local function void take(logic [LBL_TDATA_W-1:0] data, logic last, logic user);
    beats++;
    hk_tb_log::checks++;
    if (data[7:4] != 0) hk_tb_log::error($sformatf("label beat %02h has bits 7:4 set", data));
    if (user) begin
      if (data != 0 || !last) begin
        hk_tb_log::error($sformatf("closing label beat with data %02h and last %0d", data, last));
      end
      if (current.size() == 0) close_complete();
      else close(1'b1);
      return;
    end
    current.push_back(int'(data[3:0]));
    if (last) close(1'b0);
  endfunction

  local function void close(bit killed);
    hk_tb_job job;
    blocks++;
    if (expected.size() == 0) begin
      hk_tb_log::error($sformatf(
                       "a label block of %0d beats arrived with no encode job", current.size()));
      current.delete();
      return;
    end
    job = expected.pop_front();
    job.labels_seen = current;
    job.labels_done = 1'b1;
    job.labels_closed = killed;
    last_complete = killed ? null : job;
    hk_tb_log::checks++;
    if (killed) begin
      bit prefix;
      prefix = current.size() > 0 && current.size() <= job.labels.size();
      foreach (current[n]) if (prefix && current[n] != job.labels[n]) prefix = 1'b0;
      if (!prefix) begin
        hk_tb_log::error($sformatf(
                         "%s: closed block of %0d labels is no prefix of the %0d expected",
                         job.name(),
                         current.size(),
                         job.labels.size()
                         ));
      end
    end else if (current != job.labels) begin
      int first;
      first = -1;
      foreach (current[n]) begin
        if (first < 0 && (n >= job.labels.size() || current[n] != job.labels[n])) first = n;
      end
      hk_tb_log::error($sformatf(
                       "%s: %0d labels, expected %0d, first difference at %0d",
                       job.name(),
                       current.size(),
                       job.labels.size(),
                       first
                       ));
    end
    current.delete();
  endfunction

  // A killed job that presented no beat sends nothing, so a closing beat on
  // an empty block belongs to the job whose tlast beat came just before.
  local function void close_complete();
    if (last_complete == null) begin
      hk_tb_log::error("a closing label beat follows no complete block");
      return;
    end
    last_complete.labels_closed = 1'b1;
    last_complete = null;
  endfunction

endclass
