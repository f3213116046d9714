// L1-private sizes and types
package tg_l1_pkg;
  import tg_pkg::*;

  // An atomic line request carries at most eight lanes, so its slots fill one
  // or two request beats and its old values one result beat. Each chunk of a
  // wider line leaves as an ATOMIC message of its own.
  localparam int unsigned AtomSlots = 8;
  localparam int unsigned AtomSlotW = 3;
  localparam int unsigned AtomSlotBits = 2 * LaneDataW;
  localparam int unsigned AtomChunks = NumLane / AtomSlots;

  // Read cache geometry
  localparam int unsigned L1WayW = 2;
  localparam int unsigned BankBits = LineBits / L1Banks;
  localparam int unsigned BankBytes = LineBytes / L1Banks;
  localparam int unsigned BankRows = L1Sets * L1Ways;
  localparam int unsigned BankRowW = L1SetW + L1WayW;

  // Miss entries
  localparam int unsigned SubIdxW = 3;
  localparam int unsigned SubRows = L1MissEntries * L1SubEntries;
  localparam int unsigned MissCountW = L1MissW + 1;
  localparam int unsigned AcqWaitW = 6;
  localparam int unsigned WstEntries = 16;
  localparam int unsigned WstCountW = 6;

  // Output queue: two places reserved per context plus a shared pool
  localparam int unsigned OqReserved = 2;
  localparam int unsigned OqShared = 8;
  localparam int unsigned OqSlots = NumCtx * OqReserved + OqShared;
  localparam int unsigned OqSlotW = $clog2(OqSlots);
  localparam int unsigned OqCountW = $clog2(OqSlots + 1);

  // Synchronization operations in flight, at most one per wavefront
  localparam int unsigned SyncDoneDepth = NumWave;

  // System-scope release places: one per context plus a shared pool. A
  // place's number is the ID of its SYS_RELEASE messages.
  localparam int unsigned SysShared = 16;
  localparam int unsigned SysPlaces = NumCtx + SysShared;
  localparam int unsigned SysPlaceW = $clog2(SysPlaces);

  typedef logic [L1TagW-1:0] l1_tag_t;
  typedef logic [L1SetW-1:0] l1_set_t;
  typedef logic [L1WayW-1:0] l1_way_t;
  typedef logic [L1MissEntries-1:0] miss_vec_t;
  typedef logic [SysPlaceW-1:0] sys_place_t;

  typedef enum logic [1:0] {
    LREQ_LOAD   = 2'd0,
    LREQ_STORE  = 2'd1,
    LREQ_ATOMIC = 2'd2,
    LREQ_EMPTY  = 2'd3
  } lreq_kind_e;

  // One line request from the coalescer. Stores carry their bytes placed in
  // data/mask. Atomics carry slot s as {cmp, data} in data[128*s +: 128], and
  // their lane map points each lane at word 2*s of the result beat. An atomic
  // line with more than eight lanes leaves as a group of requests, marked by
  // grp_first and grp_last, that are sent one after another and share one
  // response beat. A retry request is empty and carries the lanes handed
  // back to the CU in lanes.
  typedef struct packed {
    lreq_kind_e kind;
    op_e op;
    amo_e amo;
    size_e size;
    scope_e scope;
    logic acq;
    logic rel;
    logic through;
    ctx_t ctx;
    wave_t wave;
    instr_tag_t tag;
    line_addr_t line;
    line_mask_t mask;
    line_data_t data;
    lane_mask_t lanes;
    logic [NumLane-1:0][WordIdxW-1:0] word;
    lane_mask_t lane_err;
    logic retry;
    logic [AtomSlots-1:0] slot_valid;
    logic [AtomSlots-1:0][WordIdxW-1:0] slot_word;
    logic last;
    logic grp_first;
    logic grp_last;
  } lreq_t;

  // What a response beat needs besides its data
  typedef struct packed {
    op_e op;
    ctx_t ctx;
    wave_t wave;
    instr_tag_t tag;
    logic wide;
    lane_mask_t lanes;
    logic [NumLane-1:0][WordIdxW-1:0] word;
    lane_mask_t lane_err;
    logic err;
    logic sc_fail;
    logic retry;
    logic reissue;
    logic partial;
    logic acq;
    logic [AcqWaitW-1:0] acq_wait;
    rel_evt_t rel_evt;
  } beat_info_t;

  // Subentry of a miss entry, kept in a RAM
  typedef struct packed {
    op_e op;
    wave_t wave;
    instr_tag_t tag;
    logic wide;
    lane_mask_t lanes;
    logic [NumLane-1:0][WordIdxW-1:0] word;
    lane_mask_t lane_err;
  } sub_t;

  // Atomic message contents, kept per miss entry until the message is sent
  typedef struct packed {
    op_e op;
    amo_e amo;
    size_e size;
    scope_e scope;
    logic rel;
    wave_t wave;
    logic [AtomSlots-1:0] slot_valid;
    logic [AtomSlots-1:0][WordIdxW-1:0] slot_word;
    line_data_t data;
  } atom_payload_t;

  // Resource that a context ran out of in the coalescer
  typedef enum logic [1:0] {
    NEED_NONE  = 2'd0,
    NEED_ENTRY = 2'd1,
    NEED_LINE  = 2'd2,
    NEED_SEND  = 2'd3
  } need_e;

  // Request checks: an instruction that fails them is refused whole
  // verilator lint_off UNUSEDSIGNAL
  // Only the instruction fields are checked.
  function automatic logic is_atomic(op_e op);
    return op == OP_ATOMIC || op == OP_LR || op == OP_SC;
  endfunction

  function automatic logic has_release(cu_req_t req);
    return req.rel && (req.op == OP_STORE || is_atomic(req.op));
  endfunction

  function automatic logic req_refused(cu_req_t req);
    return req.op > OP_FENCE ||
        (req.op == OP_ATOMIC && req.amo > AMO_CAS) ||
        ((req.op == OP_STORE || req.op == OP_SC) && req.acq) ||
        ((req.op == OP_LOAD || req.op == OP_LR) && req.rel) ||
        (req.op == OP_FENCE && (req.acq || req.rel)) ||
        ((req.op == OP_LR || req.op == OP_SC) && (req.lane_mask & (req.lane_mask - 1'b1)) != '0) ||
        (req.released && !has_release(req));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Bank holding byte offset b of a line
  function automatic logic [L1Banks-1:0] banks_of(line_mask_t mask);
    logic [L1Banks-1:0] banks;
    for (int unsigned bank = 0; bank < L1Banks; bank++) begin
      banks[bank] = |mask[bank*BankBytes+:BankBytes];
    end
    return banks;
  endfunction

endpackage
