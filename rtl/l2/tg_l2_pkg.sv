// L2 slice private types
package tg_l2_pkg;
  import tg_pkg::*;

  localparam int unsigned L2WayW = $clog2(L2Ways);
  localparam int unsigned PlruBits = L2Ways - 1;

  // Transaction table: general entries first, then the probe-class ones
  localparam int unsigned TxnGeneral = L2TxnGeneral;
  localparam int unsigned TxnProbe = L2TxnReserved / 2;
  localparam int unsigned TxnSlots = TxnGeneral + TxnProbe;
  localparam int unsigned TxnIdxW = $clog2(TxnSlots);
  localparam int unsigned GenIdxW = $clog2(TxnGeneral);
  localparam int unsigned GenCountW = $clog2(TxnGeneral + 1);
  localparam int unsigned WbIdxW = $clog2(L2WbEntries);
  localparam int unsigned WbCountW = $clog2(L2WbEntries + 1);

  // Atomic staging buffers
  localparam int unsigned NumAtomBuf = 2;
  localparam int unsigned AtomIdxW = 1;
  localparam int unsigned AtomRerunLimit = 2;
  localparam int unsigned AtomRerunW = 2;

  // Header fields of an atomic beat, kept in the byte-mask half of its place
  // while the message waits at the slice input
  typedef struct packed {
    op_e op;
    amo_e amo;
    size_e size;
    scope_e scope;
    wave_t wave;
    logic [AmoSlotsPerReqBeat-1:0] slot_valid;
    logic [AmoSlotsPerReqBeat-1:0][WordIdxW-1:0] slot_word;
  } atom_beat_info_t;

  // Exclusive pairs carry these read transactions and write tags, one per
  // staging buffer, above those of the transaction entries and write-backs
  localparam int unsigned ExclTxnBase = 48;
  localparam int unsigned ExclTagBase = 32;

  // Message places of the slice input: one reserved per context and a shared
  // pool, with at most CtxPlaces held by one context
  localparam int unsigned PlaceDepth = 32;
  localparam int unsigned PlaceIdxW = 5;
  localparam int unsigned SharedPlaces = PlaceDepth - NumCtx;
  localparam int unsigned CtxPlaces = 4;
  localparam int unsigned CtxPtrW = 3;
  localparam int unsigned MsgSelW = PlaceIdxW;

  // Acknowledgment places mirrored from tg_l2sync
  localparam int unsigned AckGeneral = L2TxnGeneral;
  localparam int unsigned AckReserved = L2TxnReserved / 2;
  localparam int unsigned AckCountW = $clog2(AckGeneral + 1);

  // Back-invalidations name no entry. Those of a range operation carry a txn
  // of their own, so the range walker can count their acknowledgments.
  localparam txn_id_t NoTxn = '1;
  localparam txn_id_t RangeTxn = NoTxn - 1'b1;

  // Per-way line state kept in the tag RAM; valid, lock and LRU live in flops
  typedef struct packed {
    logic [L2TagW-1:0] tag;
    sector_mask_t      sector_valid;
    sector_mask_t      sector_dirty;
    ctx_t              owner;
    logic              multi;
    group_mask_t       sharers;
  } way_state_t;

  localparam int unsigned WayStateW = $bits(way_state_t);

  // Operation kinds in the slice pipeline
  typedef enum logic [2:0] {
    OPK_READ       = 3'd0,
    OPK_WRITE      = 3'd1,
    OPK_ATOMIC     = 3'd2,
    OPK_FILL       = 3'd3,
    OPK_ATOM_MERGE = 3'd4,
    OPK_HINV       = 3'd5,
    OPK_SYSREL     = 3'd6,
    OPK_WALK       = 3'd7
  } op_kind_e;

  // Where a pipeline operation came from
  typedef enum logic [2:0] {
    SRC_INPUT = 3'd0,
    SRC_PARK  = 3'd1,
    SRC_TXN   = 3'd2,
    SRC_WALK  = 3'd4,
    SRC_RANGE = 3'd5
  } op_src_e;

  // Request fields kept by a transaction entry or a park place
  typedef struct packed {
    op_kind_e            kind;
    cu_id_t              src;
    ctx_t                ctx;
    line_addr_t          line;
    logic                rel;
    logic                sys;
    epoch_t              epoch;
    l1_id_t              id;
    logic [AtomIdxW-1:0] atom;
  } txn_req_t;

  // An operation as it enters the pipeline
  typedef struct packed {
    op_kind_e           kind;
    op_src_e            src;
    txn_req_t           req;
    logic [TxnIdxW-1:0] txn;
    logic               has_txn;
    logic [MsgSelW-1:0] msg;
    logic               err;
  } pipe_op_t;

  // Transaction entry states
  typedef enum logic [3:0] {
    TXN_FREE       = 4'd0,
    TXN_WAIT       = 4'd1,
    TXN_READY      = 4'd2,
    TXN_ISSUED     = 4'd3,
    TXN_FETCH_REQ  = 4'd4,
    TXN_FETCH      = 4'd5,
    TXN_FILL_READY = 4'd6,
    TXN_ATOM       = 4'd7,
    TXN_MERGE      = 4'd8,
    TXN_ACK        = 4'd9,
    TXN_HINV_WAIT  = 4'd10,
    TXN_HINV_DONE  = 4'd11,
    TXN_EXCL       = 4'd12
  } txn_state_e;

  // Write-back entry states
  typedef enum logic [2:0] {
    WB_FREE  = 3'd0,
    WB_CHECK = 3'd1,
    WB_PREV  = 3'd2,
    WB_READY = 3'd3,
    WB_BUSY  = 3'd4
  } wb_state_e;

  // Expand a sector mask to a byte mask
  function automatic line_mask_t bytes_of(sector_mask_t sectors);
    line_mask_t mask;
    for (int unsigned word = 0; word < LineWords; word++) begin
      mask[word*WordBytes+:WordBytes] = {WordBytes{sectors[word]}};
    end
    return mask;
  endfunction

  // Sectors touched by a byte mask
  function automatic sector_mask_t sectors_of(line_mask_t mask);
    sector_mask_t sectors;
    for (int unsigned word = 0; word < LineWords; word++) begin
      sectors[word] = |mask[word*WordBytes+:WordBytes];
    end
    return sectors;
  endfunction

  // Line address of a way
  function automatic line_addr_t l2_line_of(logic [L2TagW-1:0] tag, logic [L2SetW-1:0] set);
    return {tag[L2TagW-1:3], set, tag[2:0]};
  endfunction

endpackage
