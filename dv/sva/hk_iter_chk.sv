module hk_iter_chk #(
    parameter  int NUM_MAP = 8,
    parameter  int L_MAX   = 1024,
    parameter  int EXT_W   = 7,
    parameter  int HD_BUFS = 2,
    parameter  int RADIX   = 2,
    localparam int LANES   = hk_pkg::radix_steps(RADIX),
    localparam int PORTS   = NUM_MAP * LANES,
    localparam int PORT_W  = hk_iter_pkg::bank_w(NUM_MAP) + LANES - 1,
    localparam int DEPTH   = L_MAX / LANES,
    localparam int OFS_W   = $clog2(DEPTH),
    localparam int MEMS    = NUM_MAP * (LANES + LANES / 2),
    localparam int BUF_W   = hk_iter_pkg::buf_w(HD_BUFS)
) (
    input logic clk,
    input logic rst_n,

    // engines
          hk_engine_if                   eng          [NUM_MAP],
    input logic        [    NUM_MAP-1:0] engine_active,
    input logic                          flush,
    input logic                          hi_active,
    input logic        [hk_pkg::K_W-1:0] seg_len,

    // crossbars, by bank port
    input logic                         rd_valid,
    input logic [PORTS-1:0][PORT_W-1:0] rd_bank,
    input logic                         wr_valid,
    input logic [PORTS-1:0][PORT_W-1:0] wr_bank,
    input logic                         conflict_seen,
    input logic                         dec2,

    // hard decision buffers
    input logic [  PORTS-1:0] hd_wr_valid,
    input logic [  BUF_W-1:0] hd_wr_buf,
    input logic [  BUF_W-1:0] cmp_buf,
    input logic               cmp_en,
    input logic [HD_BUFS-1:0] buf_dec,
    input logic [HD_BUFS-1:0] buf_chk,
    input logic [HD_BUFS-1:0] buf_out,

    // extrinsic memories, with the third halves of radix-4 builds
    input logic                              db,
    input logic     [  PORTS-1:0]            port_wr_valid,
    input logic     [NUM_MAP-1:0]            third_wr_valid,
    input logic                              ext_wr_mem_b,
    input logic     [   MEMS-1:0]            ext_wr_valid,
    input logic     [   MEMS-1:0][OFS_W-1:0] ext_wr_ofs,
    input logic     [   MEMS-1:0][EXT_W-1:0] ext_wr_data,
    input logic                              ext_rd_mem_b,
    input logic     [   MEMS-1:0]            ext_rd_valid,
    input logic     [   MEMS-1:0][OFS_W-1:0] ext_rd_ofs,
    input logic     [   MEMS-1:0][EXT_W-1:0] ext_rd_data,
    input logic     [   MEMS-1:0]            ext_single,
    input logic     [   MEMS-1:0]            ext_double,
    input logic                              ext_injected,
    input logic     [   MEMS-1:0]            ext_inject_bank,
    input logic                              ext_inject_write,
    input logic                              ext_inject_arm,
    input ecc_mem_e                          ext_inject_mem,
    input logic                              ext_armed,

    // channel sets
    input logic ld_valid,
    input logic ld_set,
    input logic rd_set,
    input logic chan_read,

    // handshakes
    input logic                                     evt_valid,
    input logic                                     evt_ready,
    input hk_pkg::job_evt_t                         evt,
    input logic                                     start_valid,
    input logic                                     start_ready,
    input hk_pkg::handle_t                          start_handle,
    input logic                                     chk_valid,
    input logic                                     chk_ready,
    input hk_pkg::handle_t                          chk_handle,
    input logic                                     out_valid_hd,
    input logic                                     out_ready,
    input hk_pkg::handle_t                          out_handle,
    input logic                                     ctx_req_valid,
    input logic                                     ctx_req_ready,
    input hk_pkg::handle_t                          ctx_req_handle,
    input logic             [hk_pkg::JOB_SLOTS-1:0] kill,

    // corrected reads of the decoding job, counted until it is let go
    input hk_pkg::handle_t dec_handle,
    input logic            ecc_pending,
    input logic            ecc_clear
);

  import hk_pkg::*;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [NUM_MAP-1:0] en;
  logic [NUM_MAP-1:0] hi_start;
  logic [NUM_MAP-1:0] step_valid;
  logic [NUM_MAP-1:0] out_valid;
  logic [NUM_MAP-1:0] hi_done;
  logic [NUM_MAP-1:0] xchg;

  for (genvar engine = 0; engine < NUM_MAP; engine++) begin : g_engine
    assign en[engine] = eng[engine].en;
    assign hi_start[engine] = eng[engine].hi_start;
    assign step_valid[engine] = eng[engine].step_valid;
    assign out_valid[engine] = eng[engine].out_valid;
    assign hi_done[engine] = eng[engine].hi_done;
    assign xchg[engine] = eng[engine].xchg;
  end

  logic [PORTS-1:0] port_active;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    assign port_active[port] = engine_active[port/LANES];
  end

  function automatic logic duplicate(input logic [PORTS-1:0] active,
                                     input logic [PORTS-1:0][PORT_W-1:0] bank);
    for (int j = 0; j < PORTS; j++) begin
      for (int i = 0; i < j; i++) begin
        if (active[i] && active[j] && bank[i] == bank[j]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // lockstep engines
  for (genvar engine = 0; engine < NUM_MAP; engine++) begin : g_lockstep
    a_en_same :
    assert property (engine_active[engine] |-> en[engine] == en[0]);
    a_start_same :
    assert property (engine_active[engine] |-> hi_start[engine] == hi_start[0]);
    a_step_same :
    assert property (engine_active[engine] |-> step_valid[engine] == step_valid[0]);
    a_out_same :
    assert property (engine_active[engine] && en[0] |-> out_valid[engine] == out_valid[0]);
    a_done_same :
    assert property (engine_active[engine] && en[0] |-> hi_done[engine] == hi_done[0]);
    a_idle_quiet :
    assert property (!engine_active[engine] |-> !en[engine] && !hi_start[engine] && !xchg[engine]);
  end

  // each half-iteration gives exactly L / LANES step groups between hi_start and the next one
  int unsigned steps_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      steps_q <= 0;
    end else if (hi_start[0]) begin
      steps_q <= 0;
    end else if (step_valid[0]) begin
      steps_q <= steps_q + 1;
    end
  end

  a_steps_bound :
  assert property (step_valid[0] |-> LANES * steps_q < 32'(seg_len));
  a_steps_all :
  assert property (hi_done[0] && hi_active |-> LANES * steps_q == 32'(seg_len));
  a_step_in_hi :
  assert property (step_valid[0] |-> hi_active);

  // distinct banks every cycle, or the job has its interleaver error
  a_read_banks :
  assert property (rd_valid && duplicate(port_active, rd_bank) |-> conflict_seen && dec2);
  a_write_banks :
  assert property (wr_valid && duplicate(port_active, wr_bank) |-> conflict_seen && dec2);
  a_natural_banks :
  assert property (rd_valid && !dec2 |-> !duplicate(port_active, rd_bank));

  // hard decision buffers
  a_hd_target :
  assert property (|hd_wr_valid |-> buf_dec[hd_wr_buf] && !buf_chk[hd_wr_buf] && !buf_out[hd_wr_buf]);
  a_hd_previous :
  assert property (|hd_wr_valid && cmp_en |-> (buf_dec[cmp_buf] || buf_out[cmp_buf]) && cmp_buf != hd_wr_buf);
  a_buffer_roles :
  assert property (!(buf_dec & buf_out));

  // X(11) moves with the even half of its bank and only in double-binary jobs
  if (LANES == 2) begin : g_third
    for (genvar bank = 0; bank < NUM_MAP; bank++) begin : g_bank
      a_third_write_even :
      assert property (third_wr_valid[bank] |-> port_wr_valid[LANES*bank] && db);
      a_third_write_all :
      assert property (db && port_wr_valid[LANES*bank] |-> third_wr_valid[bank]);
      a_third_read_db :
      assert property (ext_rd_valid[(LANES+1)*bank] |-> db);
    end
  end

  // extrinsic read path against a shadow of what was written
  logic [EXT_W-1:0]            shadow       [2][MEMS][DEPTH];
  logic                        written      [2][MEMS][DEPTH];
  logic                        corrupt      [2][MEMS][DEPTH];
  logic [ MEMS-1:0]            rd_valid_d1;
  logic [ MEMS-1:0]            rd_valid_d2;
  logic                        rd_mem_d1;
  logic                        rd_mem_d2;
  logic [ MEMS-1:0][OFS_W-1:0] rd_ofs_d1;
  logic [ MEMS-1:0][OFS_W-1:0] rd_ofs_d2;
  logic [ MEMS-1:0]            wr_valid_d1;
  logic                        wr_mem_d1;
  logic [ MEMS-1:0][OFS_W-1:0] wr_ofs_d1;
  logic [ MEMS-1:0][EXT_W-1:0] wr_data_d1;
  logic [ MEMS-1:0]            wr_inject_d1;

  initial begin
    for (int mem = 0; mem < 2; mem++) begin
      for (int bank = 0; bank < MEMS; bank++) begin
        for (int ofs = 0; ofs < DEPTH; ofs++) begin
          written[mem][bank][ofs] = 1'b0;
          corrupt[mem][bank][ofs] = 1'b0;
        end
      end
    end
  end

  // the banks take no access in a reset cycle
  always @(posedge clk) begin
    wr_valid_d1 <= ext_wr_valid & ~{MEMS{flush || !rst_n}};
    wr_mem_d1 <= ext_wr_mem_b;
    wr_ofs_d1 <= ext_wr_ofs;
    wr_data_d1 <= ext_wr_data;
    wr_inject_d1 <= ext_inject_bank;
    for (int bank = 0; bank < MEMS; bank++) begin
      if (rst_n && wr_valid_d1[bank]) begin
        shadow[wr_mem_d1][bank][wr_ofs_d1[bank]]  <= wr_data_d1[bank];
        written[wr_mem_d1][bank][wr_ofs_d1[bank]] <= 1'b1;
        corrupt[wr_mem_d1][bank][wr_ofs_d1[bank]] <= wr_inject_d1[bank];
      end
    end
    rd_valid_d1 <= ext_rd_valid & ~{MEMS{flush || !rst_n}};
    rd_valid_d2 <= rd_valid_d1 & ~{MEMS{flush || !rst_n}};
    rd_mem_d1   <= ext_rd_mem_b;
    rd_mem_d2   <= rd_mem_d1;
    rd_ofs_d1   <= ext_rd_ofs;
    rd_ofs_d2   <= rd_ofs_d1;
  end

  for (genvar bank = 0; bank < MEMS; bank++) begin : g_ext
    a_read_written :
    assert property (ext_rd_valid[bank] |-> written[ext_rd_mem_b][bank][ext_rd_ofs[bank]]);
    a_read_data :
    assert property (rd_valid_d2[bank] && !ext_double[bank]
        |-> ext_rd_data[bank] == shadow[rd_mem_d2][bank][rd_ofs_d2[bank]]);
    a_error_only_corrupt :
    assert property (rd_valid_d2[bank] && (ext_single[bank] || ext_double[bank])
        |-> corrupt[rd_mem_d2][bank][rd_ofs_d2[bank]]);
    a_flags_need_read :
    assert property (!rd_valid_d2[bank] |-> !ext_single[bank] && !ext_double[bank]);
    a_one_port :
    assert property (!(ext_rd_valid[bank] && ext_wr_valid[bank] && ext_rd_mem_b == ext_wr_mem_b));
  end

  a_inject_one :
  assert property ($onehot0(ext_inject_bank));
  a_inject_pulse :
  assert property (ext_injected && !ext_inject_write |=> !ext_injected);

  // each ECC_INJECT write sets or clears the arming for the next cycle, and the arming corrupts
  // the first word written to its memory from then on
  logic ext_want;
  logic want_b_q;

  assign ext_want = ext_inject_arm
      && (ext_inject_mem == ECC_MEM_EXT_A || ext_inject_mem == ECC_MEM_EXT_B);

  always @(posedge clk) begin
    if (ext_inject_write) want_b_q <= ext_inject_mem == ECC_MEM_EXT_B;
  end

  a_arm_request :
  assert property (ext_inject_write |=> ext_armed == $past(ext_want));
  a_arm_hold :
  assert property (ext_armed && !ext_injected && !ext_inject_write |=> ext_armed);
  a_arm_clear :
  assert property (!ext_inject_write && (ext_injected || !ext_armed) |=> !ext_armed);
  a_arm_needed :
  assert property (ext_injected |-> ext_armed && wr_mem_d1 == want_b_q);
  a_arm_first_word :
  assert property (ext_armed && |wr_valid_d1 && wr_mem_d1 == want_b_q |-> ext_injected);

  // channel sets are loaded or decoded, never both
  a_chan_sets :
  assert property (ld_valid && chan_read |-> ld_set != rd_set);

  // handshakes
  a_evt_ready :
  assert property (evt_valid |-> evt_ready);
  a_take_in_handshake :
  assert property (start_valid && start_ready
      |-> evt_valid && evt.kind == EVT_TAKE && evt.handle == start_handle);
  a_take_only_in_handshake :
  assert property (evt_valid && evt.kind == EVT_TAKE |-> start_valid && start_ready);
  a_chk_hold :
  assert property (chk_valid && !chk_ready |=> chk_valid || kill[$past(chk_handle)]);
  a_out_hold :
  assert property (out_valid_hd && !out_ready |=> out_valid_hd || kill[$past(out_handle)]);
  a_out_live :
  assert property (out_valid_hd |-> !kill[out_handle]);
  // job ownership: the unit holds a job from its take to its pass or release
  localparam int RELEASE_LIMIT = 200;

  logic        [JOB_SLOTS-1:0] held_q;
  int unsigned                 kill_age_q[JOB_SLOTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (evt_valid && evt_ready) begin
      case (evt.kind)
        EVT_TAKE: held_q[evt.handle] <= 1'b1;
        EVT_PASS, EVT_RELEASED: held_q[evt.handle] <= 1'b0;
        default: ;
      endcase
    end
    for (int handle = 0; handle < JOB_SLOTS; handle++) begin
      kill_age_q[handle] <= (rst_n && kill[handle] && held_q[handle]) ? kill_age_q[handle] + 1 : 0;
    end
  end

  a_take_free :
  assert property (evt_valid && evt.kind == EVT_TAKE |-> !held_q[evt.handle]);
  a_event_held :
  assert property (evt_valid && evt.kind != EVT_TAKE |-> held_q[evt.handle]);
  a_killed_quiet :
  assert property (evt_valid && kill[evt.handle] |-> evt.kind inside {EVT_RELEASED, EVT_ECC_CORR});
  a_release_killed :
  assert property (evt_valid && evt.kind == EVT_RELEASED |-> kill[evt.handle]);

  for (genvar handle = 0; handle < JOB_SLOTS; handle++) begin : g_release
    a_release_time :
    assert property (kill_age_q[handle] <= RELEASE_LIMIT);
  end

  // corrected reads of each job not yet reported, all of them reported before the job is let go
  int unsigned corr_owed_q[JOB_SLOTS];
  int unsigned corr_found;

  assign corr_found = $countones(ext_single);

  always @(posedge clk) begin
    for (int handle = 0; handle < JOB_SLOTS; handle++) begin
      int unsigned owed;
      owed = corr_owed_q[handle];
      if (dec_handle == handle_t'(handle)) owed += corr_found;
      if (evt_valid && evt.kind == EVT_ECC_CORR && evt.handle == handle_t'(handle)) owed -= 1;
      corr_owed_q[handle] <= rst_n ? owed : 0;
    end
  end

  a_corr_clear_empty :
  assert property (ecc_clear |-> !ecc_pending);
  a_corr_event_owed :
  assert property (evt_valid && evt.kind == EVT_ECC_CORR |-> corr_owed_q[evt.handle] != 0);
  a_corr_before_let_go :
  assert property (evt_valid && evt.kind inside {EVT_PASS, EVT_RELEASED}
      |-> corr_owed_q[evt.handle] == 0 && !(corr_found != 0 && dec_handle == evt.handle));

  a_ctx_hold :
  assert property (ctx_req_valid && !ctx_req_ready |=> ctx_req_valid && ctx_req_handle == $past(
      ctx_req_handle
  ));

endmodule

bind hk_iter hk_iter_chk #(
    .NUM_MAP(NUM_MAP),
    .L_MAX  (L_MAX),
    .EXT_W  (EXT_W),
    .HD_BUFS(HD_BUFS),
    .RADIX  (RADIX)
) u_hk_iter_chk (
    .clk(clk),
    .rst_n(rst_n),
    .eng(eng),
    .engine_active(engine_active),
    .flush(flush),
    .hi_active(hi_active),
    .seg_len(cfg_seg_len),
    .rd_valid(u_read.r1_valid),
    .rd_bank(u_read.r1_port),
    .wr_valid(u_write.w1_valid),
    .wr_bank(u_write.w1_port),
    .conflict_seen(u_sched.conflict_q),
    .dec2(cfg_dec),
    .hd_wr_valid(bank_wr_valid),
    .hd_wr_buf(hd_buf),
    .cmp_buf(cmp_buf),
    .cmp_en(cmp_en),
    .buf_dec(u_stop.dec_q),
    .buf_chk(u_stop.chk_q),
    .buf_out(u_stop.out_q),
    .db(cfg_db),
    .port_wr_valid(bank_wr_valid),
    .third_wr_valid(third_wr_valid),
    .ext_wr_mem_b(!cfg_dec),
    .ext_wr_valid(u_ext.mem_wr_valid),
    .ext_wr_ofs(u_ext.mem_wr_ofs),
    .ext_wr_data(u_ext.mem_wr_data),
    .ext_rd_mem_b(rd_dec2),
    .ext_rd_valid(u_ext.mem_rd_valid),
    .ext_rd_ofs(u_ext.mem_rd_ofs),
    .ext_rd_data(u_ext.mem_rd_data),
    .ext_single(ext_single),
    .ext_double(ext_double),
    .ext_injected(u_ext.injected_q),
    .ext_inject_bank(u_ext.inject_bank),
    .ext_inject_write(csr.ecc_inject_write),
    .ext_inject_arm(csr.ecc_inject_arm),
    .ext_inject_mem(csr.ecc_inject_mem),
    .ext_armed(csr.ext_ecc_armed),
    .ld_valid(u_chan.ld_valid_q),
    .ld_set(u_chan.ld_set_q),
    .rd_set(dec_set),
    .chan_read(|bank_rd_valid),
    .evt_valid(evt.valid),
    .evt_ready(evt.ready),
    .evt(evt.evt),
    .start_valid(load.start_valid),
    .start_ready(load.start_ready),
    .start_handle(load.start_handle),
    .chk_valid(hd.chk_valid),
    .chk_ready(hd.chk_ready),
    .chk_handle(hd.chk_handle),
    .out_valid_hd(hd.out_valid),
    .out_ready(hd.out_ready),
    .out_handle(hd.out_handle),
    .ctx_req_valid(ctx.req_valid),
    .ctx_req_ready(ctx.req_ready),
    .ctx_req_handle(ctx.req_handle),
    .kill(kill.kill),
    .dec_handle(job_handle),
    .ecc_pending(ecc_pending),
    .ecc_clear(ecc_clear)
);
