// Package of the request crossbar proof, with two contexts, one-bit lines and one data bit
// It stands in for tg_pkg under the same name, because the RTL imports tg_pkg and the proof needs narrower flits than it fixes
package tg_pkg;
  localparam int unsigned NumCuMax = 16;
  localparam int unsigned NumSliceMax = 8;
  localparam int unsigned NumCtx = 2;
  localparam int unsigned CtxW = 1;
  localparam int unsigned WeightW = 2;
  localparam int unsigned LineAddrW = 1;
  localparam int unsigned SliceIdW = 3;
  localparam int unsigned CuIdW = 1;
  localparam int unsigned ReqBeatW = 3;
  localparam int unsigned DataW = 1;

  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [SliceIdW-1:0] slice_id_t;
  typedef logic [CuIdW-1:0] cu_id_t;

  typedef struct packed {
    cu_id_t src;
    ctx_t ctx;
    line_addr_t line;
    logic [ReqBeatW-1:0] beat;
    logic last;
  } req_hdr_t;

  typedef struct packed {
    req_hdr_t hdr;
    logic [DataW-1:0] data;
  } req_flit_t;

  function automatic slice_id_t slice_of(line_addr_t line, int unsigned slice_bits);
    slice_id_t   folded;
    int unsigned position;
    folded   = '0;
    position = 0;
    if (slice_bits != 0) begin
      for (int unsigned bit_index = 0; bit_index < LineAddrW; bit_index++) begin
        folded[position] = folded[position] ^ line[bit_index];
        position = (position + 1 == slice_bits) ? 0 : position + 1;
      end
    end
    return folded;
  endfunction
endpackage
