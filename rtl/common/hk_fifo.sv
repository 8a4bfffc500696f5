module hk_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  localparam int PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic               push;
  logic               pop;
  logic [  PTR_W-1:0] write_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_next;
  logic               in_ready_q;

  // no transfer is taken or offered while in reset
  assign in_ready = in_ready_q && rst_n;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign count = count_q;

  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      count_q <= '0;
      in_ready_q <= 1'b1;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q == LAST ? '0 : write_ptr_q + 1'b1;
      end
      count_q <= count_next;
      in_ready_q <= count_next != FULL;
    end
  end

  if (hk_ram_macro_pkg::use_flops(DEPTH, WIDTH)) begin : g_flop

    logic [WIDTH-1:0] mem         [DEPTH];
    logic [PTR_W-1:0] read_ptr_q;
    logic             out_valid_q;

    always_ff @(posedge clk) begin
      if (push) begin
        mem[write_ptr_q] <= in_data;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_ptr_q  <= '0;
        out_valid_q <= 1'b0;
      end else begin
        if (pop) begin
          read_ptr_q <= read_ptr_q == LAST ? '0 : read_ptr_q + 1'b1;
        end
        out_valid_q <= count_next != '0;
      end
    end

    assign out_valid = out_valid_q && rst_n;
    assign out_data  = mem[read_ptr_q];

  end else begin : g_ram

    // the word at the head sits in the read register of the RAM, so a pop issues the next read
    logic [  PTR_W-1:0] read_ptr_q;
    logic [COUNT_W-1:0] stored_q;
    logic [COUNT_W-1:0] stored_next;
    logic               stored_empty_q;
    logic               read;
    logic               out_valid_q;

    // the pointers are unknown until the first reset edge, so no read is issued in reset
    assign read = rst_n && !stored_empty_q && (!out_valid_q || out_ready);

    always_comb begin
      stored_next = stored_q;
      if (push && !read) begin
        stored_next = stored_q + 1'b1;
      end else if (read && !push) begin
        stored_next = stored_q - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_ptr_q <= '0;
        stored_q <= '0;
        stored_empty_q <= 1'b1;
        out_valid_q <= 1'b0;
      end else begin
        if (read) begin
          read_ptr_q <= read_ptr_q == LAST ? '0 : read_ptr_q + 1'b1;
        end
        stored_q <= stored_next;
        stored_empty_q <= stored_next == '0;
        if (read) begin
          out_valid_q <= 1'b1;
        end else if (out_ready) begin
          out_valid_q <= 1'b0;
        end
      end
    end

    hk_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk(clk),
        .rst_n(rst_n),
        .re(read),
        .raddr(read_ptr_q),
        .rdata(out_data),
        .we(push),
        .waddr(write_ptr_q),
        .wdata(in_data)
    );

    assign out_valid = out_valid_q && rst_n;

  end

endmodule
