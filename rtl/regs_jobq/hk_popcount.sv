module hk_popcount #(
    parameter  int WIDTH   = 64,
    localparam int COUNT_W = $clog2(WIDTH + 1),
    localparam int LEAVES  = 1 << $clog2(WIDTH)
) (
    input  logic [  WIDTH-1:0] bits,
    output logic [COUNT_W-1:0] count
);

  // adder tree, pairs summed level by level
  logic [COUNT_W-1:0] node[LEAVES];

  always_comb begin
    for (int i = 0; i < LEAVES; i++) begin
      node[i] = i < WIDTH ? COUNT_W'(bits[i]) : '0;
    end
    for (int width = LEAVES / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        node[i] = node[2*i] + node[2*i+1];
      end
    end
    count = node[0];
  end

endmodule
