module hk_ram_sp #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  if (hk_ram_macro_pkg::use_flops(DEPTH, WIDTH)) begin : g_flop

    logic [WIDTH-1:0] mem          [DEPTH];
    logic [WIDTH-1:0] rdata_q;
    logic             unused_reset;

    // only the bound checker reads the reset here
    assign unused_reset = rst_n;

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata_q <= mem[addr];
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macro

    // macro with the least area, placement halo included, over all tilings of this shape
    localparam hk_ram_macro_pkg::sp_macro_e MACRO = hk_ram_macro_pkg::sp_macro_pick(DEPTH, WIDTH);
    localparam hk_ram_macro_pkg::macro_shape_t SHAPE = hk_ram_macro_pkg::sp_shape(MACRO);
    localparam int MACRO_DEPTH = SHAPE.depth;
    localparam int MACRO_WIDTH = SHAPE.width;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [       ROW_W-1:0] row;
    logic [       ROW_W-1:0] row_q;
    logic [    PADDED_W-1:0] wdata_padded;
    logic [    PADDED_W-1:0] row_rdata    [ROWS];
    logic [    PADDED_W-1:0] rdata_padded;
    logic                    read_q;
    logic [       WIDTH-1:0] hold_q;

    // address split
    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row = ROW_W'(addr[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign row = '0;
    end

    assign wdata_padded = PADDED_W'(wdata);

    // macro array
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_ce;

      assign row_ce = en && row == ROW_W'(r);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        hk_ram_sp_macro #(
            .MACRO(MACRO)
        ) u_macro (
            .clk(clk),
            .ce(row_ce),
            .we(we),
            .addr(macro_addr),
            .wdata(wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // read select and hold
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_q <= 1'b0;
      end else begin
        read_q <= en && !we;
      end
      if (en && !we) begin
        row_q <= row;
      end
    end

    assign rdata_padded = row_rdata[row_q];

    // the macro output is not held after a write or an idle cycle, so the last read word is kept here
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
