// One-read one-write register-file wrapper with a bit write mask
module tg_ram_1r1w #(
    parameter int unsigned Depth = 32,
    parameter int unsigned Width = 64,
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

  // Behavioral model of the ASAP7 register file; a read of the address
  // written in the same cycle returns the old contents.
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

  `TG_ASSERT(Ram1r1wReadInRange, re_i |-> int'(raddr_i) < Depth)
  `TG_ASSERT(Ram1r1wWriteInRange, we_i |-> int'(waddr_i) < Depth)
  `TG_ASSERT_KNOWN(Ram1r1wEnablesKnown, {re_i, we_i})

endmodule
