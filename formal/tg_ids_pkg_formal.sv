// Package of the memory ID table proof, with four pool IDs and two-bit lines
package tg_pkg;
  localparam int unsigned CtxW = 1;
  localparam int unsigned LineAddrW = 2;
  localparam int unsigned AxiIdW = 8;
  localparam int unsigned MemTagW = 2;
  localparam int unsigned MemOutstanding = 4;
  localparam int unsigned PickMax = 64;
  localparam int unsigned PickIdxW = $clog2(PickMax);

  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [MemTagW-1:0] mem_tag_t;

  function automatic logic [PickIdxW-1:0] lowest_set_index(logic [PickMax-1:0] request);
    logic [PickIdxW-1:0] index;
    index = '0;
    for (int bit_index = PickMax - 1; bit_index >= 0; bit_index--) begin
      if (request[bit_index]) begin
        index = PickIdxW'(bit_index);
      end
    end
    return index;
  endfunction
endpackage
