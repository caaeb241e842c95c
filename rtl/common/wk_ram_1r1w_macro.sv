// wk_ram_1r1w_macro: one tile of wk_ram_1r1w, the ASAP7 register-file macro named by MACRO, with
// both ports on clk_i and the write mask tied high (whole words only).
// Only this module names the macros, so that the tiling in wk_ram_1r1w stays independent of them.
// Latency and behaviour are the macro's: at a rising clk_i, we_i writes wdata_i at waddr_i and
// re_i reads raddr_i, rdata_o showing the word after the edge. rdata_o is undefined after a cycle
// without a read and after a read of the word written at the same edge. No reset.
module wk_ram_1r1w_macro
  import wk_ram_macro_pkg::*;
#(
    parameter ram_1r1w_macro_e MACRO = Fakeregfile_64x64,
    localparam int unsigned Width = Ram1r1wShapes[MACRO].width,
    localparam int unsigned AddrWidth = $clog2(Ram1r1wShapes[MACRO].depth)
) (
    input  logic                 clk_i,    // clock of both ports
    input  logic                 we_i,     // write enable
    input  logic [AddrWidth-1:0] waddr_i,  // write address in the macro
    input  logic [    Width-1:0] wdata_i,  // write data
    input  logic                 re_i,     // read enable
    input  logic [AddrWidth-1:0] raddr_i,  // read address in the macro
    output logic [    Width-1:0] rdata_o   // read data, one cycle after a read
);

  // The enumeration and the case below list the same macros; a new macro needs both.
  case (MACRO)
    Fakeregfile_32x46: begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ('1)
      );
    end
    Fakeregfile_64x64: begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ('1)
      );
    end
    Fakeregfile_128x64: begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ('1)
      );
    end
    default:
    begin : g_unknown
      $error("wk_ram_1r1w_macro: no macro for MACRO %0d", MACRO);
    end
  endcase

endmodule
