module hk_enc_label
  import hk_pkg::*;
  import hk_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // settings, taken with start
    input logic           start,
    input logic [    2:0] cfg_qm,
    input logic [E_W-1:0] cfg_e,

    // the job is held and not killed
    input logic live,
    // a kill detaches the job, which owes a closing beat once it has presented one
    input logic detach,
    // the job whose done event went out in the previous cycle is killed, and its whole block owes
    // a closing beat
    input logic done_killed,

    // transmitted bits
    input  logic                     chunk_valid,
    output logic                     chunk_ready,
    input  logic [      CHUNK_W-1:0] chunk_bits,
    input  logic [CHUNK_COUNT_W-1:0] chunk_count,

    // the job's last label was taken
    output logic last_taken,

    // label stream
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [LBL_TDATA_W-1:0] m_axis_tdata,
    output logic                   m_axis_tuser,
    output logic                   m_axis_tlast
);

  localparam int ACC_W = 2 * CHUNK_W;
  localparam int FILL_W = $clog2(ACC_W + 1);
  localparam int LABELS_DEPTH = 2;
  localparam int LABEL_DATA_W = LABEL_W + 1;

  // bit packer
  logic [                 ACC_W-1:0] acc_q;
  logic [                FILL_W-1:0] fill_q;
  logic [                   E_W-1:0] bits_left_q;
  logic [                       2:0] qm_q;
  logic                              pack;
  logic [               LABEL_W-1:0] label;
  logic                              label_last;
  logic [                 ACC_W-1:0] acc_packed;
  logic [                FILL_W-1:0] fill_packed;
  logic                              absorb;

  // label queue
  logic                              queue_rst_n;
  logic                              queue_in_ready;
  logic                              queue_valid;
  logic                              queue_pop;
  logic [          LABEL_DATA_W-1:0] queue_out;
  logic [$clog2(LABELS_DEPTH+1)-1:0] queue_count;

  // output register, which keeps a presented beat until it is taken
  logic                              out_valid_q;
  logic [               LABEL_W-1:0] out_label_q;
  logic                              out_user_q;
  logic                              out_last_q;
  logic                              out_owned_q;
  logic                              load;
  logic                              presented_q;
  logic                              closing_q;

  // pack Qm bits into a label, the first bit most significant
  assign pack = fill_q >= FILL_W'(qm_q) && bits_left_q != '0 && queue_in_ready;
  assign label_last = bits_left_q == E_W'(qm_q);

  always_comb begin
    case (qm_q)
      3'd2: label = LABEL_W'(acc_q[ACC_W-1-:2]);
      3'd3: label = LABEL_W'(acc_q[ACC_W-1-:3]);
      default: label = acc_q[ACC_W-1-:4];
    endcase
  end

  assign acc_packed = pack ? acc_q << qm_q : acc_q;
  assign fill_packed = pack ? fill_q - FILL_W'(qm_q) : fill_q;
  assign absorb = chunk_valid && fill_packed <= FILL_W'(ACC_W - CHUNK_W);
  assign chunk_ready = absorb;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fill_q <= '0;
      bits_left_q <= '0;
    end else if (start) begin
      fill_q <= '0;
      bits_left_q <= cfg_e;
    end else begin
      fill_q <= fill_packed + (absorb ? FILL_W'(chunk_count) : '0);
      if (pack) bits_left_q <= bits_left_q - E_W'(qm_q);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      qm_q <= cfg_qm;
    end
    // bits below the fill level must be zero, because chunks are merged with an or
    if (start || flush) begin
      acc_q <= '0;
    end else if (absorb) begin
      acc_q <= acc_packed | ({chunk_bits, CHUNK_W'(0)} >> fill_packed);
    end else begin
      acc_q <= acc_packed;
    end
  end

  // a short queue keeps the packer off the tready path
  assign queue_rst_n = rst_n && !flush;

  hk_fifo #(
      .WIDTH(LABEL_DATA_W),
      .DEPTH(LABELS_DEPTH)
  ) u_labels (
      .clk(clk),
      .rst_n(queue_rst_n),
      .in_valid(pack),
      .in_ready(queue_in_ready),
      .in_data({label_last, label}),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data(queue_out),
      .count(queue_count)
  );

  // output register, the closing beat first
  assign load = !out_valid_q || m_axis_tready;
  assign queue_pop = load && !closing_q && live && queue_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_owned_q <= 1'b0;
    end else begin
      if (load) begin
        out_valid_q <= closing_q || queue_pop;
        out_owned_q <= queue_pop;
      end else if (detach) begin
        out_owned_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_label_q <= closing_q ? '0 : queue_out[LABEL_W-1:0];
      out_last_q  <= closing_q || queue_out[LABEL_W];
      out_user_q  <= closing_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      presented_q <= 1'b0;
      closing_q   <= 1'b0;
    end else begin
      if (flush) begin
        presented_q <= 1'b0;
      end else if (queue_pop) begin
        presented_q <= 1'b1;
      end
      if ((detach && presented_q) || done_killed) begin
        closing_q <= 1'b1;
      end else if (load) begin
        closing_q <= 1'b0;
      end
    end
  end

  assign last_taken = out_valid_q && m_axis_tready && out_owned_q && out_last_q;

  assign m_axis_tvalid = out_valid_q && rst_n;
  assign m_axis_tdata = LBL_TDATA_W'(out_label_q);
  assign m_axis_tuser = out_user_q;
  assign m_axis_tlast = out_last_q;

  logic unused_queue;
  assign unused_queue = ^queue_count;

endmodule
