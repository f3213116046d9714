// Tegmine-GCH shared parameters, types and unit-boundary messages
package tg_pkg;

  // Build sizes
  localparam int unsigned NumCuMax = 16;
  localparam int unsigned NumCtx = 16;
  localparam int unsigned NumSliceMax = 8;
  localparam int unsigned NumLane = 32;
  localparam int unsigned NumWave = 64;

  // Address and line geometry
  localparam int unsigned AddrW = 48;
  localparam int unsigned LineBytes = 128;
  localparam int unsigned LineOffW = 7;
  localparam int unsigned LineAddrW = AddrW - LineOffW;
  localparam int unsigned LineBits = LineBytes * 8;
  localparam int unsigned WordBytes = 4;
  localparam int unsigned LineWords = LineBytes / WordBytes;
  localparam int unsigned WordIdxW = 5;
  localparam int unsigned BeatBytes = 64;
  localparam int unsigned BeatBits = BeatBytes * 8;
  localparam int unsigned BeatsPerLine = LineBytes / BeatBytes;
  localparam int unsigned LaneDataW = 64;

  // Identifier widths
  localparam int unsigned CuIdW = 4;
  localparam int unsigned CtxW = 4;
  localparam int unsigned SliceIdW = 3;
  localparam int unsigned WaveW = 6;
  localparam int unsigned InstrTagW = 8;

  // L1
  localparam int unsigned L1Ways = 4;
  localparam int unsigned L1Sets = 64;
  localparam int unsigned L1SetW = 6;
  localparam int unsigned L1TagW = AddrW - LineOffW - L1SetW;
  localparam int unsigned L1Banks = 4;
  localparam int unsigned L1MissEntries = 32;
  localparam int unsigned L1MissW = 5;
  localparam int unsigned L1SubEntries = 8;
  // Reset value of MISS_CAP. The register takes 4 to L1MissEntries, because
  // an atomic line of more than eight lanes reserves four entries at once.
  localparam int unsigned L1CtxMissCap = 17;
  localparam int unsigned MissCapMin = 4;
  localparam int unsigned MissCapW = L1MissW + 1;
  localparam int unsigned WcLines = 32;
  localparam int unsigned WcIdxW = 5;
  localparam int unsigned WcCtxCap = 17;
  localparam int unsigned WtFifoDepth = 64;
  localparam int unsigned NumEpoch = 4;
  localparam int unsigned EpochW = 2;
  localparam int unsigned InvQueueDepth = 32;
  localparam int unsigned InvPlacesPerSlice = 4;
  localparam int unsigned InvCountW = 8;

  // L2 slice
  localparam int unsigned L2Ways = 16;
  localparam int unsigned L2Sets = 128;
  localparam int unsigned L2SetW = 7;
  // The tag keeps addr[9:7] too, so the slice hash can change with NumSlice.
  localparam int unsigned L2TagW = AddrW - 17 + 3;
  localparam int unsigned L2TxnGeneral = 32;
  localparam int unsigned L2TxnReserved = 8;
  localparam int unsigned L2TxnEntries = L2TxnGeneral + L2TxnReserved;
  localparam int unsigned L2TxnW = 6;
  localparam int unsigned L2WbEntries = 16;
  localparam int unsigned L2WbReserved = 4;
  localparam int unsigned L2WbW = 4;
  localparam int unsigned NumSharerGroup = 4;
  localparam int unsigned CuPerGroup = 4;
  localparam int unsigned LrReservations = 8;
  localparam int unsigned ProbeIdW = 6;

  // Memory side
  localparam int unsigned AxiIdW = 8;
  localparam int unsigned AxiDataW = 256;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiBeatsPerLine = LineBits / AxiDataW;
  localparam int unsigned MemOutstanding = 64;
  localparam int unsigned MemTagW = 7;

  // CSR
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned QuotaW = 6;
  localparam int unsigned WbQuotaW = 4;
  localparam int unsigned WeightW = 4;
  localparam int unsigned RegRateW = 12;
  localparam int unsigned RegDepthW = 16;
  localparam int unsigned RetryW = 8;
  localparam int unsigned CounterW = 48;

  // Scalar types
  typedef logic [AddrW-1:0] addr_t;
  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [CuIdW-1:0] cu_id_t;
  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [SliceIdW-1:0] slice_id_t;
  typedef logic [WaveW-1:0] wave_t;
  typedef logic [InstrTagW-1:0] instr_tag_t;
  typedef logic [NumLane-1:0] lane_mask_t;
  typedef logic [LineBytes-1:0] line_mask_t;
  typedef logic [LineBits-1:0] line_data_t;
  typedef logic [LineWords-1:0] sector_mask_t;
  typedef logic [BeatBytes-1:0] beat_mask_t;
  typedef logic [BeatBits-1:0] beat_data_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef logic [L1MissW-1:0] l1_id_t;
  typedef logic [L2TxnW-1:0] txn_id_t;
  typedef logic [ProbeIdW-1:0] probe_id_t;
  typedef logic [MemTagW-1:0] mem_tag_t;
  typedef logic [NumSharerGroup-1:0] group_mask_t;
  typedef logic [NumCtx-1:0] ctx_mask_t;

  // Operations
  typedef enum logic [2:0] {
    OP_LOAD   = 3'd0,
    OP_STORE  = 3'd1,
    OP_ATOMIC = 3'd2,
    OP_LR     = 3'd3,
    OP_SC     = 3'd4,
    OP_FENCE  = 3'd5
  } op_e;

  typedef enum logic [3:0] {
    AMO_ADD  = 4'd0,
    AMO_AND  = 4'd1,
    AMO_OR   = 4'd2,
    AMO_XOR  = 4'd3,
    AMO_SMIN = 4'd4,
    AMO_SMAX = 4'd5,
    AMO_UMIN = 4'd6,
    AMO_UMAX = 4'd7,
    AMO_SWAP = 4'd8,
    AMO_CAS  = 4'd9
  } amo_e;

  typedef enum logic {
    SIZE_4B = 1'b0,
    SIZE_8B = 1'b1
  } size_e;

  typedef enum logic [1:0] {
    SCOPE_WAVEFRONT = 2'd0,
    SCOPE_WORKGROUP = 2'd1,
    SCOPE_DEVICE    = 2'd2,
    SCOPE_SYSTEM    = 2'd3
  } scope_e;

  typedef enum logic [1:0] {
    MODE_RELEASE_TRACKED = 2'd0,
    MODE_WRITE_THROUGH   = 2'd1,
    MODE_STREAMING       = 2'd2
  } mode_e;

  typedef struct packed {
    logic r;
    logic w;
  } fence_set_t;

  // CU request and response ports
  typedef struct packed {
    addr_t addr;
    logic [LaneDataW-1:0] data;
    logic [LaneDataW-1:0] cmp;
  } cu_lane_t;

  typedef struct packed {
    op_e op;
    amo_e amo;
    size_e size;
    logic acq;
    logic rel;
    fence_set_t fence_pred;
    fence_set_t fence_succ;
    scope_e scope;
    ctx_t ctx;
    wave_t wave;
    instr_tag_t tag;
    lane_mask_t lane_mask;
    logic released;
    cu_lane_t [NumLane-1:0] lane;
  } cu_req_t;

  typedef struct packed {
    op_e op;
    ctx_t ctx;
    wave_t wave;
    instr_tag_t tag;
    lane_mask_t lane_done;
    lane_mask_t lane_err;
    lane_mask_t sc_fail;
    logic retry;
    lane_mask_t lane_retry;
    logic reissue;
    logic [NumLane-1:0][LaneDataW-1:0] data;
  } cu_rsp_t;

  // AXI4
  typedef enum logic [1:0] {
    AXI_OKAY   = 2'b00,
    AXI_EXOKAY = 2'b01,
    AXI_SLVERR = 2'b10,
    AXI_DECERR = 2'b11
  } axi_resp_e;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize32B = 3'd5;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    axi_resp_e resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [AxiDataW-1:0] data;
    axi_resp_e resp;
    logic last;
  } axi_r_t;

  // Host invalidation port
  typedef logic [7:0] hinv_id_t;

  typedef struct packed {
    line_addr_t line;
    hinv_id_t   id;
  } hinv_req_t;

  // Request channel, L1 to slice: read 1 beat, write 2, atomic 1 or 2, system release 1
  typedef enum logic [1:0] {
    REQ_READ        = 2'd0,
    REQ_WRITE       = 2'd1,
    REQ_ATOMIC      = 2'd2,
    REQ_SYS_RELEASE = 2'd3
  } req_kind_e;

  localparam int unsigned AmoSlotsPerReqBeat = 4;
  localparam int unsigned AmoSlotsPerRspBeat = 8;
  localparam int unsigned ReqBeatW = 3;

  typedef struct packed {
    req_kind_e kind;
    cu_id_t src;
    ctx_t ctx;
    line_addr_t line;
    scope_e scope;
    logic rel;
    epoch_t epoch;
    l1_id_t id;
    op_e op;
    amo_e amo;
    size_e size;
    wave_t wave;
    logic [ReqBeatW-1:0] beat;
    logic last;
    logic [AmoSlotsPerReqBeat-1:0] slot_valid;
    logic [AmoSlotsPerReqBeat-1:0][WordIdxW-1:0] slot_word;
  } req_hdr_t;

  // An atomic beat carries four slots of {data, cmp} in data; mask is unused there.
  typedef struct packed {
    req_hdr_t   hdr;
    beat_mask_t mask;
    beat_data_t data;
  } req_flit_t;

  // Response channel, slice to L1: read data 2 beats, write ack 1, atomic result 1 to 4
  typedef enum logic [1:0] {
    RSP_READ_DATA       = 2'd0,
    RSP_WRITE_ACK       = 2'd1,
    RSP_ATOMIC_RESULT   = 2'd2,
    RSP_SYS_RELEASE_ACK = 2'd3
  } rsp_kind_e;

  typedef struct packed {
    rsp_kind_e kind;
    cu_id_t dst;
    ctx_t ctx;
    line_addr_t line;
    epoch_t epoch;
    l1_id_t id;
    logic [1:0] beat;
    logic last;
    logic err;
    logic sc_fail;
  } rsp_hdr_t;

  // An atomic result beat carries eight 64-bit old values in slot order.
  typedef struct packed {
    rsp_hdr_t   hdr;
    beat_data_t data;
  } rsp_flit_t;

  // Probe channel
  typedef struct packed {
    line_addr_t line;
    group_mask_t groups;
    logic skip_valid;
    cu_id_t skip_cu;
    probe_id_t id;
  } probe_req_t;

  typedef struct packed {
    line_addr_t line;
    slice_id_t  slice;
  } probe_t;

  // Slice to memory port
  typedef struct packed {
    line_addr_t line;
    ctx_t ctx;
    txn_id_t txn;
    logic excl;
  } mem_rd_req_t;

  typedef struct packed {
    line_addr_t line;
    ctx_t ctx;
    mem_tag_t tag;
    logic excl;
    // Already taken from the bucket when the slice started the burst
    logic charged;
    logic [1:0] beat;
    logic last;
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
  } mem_wr_req_t;

  typedef struct packed {
    txn_id_t txn;
    logic [1:0] beat;
    logic last;
    logic [AxiDataW-1:0] data;
    axi_resp_e resp;
  } mem_rd_rsp_t;

  typedef struct packed {
    mem_tag_t  tag;
    axi_resp_e resp;
  } mem_wr_rsp_t;

  typedef struct packed {
    ctx_t ctx;
    logic [7:0] bytes;
  } reg_req_t;

  // Configuration from tg_csr
  typedef struct packed {
    mode_e mode;
    logic [L2Ways-1:0] way_mask;
    logic [QuotaW-1:0] quota;
    logic [WbQuotaW-1:0] wb_quota;
    logic [WeightW-1:0] weight;
    logic reg_enable;
    logic [RegRateW-1:0] reg_rate;
    logic [RegDepthW-1:0] reg_depth;
    logic [MissCapW-1:0] miss_cap;
  } ctx_cfg_t;

  typedef struct packed {
    ctx_cfg_t [NumCtx-1:0] ctx;
    logic [RetryW-1:0] retry_limit;
  } cfg_t;

  // Reset values of the configuration registers, for tg_csr and for the
  // copies that the L1s and the slices keep
  localparam int unsigned CfgQuotaTxnReset = 32;
  localparam int unsigned CfgQuotaWbReset = 12;

  // Reset values in field order. Concatenations, because Icarus, which runs
  // the routed netlists, refuses named assignment patterns in a parameter.
  localparam ctx_cfg_t CtxCfgReset = {
      MODE_RELEASE_TRACKED,             // mode
      {L2Ways{1'b1}},                   // way_mask
      QuotaW'(CfgQuotaTxnReset),        // quota
      WbQuotaW'(CfgQuotaWbReset),       // wb_quota
      WeightW'(1),                      // weight
      1'b0,                             // reg_enable
      RegRateW'('h800),                 // reg_rate
      RegDepthW'('h1000),               // reg_depth
      MissCapW'(L1CtxMissCap)           // miss_cap
  };

  localparam cfg_t CfgReset = {{NumCtx{CtxCfgReset}}, RetryW'(3)};

  // Events to tg_csr
  typedef enum logic [3:0] {
    ERR_NONE       = 4'd0,
    ERR_REQ_ALIGN  = 4'd1,
    ERR_REQ_FIELD  = 4'd2,
    ERR_AXI_READ   = 4'd3,
    ERR_AXI_WRITE  = 4'd4,
    ERR_EXCL_NOMON = 4'd5,
    ERR_EXCL_FAIL  = 4'd6
  } err_kind_e;

  typedef struct packed {
    logic valid;
    err_kind_e kind;
    ctx_t ctx;
    addr_t addr;
  } err_evt_t;

  typedef struct packed {
    logic valid;
    ctx_t ctx;
    logic write;
    logic [7:0] bytes;
  } bw_evt_t;

  typedef struct packed {
    logic valid;
    ctx_t ctx;
    logic system;
    logic [23:0] latency;
  } rel_evt_t;

  // L1 internal: pipeline to write cache
  typedef enum logic [1:0] {
    WC_LOOKUP        = 2'd0,
    WC_STORE         = 2'd1,
    WC_WRITE_THROUGH = 2'd2
  } wc_op_e;

  typedef struct packed {
    wc_op_e op;
    ctx_t ctx;
    line_addr_t line;
    line_mask_t mask;
    line_data_t data;
    logic through;
  } wc_req_t;

  typedef struct packed {
    logic hit;
    line_mask_t mask;
    line_data_t data;
  } wc_rsp_t;

  // L1 internal: pipeline to synchronization engine
  typedef struct packed {
    op_e op;
    ctx_t ctx;
    wave_t wave;
    instr_tag_t tag;
    scope_e scope;
    logic rel;
    logic drain_reads;
    logic acq;
    logic last;
  } sync_req_t;

  typedef struct packed {
    op_e op;
    ctx_t ctx;
    wave_t wave;
    instr_tag_t tag;
    logic last;
    logic err;
  } sync_done_t;

  typedef struct packed {
    ctx_t ctx;
    epoch_t epoch;
    line_addr_t line;
  } wr_ack_t;

  // L1 internal: writes issued by the pipeline itself, for epoch counting
  typedef struct packed {
    ctx_t   ctx;
    epoch_t epoch;
  } wr_issue_t;

  // L2 internal: far atomic operation on one line
  typedef struct packed {
    logic valid;
    logic [WordIdxW-1:0] word;
    logic [LaneDataW-1:0] data;
    logic [LaneDataW-1:0] cmp;
  } amo_slot_t;

  typedef struct packed {
    op_e op;
    amo_e amo;
    size_e size;
    scope_e scope;
    cu_id_t cu;
    wave_t wave;
    ctx_t ctx;
    txn_id_t txn;
    line_addr_t line;
    amo_slot_t [NumLane-1:0] slot;
  } atom_req_t;

  typedef struct packed {
    txn_id_t txn;
    line_data_t line_data;
    sector_mask_t written;
    logic [NumLane-1:0][LaneDataW-1:0] old_value;
    logic sc_fail;
  } atom_rsp_t;

  // L2 internal: acknowledgment gated on probes
  typedef enum logic [1:0] {
    ACK_CLASS_GENERAL = 2'd0,
    ACK_CLASS_RELEASE = 2'd1,
    ACK_CLASS_PROBE   = 2'd2
  } ack_class_e;

  typedef struct packed {
    ack_class_e ack_class;
    line_addr_t line;
    group_mask_t groups;
    logic skip_valid;
    cu_id_t skip_cu;
    logic respond;
    rsp_hdr_t rsp;
    txn_id_t txn;
  } ack_req_t;

  // Range flush and invalidate
  typedef struct packed {
    logic start;
    line_addr_t base;
    line_addr_t limit;
    ctx_t ctx;
    logic flush;
    logic invalidate;
  } range_cmd_t;

  typedef struct packed {
    logic done;
    logic err;
  } range_done_t;

  // Byte mask to bit mask
  function automatic line_data_t bits_of(line_mask_t mask);
    line_data_t bits;
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      bits[byte_index*8+:8] = {8{mask[byte_index]}};
    end
    return bits;
  endfunction

  // Slice hash: XOR fold of the line address into log2(num_slice) bits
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

  // Lowest-index pick over a request vector of up to PickMax bits, zero when
  // no bit is set
  localparam int unsigned PickMax = 64;
  localparam int unsigned PickIdxW = $clog2(PickMax);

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

  // Index functions take the whole line address and use only some of its bits
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [L1SetW-1:0] l1_set_of(line_addr_t line);
    return line[L1SetW-1:0];
  endfunction

  function automatic logic [L2SetW-1:0] l2_set_of(line_addr_t line);
    return line[3+:L2SetW];
  endfunction

  function automatic logic [L2TagW-1:0] l2_tag_of(line_addr_t line);
    return {line[LineAddrW-1:3+L2SetW], line[2:0]};
  endfunction

  function automatic logic [$clog2(NumSharerGroup)-1:0] group_of(cu_id_t cu);
    return cu[CuIdW-1-:$clog2(NumSharerGroup)];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
