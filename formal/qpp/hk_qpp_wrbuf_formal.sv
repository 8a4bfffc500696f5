module hk_qpp_wrbuf_formal #(
    parameter int SEG = 20,
    parameter int WIN = 8
) (
    input logic       clk,
    input logic       data_in,
    input logic [7:0] pick_in,
    input logic       rd_adv_in,
    input logic       wr_adv_in
);

  localparam int DATA_W = 1;
  localparam int COUNT_W = 8;
  localparam int WIN_MAX = 4;
  localparam int WINDOWS = (SEG + WIN - 1) / WIN;

  logic [       7:0] cycle_q = '0;
  logic              rst_n;
  logic              restart;
  logic              rd_adv;
  logic              wr_adv;
  logic [DATA_W-1:0] wr_data;

  logic [       7:0] reads_q;
  logic [       7:0] writes_q;
  logic [       7:0] pick_q;
  logic              have_q;
  logic [DATA_W-1:0] captured_q;
  logic [       7:0] window_read_at_q[WINDOWS];
  logic [       7:0] windows_written;
  logic [       7:0] read_window;
  logic [       7:0] write_window;
  logic [       7:0] write_step;
  logic [       7:0] window_end;

  hk_qpp_wrbuf #(
      .DATA_W (DATA_W),
      .COUNT_W(COUNT_W),
      .WIN_MAX(WIN_MAX)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .restart(restart),
      .seg_len(COUNT_W'(SEG)),
      .win(hk_pkg::WIN_W'(WIN)),
      .rec_valid(rd_adv),
      .rec_data(data_in),
      .wr_adv(wr_adv),
      .wr_data(wr_data)
  );

  always_ff @(posedge clk) begin
    if (cycle_q != 8'hff) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign rst_n   = cycle_q != '0;
  assign restart = cycle_q == 8'd1;

  always_comb begin
    if (restart) begin
      assume (pick_in < 8'(SEG));
    end
  end

  // the schedule of a MAP engine: a window is written in reverse once it is read, no earlier
  // than three cycles after its last read, and reads stay within two windows of the writes
  assign read_window = reads_q / 8'(WIN);
  assign write_window = writes_q / 8'(WIN);
  assign windows_written = writes_q / 8'(WIN);
  assign window_end = (write_window + 1'b1) * 8'(WIN) > 8'(SEG) ? 8'(SEG) :
      (write_window + 1'b1) * 8'(WIN);
  assign write_step = window_end - 1'b1 - (writes_q - write_window * 8'(WIN));

  assign rd_adv = cycle_q > 8'd1 && reads_q < 8'(SEG) && rd_adv_in &&
      (read_window < 8'd3 || windows_written + 8'd2 >= read_window);
  assign wr_adv = cycle_q > 8'd1 && writes_q < 8'(SEG) && wr_adv_in && reads_q >= window_end &&
      cycle_q >= window_read_at_q[write_window] + 8'd3;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      reads_q  <= '0;
      writes_q <= '0;
      have_q   <= 1'b0;
      pick_q   <= pick_in;
    end else begin
      if (rd_adv) begin
        reads_q <= reads_q + 1'b1;
        if (reads_q == pick_q) begin
          have_q <= 1'b1;
          captured_q <= data_in;
        end
      end
      if (wr_adv) begin
        writes_q <= writes_q + 1'b1;
      end
    end
  end

  for (genvar w = 0; w < WINDOWS; w++) begin : g_window
    always_ff @(posedge clk) begin
      if (rd_adv && reads_q == 8'((w + 1) * WIN > SEG ? SEG - 1 : (w + 1) * WIN - 1)) begin
        window_read_at_q[w] <= cycle_q;
      end
    end
  end

  // every replayed entry is the one recorded for its step
  always_ff @(posedge clk) begin
    if (rst_n && wr_adv && write_step == pick_q) begin
      a_replay : assert (have_q && wr_data == captured_q);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_all_written : cover (writes_q == 8'(SEG));
    end
  end

  if (WINDOWS >= 3) begin : g_deep
    always_ff @(posedge clk) begin
      if (rst_n) begin
        c_two_ahead : cover (rd_adv && read_window == windows_written + 8'd2);
      end
    end
  end

endmodule
