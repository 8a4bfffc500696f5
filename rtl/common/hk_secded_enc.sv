module hk_secded_enc #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = hk_secded_pkg::secded_check_w(DATA_W),
    localparam int CODE_W  = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  localparam int HAMMING_W = CHECK_W - 1;

  logic [HAMMING_W-1:0] hamming;

  for (genvar check = 0; check < HAMMING_W; check++) begin : g_check
    localparam logic [DATA_W-1:0] MASK = DATA_W'(hk_secded_pkg::secded_mask(DATA_W, check));
    assign hamming[check] = ^(data & MASK);
  end

  assign code = {^{hamming, data}, hamming, data};

endmodule
