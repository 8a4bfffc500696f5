module hk_ram_1r1w_macro #(
    parameter hk_ram_macro_pkg::rf_macro_e MACRO = hk_ram_macro_pkg::FAKEREGFILE_64X64,
    localparam hk_ram_macro_pkg::macro_shape_t SHAPE = hk_ram_macro_pkg::rf_shape(MACRO),
    localparam int DEPTH = SHAPE.depth,
    localparam int WIDTH = SHAPE.width,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  // whole words only
  localparam logic [WIDTH-1:0] WRITE_MASK = '1;

  generate
    case (MACRO)
      hk_ram_macro_pkg::FAKEREGFILE_128X64: begin : g_fakeregfile_128x64
        fakeregfile_128x64 u_macro (
            .rclk(clk),
            .ren_in(re),
            .raddr_in(raddr),
            .rdata_out(rdata),
            .wclk(clk),
            .wen_in(we),
            .waddr_in(waddr),
            .wdata_in(wdata),
            .wmask_in(WRITE_MASK)
        );
      end
      hk_ram_macro_pkg::FAKEREGFILE_64X64: begin : g_fakeregfile_64x64
        fakeregfile_64x64 u_macro (
            .rclk(clk),
            .ren_in(re),
            .raddr_in(raddr),
            .rdata_out(rdata),
            .wclk(clk),
            .wen_in(we),
            .waddr_in(waddr),
            .wdata_in(wdata),
            .wmask_in(WRITE_MASK)
        );
      end
      hk_ram_macro_pkg::FAKEREGFILE_32X46: begin : g_fakeregfile_32x46
        fakeregfile_32x46 u_macro (
            .rclk(clk),
            .ren_in(re),
            .raddr_in(raddr),
            .rdata_out(rdata),
            .wclk(clk),
            .wen_in(we),
            .waddr_in(waddr),
            .wdata_in(wdata),
            .wmask_in(WRITE_MASK)
        );
      end
      default:
      begin : g_none
        $error("hk_ram_1r1w_macro: no platform macro for this index");
      end
    endcase
  endgenerate

endmodule
