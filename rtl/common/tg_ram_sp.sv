// One-port RAM wrapper with one-cycle read latency
//
// Arrays over FlopBitsMax bits are built from ASAP7 one-port macros when
// TG_ASAP7_MACROS is defined: the address splits into a macro row and an
// in-macro address, columns are placed side by side, and a row select
// registered with the read picks the macro row that drives rdata_o. Otherwise,
// and for small arrays, the RAM is a flop array.
module tg_ram_sp #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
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
  localparam int unsigned NumShapes = 8;
  localparam shape_t Shapes[NumShapes] = '{
      '{256, 256, 2793},
      '{64, 256, 1556},
      '{128, 64, 361},
      '{256, 128, 1404},
      '{256, 64, 702},
      '{256, 32, 351},
      '{2048, 39, 3387},
      '{512, 8, 176}
  };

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

    logic [MacroAddrW-1:0] macro_addr;
    logic [Rows-1:0] row_enable;
    logic [PaddedW-1:0] wdata_padded;
    // Padding bits of the last column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Rows-1:0][PaddedW-1:0] rdata_rows;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_padded = PaddedW'(wdata_i);

    // Row decode
    if (Rows > 1) begin : g_rows
      localparam int unsigned RowW = AddrW - MacroAddrW;
      logic [RowW-1:0] row, row_q;

      assign macro_addr = addr_i[MacroAddrW-1:0];
      assign row = addr_i[AddrW-1:MacroAddrW];
      for (genvar r = 0; r < Rows; r++) begin : g_enable
        assign row_enable[r] = req_i && (row == RowW'(r));
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          row_q <= '0;
        end else if (req_i && !we_i) begin
          row_q <= row;
        end
      end

      assign rdata_o = rdata_rows[row_q][Width-1:0];
    end else begin : g_one_row
      assign macro_addr = MacroAddrW'(addr_i);
      assign row_enable = req_i;
      assign rdata_o = rdata_rows[0][Width-1:0];
    end

    // Macro array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        tg_ram_sp_macro #(
            .Depth(MacroDepth),
            .Width(MacroWidth)
        ) u_macro (
            .clk_i  (clk_i),
            .ce_i   (row_enable[r]),
            .we_i   (we_i),
            .addr_i (macro_addr),
            .wdata_i(wdata_padded[c*MacroWidth+:MacroWidth]),
            .rdata_o(rdata_rows[r][c*MacroWidth+:MacroWidth])
        );
      end
    end
  end else begin : g_flop
    // Contents are not reset
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `TG_ASSERT(RamSpAddrInRange, req_i |-> int'(addr_i) < Depth)
  `TG_ASSERT_KNOWN(RamSpReqKnown, req_i)

endmodule
