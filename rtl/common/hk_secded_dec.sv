module hk_secded_dec #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = hk_secded_pkg::secded_check_w(DATA_W),
    localparam int CODE_W  = DATA_W + CHECK_W
) (
    input  logic [CODE_W-1:0] code,
    output logic [DATA_W-1:0] data,
    output logic              single_err,
    output logic              double_err
);

  localparam int HAMMING_W = CHECK_W - 1;
  localparam int LAST_POSITION = DATA_W + HAMMING_W;

  logic [   DATA_W-1:0] code_data;
  logic [HAMMING_W-1:0] code_hamming;
  logic [HAMMING_W-1:0] syndrome;
  logic                 parity_err;
  logic                 syndrome_zero;
  logic                 syndrome_valid;

  assign code_data = code[DATA_W-1:0];
  assign code_hamming = code[CODE_W-2:DATA_W];

  // syndrome
  for (genvar check = 0; check < HAMMING_W; check++) begin : g_check
    localparam logic [DATA_W-1:0] MASK = DATA_W'(hk_secded_pkg::secded_mask(DATA_W, check));
    assign syndrome[check] = ^(code_data & MASK) ^ code_hamming[check];
  end

  assign parity_err = ^code;
  assign syndrome_zero = syndrome == '0;
  assign syndrome_valid = 32'(syndrome) <= LAST_POSITION;

  // odd weight with a syndrome past the last position can only be three or more flips
  assign single_err = parity_err && syndrome_valid;
  assign double_err = parity_err ? !syndrome_valid : !syndrome_zero;

  // correction
  for (genvar index = 0; index < DATA_W; index++) begin : g_fix
    localparam logic [HAMMING_W-1:0] POSITION = HAMMING_W'(hk_secded_pkg::secded_position(index));
    assign data[index] = code_data[index] ^ (parity_err && syndrome == POSITION);
  end

endmodule
