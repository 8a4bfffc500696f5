module hk_demap_queue #(
    parameter int WIDTH = 25,
    parameter int DEPTH = 16
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             flush,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic             out_valid,
    input  logic             pop,
    output logic [WIDTH-1:0] out_data
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic [  WIDTH-1:0] mem         [DEPTH];
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               out_valid_q;
  logic [COUNT_W-1:0] count_next;

  // the caller keeps pushes within the free entries
  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q == LAST ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q == LAST ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_next;
      out_valid_q <= count_next != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      mem[write_ptr_q] <= push_data;
    end
  end

  assign out_valid = out_valid_q && rst_n;
  assign out_data  = mem[read_ptr_q];

endmodule
