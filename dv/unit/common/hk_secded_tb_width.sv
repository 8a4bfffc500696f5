module hk_secded_tb_width #(
    parameter int DATA_W = 8,
    parameter int WORDS  = 12
) (
    output logic done,
    output int   errors,
    output int   checks
);

  // reference code: hamming positions 1..n, check bits at powers of two, parity on top
  function automatic int model_check_w(int data_w);
    int hamming_w = 0;
    while ((2 ** hamming_w) < data_w + hamming_w + 1) begin
      hamming_w = hamming_w + 1;
    end
    return hamming_w + 1;
  endfunction

  localparam int CHECK_W = model_check_w(DATA_W);
  localparam int CODE_W = DATA_W + CHECK_W;
  localparam int HAMMING_W = CHECK_W - 1;

  function automatic logic [CODE_W-1:0] model_encode(logic [DATA_W-1:0] data);
    int syndrome = 0;
    int index = 0;
    logic [HAMMING_W-1:0] hamming;
    for (int position = 1; index < DATA_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (data[index]) begin
          syndrome = syndrome ^ position;
        end
        index++;
      end
    end
    hamming = HAMMING_W'(syndrome);
    return {(^data) ^ (^hamming), hamming, data};
  endfunction

  logic [DATA_W-1:0] data_in;
  logic [CODE_W-1:0] code_out;
  logic [CODE_W-1:0] code_in;
  logic [DATA_W-1:0] data_out;
  logic              single_err;
  logic              double_err;

  hk_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data_in),
      .code(code_out)
  );

  hk_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code(code_in),
      .data(data_out),
      .single_err(single_err),
      .double_err(double_err)
  );

  task automatic expect_decode(logic [DATA_W-1:0] data, logic [CODE_W-1:0] code, bit single,
                               bit double, string what);
    code_in = code;
    #1;
    checks++;
    if (single_err !== single || double_err !== double || (!double && data_out !== data)) begin
      errors++;
      if (errors < 10) begin
        $display("FAIL secded %0d %s: code %h data %h flags %b%b, expected data %h flags %b%b",
                 DATA_W, what, code, data_out, single_err, double_err, data, single, double);
      end
    end
  endtask

  initial begin
    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] code;
    done   = 1'b0;
    errors = 0;
    checks = 0;
    #1;

    if ($bits(code_out) != CODE_W) begin
      errors++;
      $display("FAIL secded %0d: code width %0d, expected %0d", DATA_W, $bits(code_out), CODE_W);
    end else begin
      for (int word = 0; word < WORDS; word++) begin
        case (word)
          0: data = '0;
          1: data = '1;
          2: data = DATA_W'(1);
          default: begin
            for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
              data[bit_index] = 1'($urandom);
            end
          end
        endcase

        // encoder against the reference
        data_in = data;
        #1;
        code = model_encode(data);
        checks++;
        if (code_out !== code) begin
          errors++;
          $display("FAIL secded %0d: data %h code %h, expected %h", DATA_W, data, code_out, code);
        end

        expect_decode(data, code, 1'b0, 1'b0, "clean");

        // every single flip corrected
        for (int first = 0; first < CODE_W; first++) begin
          expect_decode(data, code ^ (CODE_W'(1) << first), 1'b1, 1'b0, "single");
        end

        // every double flip detected
        for (int first = 0; first < CODE_W; first++) begin
          for (int second = first + 1; second < CODE_W; second++) begin
            expect_decode(data, code ^ (CODE_W'(1) << first) ^ (CODE_W'(1) << second), 1'b0, 1'b1,
                          "double");
          end
        end
      end
    end

    $display("secded data %0d check %0d: %0d checks, %0d errors", DATA_W, CHECK_W, checks, errors);
    done = 1'b1;
  end

endmodule
