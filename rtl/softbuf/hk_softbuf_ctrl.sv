module hk_softbuf_ctrl
  import hk_pkg::*;
  import hk_softbuf_pkg::*;
#(
    localparam int SLOTS  = hk_pkg::SB_SLOTS,
    localparam int SLOT_W = hk_pkg::SB_SLOT_W
) (
    input logic clk,
    input logic rst_n,

    // slot requests of bound bursts
    input  logic                 bind_req_valid,
    output logic                 bind_req_ready,
    input  handle_t              bind_req_handle,
    input  proc_t                bind_req_proc,
    input  logic                 bind_req_new_data,
    output logic                 bind_ack_valid,
    output handle_t              bind_ack_handle,
    output logic                 bind_ack_dropped,
    output logic    [SLOT_W-1:0] bind_ack_slot,
    output logic                 bind_ack_err,
    output status_e              bind_ack_status,

    // spill address and image size of a bound job
    output logic                        ctx_req_valid,
    input  logic                        ctx_req_ready,
    output handle_t                     ctx_req_handle,
    input  logic                        ctx_rsp_valid,
    input  logic    [ SPILL_ADDR_W-1:0] ctx_spill_addr,
    input  logic    [IMAGE_WORDS_W-1:0] ctx_words,

    // posted jobs
    input  logic    post_valid,
    output logic    post_ready,
    input  handle_t post_handle,
    input  proc_t   post_proc,
    input  logic    post_new_data,

    // process images released by a crc pass
    input logic  release_valid,
    input proc_t release_proc,

    // end of a load pass
    input logic                 end_valid,
    input handle_t              end_handle,
    input logic    [SLOT_W-1:0] end_slot,

    input logic [JOB_SLOTS-1:0] kill,

    // spill engine
    output logic                      spill_start,
    output logic  [       SLOT_W-1:0] spill_slot,
    output proc_t                     spill_proc,
    output logic  [ SPILL_ADDR_W-1:0] spill_addr,
    output logic  [IMAGE_WORDS_W-1:0] spill_words,
    input  logic                      spill_busy,
    input  logic                      spill_drained,
    input  logic  [       SLOT_W-1:0] spill_drained_slot,
    input  logic                      spill_done,
    input  proc_t                     spill_done_proc,
    input  logic                      spill_done_err,

    // refill engine
    output logic                        fill_start,
    output logic    [       SLOT_W-1:0] fill_slot,
    output handle_t                     fill_handle,
    output logic    [ SPILL_ADDR_W-1:0] fill_addr,
    output logic    [IMAGE_WORDS_W-1:0] fill_words,
    input  logic                        fill_busy,
    input  logic                        fill_done,
    input  logic                        fill_done_err,

    // datapath
    output logic    [ SLOTS-1:0] slot_clear,
    input  logic    [SLOT_W-1:0] cmb_slot,
    input  handle_t              cmb_handle,
    output logic                 cmb_discard,
    output logic                 hold,
    input  logic    [ SLOTS-1:0] slot_busy,
    input  logic                 cmb_corr,
    input  logic                 cmb_uncorr,
    input  logic    [SLOT_W-1:0] cmb_ecc_slot,
    input  logic                 ld_corr,
    input  logic                 ld_uncorr,
    input  logic    [SLOT_W-1:0] ld_ecc_slot,

    // job events and ecc counts
    output logic     evt_valid,
    output job_evt_t evt,
    output logic     ecc_corr_pulse,
    output logic     ecc_uncorr_pulse
);

  localparam int READS = 5;
  localparam int AHEAD = 2;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SPILL_ADDR_W-1:0] spill_addr_t;
  typedef logic [IMAGE_WORDS_W-1:0] words_t;

  // slot records
  slot_state_e [    SLOTS-1:0]                   slot_state_q;
  proc_t       [    SLOTS-1:0]                   slot_proc_q;
  handle_t     [    SLOTS-1:0]                   slot_handle_q;
  logic        [    SLOTS-1:0]                   slot_image_q;
  logic        [    SLOTS-1:0]                   slot_killed_q;
  logic        [    SLOTS-1:0]                   slot_err_q;
  logic        [    SLOTS-1:0][CORR_COUNT_W-1:0] slot_corr_q;
  spill_addr_t [    SLOTS-1:0]                   slot_addr_q;
  words_t      [    SLOTS-1:0]                   slot_words_q;
  logic        [    SLOTS-1:0]                   slot_fill_bound_q;
  logic        [    SLOTS-1:0]                   slot_fill_killed_q;

  // process table, bind and post reads registered
  proc_t       [    AHEAD-1:0]                   table_ahead_proc;
  proc_t       [READS-1:AHEAD]                   table_rd_proc;
  proc_state_e [    READS-1:0]                   table_rd_state;
  slot_t       [    READS-1:0]                   table_rd_slot;

  // slot classes
  logic        [    SLOTS-1:0]                   is_image;
  logic        [    SLOTS-1:0]                   is_prep;
  logic        [    SLOTS-1:0]                   is_bound;
  logic        [    SLOTS-1:0]                   is_close;
  logic        [    SLOTS-1:0]                   is_fill;
  logic        [    SLOTS-1:0]                   prep_hit;
  logic        [    SLOTS-1:0]                   prep_killed;
  logic                                          prep_room;

  // victim choice
  logic                                          free_any;
  slot_t                                         free_slot;
  logic                                          old_any;
  slot_t                                         old_slot;
  logic                                          take_any;
  slot_t                                         take_slot;

  // bind request and decision
  logic                                          bind_busy_q;
  handle_t                                       bind_handle_q;
  proc_t                                         bind_proc_q;
  spill_addr_t                                   bind_addr_q;
  words_t                                        bind_words_q;
  logic                                          bind_retx_lost;
  logic                                          bind_lost;
  logic                                          bind_resident;
  slot_t                                         bind_slot;
  logic                                          bind_keep;
  logic                                          bind_go;
  logic                                          bind_fill_go;
  logic                                          bind_spill_go;
  logic                                          bind_drop_ready;
  logic                                          bind_fill_failed;

  // engines idle for a new order
  logic                                          fill_end_q;
  logic                                          spill_end_q;
  logic                                          fill_idle;
  logic                                          spill_idle;

  // process table writes and spill locations
  logic                                          table_wr_valid;
  proc_t                                         table_wr_proc;
  proc_state_e                                   table_wr_state;
  slot_t                                         table_wr_slot;
  spill_addr_t [    AHEAD-1:0]                   table_ahead_addr;
  words_t      [    AHEAD-1:0]                   table_ahead_words;

  // post request and decision
  handle_t                                       post_handle_q;
  proc_t                                         post_proc_q;
  logic                                          post_found;
  slot_t                                         post_slot;
  logic                                          post_refill;
  logic                                          post_spill;
  logic                                          post_go;

  // release, close and engine ends
  logic                                          release_resident;
  slot_t                                         release_slot;
  logic                                          close_any;
  slot_t                                         close_slot;
  logic                                          fill_live;
  logic                                          fill_killed;
  logic                                          fill_bound;
  logic                                          fill_ok;

  // operations this cycle, one table operation at most
  logic                                          op_release;
  logic                                          op_close;
  logic                                          op_bind;
  logic                                          op_bind_fill;
  logic                                          op_drop;
  logic        [    SLOTS-1:0]                   close_drops;
  logic                                          op_fill_end;
  logic                                          op_fill_error;
  logic                                          op_spill_end;
  logic                                          op_spill;
  logic                                          op_post;
  logic                                          op_err;
  logic                                          op_corr;
  logic                                          err_due;
  logic                                          corr_due;
  slot_t                                         err_slot;
  slot_t                                         corr_slot;
  logic        [    SLOTS-1:0]                   err_ready;
  logic        [    SLOTS-1:0]                   corr_ready;

  // engine results waiting for the process table
  proc_t                                         spill_end_proc_q;
  logic                                          spill_end_err_q;
  logic                                          fill_end_err_q;
  slot_t                                         fill_slot_q;

  // kills and image releases seen
  logic        [JOB_SLOTS-1:0]                   kill_q;
  logic        [    SLOTS-1:0]                   slot_kill_q;
  logic                                          fill_kill_q;
  logic                                          bind_kill_next;
  logic                                          post_kill_next;
  logic                                          fill_kill_next;
  logic                                          release_valid_q;
  proc_t                                         release_proc_q;

  // refill hold
  logic                                          fill_order;
  logic                                          fill_post;
  logic                                          fill_post_killed;
  handle_t                                       fill_handle_q;
  logic                                          fill_owed_q;
  logic                                          op_fill_release;

  hk_softbuf_victim u_victim (
      .clk(clk),
      .rst_n(rst_n),
      .used_valid(op_close || (op_bind && !bind_lost)),
      .used_slot(op_close ? close_slot : bind_slot),
      .slot_state(slot_state_q),
      .slot_handle(slot_handle_q),
      .slot_image(slot_image_q),
      .slot_fill_bound(slot_fill_bound_q),
      .bind_handle(bind_handle_q),
      .slot_kill(slot_kill_q),
      .is_image(is_image),
      .is_prep(is_prep),
      .is_bound(is_bound),
      .is_close(is_close),
      .is_fill(is_fill),
      .prep_hit(prep_hit),
      .prep_killed(prep_killed),
      .prep_room(prep_room),
      .free_any(free_any),
      .free_slot(free_slot),
      .take_any(take_any),
      .take_slot(take_slot),
      .old_any(old_any),
      .old_slot(old_slot)
  );

  // kills and image releases are taken a cycle late, so that no input port reaches the event or
  // ack ports through the operation chain; only the kill that drops a prefetch order is not
  hk_kill_reg #(
      .WIDTH(JOB_SLOTS)
  ) u_kill (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill),
      .kill_q(kill_q)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= release_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (release_valid) release_proc_q <= release_proc;
  end

  assign fill_idle  = !fill_busy && !fill_end_q && !fill_owed_q;
  assign spill_idle = !spill_busy && !spill_end_q;

  hk_softbuf_bind u_bind (
      .clk(clk),
      .rst_n(rst_n),
      .bind_req_valid(bind_req_valid),
      .bind_req_ready(bind_req_ready),
      .bind_req_handle(bind_req_handle),
      .bind_req_proc(bind_req_proc),
      .bind_req_new_data(bind_req_new_data),
      .bind_ack_valid(bind_ack_valid),
      .bind_ack_handle(bind_ack_handle),
      .bind_ack_dropped(bind_ack_dropped),
      .bind_ack_slot(bind_ack_slot),
      .bind_ack_err(bind_ack_err),
      .bind_ack_status(bind_ack_status),
      .ctx_req_valid(ctx_req_valid),
      .ctx_req_ready(ctx_req_ready),
      .ctx_req_handle(ctx_req_handle),
      .ctx_rsp_valid(ctx_rsp_valid),
      .ctx_spill_addr(ctx_spill_addr),
      .ctx_words(ctx_words),
      .bind_busy_q(bind_busy_q),
      .bind_handle_q(bind_handle_q),
      .bind_proc_q(bind_proc_q),
      .bind_addr_q(bind_addr_q),
      .bind_words_q(bind_words_q),
      .proc_state(table_rd_state[0]),
      .proc_slot(table_rd_slot[0]),
      .is_image(is_image),
      .is_prep(is_prep),
      .prep_hit(prep_hit),
      .free_any(free_any),
      .free_slot(free_slot),
      .take_any(take_any),
      .take_slot(take_slot),
      .old_any(old_any),
      .fill_idle(fill_idle),
      .spill_idle(spill_idle),
      .kill(kill_q),
      .bind_retx_lost(bind_retx_lost),
      .bind_lost(bind_lost),
      .bind_resident(bind_resident),
      .bind_slot(bind_slot),
      .bind_keep(bind_keep),
      .bind_go(bind_go),
      .bind_fill_go(bind_fill_go),
      .bind_spill_go(bind_spill_go),
      .bind_drop_ready(bind_drop_ready),
      .op_bind(op_bind),
      .op_drop(op_drop),
      .bind_fill_failed(bind_fill_failed)
  );

  hk_softbuf_post u_post (
      .clk(clk),
      .rst_n(rst_n),
      .post_valid(post_valid),
      .post_ready(post_ready),
      .post_handle(post_handle),
      .post_proc(post_proc),
      .post_new_data(post_new_data),
      .post_handle_q(post_handle_q),
      .post_proc_q(post_proc_q),
      .proc_state(table_rd_state[1]),
      .proc_slot(table_rd_slot[1]),
      .is_image(is_image),
      .is_prep(is_prep),
      .prep_room(prep_room),
      .free_any(free_any),
      .free_slot(free_slot),
      .old_any(old_any),
      .fill_idle(fill_idle),
      .spill_idle(spill_idle),
      .kill(kill_q),
      .post_found(post_found),
      .post_slot(post_slot),
      .post_refill(post_refill),
      .post_spill(post_spill),
      .post_go(post_go),
      .op_post(op_post)
  );

  hk_softbuf_evt u_evt (
      .clk(clk),
      .rst_n(rst_n),
      .is_bound(is_bound),
      .is_close(is_close),
      .slot_busy(slot_busy),
      .slot_handle_q(slot_handle_q),
      .slot_killed_q(slot_killed_q),
      .slot_err_q(slot_err_q),
      .slot_corr_q(slot_corr_q),
      .slot_kill(slot_kill_q),
      .close_any(close_any),
      .close_slot(close_slot),
      .err_ready(err_ready),
      .err_slot(err_slot),
      .corr_ready(corr_ready),
      .corr_slot(corr_slot),
      .op_close(op_close),
      .op_bind(op_bind),
      .fill_take(fill_order),
      .fill_take_killed(fill_post_killed),
      .fill_take_handle(fill_handle),
      .fill_release(op_fill_release),
      .op_fill_end(op_fill_end),
      .fill_killed(fill_killed),
      .fill_error(op_fill_error),
      .fill_handle(fill_handle_q),
      .err_due(err_due),
      .corr_due(corr_due),
      .bind_lost(bind_lost),
      .bind_handle_q(bind_handle_q),
      .bind_ack_status(bind_ack_status),
      .cmb_corr(cmb_corr),
      .cmb_uncorr(cmb_uncorr),
      .ld_corr(ld_corr),
      .ld_uncorr(ld_uncorr),
      .evt_valid(evt_valid),
      .evt(evt),
      .ecc_corr_pulse(ecc_corr_pulse),
      .ecc_uncorr_pulse(ecc_uncorr_pulse),
      .hold(hold)
  );

  hk_proc_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .rd_proc(table_rd_proc),
      .rd_state(table_rd_state[READS-1:AHEAD]),
      .rd_slot(table_rd_slot[READS-1:AHEAD]),
      .ahead_proc(table_ahead_proc),
      .ahead_state_q(table_rd_state[AHEAD-1:0]),
      .ahead_slot_q(table_rd_slot[AHEAD-1:0]),
      .wr_valid(table_wr_valid),
      .wr_proc(table_wr_proc),
      .wr_state(table_wr_state),
      .wr_slot(table_wr_slot),
      .loc_wr_valid(spill_start),
      .loc_wr_proc(spill_proc),
      .loc_wr_addr(spill_addr),
      .loc_wr_words(spill_words),
      .ahead_addr_q(table_ahead_addr),
      .ahead_words_q(table_ahead_words)
  );

  // The bind and post decisions reach the event port, and the refill location follows the order
  // to the refill engine, so their reads come from registers. The bind read is addressed with the
  // process its request register takes at the clock edge. The post read is addressed with the
  // request register itself, because the post port comes from the job queue late in the cycle,
  // and a post waits a cycle for it.
  assign table_ahead_proc[0] = bind_req_valid && bind_req_ready ? bind_req_proc : bind_proc_q;
  assign table_ahead_proc[1] = post_proc_q;
  assign table_rd_proc[2] = release_proc_q;
  assign table_rd_proc[3] = spill_end_proc_q;
  assign table_rd_proc[4] = slot_proc_q[fill_slot_q];

  logic unused_slots;
  assign unused_slots = ^{table_rd_slot[3], table_rd_slot[4]};

  // release
  assign release_resident = table_rd_state[2] == PROC_RESIDENT;
  assign release_slot = table_rd_slot[2];

  // a refill ends in a prefetched slot, or leaves the image where it was when its job never bound
  assign fill_live = table_rd_state[4] == PROC_FILLING;
  assign fill_killed = slot_fill_killed_q[fill_slot_q] || fill_kill_q;
  assign fill_bound = slot_fill_bound_q[fill_slot_q];
  assign fill_ok = fill_live && !fill_killed && !fill_end_err_q;

  // Every refill holds its job from the order until its read has ended, and the job's record
  // waits for that hold. A prefetch is ordered only while the job queue's kill of the job is
  // low in that same cycle, so no record can have been written before the hold.
  assign fill_post_killed = !op_bind_fill && kill[post_handle_q];
  assign fill_post = op_post && post_refill && !kill[post_handle_q];
  assign fill_order = op_bind_fill || (op_post && post_refill);

  // The kills of the jobs that the slots and the refill name reach the event port through the
  // operation chain. Each is looked up from the kill port for the handle its register holds in
  // the next cycle, so it equals kill_q at that handle and comes from one register.
  assign bind_kill_next = kill[bind_handle_q];
  assign post_kill_next = kill[post_handle_q];
  assign fill_kill_next = op_bind_fill ? bind_kill_next : post_kill_next;

  // a failed prefetch ends its job with an error and lets go once the kill has come back
  assign op_fill_release = rst_n && fill_owed_q && fill_kill_q;

  // release has no ready, and the refill order and release, close, bind and the end of a refill
  // own the event port in their cycle
  assign op_release = rst_n && release_valid_q;
  assign op_close = rst_n && close_any && !op_release && !op_fill_release;
  assign op_bind = rst_n && bind_go && !op_release && !op_close && !op_fill_release;
  assign op_bind_fill = rst_n && bind_fill_go && !op_release && !op_close;
  assign op_drop = rst_n && bind_drop_ready && !op_release && !op_close;
  assign op_fill_end = rst_n && fill_end_q && !op_release && !op_close && !op_fill_release && !bind_go
      && !bind_fill_go && !bind_drop_ready;
  assign op_fill_error = op_fill_end && !fill_killed && fill_end_err_q && !fill_bound;
  assign op_spill_end = rst_n && spill_end_q && !op_release && !op_close && !op_bind && !op_bind_fill
      && !op_drop && !op_fill_end;
  assign op_spill = rst_n && bind_spill_go && !op_release && !op_close && !op_fill_end && !op_spill_end;

  // A post yields to every operation above. It is written from their requests, not from the
  // operations, so that the refill order and the event port stay a few gates behind the
  // decisions. A refill release holds back both a bind and the end of a refill.
  assign op_post = rst_n && post_go && !op_release && !op_close && !bind_fill_go && !bind_drop_ready
      && !bind_spill_go && !spill_end_q && (op_fill_release || (!bind_go && !fill_end_q));

  // the event unit gives a refill order the port first, so its picks leave the order out
  assign err_due = rst_n && |err_ready && !op_fill_release && !op_close && !op_bind && !op_fill_end;
  assign corr_due = rst_n && |corr_ready && !op_fill_release && !op_close && !op_bind && !op_fill_end
      && !err_due;
  assign op_err = err_due && !fill_order;
  assign op_corr = corr_due && !fill_order;

  // engine orders
  assign spill_start = op_spill || (op_post && post_spill);
  assign spill_slot = old_slot;
  assign spill_proc = slot_proc_q[old_slot];
  assign spill_addr = slot_addr_q[old_slot];
  assign spill_words = slot_words_q[old_slot];

  assign fill_start = op_bind_fill || fill_post;
  assign fill_slot = op_bind_fill ? bind_slot : free_slot;
  assign fill_handle = op_bind_fill ? bind_handle_q : post_handle_q;
  assign fill_addr = bind_fill_go ? table_ahead_addr[0] : table_ahead_addr[1];
  assign fill_words = bind_fill_go ? table_ahead_words[0] : table_ahead_words[1];

  // process table writes
  always_comb begin
    table_wr_valid = 1'b0;
    table_wr_proc  = '0;
    table_wr_state = PROC_EMPTY;
    table_wr_slot  = '0;
    if (op_release) begin
      table_wr_valid = !(release_resident && is_bound[release_slot]);
      table_wr_proc  = release_proc_q;
    end else if (op_close) begin
      table_wr_valid = close_drops[close_slot] && slot_image_q[close_slot];
      table_wr_proc  = slot_proc_q[close_slot];
    end else if (op_drop || (op_bind && bind_lost)) begin
      // A bound burst that failed before its slot was ready leaves no image, and a refill in
      // flight settles the process when it ends. A lost mark is cleared only by a BUF_LOST answer
      // or a new-data bind, so a killed retransmission leaves it for the next one.
      table_wr_valid = !(bind_resident && !(is_image[table_rd_slot[0]] || is_prep[table_rd_slot[0]]))
          && table_rd_state[0] != PROC_FILLING && !(op_drop && bind_retx_lost);
      table_wr_proc = bind_proc_q;
    end else if (op_bind) begin
      table_wr_valid = 1'b1;
      table_wr_proc  = bind_proc_q;
      table_wr_state = PROC_RESIDENT;
      table_wr_slot  = bind_slot;
    end else if (op_bind_fill) begin
      table_wr_valid = 1'b1;
      table_wr_proc  = bind_proc_q;
      table_wr_state = PROC_FILLING;
      table_wr_slot  = bind_slot;
    end else if (op_fill_end) begin
      table_wr_valid = fill_live;
      table_wr_proc  = slot_proc_q[fill_slot_q];
      table_wr_state = fill_ok ? PROC_RESIDENT : fill_bound ? PROC_EMPTY : PROC_SPILLED;
      table_wr_slot  = fill_slot_q;
    end else if (op_spill_end) begin
      table_wr_valid = table_rd_state[3] == PROC_SPILLING;
      table_wr_proc  = spill_end_proc_q;
      table_wr_state = spill_end_err_q ? PROC_LOST : PROC_SPILLED;
    end else if (spill_start) begin
      table_wr_valid = 1'b1;
      table_wr_proc  = spill_proc;
      table_wr_state = PROC_SPILLING;
      table_wr_slot  = old_slot;
    end else if (fill_post) begin
      table_wr_valid = 1'b1;
      table_wr_proc  = post_proc_q;
      table_wr_state = PROC_FILLING;
      table_wr_slot  = free_slot;
    end
  end

  hk_softbuf_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill),
      .is_image(is_image),
      .is_prep(is_prep),
      .is_bound(is_bound),
      .is_close(is_close),
      .is_fill(is_fill),
      .prep_hit(prep_hit),
      .prep_killed(prep_killed),
      .op_release(op_release),
      .release_resident(release_resident),
      .release_slot(release_slot),
      .op_drop(op_drop),
      .bind_resident(bind_resident),
      .drop_slot(table_rd_slot[0]),
      .op_close(op_close),
      .close_slot(close_slot),
      .op_bind(op_bind),
      .bind_lost(bind_lost),
      .bind_keep(bind_keep),
      .bind_busy_q(bind_busy_q),
      .bind_slot(bind_slot),
      .bind_proc_q(bind_proc_q),
      .bind_handle_q(bind_handle_q),
      .bind_kill_next(bind_kill_next),
      .bind_addr_q(bind_addr_q),
      .bind_words_q(bind_words_q),
      .op_post(op_post),
      .post_found(post_found),
      .post_slot(post_slot),
      .post_proc_q(post_proc_q),
      .post_handle_q(post_handle_q),
      .post_kill_next(post_kill_next),
      .spill_start(spill_start),
      .old_slot(old_slot),
      .spill_drained(spill_drained),
      .spill_drained_slot(spill_drained_slot),
      .fill_start(fill_start),
      .fill_slot(fill_slot),
      .op_bind_fill(op_bind_fill),
      .fill_handle(fill_handle),
      .fill_kill_next(fill_kill_next),
      .fill_addr(fill_addr),
      .fill_words(fill_words),
      .op_fill_end(op_fill_end),
      .fill_slot_q(fill_slot_q),
      .fill_ok(fill_ok),
      .end_valid(end_valid),
      .end_handle(end_handle),
      .end_slot(end_slot),
      .cmb_corr(cmb_corr),
      .cmb_uncorr(cmb_uncorr),
      .cmb_ecc_slot(cmb_ecc_slot),
      .ld_corr(ld_corr),
      .ld_uncorr(ld_uncorr),
      .ld_ecc_slot(ld_ecc_slot),
      .op_err(op_err),
      .err_slot(err_slot),
      .op_corr(op_corr),
      .corr_slot(corr_slot),
      .cmb_slot(cmb_slot),
      .cmb_handle(cmb_handle),
      .cmb_discard(cmb_discard),
      .slot_state_q(slot_state_q),
      .slot_proc_q(slot_proc_q),
      .slot_handle_q(slot_handle_q),
      .slot_kill_q(slot_kill_q),
      .slot_image_q(slot_image_q),
      .slot_killed_q(slot_killed_q),
      .slot_err_q(slot_err_q),
      .slot_corr_q(slot_corr_q),
      .slot_addr_q(slot_addr_q),
      .slot_words_q(slot_words_q),
      .slot_fill_bound_q(slot_fill_bound_q),
      .slot_fill_killed_q(slot_fill_killed_q),
      .close_drops(close_drops),
      .slot_clear(slot_clear)
  );

  // engine results
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spill_end_q <= 1'b0;
      fill_end_q  <= 1'b0;
      fill_owed_q <= 1'b0;
      fill_kill_q <= 1'b0;
    end else begin
      fill_kill_q <= fill_start ? fill_kill_next : kill[fill_handle_q];
      if (spill_done) begin
        spill_end_q <= 1'b1;
      end else if (op_spill_end) begin
        spill_end_q <= 1'b0;
      end
      if (fill_done) begin
        fill_end_q <= 1'b1;
      end else if (op_fill_end) begin
        fill_end_q <= 1'b0;
      end
      if (op_fill_error) begin
        fill_owed_q <= 1'b1;
      end else if (op_fill_release) begin
        fill_owed_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (spill_done) begin
      spill_end_proc_q <= spill_done_proc;
      spill_end_err_q  <= spill_done_err;
    end
    if (fill_done) begin
      fill_end_err_q <= fill_done_err;
    end
    if (fill_start) begin
      fill_slot_q   <= fill_slot;
      fill_handle_q <= fill_handle;
    end
  end

  // a failed refill made for the bound job ends the bind with its error
  assign bind_fill_failed = op_fill_end && fill_live && fill_bound && !fill_killed && fill_end_err_q
      && slot_handle_q[fill_slot_q] == bind_handle_q;

endmodule
