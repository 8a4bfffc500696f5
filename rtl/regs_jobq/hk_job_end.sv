module hk_job_end
  import hk_jobq_pkg::*;
#(
    parameter  int SLOTS   = hk_pkg::JOB_SLOTS,
    parameter  int SOURCES = END_SOURCES,
    localparam int SLOT_W  = $clog2(SLOTS),
    localparam int COUNT_W = $clog2(SLOTS + 1),
    localparam int PUSH_W  = $clog2(SOURCES + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic     [SOURCES-1:0] src_valid,
    input  logic     [ SLOT_W-1:0] src_handle    [SOURCES],
    input  end_rec_t               src_rec       [SOURCES],
    input  logic     [  SLOTS-1:0] busy,
    input  logic     [  SLOTS-1:0] ended,
    output logic     [SOURCES-1:0] effective,
    output logic                   ordered_valid,
    output logic     [ SLOT_W-1:0] ordered_handle,
    output end_rec_t               ordered_rec
);

  // The ends of one cycle take consecutive queue entries, so with the entries interleaved over
  // banks each bank is written by at most one end per cycle and needs one write port.
  localparam int DEPTH = 1 << SLOT_W;
  localparam int SOURCE_BANKS = 1 << $clog2(SOURCES);
  localparam int BANKS = SOURCE_BANKS < DEPTH ? SOURCE_BANKS : DEPTH;
  localparam int BANK_W = BANKS > 1 ? $clog2(BANKS) : 1;
  localparam int ROWS = DEPTH / BANKS;
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  // the ends of one cycle have distinct handles, so there are no more of them than entries
  localparam int PUSH_MAX = SOURCES < DEPTH ? SOURCES : DEPTH;

  // the bank crossbar ORs the writers of a bank, so two ends of one cycle must never share one
  if (PUSH_MAX > BANKS) begin : g_bank_check
    $error("hk_job_end: more ends per cycle than queue banks");
  end

  typedef struct packed {
    logic [SLOT_W-1:0] handle;
    end_rec_t          rec;
  } entry_t;

  entry_t                 entry_q         [  BANKS] [ROWS];
  logic     [ SLOT_W-1:0] head_q;
  logic     [ SLOT_W-1:0] tail_q;
  logic     [COUNT_W-1:0] count_q;
  logic     [ PUSH_W-1:0] pushes;
  logic     [ SLOT_W-1:0] slot_addr       [SOURCES];
  logic     [  BANKS-1:0] bank_we;
  logic     [  ROW_W-1:0] bank_row        [  BANKS];
  entry_t                 bank_entry      [  BANKS];
  entry_t                 head_entry;
  logic                   pop;
  logic                   ordered_valid_q;
  entry_t                 ordered_q;
  logic     [SOURCES-1:0] staged_q;
  logic     [ SLOT_W-1:0] staged_handle_q [SOURCES];
  end_rec_t               staged_rec_q    [SOURCES];

  // first request per handle, only for a live job that has not ended
  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      effective[i] = src_valid[i] && busy[src_handle[i]] && !ended[src_handle[i]];
      for (int j = 0; j < i; j++) begin
        if (src_valid[j] && src_handle[j] == src_handle[i]) begin
          effective[i] = 1'b0;
        end
      end
    end
  end

  // The ends are registered before they take queue entries, because the event logic of the
  // units ends in this cycle. The job table marks a job ended from effective at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_q <= '0;
    end else begin
      staged_q <= effective;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SOURCES; i++) begin
      staged_handle_q[i] <= src_handle[i];
      staged_rec_q[i] <= src_rec[i];
    end
  end

  // ends of one cycle go in source order
  always_comb begin
    pushes = '0;
    for (int i = 0; i < SOURCES; i++) begin
      slot_addr[i] = tail_q + SLOT_W'(pushes);
      pushes = pushes + PUSH_W'(staged_q[i]);
    end
  end

  // bank crossbar
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_we[b] = 1'b0;
      bank_row[b] = '0;
      bank_entry[b] = '0;
      for (int i = 0; i < SOURCES; i++) begin
        if (staged_q[i] && (BANKS == 1 || BANK_W'(slot_addr[i]) == BANK_W'(b))) begin
          bank_we[b] = 1'b1;
          bank_row[b] = bank_row[b] | ROW_W'(slot_addr[i] >> BANK_W);
          bank_entry[b] = bank_entry[b] | {staged_handle_q[i], staged_rec_q[i]};
        end
      end
    end
  end

  // each handle is queued at most once, so the queue never overflows
  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        if (bank_we[b] && bank_row[b] == ROW_W'(r)) begin
          entry_q[b][r] <= bank_entry[b];
        end
      end
    end
  end

  assign head_entry = entry_q[BANKS==1?0 : BANK_W'(head_q)][ROW_W'(head_q>>BANK_W)];

  // An end staged while the queue is empty leaves in the cycle in which it is written, so the
  // staging adds no cycle to its record. The queue is empty only when head and tail meet, so
  // that end is the one that the crossbar writes at the head.
  assign pop = count_q != '0 || staged_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      ordered_valid_q <= 1'b0;
    end else begin
      tail_q <= tail_q + SLOT_W'(pushes);
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(pushes) - COUNT_W'(pop);
      ordered_valid_q <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      ordered_q <= count_q != '0 ? head_entry : bank_entry[BANKS==1?0 : BANK_W'(head_q)];
    end
  end

  assign ordered_valid  = ordered_valid_q;
  assign ordered_handle = ordered_q.handle;
  assign ordered_rec    = ordered_q.rec;

endmodule
