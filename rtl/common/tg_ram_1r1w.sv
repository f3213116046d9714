// One-read one-write register-file wrapper with a bit write mask
//
// Arrays over FlopBitsMax bits are built from ASAP7 register-file macros when
// TG_ASAP7_MACROS is defined: each address splits into a macro row and an
// in-macro address, columns are placed side by side, and a row select
// registered with the read picks the macro row that drives rdata_o. Otherwise,
// and for small arrays, the RAM is a flop array. Both return the old contents
// when the address written in a cycle is also read.
module tg_ram_1r1w #(
    parameter  int unsigned Depth = 32,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Width-1:0] wmask_i
);
  `include "tg_assert.svh"

  localparam int unsigned FlopBitsMax = 4096;
`ifdef TG_ASAP7_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif
  localparam bit UseMacro = MacroBuild && Depth * Width > FlopBitsMax;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } shape_t;

  // Macro shapes, area in um2
  localparam int unsigned NumShapes = 3;
  localparam shape_t Shapes[NumShapes] = '{'{128, 64, 281}, '{64, 64, 234}, '{32, 46, 102}};

  // Fewest macros first, then least area, because every macro brings a
  // placement halo and its own pin-access channel.
  function automatic shape_t pick_shape();
    shape_t best = Shapes[0];
    int unsigned best_count = '1;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      int unsigned count;
      count = ((Depth + Shapes[shape].depth - 1) / Shapes[shape].depth) *
          ((Width + Shapes[shape].width - 1) / Shapes[shape].width);
      if (count < best_count || (count == best_count && Shapes[shape].area < best.area)) begin
        best = Shapes[shape];
        best_count = count;
      end
    end
    return best;
  endfunction

  if (UseMacro) begin : g_macro
    localparam shape_t Shape = pick_shape();
    localparam int unsigned MacroDepth = Shape.depth;
    localparam int unsigned MacroWidth = Shape.width;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PaddedW = Columns * MacroWidth;

    logic [MacroAddrW-1:0] macro_raddr, macro_waddr;
    logic [Rows-1:0] read_enable, write_enable;
    logic [PaddedW-1:0] wdata_padded, wmask_padded;
    // Padding bits of the last column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Rows-1:0][PaddedW-1:0] rdata_rows;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_padded = PaddedW'(wdata_i);
    assign wmask_padded = PaddedW'(wmask_i);

    // Row decode
    if (Rows > 1) begin : g_rows
      localparam int unsigned RowW = AddrW - MacroAddrW;
      logic [RowW-1:0] read_row, write_row, read_row_q;

      assign macro_raddr = raddr_i[MacroAddrW-1:0];
      assign macro_waddr = waddr_i[MacroAddrW-1:0];
      assign read_row = raddr_i[AddrW-1:MacroAddrW];
      assign write_row = waddr_i[AddrW-1:MacroAddrW];
      for (genvar r = 0; r < Rows; r++) begin : g_enable
        assign read_enable[r]  = re_i && (read_row == RowW'(r));
        assign write_enable[r] = we_i && (write_row == RowW'(r));
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_row_q <= '0;
        end else if (re_i) begin
          read_row_q <= read_row;
        end
      end

      assign rdata_o = rdata_rows[read_row_q][Width-1:0];
    end else begin : g_one_row
      assign macro_raddr = MacroAddrW'(raddr_i);
      assign macro_waddr = MacroAddrW'(waddr_i);
      assign read_enable = re_i;
      assign write_enable = we_i;
      assign rdata_o = rdata_rows[0][Width-1:0];
    end

    // Macro array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        tg_ram_1r1w_macro #(
            .Depth(MacroDepth),
            .Width(MacroWidth)
        ) u_macro (
            .clk_i  (clk_i),
            .re_i   (read_enable[r]),
            .raddr_i(macro_raddr),
            .rdata_o(rdata_rows[r][c*MacroWidth+:MacroWidth]),
            .we_i   (write_enable[r]),
            .waddr_i(macro_waddr),
            .wdata_i(wdata_padded[c*MacroWidth+:MacroWidth]),
            .wmask_i(wmask_padded[c*MacroWidth+:MacroWidth])
        );
      end
    end
  end else begin : g_flop
    // Contents are not reset
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `TG_ASSERT(Ram1r1wReadInRange, re_i |-> int'(raddr_i) < Depth)
  `TG_ASSERT(Ram1r1wWriteInRange, we_i |-> int'(waddr_i) < Depth)
  `TG_ASSERT_KNOWN(Ram1r1wEnablesKnown, {re_i, we_i})

endmodule
