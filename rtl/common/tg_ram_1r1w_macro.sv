// One ASAP7 register-file macro chosen by its depth and width
module tg_ram_1r1w_macro #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Width-1:0] wmask_i
);
  `include "tg_assert.svh"

  localparam int unsigned Shape = Depth * 4096 + Width;

  case (Shape)
    128 * 4096 + 64: begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (wmask_i)
      );
    end
    64 * 4096 + 64: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (wmask_i)
      );
    end
    32 * 4096 + 46: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (wmask_i)
      );
    end
    default:
    begin : g_unknown
      `TG_ASSERT_INIT(Ram1r1wMacroShapeExists, 1'b0)
    end
  endcase

endmodule
