module hk_crc_lane #(
    parameter int BUF_W  = 2,
    parameter int BYTE_W = 10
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
    input  logic             [                  7:0] chk_rd_data,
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

  typedef enum logic [2:0] {
    CHK_IDLE,
    CHK_CTX_REQ,
    CHK_CTX_WAIT,
    CHK_TABLE,
    CHK_READ,
    CHK_DRAIN,
    CHK_DONE
  } chk_state_e;

  chk_state_e              state_q;
  logic       [ BUF_W-1:0] buf_q;
  handle_t                 handle_q;
  logic       [BYTE_W-1:0] addr_q;
  logic       [BYTE_W-1:0] last_addr_q;
  logic                    data_valid_q;
  logic                    no_crc_q;
  logic                    killed;
  logic                    take;
  logic                    crc_load;
  logic                    crc_ready;
  logic                    crc_zero;
  logic       [       7:0] crc_byte;

  assign take = chk_valid && chk_ready;
  assign chk_ready = state_q == CHK_IDLE && rst_n;
  assign killed = kill[handle_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CHK_IDLE;
      data_valid_q <= 1'b0;
      chk_done <= 1'b0;
      chk_pass <= 1'b0;
    end else begin
      chk_done <= 1'b0;
      data_valid_q <= chk_rd_en;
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

  // job fields
  always_ff @(posedge clk) begin
    if (take) begin
      buf_q <= chk_buf;
      handle_q <= chk_handle;
    end
    if (state_q == CHK_CTX_WAIT && ctx_rsp_valid) begin
      no_crc_q <= ctx_crc_sel == CRC_NONE;
      addr_q <= BYTE_W'(ctx_filler >> 3);
      last_addr_q <= BYTE_W'((ctx_k >> 3) - 1'b1);
    end else if (chk_rd_en) begin
      addr_q <= addr_q + 1'b1;
    end
  end

  assign crc_load = state_q == CHK_CTX_WAIT && ctx_rsp_valid;

  // positions F to K - 1 in natural order, so bit 0 of a buffer byte goes first
  assign chk_rd_en = state_q == CHK_READ && !killed;
  assign chk_rd_addr = addr_q;
  assign crc_byte = {<<{chk_rd_data}};

  hk_crc_engine u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .load(crc_load),
      .crc_sel(ctx_crc_sel),
      .crc_poly(ctx_crc_poly),
      .byte_valid(data_valid_q),
      .byte_data(crc_byte),
      .ready(crc_ready),
      .zero(crc_zero)
  );

  assign chk_done_buf   = buf_q;
  assign ctx_req_valid  = state_q == CHK_CTX_REQ;
  assign ctx_req_handle = handle_q;

endmodule
