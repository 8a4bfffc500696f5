module hk_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  // a read of the address being written in the same cycle returns the old word
  if (hk_ram_macro_pkg::use_flops(DEPTH, WIDTH)) begin : g_flop

    logic [WIDTH-1:0] mem          [DEPTH];
    logic [WIDTH-1:0] rdata_q;
    logic             unused_reset;

    // only the bound checker reads the reset here
    assign unused_reset = rst_n;

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata_q <= mem[raddr];
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macro

    // register file with the least area, placement halo included, over all tilings of this shape
    localparam hk_ram_macro_pkg::rf_macro_e MACRO = hk_ram_macro_pkg::rf_macro_pick(DEPTH, WIDTH);
    localparam hk_ram_macro_pkg::macro_shape_t SHAPE = hk_ram_macro_pkg::rf_shape(MACRO);
    localparam int MACRO_DEPTH = SHAPE.depth;
    localparam int MACRO_WIDTH = SHAPE.width;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [       ROW_W-1:0] read_row;
    logic [       ROW_W-1:0] write_row;
    logic [       ROW_W-1:0] read_row_q;
    logic [    PADDED_W-1:0] wdata_padded;
    logic [    PADDED_W-1:0] row_rdata    [ROWS];
    logic [    PADDED_W-1:0] rdata_padded;
    logic                    read_q;
    logic [       WIDTH-1:0] hold_q;

    // address split
    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
      assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
      assign read_row = ROW_W'(raddr[ADDR_W-1:MACRO_ADDR_W]);
      assign write_row = ROW_W'(waddr[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_row
      assign macro_raddr = MACRO_ADDR_W'(raddr);
      assign macro_waddr = MACRO_ADDR_W'(waddr);
      assign read_row = '0;
      assign write_row = '0;
    end

    assign wdata_padded = PADDED_W'(wdata);

    // macro array
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_re;
      logic row_we;

      assign row_re = re && read_row == ROW_W'(r);
      assign row_we = we && write_row == ROW_W'(r);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        hk_ram_1r1w_macro #(
            .MACRO(MACRO)
        ) u_macro (
            .clk(clk),
            .re(row_re),
            .raddr(macro_raddr),
            .rdata(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .we(row_we),
            .waddr(macro_waddr),
            .wdata(wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // read select and hold
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_q <= 1'b0;
      end else begin
        read_q <= re;
      end
      if (re) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_padded = row_rdata[read_row_q];

    // the macro output is not held after an idle cycle, so the last read word is kept here
    always_ff @(posedge clk) begin
      if (read_q) begin
        hold_q <= rdata_padded[WIDTH-1:0];
      end
    end

    assign rdata = read_q ? rdata_padded[WIDTH-1:0] : hold_q;

    if (PADDED_W > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rdata_padded[PADDED_W-1:WIDTH];
    end

  end

endmodule
