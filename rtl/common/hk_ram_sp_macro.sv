module hk_ram_sp_macro #(
    parameter hk_ram_macro_pkg::sp_macro_e MACRO = hk_ram_macro_pkg::FAKERAM7_128X64,
    localparam hk_ram_macro_pkg::macro_shape_t SHAPE = hk_ram_macro_pkg::sp_shape(MACRO),
    localparam int DEPTH = SHAPE.depth,
    localparam int WIDTH = SHAPE.width,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  generate
    case (MACRO)
      hk_ram_macro_pkg::FAKERAM7_128X64: begin : g_fakeram7_128x64
        fakeram7_128x64 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      hk_ram_macro_pkg::FAKERAM7_2048X39: begin : g_fakeram7_2048x39
        fakeram7_2048x39 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      hk_ram_macro_pkg::FAKERAM7_256X256: begin : g_fakeram7_256x256
        fakeram7_256x256 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      hk_ram_macro_pkg::FAKERAM7_256X32: begin : g_fakeram7_256x32
        fakeram7_256x32 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      hk_ram_macro_pkg::FAKERAM7_256X34: begin : g_fakeram7_256x34
        fakeram7_256x34 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      hk_ram_macro_pkg::FAKERAM7_64X21: begin : g_fakeram7_64x21
        fakeram7_64x21 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      hk_ram_macro_pkg::FAKERAM7_64X25: begin : g_fakeram7_64x25
        fakeram7_64x25 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      hk_ram_macro_pkg::FAKERAM7_64X256: begin : g_fakeram7_64x256
        fakeram7_64x256 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      hk_ram_macro_pkg::FAKERAM7_64X28: begin : g_fakeram7_64x28
        fakeram7_64x28 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      hk_ram_macro_pkg::FAKERAM_256X128: begin : g_fakeram_256x128
        fakeram_256x128 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      hk_ram_macro_pkg::FAKERAM_256X64: begin : g_fakeram_256x64
        fakeram_256x64 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      hk_ram_macro_pkg::FAKERAM_32X46: begin : g_fakeram_32x46
        fakeram_32x46 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      hk_ram_macro_pkg::FAKERAM_512X8: begin : g_fakeram_512x8
        fakeram_512x8 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      hk_ram_macro_pkg::FAKERAM_64X20: begin : g_fakeram_64x20
        fakeram_64x20 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      hk_ram_macro_pkg::FAKERAM_64X22: begin : g_fakeram_64x22
        fakeram_64x22 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      default:
      begin : g_none
        $error("hk_ram_sp_macro: no platform macro for this index");
      end
    endcase
  endgenerate

endmodule
