module hk_proc_table
  import hk_softbuf_pkg::*;
#(
    localparam int PROCS  = hk_pkg::NUM_PROC,
    localparam int PROC_W = hk_pkg::PROC_W,
    localparam int SLOT_W = hk_pkg::SB_SLOT_W,
    localparam int READS  = 3,
    localparam int AHEAD  = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic        [READS-1:0][PROC_W-1:0] rd_proc,
    output proc_state_e [READS-1:0]             rd_state,
    output logic        [READS-1:0][SLOT_W-1:0] rd_slot,

    // registered reads, addressed one cycle ahead with this cycle's writes passed through
    input  logic        [AHEAD-1:0][PROC_W-1:0] ahead_proc,
    output proc_state_e [AHEAD-1:0]             ahead_state_q,
    output logic        [AHEAD-1:0][SLOT_W-1:0] ahead_slot_q,

    input logic                     wr_valid,
    input logic        [PROC_W-1:0] wr_proc,
    input proc_state_e              wr_state,
    input logic        [SLOT_W-1:0] wr_slot,

    // where a spilled image was written, read ahead like the state
    input  logic                                        loc_wr_valid,
    input  logic [       PROC_W-1:0]                    loc_wr_proc,
    input  logic [ SPILL_ADDR_W-1:0]                    loc_wr_addr,
    input  logic [IMAGE_WORDS_W-1:0]                    loc_wr_words,
    output logic [        AHEAD-1:0][ SPILL_ADDR_W-1:0] ahead_addr_q,
    output logic [        AHEAD-1:0][IMAGE_WORDS_W-1:0] ahead_words_q
);

  proc_state_e [PROCS-1:0]                    state_q;
  logic        [PROCS-1:0][       SLOT_W-1:0] slot_q;
  logic        [PROCS-1:0][ SPILL_ADDR_W-1:0] loc_addr_q;
  logic        [PROCS-1:0][IMAGE_WORDS_W-1:0] loc_words_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < PROCS; p++) begin
        state_q[p] <= PROC_EMPTY;
        slot_q[p]  <= '0;
      end
    end else if (wr_valid) begin
      state_q[wr_proc] <= wr_state;
      slot_q[wr_proc]  <= wr_slot;
    end
  end

  // read only in PROC_SPILLED, which reset leaves no process in
  always_ff @(posedge clk) begin
    if (rst_n && loc_wr_valid) begin
      loc_addr_q[loc_wr_proc]  <= loc_wr_addr;
      loc_words_q[loc_wr_proc] <= loc_wr_words;
    end
  end

  always_comb begin
    for (int port = 0; port < READS; port++) begin
      rd_state[port] = state_q[rd_proc[port]];
      rd_slot[port]  = slot_q[rd_proc[port]];
    end
  end

  // An ahead read holds the entry of the process named a cycle earlier, with that cycle's write,
  // so it equals a direct read when its user names the process it is about to register.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_state_q <= '{default: PROC_EMPTY};
      ahead_slot_q  <= '0;
    end else begin
      for (int port = 0; port < AHEAD; port++) begin
        if (wr_valid && wr_proc == ahead_proc[port]) begin
          ahead_state_q[port] <= wr_state;
          ahead_slot_q[port]  <= wr_slot;
        end else begin
          ahead_state_q[port] <= state_q[ahead_proc[port]];
          ahead_slot_q[port]  <= slot_q[ahead_proc[port]];
        end
      end
    end
  end

  // Locations have no reset, so their ahead reads load in reset too and match the table from
  // the first cycle after it. No spill starts in reset, so the pass-through needs no reset term.
  always_ff @(posedge clk) begin
    for (int port = 0; port < AHEAD; port++) begin
      if (loc_wr_valid && loc_wr_proc == ahead_proc[port]) begin
        ahead_addr_q[port]  <= loc_wr_addr;
        ahead_words_q[port] <= loc_wr_words;
      end else begin
        ahead_addr_q[port]  <= loc_addr_q[ahead_proc[port]];
        ahead_words_q[port] <= loc_words_q[ahead_proc[port]];
      end
    end
  end

endmodule
