// wk_ram_1p_macro: one tile of wk_ram_1p, the ASAP7 single-port RAM macro named by MACRO.
// Only this module names the macros, so that the tiling in wk_ram_1p stays independent of them.
// Latency and behaviour are the macro's: at a rising clk_i with ce_i high, we_i high writes
// wdata_i at addr_i, we_i low reads addr_i and rdata_o shows the word after the edge. rdata_o is
// undefined after a write or a cycle with ce_i low. No reset, no write mask.
module wk_ram_1p_macro
  import wk_ram_macro_pkg::*;
#(
    parameter ram_1p_macro_e MACRO = Fakeram_256x64,
    localparam int unsigned Width = Ram1pShapes[MACRO].width,
    localparam int unsigned AddrWidth = $clog2(Ram1pShapes[MACRO].depth)
) (
    input  logic                 clk_i,    // clock
    input  logic                 ce_i,     // access enable
    input  logic                 we_i,     // write (with ce_i)
    input  logic [AddrWidth-1:0] addr_i,   // word address in the macro
    input  logic [    Width-1:0] wdata_i,  // write data
    output logic [    Width-1:0] rdata_o   // read data, one cycle after a read
);

  // The enumeration and the case below list the same macros; a new macro needs both.
  case (MACRO)
    Fakeram7_64x21: begin : g_fakeram7_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram7_64x25: begin : g_fakeram7_64x25
      fakeram7_64x25 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram7_64x28: begin : g_fakeram7_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram7_64x256: begin : g_fakeram7_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram7_128x64: begin : g_fakeram7_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram7_256x32: begin : g_fakeram7_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram7_256x34: begin : g_fakeram7_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram7_256x256: begin : g_fakeram7_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram7_2048x39: begin : g_fakeram7_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram_32x46: begin : g_fakeram_32x46
      fakeram_32x46 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram_64x20: begin : g_fakeram_64x20
      fakeram_64x20 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram_64x22: begin : g_fakeram_64x22
      fakeram_64x22 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram_256x64: begin : g_fakeram_256x64
      fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram_256x128: begin : g_fakeram_256x128
      fakeram_256x128 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram_512x8: begin : g_fakeram_512x8
      fakeram_512x8 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    default:
    begin : g_unknown
      $error("wk_ram_1p_macro: no macro for MACRO %0d", MACRO);
    end
  endcase

endmodule
