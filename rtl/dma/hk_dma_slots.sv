module hk_dma_slots
  import hk_pkg::*;
  import hk_dma_pkg::*;
#(
    parameter  int SLOTS          = 16,
    parameter  int IDS            = 64,
    parameter  int CLIENTS        = 3,
    parameter  int CTX_W          = 5,
    parameter  int RESERVED       = 0,
    parameter  bit RESERVED_FIRST = 1'b0,
    parameter  int JOB_LIVE       = 8,
    localparam int CLIENT_W       = $clog2(CLIENTS),
    localparam int SLOT_W         = $clog2(SLOTS),
    localparam int ID_W           = $clog2(IDS)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [TIMER_W-1:0] limit,
    output logic               ids_exhausted,
    output logic               ids_free,

    // bursts offered by the clients
    input  logic                      cand_valid  [CLIENTS],
    input  logic    [BEAT_ADDR_W-1:0] cand_addr   [CLIENTS],
    input  logic    [      LEN_W-1:0] cand_len    [CLIENTS],
    input  logic    [      CTX_W-1:0] cand_ctx    [CLIENTS],
    input  handle_t                   cand_handle [CLIENTS],
    input  handle_t                   count_handle[CLIENTS],
    input  logic                      cand_job    [CLIENTS],
    output logic                      grant       [CLIENTS],
    output logic                      issue,
    output logic    [   CLIENT_W-1:0] grant_client,
    output logic    [     SLOT_W-1:0] slot_pick,

    // address channel
    output logic [  AXI_ID_W-1:0] addr_id,
    output logic [AXI_ADDR_W-1:0] addr,
    output logic [           7:0] addr_len,
    output logic                  addr_valid,
    input  logic                  addr_ready,
    output logic                  addr_accept,

    // responses, one cycle later as beats
    input  logic                   resp_valid,
    input  logic    [AXI_ID_W-1:0] resp_id,
    input  logic    [         1:0] resp_code,
    input  logic                   resp_last,
    output logic                   beat_live,
    output logic    [  SLOT_W-1:0] beat_slot,
    output logic                   beat_err,
    output logic    [CLIENT_W-1:0] beat_client,
    output handle_t                beat_handle,

    // context ends
    output logic             resp_end_valid,
    output logic [CTX_W-1:0] resp_end_index,
    output logic             resp_end_err,
    output logic             timeout_valid,
    output logic [CTX_W-1:0] timeout_index
);

  localparam int LIVE_W = $clog2(SLOTS + 1);
  localparam bit ALL_IDS = IDS == 2 ** AXI_ID_W;

  // slot table
  slot_state_e                slot_state_q    [  SLOTS];
  logic        [    ID_W-1:0] slot_id_q       [  SLOTS];
  logic        [CLIENT_W-1:0] slot_client_q   [  SLOTS];
  logic        [   CTX_W-1:0] slot_ctx_q      [  SLOTS];
  handle_t                    slot_handle_q   [  SLOTS];
  logic                       slot_job_q      [  SLOTS];
  logic                       slot_err_q      [  SLOTS];
  logic        [   SLOTS-1:0] slot_live;
  logic                       slot_avail;

  // live counts
  logic        [  LIVE_W-1:0] other_now;
  logic        [  LIVE_W-1:0] other_prev_q;
  logic        [  LIVE_W-1:0] other_count;
  logic                       issued_q;
  logic                       issued_other_q;
  logic                       issued_job_q;
  handle_t                    issued_handle_q;
  logic        [  LIVE_W-1:0] job_now         [CLIENTS];
  logic        [  LIVE_W-1:0] job_prev_q      [CLIENTS];
  handle_t                    job_handle_q    [CLIENTS];
  logic        [  LIVE_W-1:0] job_count       [CLIENTS];
  logic                       job_known       [CLIENTS];

  // issue
  logic                       eligible        [CLIENTS];
  logic                       chosen;
  logic        [CLIENT_W-1:0] rr_q;
  int                         rotated;
  logic                       id_avail;
  logic        [    ID_W-1:0] id_pick;
  logic                       addr_load;
  logic                       addr_valid_q;
  logic        [  SLOT_W-1:0] addr_slot_q;

  // response
  logic        [   SLOTS-1:0] hit;
  logic        [   SLOTS-1:0] expire;
  logic                       beat_valid_q;
  logic        [   SLOTS-1:0] beat_hit_q;
  logic        [    ID_W-1:0] beat_id_q;
  logic                       beat_err_q;
  logic                       beat_last_q;
  logic                       beat_ours_q;
  logic                       beat_end;
  logic        [  SLOT_W-1:0] timeout_slot;

  // an expired transaction gives up its slot, so the table itself holds the live
  // limit and only the reserved slot needs a count
  always_comb begin
    other_now  = '0;
    slot_avail = 1'b0;
    slot_pick  = '0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_live[s] = slot_state_q[s] == SLOT_ISSUED || slot_state_q[s] == SLOT_ACTIVE ||
          slot_state_q[s] == SLOT_LAST;
      other_now = other_now + LIVE_W'(slot_live[s] && slot_client_q[s] != CLIENT_W'(RESERVED));
    end
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_state_q[s] == SLOT_FREE) begin
        slot_avail = 1'b1;
        slot_pick  = SLOT_W'(s);
      end
    end
  end

  // limits use last cycle's counts plus last cycle's issue, which can only
  // overcount and costs one cycle after a slot frees
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      other_prev_q   <= '0;
      issued_q       <= 1'b0;
      issued_other_q <= 1'b0;
    end else begin
      other_prev_q   <= other_now;
      issued_q       <= issue;
      issued_other_q <= issue && grant_client != CLIENT_W'(RESERVED);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      issued_handle_q <= cand_handle[grant_client];
      issued_job_q    <= cand_job[grant_client];
    end
  end

  assign other_count = other_prev_q + LIVE_W'(issued_other_q);

  // per-job counts are taken a cycle ahead for the handle the client offers next,
  // and a client whose handle changed otherwise waits one cycle for its count
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client

    always_comb begin
      job_now[c] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        job_now[c] = job_now[c] +
            LIVE_W'(slot_live[s] && slot_job_q[s] && slot_handle_q[s] == count_handle[c]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        job_prev_q[c]   <= '0;
        job_handle_q[c] <= '0;
      end else begin
        job_prev_q[c]   <= job_now[c];
        job_handle_q[c] <= count_handle[c];
      end
    end

    assign job_known[c] = job_handle_q[c] == cand_handle[c];
    assign job_count[c] = job_prev_q[c] +
        LIVE_W'(issued_q && issued_job_q && issued_handle_q == cand_handle[c]);

    always_comb begin
      eligible[c] = cand_valid[c] && slot_avail && id_avail;
      eligible[c] = eligible[c] && (!cand_job[c] || job_known[c] && job_count[c] < LIVE_W'(JOB_LIVE));
      if (c != RESERVED) begin
        eligible[c] = eligible[c] && other_count < LIVE_W'(SLOTS - 1);
      end
    end

  end

  // reserved client first where asked, then round-robin, with the address
  // channel gating only the result to keep it off the arbitration path
  always_comb begin
    chosen = 1'b0;
    rotated = 0;
    grant_client = rr_q;
    if (RESERVED_FIRST && eligible[RESERVED]) begin
      chosen = 1'b1;
      grant_client = CLIENT_W'(RESERVED);
    end
    for (int step = 0; step < CLIENTS; step++) begin
      rotated = int'(rr_q) + step;
      if (rotated >= CLIENTS) begin
        rotated = rotated - CLIENTS;
      end
      if (!chosen && eligible[rotated]) begin
        chosen = 1'b1;
        grant_client = CLIENT_W'(rotated);
      end
    end
    issue = chosen && addr_load;
    for (int c = 0; c < CLIENTS; c++) begin
      grant[c] = issue && grant_client == CLIENT_W'(c);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_q <= '0;
    end else if (issue) begin
      rr_q <= grant_client == CLIENT_W'(CLIENTS - 1) ? '0 : grant_client + 1'b1;
    end
  end

  hk_dma_ids #(
      .IDS(IDS)
  ) u_ids (
      .clk(clk),
      .rst_n(rst_n),
      .avail(id_avail),
      .id(id_pick),
      .take(issue),
      .release_valid(beat_valid_q && beat_last_q && beat_ours_q),
      .release_id(beat_id_q),
      .exhausted(ids_exhausted),
      .all_free(ids_free)
  );

  // address channel
  assign addr_accept = addr_valid_q && addr_ready;
  assign addr_load   = !addr_valid_q || addr_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addr_valid_q <= 1'b0;
    end else if (addr_load) begin
      addr_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      addr_id     <= AXI_ID_W'(id_pick);
      addr        <= {cand_addr[grant_client], BEAT_SHIFT'(0)};
      addr_len    <= 8'(cand_len[grant_client] - 1'b1);
      addr_slot_q <= slot_pick;
    end
  end

  assign addr_valid = addr_valid_q && rst_n;

  // response match on the bus, so the timer stops in the cycle of the last beat
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      hit[s] = resp_valid && rst_n && slot_state_q[s] == SLOT_ACTIVE &&
          slot_id_q[s] == ID_W'(resp_id);
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_timer
    hk_dma_timer u_timer (
        .clk(clk),
        .rst_n(rst_n),
        .start(addr_accept && addr_slot_q == SLOT_W'(s)),
        .stop(hit[s] && resp_last),
        .limit(limit),
        .expire(expire[s])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= resp_valid;
    end
  end

  // an ID above the issued range is never ours, so it is not returned to the free list
  always_ff @(posedge clk) begin
    beat_hit_q  <= hit;
    beat_id_q   <= ID_W'(resp_id);
    beat_err_q  <= resp_code == AXI_RESP_SLVERR || resp_code == AXI_RESP_DECERR;
    beat_last_q <= resp_last;
    beat_ours_q <= ALL_IDS || 32'(resp_id) < IDS;
  end

  // beat routing by slot
  always_comb begin
    beat_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (beat_hit_q[s]) begin
        beat_slot = SLOT_W'(s);
      end
    end
    beat_live = beat_valid_q && |beat_hit_q &&
        (slot_state_q[beat_slot] == SLOT_ACTIVE || slot_state_q[beat_slot] == SLOT_LAST);
    beat_end = beat_live && beat_last_q;
  end

  assign beat_err    = beat_err_q;
  assign beat_client = slot_client_q[beat_slot];
  assign beat_handle = slot_handle_q[beat_slot];

  // one expired slot is retired per cycle
  always_comb begin
    timeout_valid = 1'b0;
    timeout_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_state_q[s] == SLOT_EXPIRED) begin
        timeout_valid = 1'b1;
        timeout_slot  = SLOT_W'(s);
      end
    end
  end

  assign resp_end_valid = beat_end;
  assign resp_end_index = slot_ctx_q[beat_slot];
  assign resp_end_err   = slot_err_q[beat_slot] || beat_err_q;
  assign timeout_index  = slot_ctx_q[timeout_slot];

  // slot states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_state_q[s] <= SLOT_FREE;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (issue && slot_pick == SLOT_W'(s)) begin
          slot_state_q[s] <= SLOT_ISSUED;
        end else if (addr_accept && addr_slot_q == SLOT_W'(s)) begin
          slot_state_q[s] <= SLOT_ACTIVE;
        end else if (hit[s] && resp_last) begin
          slot_state_q[s] <= SLOT_LAST;
        end else if (expire[s]) begin
          slot_state_q[s] <= SLOT_EXPIRED;
        end else if (beat_end && beat_slot == SLOT_W'(s)) begin
          slot_state_q[s] <= SLOT_FREE;
        end else if (timeout_valid && timeout_slot == SLOT_W'(s)) begin
          slot_state_q[s] <= SLOT_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (issue && slot_pick == SLOT_W'(s)) begin
        slot_id_q[s]     <= id_pick;
        slot_client_q[s] <= grant_client;
        slot_ctx_q[s]    <= cand_ctx[grant_client];
        slot_handle_q[s] <= cand_handle[grant_client];
        slot_job_q[s]    <= cand_job[grant_client];
        slot_err_q[s]    <= 1'b0;
      end else if (beat_live && beat_slot == SLOT_W'(s)) begin
        slot_err_q[s] <= slot_err_q[s] || beat_err_q;
      end
    end
  end

endmodule
