// L2 slice: 256 KB, 16 ways, 128 sets of 128-byte lines
//
// One operation enters the pipeline every two cycles, so a line read and a
// read-merge-write each take the data array for one cycle of their two. The
// stages are pick, tag read (S0), compare and victim choice (S1), decision
// with state update and data read (S2), merge and data write (S3), and the
// second response beat (S4). Every decision is taken in S2 on registered
// compare results; an operation that cannot finish there is replayed, parked
// or left in its transaction entry, so nothing ever stalls the stages.
module tg_l2
  import tg_pkg::*;
  import tg_l2_pkg::*;
#(
    parameter int unsigned NumSlice = 8,
    parameter int unsigned NumCu = 16
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input slice_id_t slice_id_i,
    input cfg_t cfg_i,

    // Requests from the crossbar
    input  logic                   req_valid_i,
    input  req_flit_t              req_flit_i,
    output logic                   req_ready_o,
    output logic      [NumCtx-1:0] ctx_stall_o,

    // Responses to the crossbar
    output logic      rsp_valid_o,
    output rsp_flit_t rsp_flit_o,
    input  logic      rsp_ready_i,

    // Probes
    output logic       probe_valid_o,
    output probe_req_t probe_o,
    input  logic       probe_ready_i,
    input  logic       probe_done_i,
    input  probe_id_t  probe_done_id_i,

    // Memory port
    output logic        mem_rd_valid_o,
    output mem_rd_req_t mem_rd_o,
    input  logic        mem_rd_ready_i,
    output logic        mem_wr_valid_o,
    output mem_wr_req_t mem_wr_o,
    input  logic        mem_wr_ready_i,
    input  logic        mem_rd_rsp_valid_i,
    input  mem_rd_rsp_t mem_rd_rsp_i,
    input  logic        mem_wr_rsp_valid_i,
    input  mem_wr_rsp_t mem_wr_rsp_i,
    output logic        reg_req_valid_o,
    output reg_req_t    reg_req_o,
    input  logic        reg_grant_i,
    input  logic [NumCtx-1:0] reg_open_i,

    // Host invalidation
    input  logic      hinv_valid_i,
    input  hinv_req_t hinv_i,
    output logic      hinv_ready_o,
    output logic      hinv_ack_valid_o,
    output hinv_id_t  hinv_ack_id_o,
    input  logic      hinv_ack_ready_i,

    // Range flush and invalidate
    input  range_cmd_t  range_cmd_i,
    output range_done_t range_done_o,

    output err_evt_t err_evt_o
);
  `include "tg_assert.svh"

  // ---------------------------------------------------------------------------
  // Units

  // Input
  logic atom_free;
  logic [AtomIdxW-1:0] atom_free_idx;
  logic atom_beat_valid;
  logic [AtomIdxW-1:0] atom_beat_idx;
  req_flit_t atom_beat;
  logic msg_valid;
  txn_req_t msg;
  logic [MsgIdxW-1:0] msg_idx;
  logic msg_issue;
  logic msg_rewind;
  logic msg_commit;
  line_data_t msg_data;
  line_mask_t msg_mask;
  logic side_valid;
  txn_req_t side_msg;
  logic [SideIdxW-1:0] side_idx;
  logic side_issue;
  logic side_done;
  logic side_commit;
  logic [NumCtx-1:0] side_ctx;
  logic side_low;
  logic [NumCtx-1:0] mshr_stall;

  // System-release walks
  logic [NumCtx-1:0] walk_busy;
  logic walk_start;
  logic walk_step_valid;
  ctx_t walk_step_ctx;
  logic [L2SetW-1:0] walk_step_set;
  logic walk_step_take;
  logic walk_step_done;
  logic walk_step_clear;
  logic walk_ack_valid;
  rsp_hdr_t walk_ack;
  logic walk_ack_ready;
  logic [L2WbEntries-1:0] wb_used;
  ctx_t [L2WbEntries-1:0] wb_used_owner;
  logic [L2WbEntries-1:0] wb_used_multi;
  logic [L2WbEntries-1:0] wb_of_ctx;
  logic wb_done_valid;
  logic [WbIdxW-1:0] wb_done_idx;
  logic wb_done_err;
  logic wb_multi;

  // Range operation
  line_addr_t range_base;
  line_addr_t range_limit;
  ctx_t range_ctx;
  logic range_flush;
  logic range_invalidate;
  logic range_step_valid;
  logic [L2SetW-1:0] range_step_set;
  logic range_step_take;
  logic range_step_done;
  logic range_step_more;
  logic range_wb;
  logic range_probe;
  logic range_probe_done;
  logic range_turn_q;

  // System-scope writes
  logic sysw_room;
  logic sysw_reserve;
  logic sysw_ack_valid;
  ack_req_t sysw_ack;
  logic sysw_ack_ready;

  // Transaction table
  logic txn_issue_valid;
  pipe_op_t txn_issue_op;
  logic txn_issue_take;
  logic park_valid;
  pipe_op_t park_op;
  logic park_take;
  logic park_put;
  logic park_done;
  logic park_retry;
  logic [NumCtx-1:0] park_busy;
  logic [NumCtx-1:0] ctx_held;
  logic [NumCtx-1:0] reg_open_q;
  logic [NumCtx-1:0] reg_hold_q;
  logic [NumCtx-1:0] reg_enabled;
  logic park_contended;
  logic gen_avail;
  logic [NumCtx-1:0] ctx_room;
  logic [TxnIdxW-1:0] alloc_idx;
  logic alloc_valid;
  txn_state_e alloc_state;
  logic upd_valid;
  txn_state_e upd_state;
  logic upd_hinv_wb;
  logic event_recent;
  logic cam_wb_hit;
  logic cam_wb_full;
  logic [WbIdxW-1:0] cam_wb_idx;
  logic wb_read;
  line_data_t wb_read_data;
  logic cam_hinv_hit;
  line_data_t fill_data;
  logic atom_done;
  txn_id_t atom_done_txn;
  logic hinv_probe_done;
  logic result_free;
  txn_id_t result_txn;
  txn_req_t [TxnSlots-1:0] txn_req;
  logic wb_gen_avail;
  logic wb_any_avail;
  logic [WbIdxW-1:0] wb_alloc_idx;
  logic wb_alloc;
  logic wb_alloc_reserved;
  logic wb_charged;
  logic sysw_go;
  line_addr_t wb_line;
  ctx_t wb_owner;
  sector_mask_t wb_dirty;
  sector_mask_t wb_valid;

  // Exclusive pairs and the shared memory port
  logic [TxnGeneral-1:0] excl_go;
  logic [TxnGeneral-1:0] excl_go_err;
  logic excl_run_valid;
  logic excl_run_ready;
  logic [AtomIdxW-1:0] excl_run_idx;
  txn_id_t excl_run_txn;
  line_data_t excl_run_line;
  logic [AtomIdxW-1:0] atom_done_idx;
  logic [AtomIdxW-1:0] excl_buf_idx;
  line_data_t excl_buf_line;
  sector_mask_t excl_buf_words;
  logic excl_buf_sc_fail;
  logic excl_done_valid;
  txn_id_t excl_done_txn;
  logic excl_done_err;
  logic [AtomIdxW-1:0] excl_done_idx;
  logic excl_done_sc_fail;
  logic excl_snoop_valid;
  line_addr_t excl_snoop_line;
  err_evt_t excl_err_evt;
  err_evt_t tbl_err_evt;
  logic tbl_rd_valid;
  mem_rd_req_t tbl_rd;
  logic tbl_rd_ready;
  logic tbl_wr_valid;
  mem_wr_req_t tbl_wr;
  logic tbl_wr_ready;
  logic tbl_rd_rsp_valid;
  logic tbl_wr_rsp_valid;

  // Atomic buffers
  logic [AtomIdxW-1:0] result_idx;
  logic [NumLane-1:0][LaneDataW-1:0] result_old;
  logic result_sc_fail;
  logic [1:0] result_last_beat;
  line_data_t merge_line;
  sector_mask_t merge_written;
  logic atom_free_valid;
  logic [AtomIdxW-1:0] atom_free_buf;

  // Acknowledgments
  logic ack_push;
  ack_req_t ack_push_req;
  logic ack_fifo_ready;
  logic [2:0] ack_fifo_count;
  logic ack_req_valid;
  logic ack_req_ready;
  ack_req_t ack_req;
  logic ack_done_valid;
  logic ack_done_ready;
  ack_req_t ack_done;
  logic ack_rsp_ready;
  logic dirty_set_valid;
  logic snoop_valid;
  logic [NumCtx-1:0][L2Sets-1:0] dirty_sets;
  logic rsp_ack_valid;
  ack_req_t rsp_ack;

  // Pipeline stages
  logic s0_valid_q;
  pipe_op_t s0_op_q;
  logic s1_valid_q;
  pipe_op_t s1_op_q;
  logic s2_valid_q;
  pipe_op_t s2_op_q;

  // Response
  logic rsp_reserve;
  logic [1:0] rsp_unreserve;
  logic rsp_credit_ok;
  logic rsp_data_valid;
  rsp_flit_t rsp_data;

  tg_l2_in u_in (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid_i),
      .req_flit_i       (req_flit_i),
      .req_ready_o      (req_ready_o),
      .atom_free_i      (atom_free),
      .atom_free_idx_i  (atom_free_idx),
      .atom_beat_valid_o(atom_beat_valid),
      .atom_beat_idx_o  (atom_beat_idx),
      .atom_beat_o      (atom_beat),
      .msg_valid_o      (msg_valid),
      .msg_o            (msg),
      .msg_idx_o        (msg_idx),
      .msg_issue_i      (msg_issue),
      .msg_rewind_i     (msg_rewind),
      .msg_commit_i     (msg_commit),
      .park_busy_i      (ctx_held),
      .walk_busy_i      (walk_busy),
      .side_valid_o     (side_valid),
      .side_msg_o       (side_msg),
      .side_idx_o       (side_idx),
      .side_issue_i     (side_issue),
      .side_done_i      (side_done),
      .side_commit_i    (side_commit),
      .side_done_idx_i  (s2_op_q.msg),
      .side_ctx_o       (side_ctx),
      .side_low_o       (side_low),
      .side_exempt_i    (reg_enabled),
      .side_read_i      (s1_valid_q && s1_op_q.src == SRC_SIDE),
      .side_read_idx_i  (s1_op_q.msg),
      .data_side_i      (s2_op_q.src == SRC_SIDE),
      .data_idx_i       (s2_op_q.msg[MsgIdxW-1:0]),
      .data_o           (msg_data),
      .mask_o           (msg_mask)
  );

  // ---------------------------------------------------------------------------
  // Pick: a granted park place, a ready transaction or the next message

  logic s2_fail;
  logic s2_park;
  logic input_rewind;

  logic pick_park;
  logic pick_txn;
  logic pick_input;
  logic pick_side;
  logic pick_walk;
  logic pick_any;
  pipe_op_t pick_op;
  logic park_ok;
  logic txn_ok;
  logic input_ok;
  logic side_ok;

  // Walks and range steps of a context wait for tokens as its messages do
  logic walk_ready;
  logic range_ready;
  assign walk_ready  = walk_step_valid && !reg_hold_q[walk_step_ctx];
  assign range_ready = range_step_valid && !reg_hold_q[range_ctx];

  function automatic logic responds(op_kind_e kind);
    return kind == OPK_READ || kind == OPK_FILL;
  endfunction

  logic msg_responds;

  // Only one operation every other cycle; a read needs its response places
  assign msg_responds = responds(msg.kind);
  assign park_ok = park_valid && (!responds(park_op.kind) || rsp_credit_ok);
  assign txn_ok = txn_issue_valid && (!responds(txn_issue_op.kind) || rsp_credit_ok);
  // A message is not picked while the one ahead of it may still replay
  assign input_ok = msg_valid && !ctx_held[msg.ctx] && !side_ctx[msg.ctx]
      && !(msg.kind == OPK_SYSREL && walk_busy[msg.ctx])
      && !(s2_valid_q && s2_op_q.src == SRC_INPUT) && (!msg_responds || rsp_credit_ok);
  assign side_ok = side_valid && (!responds(side_msg.kind) || rsp_credit_ok);

  // Granted park places, transactions and new messages take turns: an
  // operation that keeps failing in S2 must not keep out the fill it waits for
  logic [4:0] source_req;
  logic [4:0] source_grant;
  // verilator lint_off UNUSEDSIGNAL
  // The one-hot grant is used, not its index or valid
  logic [2:0] source_idx;
  logic source_any;
  // verilator lint_on UNUSEDSIGNAL

  assign source_req = {walk_ready || range_ready, side_ok, input_ok, txn_ok, park_ok};

  tg_rr_arb #(
      .N(5)
  ) u_source_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (source_req),
      .take_i     (!s0_valid_q),
      .grant_o    (source_grant),
      .grant_idx_o(source_idx),
      .valid_o    (source_any)
  );

  assign pick_park  = !s0_valid_q && source_grant[0];
  assign pick_txn   = !s0_valid_q && source_grant[1];
  assign pick_input = !s0_valid_q && source_grant[2];
  assign pick_side  = !s0_valid_q && source_grant[3];
  assign pick_walk  = !s0_valid_q && source_grant[4];

  // System-release walks and the range walk take turns at the walk slot
  logic pick_range;
  assign pick_range = pick_walk && range_ready && (!walk_ready || range_turn_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_turn_q <= 1'b0;
    end else if (pick_walk) begin
      range_turn_q <= !pick_range;
    end
  end
  assign pick_any   = pick_park || pick_txn || pick_input || pick_side || pick_walk;

  always_comb begin
    pick_op = '0;
    if (pick_park) begin
      pick_op = park_op;
    end else if (pick_txn) begin
      pick_op = txn_issue_op;
    end else if (pick_range) begin
      pick_op.kind = OPK_WALK;
      pick_op.src = SRC_RANGE;
      pick_op.req.kind = OPK_WALK;
      pick_op.req.ctx = range_ctx;
      pick_op.req.line[3+:L2SetW] = range_step_set;
    end else if (pick_walk) begin
      // A walk step names its set through the set bits of the line
      pick_op.kind = OPK_WALK;
      pick_op.src = SRC_WALK;
      pick_op.req.kind = OPK_WALK;
      pick_op.req.ctx = walk_step_ctx;
      pick_op.req.line[3+:L2SetW] = walk_step_set;
    end else if (pick_side) begin
      pick_op.kind = side_msg.kind;
      pick_op.src  = SRC_SIDE;
      pick_op.req  = side_msg;
      pick_op.msg  = side_idx;
    end else begin
      pick_op.kind = msg.kind;
      pick_op.src  = SRC_INPUT;
      pick_op.req  = msg;
      pick_op.msg  = MsgSelW'(msg_idx);
    end
  end

  assign park_take = pick_park;
  assign txn_issue_take = pick_txn;
  assign msg_issue = pick_input;
  assign side_issue = pick_side;
  assign walk_step_take = pick_walk && !pick_range;
  assign range_step_take = pick_range;
  assign rsp_reserve = pick_any && responds(pick_op.kind);

  // ---------------------------------------------------------------------------
  // S0: tag read

  logic s0_kill;

  // A message picked behind one that replays is dropped here and picked again
  assign s0_kill = s0_valid_q && s0_op_q.src == SRC_INPUT && input_rewind;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s0_op_q <= '0;
      s1_op_q <= '0;
      s2_op_q <= '0;
    end else begin
      s0_valid_q <= pick_any;
      s1_valid_q <= s0_valid_q && !s0_kill;
      s2_valid_q <= s1_valid_q;
      if (pick_any) begin
        s0_op_q <= pick_op;
      end
      if (s0_valid_q) begin
        s1_op_q <= s0_op_q;
      end
      if (s1_valid_q) begin
        s2_op_q <= s1_op_q;
      end
    end
  end

  logic hit;
  logic [L2WayW-1:0] hit_way;
  way_state_t hit_state;
  logic hit_locked;
  logic victim_found;
  logic [L2WayW-1:0] victim_way;
  logic victim_valid;
  way_state_t victim_state;
  logic upd_tag_valid;
  logic [L2WayW-1:0] upd_way;
  logic upd_write_state;
  way_state_t upd_tag_state;
  logic upd_write_valid;
  logic upd_line_valid;
  logic upd_lock_set;
  logic upd_lock_clear;
  logic upd_touch;
  logic walk_any;
  logic walk_found;
  logic walk_more;
  logic [L2WayW-1:0] walk_way;
  way_state_t walk_state;
  logic use_walk;

  tg_l2tag u_tag (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lookup_valid_i   (s0_valid_q),
      .lookup_set_i     (l2_set_of(s0_op_q.req.line)),
      .lookup_tag_i     (l2_tag_of(s0_op_q.req.line)),
      .lookup_way_mask_i(cfg_i.ctx[s0_op_q.req.ctx].way_mask),
      .lookup_ctx_i     (s0_op_q.req.ctx),
      .lookup_range_i   (s0_op_q.src == SRC_RANGE),
      .range_base_i     (range_base),
      .range_limit_i    (range_limit),
      .range_flush_i    (range_flush),
      .range_invalidate_i(range_invalidate),
      .hit_o            (hit),
      .hit_way_o        (hit_way),
      .hit_state_o      (hit_state),
      .hit_locked_o     (hit_locked),
      .victim_found_o   (victim_found),
      .victim_way_o     (victim_way),
      .victim_valid_o   (victim_valid),
      .victim_state_o   (victim_state),
      .walk_any_o       (walk_any),
      .walk_found_o     (walk_found),
      .walk_more_o      (walk_more),
      .walk_way_o       (walk_way),
      .walk_state_o     (walk_state),
      .upd_valid_i      (upd_tag_valid),
      .upd_set_i        (l2_set_of(s2_op_q.req.line)),
      .upd_way_i        (upd_way),
      .upd_write_state_i(upd_write_state),
      .upd_state_i      (upd_tag_state),
      .upd_write_valid_i(upd_write_valid),
      .upd_line_valid_i (upd_line_valid),
      .upd_lock_set_i   (upd_lock_set),
      .upd_lock_clear_i (upd_lock_clear),
      .upd_touch_i      (upd_touch)
  );

  // ---------------------------------------------------------------------------
  // S1: same-line checks against the write-back buffer, host invalidations
  // and running atomics

  logic s2_wb_hit_q;
  logic s2_wb_full_q;
  logic [WbIdxW-1:0] s2_wb_idx_q;
  logic s2_hinv_hit_q;
  logic s2_order_hit_q;
  logic cam_order_hit;
  logic [NumAtomBuf-1:0] atom_line_match;
  logic [NumAtomBuf-1:0] s2_atom_match_q;
  logic [NumAtomBuf-1:0] atom_stale_q;
  logic [NumAtomBuf-1:0] atom_hold_q;
  logic [NumAtomBuf-1:0][AtomRerunW-1:0] atom_reruns_q;
  line_addr_t [NumAtomBuf-1:0] atom_line;
  logic [NumAtomBuf-1:0] atom_active_q;
  logic [NumAtomBuf-1:0] atom_excl_q;
  op_e [NumAtomBuf-1:0] atom_op;

  for (genvar b = 0; b < NumAtomBuf; b++) begin : g_atom_match
    assign atom_line_match[b] = atom_active_q[b] && atom_line[b] == s1_op_q.req.line;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_wb_hit_q <= 1'b0;
      s2_wb_full_q <= 1'b0;
      s2_wb_idx_q <= '0;
      s2_hinv_hit_q <= 1'b0;
      s2_order_hit_q <= 1'b0;
      s2_atom_match_q <= '0;
    end else if (s1_valid_q) begin
      s2_wb_hit_q <= cam_wb_hit;
      s2_wb_full_q <= cam_wb_full;
      s2_wb_idx_q <= cam_wb_idx;
      s2_hinv_hit_q <= cam_hinv_hit;
      s2_order_hit_q <= cam_order_hit;
      s2_atom_match_q <= atom_line_match;
    end
  end

  // ---------------------------------------------------------------------------
  // S2: decision

  txn_req_t req;
  ctx_t ctx;
  sector_mask_t written;
  logic has_entry;
  logic may_alloc;
  logic blocked;
  logic complete;
  logic reinstall;
  logic reg_ask;
  logic reg_refused;
  logic fetch_stuck;
  logic store_evicts_own;
  logic evict;
  logic evict_dirty;
  logic evict_sharers;
  logic evict_ok;
  logic wb_ok;
  logic [AckCountW-1:0] ack_general_q;
  logic [AckCountW-1:0] ack_release_q;
  logic [AckCountW-1:0] ack_probe_q;
  ack_class_e resp_class;
  logic resp_credit;
  logic probe_credit;
  logic use_victim;
  logic data_read;
  logic data_write;
  logic respond;
  logic run_atom;
  logic take_entry;
  logic ack_now;
  ack_req_t ack_now_req;
  logic ack_later;
  ack_req_t ack_later_req;
  logic unlock_event;
  logic atom_clear;
  logic atom_mark;
  logic atom_rerun;
  logic atom_merged;
  logic write_held;
  txn_state_e entry_state;
  way_state_t new_state;
  line_mask_t merge_mask;
  logic merge_from_fill;
  logic merge_from_atom;
  logic merge_from_wb;
  logic rsp_err;
  logic rsp_sc_fail;
  logic result_op_snooped;
  logic ack_done_take;
  logic sys_atom;
  logic excl_hit;
  logic excl_arm;
  logic excl_release;

  assign req = s2_op_q.req;
  assign ctx = req.ctx;
  assign written = sectors_of(msg_mask);
  assign has_entry = s2_op_q.has_txn;
  assign complete = hit && hit_state.sector_valid == '1;
  assign sys_atom = s2_op_q.kind == OPK_ATOMIC && req.sys;
  // A system-scope atomic holds its line from its write-back to its answer
  assign excl_hit = |(s2_atom_match_q & atom_excl_q);
  assign reinstall = s2_op_q.kind == OPK_READ && !hit && s2_wb_hit_q && s2_wb_full_q
      && !s2_hinv_hit_q && !excl_hit && evict_ok;
  assign may_alloc = gen_avail && ctx_room[ctx] && (s2_op_q.src == SRC_PARK || !park_contended);
  assign resp_class = req.rel ? ACK_CLASS_RELEASE : ACK_CLASS_GENERAL;
  assign resp_credit = req.rel ? ack_release_q != '0 : ack_general_q != '0;
  assign probe_credit = ack_probe_q != '0;

  // Eviction of the victim way
  assign evict_dirty = victim_valid && victim_state.sector_dirty != '0;
  assign evict_sharers = victim_valid && victim_state.sharers != '0;
  assign wb_ok = (req.rel || s2_op_q.kind == OPK_HINV) ? wb_any_avail : wb_gen_avail;
  assign evict_ok = victim_found && (!evict_dirty || wb_ok) && (!evict_sharers || probe_credit);

  function automatic line_addr_t line_of(logic [L2TagW-1:0] tag, logic [L2SetW-1:0] set);
    return {tag[L2TagW-1:3], set, tag[2:0]};
  endfunction

  // Wait for a line event, unless one may have passed since S1
  function automatic txn_state_e wait_state(logic recent);
    return recent ? TXN_READY : TXN_WAIT;
  endfunction

  always_comb begin
    s2_fail = 1'b0;
    s2_park = 1'b0;
    take_entry = 1'b0;
    entry_state = TXN_FREE;
    blocked = 1'b0;
    evict = 1'b0;
    use_victim = 1'b0;
    use_walk = 1'b0;
    walk_start = 1'b0;
    walk_step_clear = 1'b0;
    sysw_reserve = 1'b0;
    data_read = 1'b0;
    data_write = 1'b0;
    respond = 1'b0;
    run_atom = 1'b0;
    excl_arm = 1'b0;
    excl_release = 1'b0;
    ack_now = 1'b0;
    ack_now_req = '0;
    ack_later = 1'b0;
    ack_later_req = '0;
    unlock_event = 1'b0;
    atom_clear = 1'b0;
    atom_mark = 1'b0;
    atom_rerun = 1'b0;
    atom_merged = 1'b0;
    upd_tag_valid = 1'b0;
    upd_write_state = 1'b0;
    upd_write_valid = 1'b0;
    upd_line_valid = 1'b1;
    upd_lock_set = 1'b0;
    upd_lock_clear = 1'b0;
    upd_touch = 1'b0;
    new_state = hit_state;
    upd_hinv_wb = 1'b0;
    wb_alloc = 1'b0;
    wb_alloc_reserved = 1'b0;
    wb_charged = 1'b0;
    wb_line = line_of(victim_state.tag, l2_set_of(req.line));
    wb_owner = victim_state.owner;
    wb_dirty = victim_state.sector_dirty;
    wb_valid = victim_state.sector_valid;
    wb_multi = victim_state.multi;
    wb_read = 1'b0;
    merge_from_wb = 1'b0;
    merge_mask = '0;
    merge_from_fill = 1'b0;
    merge_from_atom = 1'b0;
    rsp_err = 1'b0;
    rsp_sc_fail = 1'b0;
    dirty_set_valid = 1'b0;
    snoop_valid = 1'b0;
    range_step_more = 1'b0;
    range_probe = 1'b0;

    // Back-invalidation of an evicted line with sharers
    ack_now_req.ack_class = ACK_CLASS_PROBE;
    ack_now_req.line = wb_line;
    ack_now_req.groups = victim_state.sharers;
    ack_now_req.txn = NoTxn;

    // The answer sent once tg_l2sync has the probes accepted
    ack_later_req.ack_class = resp_class;
    ack_later_req.line = req.line;
    ack_later_req.groups = hit_state.sharers;
    ack_later_req.skip_valid = 1'b1;
    ack_later_req.skip_cu = req.src;
    ack_later_req.respond = 1'b1;
    ack_later_req.rsp.kind = RSP_WRITE_ACK;
    ack_later_req.rsp.dst = req.src;
    ack_later_req.rsp.ctx = ctx;
    ack_later_req.rsp.line = req.line;
    ack_later_req.rsp.epoch = req.epoch;
    ack_later_req.rsp.id = req.id;
    ack_later_req.rsp.last = 1'b1;
    ack_later_req.txn = txn_id_t'(s2_op_q.txn);

    if (s2_valid_q) begin
      unique case (s2_op_q.kind)
        OPK_READ, OPK_ATOMIC: begin
          blocked = (hit && hit_locked) || s2_wb_hit_q || s2_hinv_hit_q || excl_hit;
          if (s2_op_q.kind == OPK_READ && complete) begin
            // Hit on a complete line
            data_read = 1'b1;
            respond = 1'b1;
            upd_tag_valid = 1'b1;
            upd_write_state = 1'b1;
            upd_touch = 1'b1;
            new_state.sharers = hit_state.sharers | group_mask_t'(1 << group_of(req.src));
            if (has_entry) begin
              take_entry  = 1'b1;
              entry_state = TXN_FREE;
            end
          end else if (reinstall) begin
            // Miss on a line still in the write-back buffer: install it again
            // from there, clean, because its write-back carries the dirty data
            data_read = evict_dirty;
            data_write = 1'b1;
            respond = 1'b1;
            evict = 1'b1;
            use_victim = 1'b1;
            wb_read = 1'b1;
            merge_from_wb = 1'b1;
            merge_mask = '1;
            upd_tag_valid = 1'b1;
            upd_write_state = 1'b1;
            upd_write_valid = 1'b1;
            upd_touch = 1'b1;
            new_state = '{
                tag: l2_tag_of(req.line),
                sector_valid: '1,
                owner: ctx,
                sharers: group_mask_t'(1 << group_of(req.src)),
                default: '0
            };
            if (has_entry) begin
              take_entry  = 1'b1;
              entry_state = TXN_FREE;
            end
          end else if (!has_entry && (!may_alloc || reg_refused)) begin
            s2_park = 1'b1;
          end else if (blocked || (!sys_atom && !hit && !victim_found)) begin
            take_entry  = 1'b1;
            entry_state = wait_state(event_recent);
          end else if (sys_atom && (!probe_credit
              || (hit && hit_state.sector_dirty != '0 && !wb_gen_avail))) begin
            take_entry  = 1'b1;
            entry_state = TXN_READY;
          end else if (sys_atom) begin
            // System scope: write back and remove the line as a host
            // invalidation does, then hand over to the exclusive pair
            take_entry = 1'b1;
            entry_state = TXN_HINV_WAIT;
            excl_arm = 1'b1;
            ack_now = 1'b1;
            ack_now_req.line = req.line;
            ack_now_req.groups = hit ? hit_state.sharers : '0;
            ack_now_req.txn = has_entry ? txn_id_t'(s2_op_q.txn) : txn_id_t'(alloc_idx);
            if (hit) begin
              data_read = 1'b1;
              upd_tag_valid = 1'b1;
              upd_write_valid = 1'b1;
              upd_line_valid = 1'b0;
              if (hit_state.sector_dirty != '0) begin
                wb_alloc = 1'b1;
                upd_hinv_wb = 1'b1;
                wb_line = req.line;
                wb_owner = hit_state.owner;
                wb_multi = hit_state.multi;
                wb_dirty = hit_state.sector_dirty;
                wb_valid = hit_state.sector_valid;
              end
            end
          end else if (complete) begin
            // Atomic on a complete line: take the line and run the operation
            take_entry = 1'b1;
            entry_state = TXN_ATOM;
            data_read = 1'b1;
            run_atom = 1'b1;
            atom_clear = 1'b1;
            upd_tag_valid = 1'b1;
            upd_lock_set = 1'b1;
            upd_touch = 1'b1;
          end else if (hit) begin
            // Missing sectors: fetch the line
            take_entry = 1'b1;
            entry_state = TXN_FETCH_REQ;
            upd_tag_valid = 1'b1;
            upd_lock_set = 1'b1;
            upd_touch = 1'b1;
          end else if (evict_ok) begin
            // Miss: install the tag with no valid sector and fetch
            take_entry = 1'b1;
            entry_state = TXN_FETCH_REQ;
            evict = 1'b1;
            use_victim = 1'b1;
            data_read = evict_dirty;
            upd_tag_valid = 1'b1;
            upd_write_state = 1'b1;
            upd_write_valid = 1'b1;
            upd_lock_set = 1'b1;
            upd_touch = 1'b1;
            new_state = '{tag: l2_tag_of(req.line), owner: ctx, default: '0};
          end else if (has_entry) begin
            // No write-back place or probe credit for the victim yet
            take_entry  = 1'b1;
            entry_state = TXN_READY;
          end else begin
            s2_fail = 1'b1;
          end
        end

        OPK_WRITE: begin
          if (req.sys) begin
            // System scope: merge, and send the written words to memory through
            // a write-back entry of their own, so they stay clean in the line.
            // A missing line is not allocated. A locked line may have a read at
            // memory, so the write is tried again later.
            if (!sysw_go || reg_refused) begin
              s2_fail = 1'b1;
            end else begin
              ack_later = 1'b1;
              snoop_valid = 1'b1;
              atom_mark = 1'b1;
              sysw_reserve = 1'b1;
              wb_alloc = 1'b1;
              wb_alloc_reserved = req.rel;
              wb_charged = 1'b1;
              wb_line = req.line;
              wb_owner = ctx;
              wb_multi = 1'b0;
              wb_dirty = written;
              wb_valid = written;
              merge_mask = msg_mask;
              if (hit) begin
                data_read = 1'b1;
                data_write = 1'b1;
                upd_tag_valid = 1'b1;
                upd_write_state = 1'b1;
                upd_touch = 1'b1;
                new_state.sector_valid = hit_state.sector_valid | written;
                new_state.sector_dirty = hit_state.sector_dirty & ~written;
                new_state.sharers = '0;
              end else begin
                ack_later_req.groups = '0;
              end
            end
          end else if (!resp_credit || (!hit && !evict_ok) || write_held || excl_hit
              || reg_refused) begin
            s2_fail = 1'b1;
          end else begin
            data_read = 1'b1;
            data_write = 1'b1;
            ack_later = 1'b1;
            dirty_set_valid = 1'b1;
            snoop_valid = 1'b1;
            atom_mark = 1'b1;
            upd_tag_valid = 1'b1;
            upd_write_state = 1'b1;
            upd_touch = 1'b1;
            if (hit) begin
              new_state.sector_valid = hit_state.sector_valid | written;
              new_state.sector_dirty = hit_state.sector_dirty | written;
              new_state.multi = hit_state.sector_dirty != '0
                  && (hit_state.owner != ctx || hit_state.multi);
              new_state.owner = ctx;
              new_state.sharers = '0;
            end else begin
              evict = 1'b1;
              use_victim = 1'b1;
              upd_write_valid = 1'b1;
              wb_charged = store_evicts_own;
              ack_later_req.groups = '0;
              new_state = '{
                  tag: l2_tag_of(req.line),
                  sector_valid: written,
                  sector_dirty: written,
                  owner: ctx,
                  default: '0
              };
            end
            merge_mask = msg_mask;
          end
        end

        OPK_FILL: begin
          take_entry = 1'b1;
          data_read = 1'b1;
          upd_tag_valid = 1'b1;
          merge_from_fill = 1'b1;
          if (!s2_op_q.err) begin
            merge_mask = bytes_of(~hit_state.sector_valid);
            data_write = 1'b1;
            upd_write_state = 1'b1;
            new_state.sector_valid = '1;
          end
          if (req.kind == OPK_ATOMIC && !s2_op_q.err) begin
            entry_state = TXN_ATOM;
            run_atom = 1'b1;
            atom_clear = 1'b1;
          end else if (req.kind == OPK_ATOMIC) begin
            entry_state = TXN_MERGE;
          end else begin
            // The fill answers its read
            entry_state = TXN_FREE;
            respond = 1'b1;
            rsp_err = s2_op_q.err;
            upd_lock_clear = 1'b1;
            unlock_event = 1'b1;
            if (!s2_op_q.err) begin
              new_state.sharers = hit_state.sharers | group_mask_t'(1 << group_of(req.src));
            end
          end
        end

        OPK_ATOM_MERGE: begin
          ack_later_req.rsp.kind = RSP_ATOMIC_RESULT;
          ack_later_req.txn = txn_id_t'(s2_op_q.txn);
          if (req.sys) begin
            // The exclusive pair has ended: answer, and wake the line's waiters
            take_entry = 1'b1;
            if (!resp_credit) begin
              entry_state = TXN_MERGE;
            end else begin
              entry_state = TXN_ACK;
              ack_later = 1'b1;
              ack_later_req.groups = '0;
              atom_merged = 1'b1;
              excl_release = 1'b1;
              unlock_event = 1'b1;
              rsp_err = s2_op_q.err;
              rsp_sc_fail = result_sc_fail;
            end
          end else if (!s2_op_q.err && atom_stale_q[req.atom]) begin
            // A write reached the line while the operation ran: run it again
            take_entry = 1'b1;
            entry_state = TXN_ATOM;
            data_read = 1'b1;
            run_atom = 1'b1;
            atom_clear = 1'b1;
            atom_rerun = 1'b1;
          end else if (!resp_credit) begin
            take_entry  = 1'b1;
            entry_state = TXN_MERGE;
          end else begin
            take_entry = 1'b1;
            entry_state = TXN_ACK;
            ack_later = 1'b1;
            atom_merged = 1'b1;
            unlock_event = 1'b1;
            upd_tag_valid = 1'b1;
            upd_lock_clear = 1'b1;
            rsp_err = s2_op_q.err;
            rsp_sc_fail = result_sc_fail;
            if (s2_op_q.err) begin
              ack_later_req.groups = '0;
            end else begin
              data_read = 1'b1;
              data_write = 1'b1;
              merge_from_atom = 1'b1;
              merge_mask = bytes_of(merge_written);
              upd_write_state = 1'b1;
              upd_touch = 1'b1;
              if (merge_written != '0) begin
                new_state.sector_valid = hit_state.sector_valid | merge_written;
                new_state.sector_dirty = hit_state.sector_dirty | merge_written;
                new_state.multi = hit_state.sector_dirty != '0
                    && (hit_state.owner != ctx || hit_state.multi);
                new_state.owner = ctx;
                new_state.sharers = '0;
                dirty_set_valid = 1'b1;
                snoop_valid = result_op_snooped;
              end else begin
                ack_later_req.groups = '0;
              end
            end
          end
        end

        OPK_HINV: begin
          blocked = (hit && hit_locked) || s2_wb_hit_q || s2_hinv_hit_q || excl_hit;
          if (blocked) begin
            take_entry  = 1'b1;
            entry_state = wait_state(event_recent);
          end else if (!probe_credit || (hit && hit_state.sector_dirty != '0 && !wb_any_avail)) begin
            take_entry  = 1'b1;
            entry_state = TXN_READY;
          end else begin
            // Write back, invalidate, then probe every sharer
            take_entry = 1'b1;
            entry_state = TXN_HINV_WAIT;
            ack_now = 1'b1;
            ack_now_req.line = req.line;
            ack_now_req.groups = hit ? hit_state.sharers : '0;
            ack_now_req.txn = txn_id_t'(s2_op_q.txn);
            if (hit) begin
              data_read = 1'b1;
              upd_tag_valid = 1'b1;
              upd_write_valid = 1'b1;
              upd_line_valid = 1'b0;
              if (hit_state.sector_dirty != '0) begin
                wb_alloc = 1'b1;
                wb_alloc_reserved = 1'b1;
                upd_hinv_wb = 1'b1;
                wb_line = req.line;
                wb_owner = hit_state.owner;
                wb_multi = hit_state.multi;
                wb_dirty = hit_state.sector_dirty;
              end
            end
          end
        end

        OPK_SYSREL: begin
          // A second release of a context that passed the hold while the
          // first one started is replayed
          if (walk_busy[ctx]) begin
            s2_fail = 1'b1;
          end else begin
            walk_start = 1'b1;
          end
        end

        OPK_WALK: begin
          // Range step: write back the line if it is dirty for the context,
          // then drop its clean sectors and its sharers. A locked line, or
          // one that finds no write-back entry or probe credit, is tried again.
          if (s2_op_q.src == SRC_RANGE) begin
            if (walk_found && (!range_wb || (wb_gen_avail && reg_grant_i))
                && (!(range_invalidate && walk_state.sharers != '0) || probe_credit)) begin
              use_walk = 1'b1;
              upd_tag_valid = 1'b1;
              upd_write_state = 1'b1;
              new_state = walk_state;
              range_step_more = walk_more;
              if (range_wb) begin
                data_read = 1'b1;
                wb_alloc = 1'b1;
                wb_line = line_of(walk_state.tag, l2_set_of(req.line));
                wb_owner = walk_state.owner;
                wb_charged = 1'b1;
                wb_multi = walk_state.multi;
                wb_dirty = walk_state.sector_dirty;
                wb_valid = walk_state.sector_valid;
                new_state.sector_dirty = '0;
                new_state.multi = 1'b0;
              end
              if (range_invalidate) begin
                new_state.sector_valid = walk_state.sector_valid & new_state.sector_dirty;
                new_state.sharers = '0;
                if (new_state.sector_dirty == '0) begin
                  upd_write_valid = 1'b1;
                  upd_line_valid = 1'b0;
                end
                if (walk_state.sharers != '0) begin
                  range_probe = 1'b1;
                  ack_now = 1'b1;
                  ack_now_req.line = line_of(walk_state.tag, l2_set_of(req.line));
                  ack_now_req.groups = walk_state.sharers;
                  ack_now_req.txn = RangeTxn;
                end
              end
            end else begin
              range_step_more = walk_any;
            end
          end else if (walk_found && wb_gen_avail && reg_grant_i) begin
            // Copy one line dirty for the context into a write-back entry and
            // leave it valid and clean; a locked line is tried again later
            use_walk = 1'b1;
            data_read = 1'b1;
            wb_alloc = 1'b1;
            wb_line = line_of(walk_state.tag, l2_set_of(req.line));
            // The walk found the line dirty for this context alone or for
            // several, so the releasing context owns the write-back and its
            // bucket pays for it
            wb_owner = ctx;
            wb_charged = 1'b1;
            wb_multi = walk_state.multi;
            wb_dirty = walk_state.sector_dirty;
            wb_valid = walk_state.sector_valid;
            upd_tag_valid = 1'b1;
            upd_write_state = 1'b1;
            new_state = walk_state;
            new_state.sector_dirty = '0;
            new_state.multi = 1'b0;
            walk_step_clear = !walk_more;
          end else begin
            walk_step_clear = !walk_any;
          end
        end

        default: begin
        end
      endcase

      // Victim write-back and back-invalidation
      if (evict && evict_dirty) begin
        wb_alloc = 1'b1;
        wb_alloc_reserved = req.rel;
      end
      if (evict && evict_sharers) begin
        ack_now = 1'b1;
      end
    end
  end

  // An SC's own write need not clear reservations
  assign result_op_snooped = atom_op[req.atom] != OP_SC;

  // Entry and park actions
  assign alloc_valid = take_entry && !has_entry && !s2_fail && !s2_park;
  assign alloc_state = entry_state;
  assign upd_valid = take_entry && has_entry;
  assign upd_state = entry_state;
  assign upd_way = use_walk ? walk_way : (use_victim ? victim_way : hit_way);
  assign upd_tag_state = new_state;

  assign park_put = s2_valid_q && s2_park && (s2_op_q.src == SRC_INPUT || s2_op_q.src == SRC_SIDE);
  assign park_retry = s2_valid_q && (s2_park || s2_fail) && s2_op_q.src == SRC_PARK;
  assign park_done = s2_valid_q && !s2_park && !s2_fail && s2_op_q.src == SRC_PARK;
  assign input_rewind = s2_valid_q && s2_op_q.src == SRC_INPUT && (s2_fail || s2_park);
  assign msg_rewind = input_rewind;
  assign msg_commit = s2_valid_q && s2_op_q.src == SRC_INPUT && !s2_fail;
  assign side_done = s2_valid_q && s2_op_q.src == SRC_SIDE;
  assign side_commit = !s2_fail;
  assign rsp_unreserve = {
    s0_kill && responds(s0_op_q.kind), s2_valid_q && responds(s2_op_q.kind) && !respond
  };

  // Acknowledgment credits, mirrored from the places of tg_l2sync
  assign ack_done_take = ack_done_valid && ack_done_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_general_q <= AckCountW'(AckGeneral);
      ack_release_q <= AckCountW'(AckReserved);
      ack_probe_q   <= AckCountW'(AckReserved);
    end else begin
      ack_general_q <= ack_general_q
          - AckCountW'(ack_later && resp_class == ACK_CLASS_GENERAL)
          + AckCountW'(ack_done_take && ack_done.ack_class == ACK_CLASS_GENERAL);
      ack_release_q <= ack_release_q
          - AckCountW'(ack_later && resp_class == ACK_CLASS_RELEASE)
          + AckCountW'(ack_done_take && ack_done.ack_class == ACK_CLASS_RELEASE);
      ack_probe_q <= ack_probe_q - AckCountW'(ack_now)
          + AckCountW'(ack_done_take && ack_done.ack_class == ACK_CLASS_PROBE);
    end
  end

  // Atomic buffers: the line each one holds and whether a write passed it.
  // After AtomRerunLimit runs spoiled by writes, writes to the line are
  // replayed until the atomic has merged, so a write stream cannot starve it.
  assign write_held = |(s2_atom_match_q & atom_hold_q) || s2_order_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atom_stale_q  <= '0;
      atom_active_q <= '0;
      atom_excl_q   <= '0;
      atom_hold_q   <= '0;
      atom_reruns_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumAtomBuf; b++) begin
        if (atom_clear && req.atom == AtomIdxW'(b)) begin
          atom_stale_q[b]  <= 1'b0;
          atom_active_q[b] <= 1'b1;
          if (!atom_rerun) begin
            atom_reruns_q[b] <= '0;
            atom_hold_q[b]   <= 1'b0;
          end else begin
            atom_reruns_q[b] <= atom_reruns_q[b] + 1'b1;
            atom_hold_q[b]   <= atom_reruns_q[b] + 1'b1 == AtomRerunW'(AtomRerunLimit);
          end
        end else if (atom_mark && s2_atom_match_q[b]) begin
          atom_stale_q[b] <= 1'b1;
        end
        if (s2_valid_q && atom_merged && req.atom == AtomIdxW'(b)) begin
          atom_hold_q[b] <= 1'b0;
        end
        if (s2_valid_q && excl_arm && req.atom == AtomIdxW'(b)) begin
          atom_active_q[b] <= 1'b1;
          atom_excl_q[b]   <= 1'b1;
        end
        if (s2_valid_q && excl_release && req.atom == AtomIdxW'(b)) begin
          atom_excl_q[b] <= 1'b0;
        end
        if (result_free && txn_req[result_txn[TxnIdxW-1:0]].atom == AtomIdxW'(b)) begin
          atom_active_q[b] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S3: merge and data write; S4: second response beat

  logic s3_write_q;
  logic s3_respond_q;
  logic s3_run_q;
  logic s3_wb_q;
  logic s3_from_fill_q;
  logic s3_from_atom_q;
  logic s3_from_wb_q;
  logic s3_ack_q;
  logic s3_sys_q;
  ack_req_t s3_ack_req_q;
  logic [L2SetW-1:0] s3_set_q;
  logic [L2WayW-1:0] s3_way_q;
  line_mask_t s3_mask_q;
  line_data_t s3_wdata_q;
  logic [WbIdxW-1:0] s3_wb_idx_q;
  logic [AtomIdxW-1:0] s3_atom_q;
  txn_id_t s3_txn_q;
  rsp_hdr_t s3_rsp_q;
  logic s4_respond_q;
  rsp_hdr_t s4_rsp_q;
  logic [BeatBits-1:0] s4_data_q;
  line_data_t ram_rdata;
  line_data_t merge_source;
  line_data_t merged;
  rsp_hdr_t read_rsp;

  always_comb begin
    read_rsp = '0;
    read_rsp.kind = RSP_READ_DATA;
    read_rsp.dst = req.src;
    read_rsp.ctx = ctx;
    read_rsp.line = req.line;
    read_rsp.epoch = req.epoch;
    read_rsp.id = req.id;
    read_rsp.err = rsp_err;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_write_q <= 1'b0;
      s3_respond_q <= 1'b0;
      s3_run_q <= 1'b0;
      s3_wb_q <= 1'b0;
      s3_from_fill_q <= 1'b0;
      s3_from_atom_q <= 1'b0;
      s3_from_wb_q <= 1'b0;
      s3_ack_q <= 1'b0;
      s3_sys_q <= 1'b0;
      s4_respond_q <= 1'b0;
    end else begin
      s3_write_q <= s2_valid_q && data_write;
      s3_respond_q <= s2_valid_q && respond;
      s3_run_q <= s2_valid_q && run_atom;
      s3_wb_q <= s2_valid_q && wb_alloc;
      s3_from_fill_q <= merge_from_fill;
      s3_from_atom_q <= merge_from_atom;
      s3_from_wb_q <= merge_from_wb;
      s3_ack_q <= s2_valid_q && ack_later;
      s3_sys_q <= s2_valid_q && sysw_reserve;
      s4_respond_q <= s3_respond_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_ack_req_q <= ack_later_req;
      s3_ack_req_q.rsp.err <= rsp_err;
      s3_ack_req_q.rsp.sc_fail <= rsp_sc_fail;
      s3_set_q <= l2_set_of(req.line);
      s3_way_q <= upd_way;
      s3_mask_q <= merge_mask;
      s3_wdata_q <= msg_data;
      s3_wb_idx_q <= wb_alloc_idx;
      s3_atom_q <= req.atom;
      s3_txn_q <= alloc_valid ? txn_id_t'(alloc_idx) : txn_id_t'(s2_op_q.txn);
      s3_rsp_q <= read_rsp;
    end
    if (s3_respond_q) begin
      s4_rsp_q  <= s3_rsp_q;
      s4_data_q <= merged[BeatBits+:BeatBits];
    end
  end

  tg_l2_data u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (s2_valid_q && data_read),
      .write_i(s3_write_q),
      .set_i  (s3_write_q ? s3_set_q : l2_set_of(req.line)),
      .way_i  (s3_write_q ? s3_way_q : upd_way),
      .wdata_i(merged),
      .rdata_o(ram_rdata)
  );

  always_comb begin
    merge_source = s3_wdata_q;
    if (s3_from_fill_q) begin
      merge_source = fill_data;
    end else if (s3_from_atom_q) begin
      merge_source = merge_line;
    end else if (s3_from_wb_q) begin
      merge_source = wb_read_data;
    end
  end

  assign merged = (ram_rdata & ~bits_of(s3_mask_q)) | (merge_source & bits_of(s3_mask_q));

  // Read data beats
  always_comb begin
    rsp_data_valid = 1'b0;
    rsp_data = '0;
    if (s3_respond_q) begin
      rsp_data_valid = 1'b1;
      rsp_data.hdr = s3_rsp_q;
      rsp_data.hdr.beat = 2'd0;
      rsp_data.data = merged[0+:BeatBits];
    end else if (s4_respond_q) begin
      rsp_data_valid = 1'b1;
      rsp_data.hdr = s4_rsp_q;
      rsp_data.hdr.beat = 2'd1;
      rsp_data.hdr.last = 1'b1;
      rsp_data.data = s4_data_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Transaction table and write-back buffer

  tg_l2mshr u_mshr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_i),
      .issue_valid_o      (txn_issue_valid),
      .issue_op_o         (txn_issue_op),
      .issue_take_i       (txn_issue_take),
      .park_valid_o       (park_valid),
      .park_op_o          (park_op),
      .park_take_i        (park_take),
      .park_put_i         (park_put),
      .park_req_i         (req),
      .park_done_i        (park_done),
      .park_retry_i       (park_retry),
      .park_ctx_i         (ctx),
      .park_hold_i        (reg_hold_q),
      .park_busy_o        (park_busy),
      .park_contended_o   (park_contended),
      .ctx_stall_o        (mshr_stall),
      .gen_avail_o        (gen_avail),
      .ctx_room_o         (ctx_room),
      .alloc_idx_o        (alloc_idx),
      .alloc_valid_i      (alloc_valid),
      .alloc_state_i      (alloc_state),
      .alloc_req_i        (req),
      .upd_valid_i        (upd_valid),
      .upd_idx_i          (s2_op_q.txn),
      .upd_state_i        (upd_state),
      .upd_hinv_wb_i      (upd_hinv_wb),
      .upd_hinv_wb_idx_i  (wb_alloc_idx),
      .event_valid_i      (s2_valid_q && unlock_event),
      .event_set_i        (l2_set_of(req.line)),
      .event_recent_o     (event_recent),
      .cam_line_i         (s1_op_q.req.line),
      .cam_src_i          (s1_op_q.req.src),
      .cam_ctx_i          (s1_op_q.req.ctx),
      .cam_order_hit_o    (cam_order_hit),
      .cam_wb_hit_o       (cam_wb_hit),
      .cam_wb_full_o      (cam_wb_full),
      .cam_wb_idx_o       (cam_wb_idx),
      .cam_hinv_hit_o     (cam_hinv_hit),
      .fill_read_i        (s2_valid_q && merge_from_fill),
      .fill_idx_i         (s2_op_q.txn[GenIdxW-1:0]),
      .fill_data_o        (fill_data),
      .atom_done_i        (atom_done && !atom_excl_q[atom_done_idx]),
      .atom_done_txn_i    (atom_done_txn),
      .excl_done_i        (excl_done_valid),
      .excl_done_txn_i    (excl_done_txn),
      .excl_done_err_i    (excl_done_err),
      .excl_go_o          (excl_go),
      .excl_err_o         (excl_go_err),
      .probe_done_i       (hinv_probe_done),
      .probe_done_txn_i   (ack_done.txn),
      .free_valid_i       (result_free),
      .free_txn_i         (result_txn),
      .txn_req_o          (txn_req),
      .wb_gen_avail_o     (wb_gen_avail),
      .wb_any_avail_o     (wb_any_avail),
      .wb_alloc_idx_o     (wb_alloc_idx),
      .wb_alloc_i         (wb_alloc),
      .wb_alloc_reserved_i(wb_alloc_reserved),
      .wb_charged_i       (wb_charged),
      .wb_line_i          (wb_line),
      .wb_owner_i         (wb_owner),
      .wb_multi_i         (wb_multi),
      .wb_dirty_i         (wb_dirty),
      .wb_valid_i         (wb_valid),
      .wb_read_i          (wb_read),
      .wb_read_idx_i      (s2_wb_idx_q),
      .wb_read_data_o     (wb_read_data),
      .wb_data_valid_i    (s3_wb_q),
      .wb_data_idx_i      (s3_wb_idx_q),
      .wb_data_i          (s3_sys_q ? merged : ram_rdata),
      .wb_used_o          (wb_used),
      .wb_owner_o         (wb_used_owner),
      .wb_multi_o         (wb_used_multi),
      .wb_done_valid_o    (wb_done_valid),
      .wb_done_idx_o      (wb_done_idx),
      .wb_done_err_o      (wb_done_err),
      .mem_rd_valid_o     (tbl_rd_valid),
      .mem_rd_o           (tbl_rd),
      .mem_rd_ready_i     (tbl_rd_ready),
      .mem_wr_valid_o     (tbl_wr_valid),
      .mem_wr_o           (tbl_wr),
      .mem_wr_ready_i     (tbl_wr_ready),
      .mem_rd_rsp_valid_i (tbl_rd_rsp_valid),
      .mem_rd_rsp_i       (mem_rd_rsp_i),
      .mem_wr_rsp_valid_i (tbl_wr_rsp_valid),
      .mem_wr_rsp_i       (mem_wr_rsp_i),
      .hinv_valid_i       (hinv_valid_i),
      .hinv_i             (hinv_i),
      .hinv_ready_o       (hinv_ready_o),
      .hinv_ack_valid_o   (hinv_ack_valid_o),
      .hinv_ack_id_o      (hinv_ack_id_o),
      .hinv_ack_ready_i   (hinv_ack_ready_i),
      .err_evt_o          (tbl_err_evt)
  );

  // ---------------------------------------------------------------------------
  // System-release walks

  logic [NumCtx-1:0][WeightW-1:0] ctx_weights;

  for (genvar c = 0; c < NumCtx; c++) begin : g_weights
    assign ctx_weights[c] = cfg_i.ctx[c].weight;
  end

  for (genvar w = 0; w < L2WbEntries; w++) begin : g_wb_of_ctx
    assign wb_of_ctx[w] = wb_used[w] && (wb_used_owner[w] == ctx || wb_used_multi[w]);
  end

  assign walk_step_done = s2_valid_q && s2_op_q.kind == OPK_WALK && s2_op_q.src == SRC_WALK;

  tg_l2_walk u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .weight_i      (ctx_weights),
      .start_valid_i (s2_valid_q && walk_start),
      .start_req_i   (req),
      .start_sets_i  (dirty_sets[ctx]),
      .start_wb_i    (wb_of_ctx),
      .busy_o        (walk_busy),
      .step_valid_o  (walk_step_valid),
      .step_ctx_o    (walk_step_ctx),
      .step_set_o    (walk_step_set),
      .step_take_i   (walk_step_take),
      .step_done_i   (walk_step_done),
      .step_clear_i  (walk_step_clear),
      .wb_alloc_i    (s2_valid_q && wb_alloc),
      .wb_alloc_idx_i(wb_alloc_idx),
      .wb_owner_i    (wb_owner),
      .wb_multi_i    (wb_multi),
      .wb_done_i     (wb_done_valid),
      .wb_done_idx_i (wb_done_idx),
      .wb_done_err_i (wb_done_err),
      .ack_valid_o   (walk_ack_valid),
      .ack_o         (walk_ack),
      .ack_ready_i   (walk_ack_ready)
  );

  // Range operation
  assign range_step_done = s2_valid_q && s2_op_q.kind == OPK_WALK && s2_op_q.src == SRC_RANGE;
  assign range_wb = range_flush && walk_state.sector_dirty != '0
      && (walk_state.owner == range_ctx || walk_state.multi);
  assign range_probe_done = ack_done_take && !ack_done.respond && ack_done.txn == RangeTxn;

  tg_l2_range u_range (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_i          (range_cmd_i),
      .dirty_sets_i   (dirty_sets),
      .base_o         (range_base),
      .limit_o        (range_limit),
      .ctx_o          (range_ctx),
      .flush_o        (range_flush),
      .invalidate_o   (range_invalidate),
      .step_valid_o   (range_step_valid),
      .step_set_o     (range_step_set),
      .step_take_i    (range_step_take),
      .step_done_i    (range_step_done),
      .step_done_set_i(l2_set_of(req.line)),
      .step_more_i    (range_step_more),
      .wb_used_i      (wb_used),
      .wb_used_owner_i(wb_used_owner),
      .wb_used_multi_i(wb_used_multi),
      .wb_alloc_i     (s2_valid_q && wb_alloc),
      .wb_alloc_idx_i (wb_alloc_idx),
      .wb_owner_i     (wb_owner),
      .wb_multi_i     (wb_multi),
      .wb_done_i      (wb_done_valid),
      .wb_done_idx_i  (wb_done_idx),
      .wb_done_err_i  (wb_done_err),
      .probe_sent_i   (s2_valid_q && range_probe),
      .probe_done_i   (range_probe_done),
      .done_o         (range_done_o)
  );

  // Release acknowledgments share the answer queue with write acknowledgments
  always_comb begin
    rsp_ack_valid = 1'b0;
    rsp_ack = ack_done;
    if (ack_done_valid && ack_done.respond) begin
      rsp_ack_valid = 1'b1;
    end else if (walk_ack_valid) begin
      rsp_ack_valid = 1'b1;
      rsp_ack = '0;
      rsp_ack.respond = 1'b1;
      rsp_ack.rsp = walk_ack;
    end
  end

  assign walk_ack_ready = ack_rsp_ready && !(ack_done_valid && ack_done.respond);

  // Contexts with messages set aside stay held, and every context is held
  // while the side queue has less room than the crossbar can still deliver
  assign ctx_stall_o = mshr_stall | side_ctx | reg_hold_q | {NumCtx{side_low}};

  // ---------------------------------------------------------------------------
  // Atomics

  tg_l2_atq u_atq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .free_o             (atom_free),
      .free_idx_o         (atom_free_idx),
      .beat_valid_i       (atom_beat_valid),
      .beat_idx_i         (atom_beat_idx),
      .beat_i             (atom_beat),
      .run_valid_i        (s3_run_q || excl_run_valid),
      .run_idx_i          (s3_run_q ? s3_atom_q : excl_run_idx),
      .run_txn_i          (s3_run_q ? s3_txn_q : excl_run_txn),
      .run_line_i         (s3_run_q ? merged : excl_run_line),
      .done_valid_o       (atom_done),
      .done_txn_o         (atom_done_txn),
      .done_idx_o         (atom_done_idx),
      .merge_idx_i        (s3_from_atom_q ? s3_atom_q : req.atom),
      .merge_line_o       (merge_line),
      .merge_written_o    (merge_written),
      .result_idx_i       (result_idx),
      .result_old_o       (result_old),
      .result_sc_fail_o   (result_sc_fail),
      .result_last_beat_o (result_last_beat),
      .buf_line_o         (atom_line),
      .buf_op_o           (atom_op),
      .free_valid_i       (atom_free_valid),
      .free_idx_i         (atom_free_buf),
      .excl_idx_i         (excl_buf_idx),
      .excl_line_o        (excl_buf_line),
      .excl_words_o       (excl_buf_words),
      .excl_sc_fail_o     (excl_buf_sc_fail),
      .excl_sc_set_valid_i(excl_done_valid),
      .excl_sc_set_idx_i  (excl_done_idx),
      .excl_sc_set_fail_i (excl_done_sc_fail),
      .wr_snoop_valid_i   (snoop_valid),
      .wr_snoop_line_i    (req.line),
      .excl_snoop_valid_i (excl_snoop_valid),
      .excl_snoop_line_i  (excl_snoop_line)
  );

  // The pipeline's runs go first
  assign excl_run_ready = !s3_run_q;

  tg_l2_excl u_excl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .retry_limit_i     (cfg_i.retry_limit),
      .arm_valid_i       (s2_valid_q && excl_arm),
      .arm_idx_i         (req.atom),
      .arm_txn_i         (has_entry ? txn_id_t'(s2_op_q.txn) : txn_id_t'(alloc_idx)),
      .arm_line_i        (req.line),
      .arm_ctx_i         (ctx),
      .arm_op_i          (atom_op[req.atom]),
      .go_i              (excl_go),
      .go_err_i          (excl_go_err),
      .run_valid_o       (excl_run_valid),
      .run_ready_i       (excl_run_ready),
      .run_idx_o         (excl_run_idx),
      .run_txn_o         (excl_run_txn),
      .run_line_o        (excl_run_line),
      .atom_done_i       (atom_done && atom_excl_q[atom_done_idx]),
      .atom_done_idx_i   (atom_done_idx),
      .buf_idx_o         (excl_buf_idx),
      .buf_line_i        (excl_buf_line),
      .buf_words_i       (excl_buf_words),
      .buf_sc_fail_i     (excl_buf_sc_fail),
      .done_valid_o      (excl_done_valid),
      .done_txn_o        (excl_done_txn),
      .done_err_o        (excl_done_err),
      .done_idx_o        (excl_done_idx),
      .done_sc_fail_o    (excl_done_sc_fail),
      .snoop_valid_o     (excl_snoop_valid),
      .snoop_line_o      (excl_snoop_line),
      .err_evt_o         (excl_err_evt),
      .err_ready_i       (!tbl_err_evt.valid),
      .tbl_rd_valid_i    (tbl_rd_valid),
      .tbl_rd_i          (tbl_rd),
      .tbl_rd_ready_o    (tbl_rd_ready),
      .tbl_wr_valid_i    (tbl_wr_valid),
      .tbl_wr_i          (tbl_wr),
      .tbl_wr_ready_o    (tbl_wr_ready),
      .tbl_rd_rsp_valid_o(tbl_rd_rsp_valid),
      .tbl_wr_rsp_valid_o(tbl_wr_rsp_valid),
      .mem_rd_valid_o    (mem_rd_valid_o),
      .mem_rd_o          (mem_rd_o),
      .mem_rd_ready_i    (mem_rd_ready_i),
      .mem_wr_valid_o    (mem_wr_valid_o),
      .mem_wr_o          (mem_wr_o),
      .mem_wr_ready_i    (mem_wr_ready_i),
      .mem_rd_rsp_valid_i(mem_rd_rsp_valid_i),
      .mem_rd_rsp_i      (mem_rd_rsp_i),
      .mem_wr_rsp_valid_i(mem_wr_rsp_valid_i),
      .mem_wr_rsp_i      (mem_wr_rsp_i)
  );

  // The transaction table's errors go first, an exclusive pair's waits
  assign err_evt_o = tbl_err_evt.valid ? tbl_err_evt : excl_err_evt;

  assign atom_free_valid = result_free;
  assign atom_free_buf = txn_req[result_txn[TxnIdxW-1:0]].atom;

  // ---------------------------------------------------------------------------
  // Acknowledgments through tg_l2sync

  always_comb begin
    ack_push = 1'b0;
    ack_push_req = s3_ack_req_q;
    if (s2_valid_q && ack_now) begin
      ack_push = 1'b1;
      ack_push_req = ack_now_req;
    end else if (s3_ack_q && !s3_sys_q) begin
      ack_push = 1'b1;
    end else if (sysw_ack_valid && ack_fifo_count < 3'd2) begin
      ack_push = 1'b1;
      ack_push_req = sysw_ack;
    end
  end

  assign sysw_ack_ready = ack_push && !(s2_valid_q && ack_now) && !(s3_ack_q && !s3_sys_q);

  tg_l2_sysw u_sysw (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .room_o       (sysw_room),
      .reserve_i    (s2_valid_q && sysw_reserve),
      .put_valid_i  (s3_ack_q && s3_sys_q),
      .put_ack_i    (s3_ack_req_q),
      .put_wb_idx_i (s3_wb_idx_q),
      .wb_done_i    (wb_done_valid),
      .wb_done_idx_i(wb_done_idx),
      .wb_done_err_i(wb_done_err),
      .ack_valid_o  (sysw_ack_valid),
      .ack_o        (sysw_ack),
      .ack_ready_i  (sysw_ack_ready)
  );

  tg_fifo #(
      .Depth(4),
      .T    (ack_req_t)
  ) u_ack_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ack_push),
      .in_ready_o (ack_fifo_ready),
      .in_data_i  (ack_push_req),
      .out_valid_o(ack_req_valid),
      .out_ready_i(ack_req_ready),
      .out_data_o (ack_req),
      .count_o    (ack_fifo_count)
  );

  tg_l2sync #(
      .NumCu(NumCu)
  ) u_sync (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .slice_id_i         (slice_id_i),
      .ack_req_valid_i    (ack_req_valid),
      .ack_req_ready_o    (ack_req_ready),
      .ack_req_i          (ack_req),
      .ack_done_valid_o   (ack_done_valid),
      .ack_done_ready_i   (ack_done_ready),
      .ack_done_o         (ack_done),
      .probe_valid_o      (probe_valid_o),
      .probe_o            (probe_o),
      .probe_ready_i      (probe_ready_i),
      .probe_done_i       (probe_done_i),
      .probe_done_id_i    (probe_done_id_i),
      .dirty_set_valid_i  (s2_valid_q && dirty_set_valid),
      .dirty_set_ctx_i    (ctx),
      .dirty_set_set_i    (l2_set_of(req.line)),
      .dirty_clear_valid_i(walk_step_done && walk_step_clear),
      .dirty_clear_ctx_i  (ctx),
      .dirty_clear_set_i  (l2_set_of(req.line)),
      .dirty_sets_o       (dirty_sets)
  );

  // Probe-class acknowledgments finish host invalidations and back-invalidations
  assign ack_done_ready  = ack_done.respond ? ack_rsp_ready : 1'b1;
  assign hinv_probe_done = ack_done_take && !ack_done.respond && ack_done.txn != NoTxn
      && ack_done.txn != RangeTxn;

  // ---------------------------------------------------------------------------
  // Responses

  tg_l2_rsp u_rsp (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reserve_i         (rsp_reserve),
      .unreserve_i       (rsp_unreserve),
      .credit_ok_o       (rsp_credit_ok),
      .data_valid_i      (rsp_data_valid),
      .data_i            (rsp_data),
      .ack_valid_i       (rsp_ack_valid),
      .ack_i             (rsp_ack),
      .ack_ready_o       (ack_rsp_ready),
      .txn_req_i         (txn_req),
      .result_idx_o      (result_idx),
      .result_old_i      (result_old),
      .result_sc_fail_i  (result_sc_fail),
      .result_last_beat_i(result_last_beat),
      .result_free_o     (result_free),
      .result_txn_o      (result_txn),
      .rsp_valid_o       (rsp_valid_o),
      .rsp_flit_o        (rsp_flit_o),
      .rsp_ready_i       (rsp_ready_i)
  );

  // Regulator: a read or atomic that takes an entry to fetch its line, a walk
  // write-back, a system-scope write and a plain store that evicts a line
  // dirty for its own context ask for a line of bytes. The ask never depends
  // on the grant, which comes back in the same cycle, and a granted ask is
  // always used, so nothing is charged for a step that is tried again.
  assign fetch_stuck = !sys_atom && !hit && victim_found && !evict_ok && !s2_wb_hit_q
      && !s2_hinv_hit_q && !excl_hit;
  assign store_evicts_own = resp_credit && !hit && evict_ok && evict_dirty
      && victim_state.owner == ctx && !write_held && !excl_hit;
  assign sysw_go = resp_credit && sysw_room && wb_ok && !(hit && hit_locked) && !write_held
      && !excl_hit;
  assign reg_ask = s2_valid_q && (((s2_op_q.kind == OPK_READ || s2_op_q.kind == OPK_ATOMIC)
      && !has_entry && may_alloc && (!complete || sys_atom) && !reinstall && !fetch_stuck)
      || (s2_op_q.kind == OPK_WALK && walk_found && wb_gen_avail
      && (s2_op_q.src == SRC_WALK || range_wb))
      || (s2_op_q.kind == OPK_WRITE && req.sys && sysw_go)
      || (s2_op_q.kind == OPK_WRITE && !req.sys && store_evicts_own));
  assign reg_refused = reg_ask && !reg_grant_i;
  assign reg_req_valid_o = reg_ask;
  assign reg_req_o = '{ctx: ctx, bytes: 8'(LineBytes)};

  // Token wait. A context that was refused holds its messages, its park place
  // and its walk steps until its level is back at zero or above, so it does
  // not spend pipeline slots on asks that would be refused again. The level
  // flags come from the port and are registered here for timing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_open_q <= '0;
      reg_hold_q <= '0;
    end else begin
      reg_open_q <= reg_open_i;
      for (int index = 0; index < NumCtx; index++) begin
        if (reg_refused && ctx == ctx_t'(index)) begin
          reg_hold_q[index] <= 1'b1;
        end else if (reg_open_q[index]) begin
          reg_hold_q[index] <= 1'b0;
        end
      end
    end
  end

  assign ctx_held = park_busy | reg_hold_q;

  always_comb begin
    for (int index = 0; index < NumCtx; index++) begin
      reg_enabled[index] = cfg_i.ctx[index].reg_enable;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks

  `TG_ASSERT(L2OneOpEveryOtherCycle, s0_valid_q |-> !pick_any)
  `TG_ASSERT(L2AckFifoRoom, ack_push |-> ack_fifo_ready && ack_fifo_count < 3'd4)
  `TG_ASSERT(
      L2AckCredits,
      ack_general_q <= AckCountW'(AckGeneral) && ack_release_q <= AckCountW'(AckReserved) && ack_probe_q <= AckCountW'(AckReserved))
  `TG_ASSERT(L2NoTwoAckPushes, !(s2_valid_q && ack_now && s3_ack_q))
  `TG_ASSERT(
      L2FillHitsLocked,
      s2_valid_q && (s2_op_q.kind == OPK_FILL || (s2_op_q.kind == OPK_ATOM_MERGE && !req.sys)) |-> hit && hit_locked)
  `TG_ASSERT(L2ExclLineAbsent, s2_valid_q && s2_op_q.kind == OPK_ATOM_MERGE && req.sys |-> !hit)
  `TG_ASSERT(L2ExclArmOnce, s2_valid_q && excl_arm |-> !atom_excl_q[req.atom])
  `TG_ASSERT(L2ExclRunNotShared, excl_run_valid && s3_run_q |-> excl_run_idx != s3_atom_q)
  `TG_ASSERT(L2WritesFromInput,
             s2_valid_q && s2_op_q.kind == OPK_WRITE |-> s2_op_q.src inside {SRC_INPUT, SRC_SIDE})
  `TG_ASSERT(L2EntryOnlyWhenAllowed, alloc_valid |-> may_alloc)
  `TG_ASSERT(L2AtomReruns,
             s2_valid_q && atom_rerun |-> atom_reruns_q[req.atom] < AtomRerunW'(AtomRerunLimit))
  `TG_ASSERT(L2NoWriteIntoHeldLine, s2_valid_q && atom_mark |-> !write_held)
  `TG_ASSERT(L2ParkFromInputOnly, park_put |-> !park_busy[ctx])
  `TG_ASSERT(L2HeldContextNotPicked, pick_input |-> !reg_hold_q[msg.ctx])
  `TG_ASSERT(L2ResponseHasRequest, rsp_data_valid && !s4_respond_q |-> s3_respond_q)
  `TG_ASSERT(
      L2AckDoneWasRequested,
      ack_done_valid |-> ack_done.ack_class != ACK_CLASS_GENERAL || ack_general_q < AckCountW'(AckGeneral))
  `TG_ASSERT(
      L2FetchEntryGranted,
      alloc_valid && !complete && s2_op_q.kind inside {OPK_READ, OPK_ATOMIC} |-> reg_ask && reg_grant_i)
  `TG_ASSERT(L2WalkWritebackGranted,
             s2_valid_q && s2_op_q.kind == OPK_WALK && wb_alloc |-> reg_ask && reg_grant_i)
  `TG_ASSERT(L2ChargedWritebackGranted, s2_valid_q && wb_alloc && wb_charged |-> reg_ask && reg_grant_i)
  `TG_ASSERT(L2RequestForThisSlice, req_valid_i |-> slice_of(req_flit_i.hdr.line, $clog2(NumSlice)
                                    ) == slice_id_i)
  `TG_ASSERT_KNOWN(L2ReqReadyKnown, req_ready_o)
  `TG_ASSERT(L2NoReadyInReset, $rose(rst_ni) |-> !req_ready_o && !hinv_ready_o)
  `TG_ASSERT_KNOWN(L2RspValidKnown, rsp_valid_o)


endmodule
