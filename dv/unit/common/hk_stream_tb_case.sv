module hk_stream_tb_case #(
    parameter bit SKID = 1'b0,
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int CYCLES = 20000,
    parameter int MIN_RATE_PERMILLE = 1000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int PHASE_CYCLES = 500;
  localparam int RATE_WINDOW = 200;

  logic               rst_n;
  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  if (SKID) begin : g_skid
    hk_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid),
        .in_ready(in_ready),
        .in_data(in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data(out_data)
    );
    assign count = '0;
  end else begin : g_fifo
    hk_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid),
        .in_ready(in_ready),
        .in_data(in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data(out_data),
        .count(count)
    );
  end

  // reference queue
  logic [WIDTH-1:0] model         [$];
  int               cycle;
  int               phase;
  int               in_percent;
  int               out_percent;
  int               reset_left;
  int               resets;
  bit               first_cycle;
  bit               accepted;
  int               first_pushes;
  int               window_pops;
  int               window_cycles;
  int               pops;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      word[bit_index] = 1'($urandom);
    end
    return word;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors < 10) begin
      $display("FAIL %s %0dx%0d cycle %0d: %s", SKID ? "skid" : "fifo", WIDTH, DEPTH, cycle, what);
    end
  endtask

  // stimulus: phases of valid and ready rates, resets at random points
  always @(negedge clk) begin
    bit release_now;

    if (cycle % PHASE_CYCLES == 0) begin
      phase = (cycle / PHASE_CYCLES) % 5;
      case (phase)
        0: begin
          in_percent  = 100;
          out_percent = 100;
        end
        1: begin
          in_percent  = 90;
          out_percent = 30;
        end
        2: begin
          in_percent  = 30;
          out_percent = 90;
        end
        3: begin
          in_percent  = 100;
          out_percent = 5;
        end
        default: begin
          in_percent  = 60;
          out_percent = 60;
        end
      endcase
    end

    release_now = 1'b0;
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        release_now = 1'b1;
      end
    end else if (phase != 0 && $urandom_range(999) < 3) begin
      reset_left = $urandom_range(4, 1);
      rst_n <= 1'b0;
      resets++;
    end

    // a word offered stays until taken, as a producer would keep it
    if (!in_valid || accepted || !rst_n) begin
      in_valid <= $urandom_range(99) < in_percent;
      in_data  <= random_word();
    end
    out_ready <= $urandom_range(99) < out_percent;

    // the first cycle after reset always carries a push
    if (release_now) begin
      in_valid <= 1'b1;
    end
    first_cycle <= release_now;
  end

  always @(posedge clk) begin
    cycle++;
    accepted = in_valid && in_ready;
    if (!rst_n) begin
      checks++;
      if (in_ready || out_valid) begin
        fail("transfer offered in reset");
      end
      model.delete();
    end else begin
      if (!SKID) begin
        checks++;
        if (int'(count) != model.size()) begin
          fail($sformatf("count %0d, expected %0d", count, model.size()));
        end
      end
      if (in_valid && !in_ready && model.size() < DEPTH) begin
        fail("push refused with room");
      end
      if (out_valid && out_ready) begin
        checks++;
        pops++;
        window_pops++;
        if (model.size() == 0) begin
          fail("pop from an empty queue");
        end else if (out_data !== model.pop_front()) begin
          fail("data out of order");
        end
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end
    end

    if (first_cycle) begin
      checks++;
      first_pushes++;
      if (!(rst_n && in_valid && in_ready)) begin
        fail("no push in the first cycle after reset");
      end
    end

    // throughput with both sides always willing
    if (phase == 0 && rst_n && cycle % PHASE_CYCLES >= PHASE_CYCLES - RATE_WINDOW) begin
      window_cycles++;
      if (window_cycles == RATE_WINDOW) begin
        checks++;
        if (window_pops * 1000 < MIN_RATE_PERMILLE * RATE_WINDOW) begin
          fail($sformatf("%0d pops in %0d cycles", window_pops, RATE_WINDOW));
        end
      end
    end else begin
      window_cycles = 0;
      window_pops   = 0;
    end

    if (cycle == CYCLES) begin
      if (resets < 5 || first_pushes < 5 || pops < CYCLES / 8) begin
        fail($sformatf("weak run: %0d resets, %0d pops", resets, pops));
      end
      done = 1'b1;
    end
  end

  initial begin
    done = 1'b0;
    errors = 0;
    checks = 0;
    cycle = 0;
    phase = 0;
    in_percent = 100;
    out_percent = 100;
    reset_left = 3;
    resets = 0;
    first_cycle = 1'b0;
    accepted = 1'b0;
    first_pushes = 0;
    window_pops = 0;
    window_cycles = 0;
    pops = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
  end

endmodule
