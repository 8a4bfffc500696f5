module hk_dma_ids #(
    parameter  int IDS  = 64,
    localparam int ID_W = $clog2(IDS)
) (
    input  logic            clk,
    input  logic            rst_n,
    output logic            avail,
    output logic [ID_W-1:0] id,
    input  logic            take,
    input  logic            release_valid,
    input  logic [ID_W-1:0] release_id,
    output logic            exhausted,
    output logic            all_free
);

  localparam int COUNT_W = $clog2(IDS + 1);

  logic [   ID_W-1:0] free_list_q[IDS];
  logic [   ID_W-1:0] head_q;
  logic [   ID_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;
  logic [    IDS-1:0] reserved_q;
  logic               put;

  // a response on an ID that is not reserved is ignored, to keep duplicates out of the list
  assign put = release_valid && reserved_q[release_id];
  assign avail = count_q != '0;
  assign exhausted = count_q == '0;
  assign all_free = count_q == COUNT_W'(IDS);
  assign id = free_list_q[head_q];

  // free list, full of every ID out of reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        free_list_q[i] <= ID_W'(i);
      end
      head_q <= '0;
      tail_q <= '0;
      count_q <= COUNT_W'(IDS);
      reserved_q <= '0;
    end else begin
      if (take) begin
        head_q <= head_q + 1'b1;
      end
      if (put) begin
        free_list_q[tail_q] <= release_id;
        tail_q <= tail_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(put) - COUNT_W'(take);
      for (int i = 0; i < IDS; i++) begin
        if (take && id == ID_W'(i)) begin
          reserved_q[i] <= 1'b1;
        end else if (put && release_id == ID_W'(i)) begin
          reserved_q[i] <= 1'b0;
        end
      end
    end
  end

endmodule
