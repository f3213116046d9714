// Memory-port private types and AXI ID layout
package tg_mem_pkg;
  import tg_pkg::*;

  localparam int unsigned MemSlices = 2;
  localparam int unsigned PoolIdW = $clog2(MemOutstanding);
  localparam int unsigned ExclHashW = 4;
  localparam int unsigned ExclIds = MemSlices << ExclHashW;
  localparam int unsigned ExclIdW = $clog2(ExclIds);
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned WrSlots = 8;
  localparam int unsigned WrSlotW = $clog2(WrSlots);
  localparam int unsigned WrBufDepth = WrSlots * AxiBeatsPerLine;
  localparam int unsigned BurstBytes = LineBytes;

  // AXI ID: bit 6 marks an exclusive, whose low bits are {slice, line hash}
  // so that the exclusive read and write of one line carry the same ID.
  localparam int unsigned ExclIdBit = 6;

  typedef logic [PoolIdW-1:0] pool_id_t;
  typedef logic [ExclHashW-1:0] excl_hash_t;
  typedef logic [ExclIdW-1:0] excl_id_t;
  typedef logic [WrSlotW-1:0] wr_slot_t;

  typedef struct packed {
    line_addr_t line;
    txn_id_t txn;
    logic excl;
    excl_hash_t hash;
  } rd_desc_t;

  typedef struct packed {
    line_addr_t line;
    mem_tag_t tag;
    logic excl;
    excl_hash_t hash;
    wr_slot_t slot;
  } wr_desc_t;

  // One finished burst, for the bandwidth and error events
  typedef struct packed {
    ctx_t ctx;
    line_addr_t line;
    logic err;
  } done_t;

  function automatic excl_hash_t excl_hash(line_addr_t line);
    excl_hash_t folded;
    folded = '0;
    for (int unsigned bit_index = 0; bit_index < LineAddrW; bit_index++) begin
      folded[bit_index%ExclHashW] = folded[bit_index%ExclHashW] ^ line[bit_index];
    end
    return folded;
  endfunction

  function automatic logic [AxiIdW-1:0] normal_axi_id(pool_id_t pool_id);
    return AxiIdW'(pool_id);
  endfunction

  function automatic logic [AxiIdW-1:0] excl_axi_id(logic slice, excl_hash_t hash);
    return AxiIdW'((1 << ExclIdBit) | (int'(slice) << ExclHashW) | int'(hash));
  endfunction

endpackage
