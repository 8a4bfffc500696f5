package hk_secded_pkg;

  localparam int SECDED_MAX_DATA_W = 247;

  // hamming check bits plus the overall parity bit
  function automatic int secded_check_w(int data_w);
    int hamming_w = 1;
    while ((1 << hamming_w) < data_w + hamming_w + 1) begin
      hamming_w++;
    end
    return hamming_w + 1;
  endfunction

  // data bit index to hamming position, powers of two are check positions
  function automatic int secded_position(int index);
    int position = 2;
    int count = -1;
    while (count < index) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        count++;
      end
    end
    return position;
  endfunction

  function automatic logic [SECDED_MAX_DATA_W-1:0] secded_mask(int data_w, int check);
    logic [SECDED_MAX_DATA_W-1:0] mask = '0;
    for (int index = 0; index < data_w; index++) begin
      mask[index] = ((secded_position(index) >> check) & 1) != 0;
    end
    return mask;
  endfunction

endpackage
