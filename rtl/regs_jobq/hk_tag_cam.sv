module hk_tag_cam
  import hk_pkg::*;
#(
    parameter  int SLOTS  = JOB_SLOTS,
    localparam int SLOT_W = $clog2(SLOTS)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              live,
    input  logic [ SLOTS-1:0] entry_valid,
    input  logic              insert_valid,
    input  logic [SLOT_W-1:0] insert_handle,
    input  tag_t              insert_tag,
    // burst header lookups
    input  logic              lookup_valid,
    output logic              lookup_ready,
    input  tag_t              lookup_tag,
    output logic              rsp_valid,
    output logic              rsp_hit,
    output logic [SLOT_W-1:0] rsp_handle,
    output logic [ SLOTS-1:0] bind_match,
    output logic              bind_valid,
    output logic [SLOT_W-1:0] bind_handle,
    // duplicate check of a job being posted
    input  tag_t              dup_tag,
    output logic              dup_hit
);

  tag_t              tag_q        [SLOTS];
  logic [ SLOTS-1:0] dup_match;
  logic              lookup;
  logic              lookup_q;
  tag_t              lookup_tag_q;
  logic              rsp_valid_q;
  logic              rsp_hit_q;
  logic [SLOT_W-1:0] rsp_handle_q;

  assign lookup_ready = live;
  assign lookup = lookup_valid && lookup_ready;

  always_ff @(posedge clk) begin
    if (insert_valid) begin
      tag_q[insert_handle] <= insert_tag;
    end
  end

  // the tag is registered first, then every entry is compared in one cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_q <= 1'b0;
    end else begin
      lookup_q <= lookup;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup) begin
      lookup_tag_q <= lookup_tag;
    end
  end

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      bind_match[i] = lookup_q && entry_valid[i] && tag_q[i] == lookup_tag_q;
      dup_match[i]  = entry_valid[i] && tag_q[i] == dup_tag;
    end
  end

  // a tag is posted at most once, so the match is one-hot
  always_comb begin
    bind_handle = '0;
    for (int i = 0; i < SLOTS; i++) begin
      bind_handle = bind_handle | (bind_match[i] ? SLOT_W'(i) : '0);
    end
  end

  assign bind_valid = |bind_match;
  assign dup_hit = |dup_match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_hit_q <= 1'b0;
      rsp_handle_q <= '0;
    end else begin
      rsp_valid_q <= lookup_q;
      rsp_hit_q <= bind_valid;
      rsp_handle_q <= bind_handle;
    end
  end

  assign rsp_valid = rsp_valid_q;
  assign rsp_hit = rsp_hit_q;
  assign rsp_handle = rsp_handle_q;

endmodule
