// Memory-port package of the ID table proof, with one hash bit per slice
package tg_mem_pkg;
  import tg_pkg::*;

  localparam int unsigned MemSlices = 2;
  localparam int unsigned PoolIdW = $clog2(MemOutstanding);
  localparam int unsigned ExclHashW = 1;
  localparam int unsigned ExclIds = MemSlices << ExclHashW;
  localparam int unsigned ExclIdW = $clog2(ExclIds);
  localparam int unsigned ExclIdBit = 6;

  typedef logic [PoolIdW-1:0] pool_id_t;
  typedef logic [ExclHashW-1:0] excl_hash_t;

  typedef struct packed {
    ctx_t ctx;
    line_addr_t line;
    logic err;
  } done_t;

  function automatic logic [AxiIdW-1:0] normal_axi_id(pool_id_t pool_id);
    return AxiIdW'(pool_id);
  endfunction

  function automatic logic [AxiIdW-1:0] excl_axi_id(logic slice, excl_hash_t hash);
    return AxiIdW'((1 << ExclIdBit) | (int'(slice) << ExclHashW) | int'(hash));
  endfunction
endpackage
