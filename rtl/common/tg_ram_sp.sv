// One-port RAM wrapper with one-cycle read latency
module tg_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 256,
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

  // Behavioral model of the ASAP7 one-port macro; contents are not reset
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

  `TG_ASSERT(RamSpAddrInRange, req_i |-> int'(addr_i) < Depth)
  `TG_ASSERT_KNOWN(RamSpReqKnown, req_i)

endmodule
