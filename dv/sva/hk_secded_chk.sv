module hk_secded_chk #(
    parameter int DATA_W = 64,
    parameter int CODE_W = 72
) (
    input logic [CODE_W-1:0] code,
    input logic [DATA_W-1:0] data,
    input logic              single_err,
    input logic              double_err
);

  // reference code: hamming positions 1 to n, check bits at powers of two, overall parity on top
  function automatic int check_w(int data_w);
    int hamming_w = 0;
    while ((2 ** hamming_w) < data_w + hamming_w + 1) begin
      hamming_w++;
    end
    return hamming_w + 1;
  endfunction

  function automatic int data_position(int index);
    int count = -1;
    int position = 0;
    while (count < index) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        count++;
      end
    end
    return position;
  endfunction

  localparam int CHECK_W = check_w(DATA_W);
  localparam int HAMMING_W = CHECK_W - 1;
  localparam int LAST_POSITION = DATA_W + HAMMING_W;

  if (CODE_W != DATA_W + CHECK_W) begin : g_width
    $error(
        "hk_secded_dec: %0d code bits for %0d data bits, expected %0d",
        CODE_W,
        DATA_W,
        DATA_W + CHECK_W
    );
  end

  logic [DATA_W-1:0] stored;
  logic [DATA_W-1:0] flip;
  int                term     [DATA_W+HAMMING_W];
  int                syndrome;
  logic              parity;
  logic              clean;
  logic              single;
  logic              double;
  logic              beyond;

  assign stored = code[DATA_W-1:0];

  // syndrome class and the data that was written, for at most one flipped bit
  for (genvar index = 0; index < DATA_W; index++) begin : g_data
    localparam int POSITION = data_position(index);
    assign term[index] = code[index] ? POSITION : 0;
    assign flip[index] = single && syndrome == POSITION;
  end

  for (genvar check = 0; check < HAMMING_W; check++) begin : g_check
    assign term[DATA_W+check] = code[DATA_W+check] ? 1 << check : 0;
  end

  always_comb begin
    syndrome = 0;
    for (int index = 0; index < DATA_W + HAMMING_W; index++) begin
      syndrome = syndrome ^ term[index];
    end
  end

  assign parity = ^code;
  assign clean  = !parity && syndrome == 0;
  assign single = parity && syndrome <= LAST_POSITION;
  assign double = !parity && syndrome != 0;
  assign beyond = parity && syndrome > LAST_POSITION;

  // the decoder is combinational, so the checks are deferred to the end of the time step
  always_comb begin
    a_clean : assert final (!clean || !single_err && !double_err && data == stored);

    a_single : assert final (!single || single_err && !double_err && data == (stored ^ flip));

    // an even number of flips is flagged and never reported as corrected
    a_double : assert final (!double || double_err && !single_err);

    // three or more flips whose syndrome points past the word
    a_beyond : assert final (!beyond || double_err && !single_err);
  end

  // syndrome classes seen
  always_comb begin
    c_clean : cover final (clean);

    c_single : cover final (single);

    c_double : cover final (double);
  end

endmodule

bind hk_secded_dec hk_secded_chk #(
    .DATA_W(DATA_W),
    .CODE_W(CODE_W)
) u_hk_secded_chk (
    .code(code),
    .data(data),
    .single_err(single_err),
    .double_err(double_err)
);
