module hk_map_lint
  import hk_pkg::*;
#(
    parameter  int LLR_W = 6,
    parameter  int L_MAX = 1024,
    parameter  int RADIX = 2,
    localparam int EXT_W = LLR_W + 1,
    localparam int MET_W = met_w(LLR_W, RADIX),
    localparam int STEPS = radix_steps(RADIX)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [           2:0]            cfg_nu,
    input  logic [           4:0]            cfg_fb,
    input  logic [           4:0]            cfg_ff,
    input  logic [       K_W-1:0]            cfg_seg_len,
    input  logic [     WIN_W-1:0]            cfg_win,
    input  logic                             cfg_dec,
    input  logic                             cfg_uniform,
    input  logic                             cfg_first,
    input  logic                             cfg_last,
    input  logic                             cfg_term,
    input  logic [   SCALE_W-1:0]            cfg_ext_scale,
    input  logic [    MAX_NU-1:0][LLR_W-1:0] cfg_tail_ls,
    input  logic [    MAX_NU-1:0][LLR_W-1:0] cfg_tail_lp,
    input  logic                             cfg_db,
    input  logic [           4:0]            cfg_fb2,
    input  logic [           5:0]            cfg_fy,
    input  logic [           5:0]            cfg_fw,
    input  logic                             hi_start,
    input  logic                             en,
    input  logic                             flush,
    input  logic                             xchg,
    input  logic                             step_valid,
    input  logic [     STEPS-1:0][LLR_W-1:0] step_ls,
    input  logic [     STEPS-1:0][EXT_W-1:0] step_la,
    input  logic [     STEPS-1:0][LLR_W-1:0] step_lp,
    input  logic [         EXT_W-1:0]            step_la_third,
    output logic                             out_valid,
    output logic [       K_W-1:0]            out_step,
    output logic [     STEPS-1:0][EXT_W-1:0] out_le,
    output logic [     STEPS-1:0]            out_hd,
    output logic [         EXT_W-1:0]            out_le_third,
    output logic                             hi_done,
    output logic [MAX_STATES-1:0][MET_W-1:0] alpha_out,
    output logic [MAX_STATES-1:0][MET_W-1:0] beta_out,
    input  logic [MAX_STATES-1:0][MET_W-1:0] alpha_in,
    input  logic [MAX_STATES-1:0][MET_W-1:0] beta_in
);

  hk_engine_if #(
      .LLR_W(LLR_W),
      .RADIX(RADIX)
  ) eng ();

  assign eng.cfg_nu = cfg_nu;
  assign eng.cfg_fb = cfg_fb;
  assign eng.cfg_ff = cfg_ff;
  assign eng.cfg_seg_len = cfg_seg_len;
  assign eng.cfg_win = cfg_win;
  assign eng.cfg_dec = cfg_dec;
  assign eng.cfg_uniform = cfg_uniform;
  assign eng.cfg_first = cfg_first;
  assign eng.cfg_last = cfg_last;
  assign eng.cfg_term = cfg_term;
  assign eng.cfg_ext_scale = cfg_ext_scale;
  assign eng.cfg_tail_ls = cfg_tail_ls;
  assign eng.cfg_tail_lp = cfg_tail_lp;
  assign eng.hi_start = hi_start;
  assign eng.en = en;
  assign eng.flush = flush;
  assign eng.xchg = xchg;
  assign eng.step_valid = step_valid;
  assign eng.step_ls = step_ls;
  assign eng.step_la = step_la;
  assign eng.step_lp = step_lp;
  assign eng.alpha_in = alpha_in;
  assign eng.beta_in = beta_in;

  assign eng.cfg_db = cfg_db;
  assign eng.cfg_fb2 = cfg_fb2;
  assign eng.cfg_fy = cfg_fy;
  assign eng.cfg_fw = cfg_fw;
  assign eng.step_la_third = step_la_third;

  assign out_valid = eng.out_valid;
  assign out_step = eng.out_step;
  assign out_le = eng.out_le;
  assign out_hd = eng.out_hd;
  assign out_le_third = eng.out_le_third;
  assign hi_done = eng.hi_done;
  assign alpha_out = eng.alpha_out;
  assign beta_out = eng.beta_out;

  hk_map #(
      .LLR_W(LLR_W),
      .L_MAX(L_MAX),
      .RADIX(RADIX)
  ) u_map (
      .clk  (clk),
      .rst_n(rst_n),
      .eng  (eng)
  );

endmodule
