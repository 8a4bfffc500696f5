module hk_crc_lane #(
    parameter int BUF_W  = 2,
    parameter int BYTE_W = 10,
    parameter int CHK_W  = 8
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic             [hk_pkg::JOB_SLOTS-1:0] kill,
    // check requests
    input  logic                                     chk_valid,
    output logic                                     chk_ready,
    input  logic             [            BUF_W-1:0] chk_buf,
    input  hk_pkg::handle_t                          chk_handle,
    output logic                                     chk_rd_en,
    output logic             [           BYTE_W-1:0] chk_rd_addr,
    input  logic             [            CHK_W-1:0] chk_rd_data,
    output logic                                     chk_done,
    output logic             [            BUF_W-1:0] chk_done_buf,
    output logic                                     chk_pass,
    // job context
    output logic                                     ctx_req_valid,
    input  logic                                     ctx_req_ready,
    output hk_pkg::handle_t                          ctx_req_handle,
    input  logic                                     ctx_rsp_valid,
    input  logic             [      hk_pkg::K_W-1:0] ctx_k,
    input  logic             [      hk_pkg::K_W-1:0] ctx_filler,
    input  hk_pkg::crc_sel_e                         ctx_crc_sel,
    input  logic             [                 31:0] ctx_crc_poly
);

  import hk_pkg::*;

  localparam int WORD_SHIFT = $clog2(CHK_W);
  localparam int WORD_BYTES = CHK_W / 8;
  localparam int BYTES_W = $clog2(WORD_BYTES + 1);

  typedef enum logic [2:0] {
    CHK_IDLE,
    CHK_CTX_REQ,
    CHK_CTX_WAIT,
    CHK_TABLE,
    CHK_READ,
    CHK_DRAIN,
    CHK_DONE
  } chk_state_e;

  chk_state_e               state_q;
  logic       [  BUF_W-1:0] buf_q;
  handle_t                  handle_q;
  logic       [ BYTE_W-1:0] addr_q;
  logic       [ BYTE_W-1:0] last_addr_q;
  logic       [BYTES_W-1:0] lead_bytes_q;
  logic       [BYTES_W-1:0] tail_bytes_q;
  logic                     first_read_q;
  logic                     data_valid_q;
  logic                     data_first_q;
  logic                     data_last_q;
  logic       [  CHK_W-1:0] word_masked;
  logic       [BYTES_W-1:0] step_bytes;
  logic                     no_crc_q;
  logic                     killed;
  logic                     take;
  logic                     crc_load;
  logic                     crc_ready;
  logic                     crc_zero;
  logic       [  CHK_W-1:0] crc_word;

  assign take = chk_valid && chk_ready;
  assign chk_ready = state_q == CHK_IDLE && rst_n;
  assign killed = kill[handle_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CHK_IDLE;
      data_valid_q <= 1'b0;
      data_first_q <= 1'b0;
      data_last_q <= 1'b0;
      chk_done <= 1'b0;
      chk_pass <= 1'b0;
    end else begin
      chk_done <= 1'b0;
      data_valid_q <= chk_rd_en;
      data_first_q <= chk_rd_en && first_read_q;
      data_last_q <= chk_rd_en && addr_q == last_addr_q;
      case (state_q)
        CHK_IDLE: begin
          if (take) begin
            state_q <= CHK_CTX_REQ;
          end
        end
        CHK_CTX_REQ: begin
          if (ctx_req_ready) begin
            state_q <= CHK_CTX_WAIT;
          end
        end
        // the response is taken even for a killed job, because responses come in order
        CHK_CTX_WAIT: begin
          if (ctx_rsp_valid) begin
            state_q <= ctx_crc_sel == CRC_NONE || killed ? CHK_DONE : CHK_TABLE;
          end
        end
        CHK_TABLE: begin
          if (killed) begin
            state_q <= CHK_DONE;
          end else if (crc_ready) begin
            state_q <= CHK_READ;
          end
        end
        CHK_READ: begin
          if (killed) begin
            state_q <= CHK_DONE;
          end else if (addr_q == last_addr_q) begin
            state_q <= CHK_DRAIN;
          end
        end
        CHK_DRAIN: begin
          if (!data_valid_q) begin
            state_q <= CHK_DONE;
          end
        end
        CHK_DONE: begin
          state_q  <= CHK_IDLE;
          chk_done <= 1'b1;
          chk_pass <= !no_crc_q && !killed && crc_zero;
        end
        default: state_q <= CHK_IDLE;
      endcase
    end
  end

  // Job fields. Words run from the one holding F to the one holding K - 1. F and K
  // are multiples of 8 only, so the first word can start with filler bits and the
  // last word can end early.
  always_ff @(posedge clk) begin
    if (take) begin
      buf_q <= chk_buf;
      handle_q <= chk_handle;
    end
    if (state_q == CHK_CTX_WAIT && ctx_rsp_valid) begin
      no_crc_q <= ctx_crc_sel == CRC_NONE;
      addr_q <= BYTE_W'(ctx_filler >> WORD_SHIFT);
      last_addr_q <= BYTE_W'((ctx_k - 1'b1) >> WORD_SHIFT);
      lead_bytes_q <= BYTES_W'((ctx_filler & K_W'(CHK_W - 1)) >> 3);
      tail_bytes_q <= BYTES_W'((((ctx_k - 1'b1) & K_W'(CHK_W - 1)) >> 3) + 1'b1);
      first_read_q <= 1'b1;
    end else if (chk_rd_en) begin
      addr_q <= addr_q + 1'b1;
      first_read_q <= 1'b0;
    end
  end

  assign crc_load = state_q == CHK_CTX_WAIT && ctx_rsp_valid;

  // Positions F to K - 1 in natural order, so bit 0 of a buffer word goes first.
  // Filler bits of the first word are cleared, which leaves the remainder unchanged
  // because it starts at zero.
  assign chk_rd_en = state_q == CHK_READ && !killed;
  assign chk_rd_addr = addr_q;

  always_comb begin
    word_masked = chk_rd_data;
    for (int b = 0; b < WORD_BYTES; b++) begin
      if (data_first_q && BYTES_W'(b) < lead_bytes_q) begin
        word_masked[8*b+:8] = '0;
      end
    end
  end

  assign crc_word   = {<<{word_masked}};
  assign step_bytes = data_last_q ? tail_bytes_q : BYTES_W'(WORD_BYTES);

  hk_crc_engine #(
      .DATA_W(CHK_W)
  ) u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .load(crc_load),
      .crc_sel(ctx_crc_sel),
      .crc_poly(ctx_crc_poly),
      .data_valid(data_valid_q),
      .data_bytes(step_bytes),
      .data(crc_word),
      .ready(crc_ready),
      .zero(crc_zero)
  );

  assign chk_done_buf   = buf_q;
  assign ctx_req_valid  = state_q == CHK_CTX_REQ;
  assign ctx_req_handle = handle_q;

endmodule
