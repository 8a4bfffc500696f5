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
    output logic    [SLOT_W-1:0] bind_ack_slot,
    output logic                 bind_ack_err,
    output status_e              bind_ack_status,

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

  localparam int PREP_MAX = SLOTS - 2;
  localparam int COUNT_W = 4;
  localparam int HOLD_LEVEL = 8;
  localparam int RANK_W = SLOT_W;

  typedef logic [SLOT_W-1:0] slot_t;

  // slot records
  slot_state_e [  SLOTS-1:0]              slot_state_q;
  proc_t       [  SLOTS-1:0]              slot_proc_q;
  handle_t     [  SLOTS-1:0]              slot_handle_q;
  logic        [  SLOTS-1:0]              slot_image_q;
  logic        [  SLOTS-1:0]              slot_failed_q;
  logic        [  SLOTS-1:0]              slot_ended_q;
  logic        [  SLOTS-1:0]              slot_killed_q;
  logic        [  SLOTS-1:0]              slot_err_q;
  logic        [  SLOTS-1:0][COUNT_W-1:0] slot_corr_q;
  logic        [  SLOTS-1:0][ RANK_W-1:0] lru_rank_q;

  // bind and post requests being served
  logic                                   bind_busy_q;
  handle_t                                bind_handle_q;
  proc_t                                  bind_proc_q;
  logic                                   bind_new_q;
  logic                                   post_busy_q;
  handle_t                                post_handle_q;
  proc_t                                  post_proc_q;
  logic                                   post_new_q;

  logic        [  SLOTS-1:0]              slot_clear_q;

  // csr pulses still owed
  logic        [COUNT_W-1:0]              corr_owed_q;
  logic        [COUNT_W-1:0]              uncorr_owed_q;

  // process table
  proc_t       [        2:0]              table_rd_proc;
  proc_state_e [        2:0]              table_rd_state;
  slot_t       [        2:0]              table_rd_slot;
  logic        [        1:0]              table_wr_valid;
  proc_t       [        1:0]              table_wr_proc;
  proc_state_e [        1:0]              table_wr_state;
  slot_t       [        1:0]              table_wr_slot;

  // slot classes
  logic        [  SLOTS-1:0]              is_free;
  logic        [  SLOTS-1:0]              is_image;
  logic        [  SLOTS-1:0]              is_prep;
  logic        [  SLOTS-1:0]              is_bound;
  logic        [  SLOTS-1:0]              is_close;
  logic        [  SLOTS-1:0]              prep_hit;
  logic        [  SLOTS-1:0]              prep_killed;
  int unsigned                            prep_count;

  // victim choice
  logic                                   free_any;
  slot_t                                  free_slot;
  logic                                   old_any;
  slot_t                                  old_slot;
  logic                                   prep_empty_any;
  slot_t                                  prep_empty_slot;
  logic                                   prep_full_any;
  slot_t                                  prep_full_slot;

  // bind decision
  logic                                   bind_lost;
  logic                                   bind_resident;
  logic                                   bind_wait;
  logic                                   bind_found;
  slot_t                                  bind_slot;
  logic                                   bind_keep;
  logic                                   bind_evict;
  logic                                   bind_go;

  // post decision
  logic                                   post_found;
  slot_t                                  post_slot;
  logic                                   post_evict;
  logic                                   post_go;

  // release and close
  logic                                   release_resident;
  slot_t                                  release_slot;
  logic        [  SLOTS-1:0]              close_ready;
  logic                                   close_any;
  slot_t                                  close_slot;

  // operations this cycle, one table operation at most
  logic                                   op_release;
  logic                                   op_close;
  logic                                   op_bind;
  logic                                   op_drop;
  logic        [  SLOTS-1:0]              close_drops;
  logic                                   op_post;
  logic                                   op_err;
  logic                                   op_corr;
  slot_t                                  err_slot;
  slot_t                                  corr_slot;
  logic        [  SLOTS-1:0]              err_ready;
  logic        [  SLOTS-1:0]              corr_ready;

  hk_proc_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .rd_proc(table_rd_proc),
      .rd_state(table_rd_state),
      .rd_slot(table_rd_slot),
      .wr_valid(table_wr_valid),
      .wr_proc(table_wr_proc),
      .wr_state(table_wr_state),
      .wr_slot(table_wr_slot)
  );

  assign table_rd_proc[0] = bind_proc_q;
  assign table_rd_proc[1] = post_proc_q;
  assign table_rd_proc[2] = release_proc;

  // slot classes
  always_comb begin
    prep_count = 0;
    for (int s = 0; s < SLOTS; s++) begin
      is_free[s] = slot_state_q[s] == SLOT_FREE;
      is_image[s] = slot_state_q[s] == SLOT_IMAGE;
      is_prep[s] = slot_state_q[s] == SLOT_PREP;
      is_bound[s] = slot_state_q[s] == SLOT_BOUND;
      is_close[s] = slot_state_q[s] == SLOT_CLOSE;
      prep_hit[s] = is_prep[s] && slot_handle_q[s] == bind_handle_q;
      prep_killed[s] = is_prep[s] && kill[slot_handle_q[s]];
      if (is_prep[s]) prep_count++;
    end
  end

  // victims, a free slot first, then the least recently used image, then a prefetched slot
  always_comb begin
    free_any = 1'b0;
    free_slot = '0;
    old_any = 1'b0;
    old_slot = '0;
    prep_empty_any = 1'b0;
    prep_empty_slot = '0;
    prep_full_any = 1'b0;
    prep_full_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (is_free[s]) begin
        free_any  = 1'b1;
        free_slot = slot_t'(s);
      end
      if (is_prep[s] && !slot_image_q[s]) begin
        prep_empty_any  = 1'b1;
        prep_empty_slot = slot_t'(s);
      end
      if (is_prep[s] && slot_image_q[s]) begin
        prep_full_any  = 1'b1;
        prep_full_slot = slot_t'(s);
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (is_image[s] && (!old_any || lru_rank_q[s] > lru_rank_q[old_slot])) begin
        old_any  = 1'b1;
        old_slot = slot_t'(s);
      end
    end
  end

  // a bind takes the process's own image first, then its prefetched slot, then a victim
  always_comb begin
    bind_lost = !bind_new_q && table_rd_state[0] == PROC_LOST;
    bind_resident = table_rd_state[0] == PROC_RESIDENT;
    bind_wait = 1'b0;
    bind_found = 1'b0;
    bind_slot = '0;
    bind_keep = 1'b0;
    if (bind_resident) begin
      bind_slot  = table_rd_slot[0];
      bind_found = is_image[bind_slot] || is_prep[bind_slot];
      bind_wait  = !bind_found;
      bind_keep  = !bind_new_q;
    end else begin
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (prep_hit[s]) begin
          bind_found = 1'b1;
          bind_slot  = slot_t'(s);
        end
      end
      if (!bind_found) begin
        bind_found = 1'b1;
        if (free_any) begin
          bind_slot = free_slot;
        end else if (old_any) begin
          bind_slot = old_slot;
        end else if (prep_empty_any) begin
          bind_slot = prep_empty_slot;
        end else if (prep_full_any) begin
          bind_slot = prep_full_slot;
        end else begin
          bind_found = 1'b0;
        end
      end
    end
    bind_evict = bind_found && slot_image_q[bind_slot] && slot_proc_q[bind_slot] != bind_proc_q;
    bind_go = bind_busy_q && !kill[bind_handle_q] && (bind_lost || (bind_found && !bind_wait));
  end

  // a post prefetches a slot while fewer than PREP_MAX are prefetched
  always_comb begin
    post_found = 1'b0;
    post_slot  = '0;
    post_evict = 1'b0;
    if (prep_count < PREP_MAX) begin
      if (table_rd_state[1] == PROC_RESIDENT) begin
        post_slot  = table_rd_slot[1];
        post_found = is_image[post_slot] || is_prep[post_slot];
      end else if (post_new_q || table_rd_state[1] != PROC_LOST) begin
        if (free_any) begin
          post_found = 1'b1;
          post_slot  = free_slot;
        end else if (old_any) begin
          post_found = 1'b1;
          post_slot  = old_slot;
          post_evict = 1'b1;
        end
      end
    end
    post_go = post_busy_q && !kill[post_handle_q];
  end

  // release
  assign release_resident = table_rd_state[2] == PROC_RESIDENT;
  assign release_slot = table_rd_slot[2];

  // a job that fails, or is killed before its load pass ends, leaves no image
  assign close_drops = slot_failed_q | (slot_killed_q & ~slot_ended_q);

  // a slot closes once its accesses have drained, after its corrected-word events
  always_comb begin
    close_any  = 1'b0;
    close_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      close_ready[s] = is_close[s] && !slot_busy[s]
          && (slot_killed_q[s] || (!kill[slot_handle_q[s]] && slot_corr_q[s] == '0));
      if (close_ready[s]) begin
        close_any  = 1'b1;
        close_slot = slot_t'(s);
      end
    end
  end

  // error and corrected-word events of bound jobs
  always_comb begin
    err_slot  = '0;
    corr_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      err_ready[s] = is_bound[s] && slot_err_q[s] && !kill[slot_handle_q[s]];
      corr_ready[s] = (is_bound[s] || is_close[s]) && !slot_killed_q[s] && slot_corr_q[s] != '0
          && !kill[slot_handle_q[s]];
      if (err_ready[s]) err_slot = slot_t'(s);
      if (corr_ready[s]) corr_slot = slot_t'(s);
    end
  end

  // release has no ready, and close and bind own the event port in their cycle
  assign op_release = rst_n && release_valid;
  assign op_close = rst_n && close_any && !op_release;
  assign op_bind = rst_n && bind_go && !op_release && !op_close;
  assign op_drop = rst_n && bind_busy_q && kill[bind_handle_q] && !op_release && !op_close;
  assign op_post = rst_n && post_go && !op_release && !op_close && !op_bind && !op_drop;
  assign op_err = rst_n && |err_ready && !op_close && !op_bind;
  assign op_corr = rst_n && |corr_ready && !op_close && !op_bind && !op_err;

  // process table writes; an evicted image is dropped and its process left empty
  always_comb begin
    table_wr_valid = '0;
    table_wr_proc  = '0;
    table_wr_state = '{default: PROC_EMPTY};
    table_wr_slot  = '0;
    if (op_release) begin
      table_wr_valid[0] = !(release_resident && is_bound[release_slot]);
      table_wr_proc[0]  = release_proc;
    end else if (op_close) begin
      table_wr_valid[0] = close_drops[close_slot] && slot_image_q[close_slot];
      table_wr_proc[0]  = slot_proc_q[close_slot];
    end else if (op_drop || (op_bind && bind_lost)) begin
      // a burst that bound and failed before its slot was ready, and a lost image, leave none
      table_wr_valid[0] = !(bind_resident && !(is_image[table_rd_slot[0]] || is_prep[table_rd_slot[0]]));
      table_wr_proc[0] = bind_proc_q;
    end else if (op_bind && !bind_lost) begin
      table_wr_valid[0] = 1'b1;
      table_wr_proc[0]  = bind_proc_q;
      table_wr_state[0] = PROC_RESIDENT;
      table_wr_slot[0]  = bind_slot;
      table_wr_valid[1] = bind_evict;
      table_wr_proc[1]  = slot_proc_q[bind_slot];
    end else if (op_post && post_found) begin
      table_wr_valid[0] = post_evict;
      table_wr_proc[0]  = slot_proc_q[post_slot];
    end
  end

  // slot records
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_state_q[s]  <= SLOT_FREE;
        slot_proc_q[s]   <= '0;
        slot_handle_q[s] <= '0;
        slot_corr_q[s]   <= '0;
      end
      slot_image_q  <= '0;
      slot_failed_q <= '0;
      slot_ended_q  <= '0;
      slot_killed_q <= '0;
      slot_err_q    <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        logic touched;
        logic [COUNT_W-1:0] corr_add;
        touched = 1'b0;

        // table operations
        if (op_release && release_resident && release_slot == slot_t'(s) && !is_bound[s]) begin
          slot_image_q[s] <= 1'b0;
          if (is_image[s]) slot_state_q[s] <= SLOT_FREE;
          touched = 1'b1;
        end
        if (op_drop && bind_resident && table_rd_slot[0] == slot_t'(s) && (is_image[s] || is_prep[s])) begin
          slot_image_q[s] <= 1'b0;
          if (is_image[s]) slot_state_q[s] <= SLOT_FREE;
          touched = 1'b1;
        end
        if (op_close && close_slot == slot_t'(s)) begin
          slot_state_q[s] <= slot_image_q[s] && !close_drops[s] ? SLOT_IMAGE : SLOT_FREE;
          slot_image_q[s] <= slot_image_q[s] && !close_drops[s];
          touched = 1'b1;
        end
        if (op_bind && !bind_lost) begin
          if (bind_slot == slot_t'(s)) begin
            slot_state_q[s]  <= SLOT_BOUND;
            slot_proc_q[s]   <= bind_proc_q;
            slot_handle_q[s] <= bind_handle_q;
            slot_image_q[s]  <= 1'b1;
            slot_failed_q[s] <= 1'b0;
            slot_ended_q[s]  <= 1'b0;
            slot_killed_q[s] <= 1'b0;
            slot_err_q[s]    <= 1'b0;
            touched = 1'b1;
          end else if (prep_hit[s]) begin
            // a prefetch made for this job that the bind did not use
            slot_state_q[s] <= slot_image_q[s] ? SLOT_IMAGE : SLOT_FREE;
            touched = 1'b1;
          end
        end
        if (op_post && post_found && post_slot == slot_t'(s)) begin
          slot_state_q[s]  <= SLOT_PREP;
          slot_proc_q[s]   <= post_proc_q;
          slot_handle_q[s] <= post_handle_q;
          slot_image_q[s]  <= slot_image_q[s] && !post_evict;
          touched = 1'b1;
        end

        // a prefetch of a killed job is dropped
        if (!touched && prep_killed[s]) begin
          slot_state_q[s] <= slot_image_q[s] ? SLOT_IMAGE : SLOT_FREE;
        end

        // end of the load pass, or kill, closes a bound slot
        if (is_bound[s] && end_valid && end_slot == slot_t'(s) && end_handle == slot_handle_q[s]) begin
          slot_state_q[s] <= SLOT_CLOSE;
          slot_ended_q[s] <= 1'b1;
        end
        if (is_bound[s] && kill[slot_handle_q[s]]) begin
          slot_state_q[s]  <= SLOT_CLOSE;
          slot_killed_q[s] <= 1'b1;
          slot_err_q[s]    <= 1'b0;
        end
        if (is_close[s] && kill[slot_handle_q[s]]) begin
          slot_killed_q[s] <= 1'b1;
        end

        // ecc findings of the slot's reads
        if ((is_bound[s] || is_close[s])
            && ((cmb_uncorr && cmb_ecc_slot == slot_t'(s)) || (ld_uncorr && ld_ecc_slot == slot_t'(s)))) begin
          slot_failed_q[s] <= 1'b1;
          if (!slot_failed_q[s] && is_bound[s] && !kill[slot_handle_q[s]]) slot_err_q[s] <= 1'b1;
        end
        if (op_err && err_slot == slot_t'(s)) begin
          slot_err_q[s] <= 1'b0;
        end

        corr_add = COUNT_W'(cmb_corr && cmb_ecc_slot == slot_t'(s))
            + COUNT_W'(ld_corr && ld_ecc_slot == slot_t'(s));
        if (!(is_bound[s] || is_close[s]) || kill[slot_handle_q[s]] || slot_killed_q[s]) begin
          slot_corr_q[s] <= '0;
        end else begin
          slot_corr_q[s] <= slot_corr_q[s] + corr_add - COUNT_W'(op_corr && corr_slot == slot_t'(s));
        end
      end
    end
  end

  // least recently used order, rank 0 the most recent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) lru_rank_q[s] <= RANK_W'(s);
    end else if (op_close || (op_bind && !bind_lost)) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_t used;
        used = op_close ? close_slot : bind_slot;
        if (used == slot_t'(s)) begin
          lru_rank_q[s] <= '0;
        end else if (lru_rank_q[s] < lru_rank_q[used]) begin
          lru_rank_q[s] <= lru_rank_q[s] + 1'b1;
        end
      end
    end
  end

  // bind requests
  // no request is taken while in reset
  assign bind_req_ready = rst_n && !bind_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bind_busy_q <= 1'b0;
    end else if (bind_req_valid && bind_req_ready) begin
      bind_busy_q <= 1'b1;
    end else if (op_bind || op_drop) begin
      bind_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (bind_req_valid && bind_req_ready) begin
      bind_handle_q <= bind_req_handle;
      bind_proc_q   <= bind_req_proc;
      bind_new_q    <= bind_req_new_data;
    end
  end

  assign bind_ack_valid = op_bind;
  assign bind_ack_handle = bind_handle_q;
  assign bind_ack_slot = bind_slot;
  assign bind_ack_err = bind_lost;
  assign bind_ack_status = bind_lost ? ST_BUF_LOST : ST_OK;

  // the clear reaches every written flag of the bank, so it is registered, and requests to the
  // slot wait for it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_clear_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_clear_q[s] <= op_bind && !bind_lost && !bind_keep && bind_slot == slot_t'(s);
      end
    end
  end

  assign slot_clear = slot_clear_q;

  // requests of a job that does not hold the slot, or of a failed one, are dropped
  assign cmb_discard = !is_bound[cmb_slot] || slot_failed_q[cmb_slot]
      || slot_handle_q[cmb_slot] != cmb_handle;

  // posted jobs
  assign post_ready = rst_n && !post_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_busy_q <= 1'b0;
    end else if (post_valid && post_ready) begin
      post_busy_q <= 1'b1;
    end else if (post_busy_q && (op_post || kill[post_handle_q])) begin
      post_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (post_valid && post_ready) begin
      post_handle_q <= post_handle;
      post_proc_q   <= post_proc;
      post_new_q    <= post_new_data;
    end
  end

  // events
  always_comb begin
    evt_valid = 1'b1;
    evt = '0;
    if (op_close) begin
      evt.kind   = slot_killed_q[close_slot] ? EVT_RELEASED : EVT_PASS;
      evt.handle = slot_handle_q[close_slot];
    end else if (op_bind) begin
      evt.kind   = bind_lost ? EVT_ERROR : EVT_TAKE;
      evt.handle = bind_handle_q;
      evt.status = bind_lost ? ST_BUF_LOST : ST_OK;
    end else if (op_err) begin
      evt.kind   = EVT_ERROR;
      evt.handle = slot_handle_q[err_slot];
      evt.status = ST_ECC_ERR;
    end else if (op_corr) begin
      evt.kind   = EVT_ECC_CORR;
      evt.handle = slot_handle_q[corr_slot];
    end else begin
      evt_valid = 1'b0;
    end
  end

  // csr counts, one per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_owed_q   <= '0;
      uncorr_owed_q <= '0;
    end else begin
      corr_owed_q <= corr_owed_q + COUNT_W'(cmb_corr) + COUNT_W'(ld_corr)
          - COUNT_W'(corr_owed_q != '0);
      uncorr_owed_q <= uncorr_owed_q + COUNT_W'(cmb_uncorr) + COUNT_W'(ld_uncorr)
          - COUNT_W'(uncorr_owed_q != '0);
    end
  end

  assign ecc_corr_pulse   = rst_n && corr_owed_q != '0;
  assign ecc_uncorr_pulse = rst_n && uncorr_owed_q != '0;

  // new reads wait while event or count backlogs are deep
  always_comb begin
    hold = corr_owed_q >= COUNT_W'(HOLD_LEVEL) || uncorr_owed_q >= COUNT_W'(HOLD_LEVEL);
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_corr_q[s] >= COUNT_W'(HOLD_LEVEL)) hold = 1'b1;
    end
  end

endmodule
