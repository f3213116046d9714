// L2 slice: 256 KB, 16 ways, 128 sets of 128-byte lines
//
// One operation enters the pipeline every two cycles, so a line read and a
// read-merge-write each take the data array for one cycle of their two. The
// stages are pick, tag read (S0), compare and victim choice (S1), decision
// with state update and data read (S2), merge and data write (S3), and the
// second response beat (S4). Every decision is taken in S2 on registered
// compare results; an operation that cannot finish there is replayed, parked
// or left in its transaction entry, so nothing ever stalls the stages. This
// module connects the stages and the units around them.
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
    input  logic                   req_claim_i,
    input  ctx_t                   req_claim_ctx_i,
    output logic      [NumCtx-1:0] ctx_stall_o,
    output logic      [NumCtx-1:0] ctx_backlog_o,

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
    output logic                     mem_rd_valid_o,
    output mem_rd_req_t              mem_rd_o,
    input  logic                     mem_rd_ready_i,
    output logic                     mem_wr_valid_o,
    output mem_wr_req_t              mem_wr_o,
    input  logic                     mem_wr_ready_i,
    input  logic                     mem_rd_rsp_valid_i,
    input  mem_rd_rsp_t              mem_rd_rsp_i,
    input  logic                     mem_wr_rsp_valid_i,
    input  mem_wr_rsp_t              mem_wr_rsp_i,
    output logic                     reg_req_valid_o,
    output reg_req_t                 reg_req_o,
    input  logic                     reg_grant_i,
    input  logic        [NumCtx-1:0] reg_open_i,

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
  // Configuration copy

  // The registers come from tg_csr across the block, so the slice times its
  // decisions on a copy of its own, one cycle behind them.
  cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CfgReset;
    end else begin
      cfg_q <= cfg_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Units

  // Input
  logic atom_free;
  logic [AtomIdxW-1:0] atom_free_idx;
  logic atom_alloc;
  op_e atom_alloc_op;
  logic park_done_atomic;
  logic [NumCtx-1:0] park_atomic_q;
  logic msg_valid;
  txn_req_t msg;
  logic [MsgSelW-1:0] msg_idx;
  logic msg_issue;
  logic msg_commit;
  logic input_wait;
  logic way_wait;
  logic set_wait;
  logic wb_park;
  logic [NumCtx-1:0] wb_read_kept;
  logic [NumCtx-1:0] wb_read_ok;
  logic input_wake;
  line_data_t msg_data;
  line_mask_t msg_mask;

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
  logic range_probe;
  logic range_probe_done;

  // System-scope writes
  logic sysw_room;
  logic sysw_reserve;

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
  logic [NumCtx-1:0] reg_hold;
  logic [NumCtx-1:0] ctx_held;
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
  logic wb_rel_store;
  logic wb_charged;
  logic wb_counted;
  logic wb_wait;
  logic [NumCtx-1:0] wb_store_ok;
  logic [NumCtx-1:0] wb_rel_ok;
  logic [NumCtx-1:0] wb_step_ok;
  logic [NumCtx-1:0] wb_waiting;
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
  logic dirty_set_valid;
  logic snoop_valid;
  logic [NumCtx-1:0][L2Sets-1:0] dirty_sets;
  logic ack_rsp_ready;
  logic rsp_ack_valid;
  ack_req_t rsp_ack;

  // Pipeline stages
  logic s0_valid;
  logic s0_kill;
  logic s1_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Each stage reads only some fields of its operation
  pipe_op_t s0_op;
  pipe_op_t s1_op;
  // verilator lint_on UNUSEDSIGNAL
  logic s2_valid;
  pipe_op_t s2_op;
  logic s2_wb_hit;
  logic s2_wb_full;
  logic [WbIdxW-1:0] s2_wb_idx;
  logic s2_hinv_hit;
  logic s2_order_hit;
  logic cam_order_hit;
  logic input_rewind;

  // Response
  logic rsp_reserve;
  logic [1:0] rsp_unreserve;
  logic rsp_credit_ok;

  // Decision
  txn_req_t req;
  ctx_t ctx;
  logic respond;
  logic data_read;
  logic data_write;
  logic run_atom;
  logic ack_now;
  ack_req_t ack_now_req;
  logic ack_later;
  ack_req_t ack_later_req;
  logic unlock_event;
  logic atom_clear;
  logic atom_mark;
  logic atom_rerun;
  logic atom_merged;
  logic atom_stale;
  logic write_held;
  logic excl_hit;
  logic excl_arm;
  logic excl_release;
  logic [NumAtomBuf-1:0] atom_excl;
  line_addr_t [NumAtomBuf-1:0] atom_line;
  op_e [NumAtomBuf-1:0] atom_op;
  line_mask_t merge_mask;
  logic merge_from_fill;
  logic merge_from_atom;
  logic merge_from_wb;
  logic rsp_err;
  logic rsp_sc_fail;
  logic general_credit;
  logic release_credit;
  logic probe_credit;

  // Walk and range step
  logic step_take;
  way_state_t step_state;
  line_addr_t step_line;
  logic step_wb;
  ctx_t step_wb_owner;
  logic step_invalidate;
  logic step_probe;
  logic step_more;
  logic step_clear;
  logic step_reg_ask;
  logic step_wb_wait;

  // Merge
  logic s3_run;
  logic [AtomIdxW-1:0] s3_atom;
  txn_id_t s3_txn;
  logic s3_from_atom;
  logic s3_wb;
  logic [WbIdxW-1:0] s3_wb_idx;
  logic s3_ack;
  logic s3_sys;
  ack_req_t s3_ack_req;
  line_data_t ram_rdata;
  line_data_t merged;
  logic rsp_data_valid;
  rsp_flit_t rsp_data;
  txn_id_t probe_done_txn;

  tg_l2_in u_in (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid_i),
      .req_flit_i       (req_flit_i),
      .req_ready_o      (req_ready_o),
      .claim_i          (req_claim_i),
      .claim_ctx_i      (req_claim_ctx_i),
      .ctx_stall_o      (ctx_stall_o),
      .quota_held_i     (park_busy & ~ctx_room),
      .ctx_backlog_o    (ctx_backlog_o),
      .msg_valid_o      (msg_valid),
      .msg_o            (msg),
      .msg_idx_o        (msg_idx),
      .msg_issue_i      (msg_issue),
      .done_i           ((s2_valid && s2_op.src == SRC_INPUT) || park_done_atomic),
      .done_park_i      (s2_op.src == SRC_PARK),
      .done_ctx_i       (s2_op.req.ctx),
      .done_idx_i       (s2_op.msg),
      .done_commit_i    (msg_commit || (park_done_atomic && park_done)),
      .done_rewind_i    (input_rewind || park_done_atomic),
      .done_wait_i      (input_wait),
      .done_set_wait_i  (set_wait && s2_op.src == SRC_INPUT),
      .done_set_i       (l2_set_of(s2_op.req.line)),
      .wake_i           (input_wake),
      .line_event_i     (s2_valid && unlock_event),
      .line_event_set_i (l2_set_of(s2_op.req.line)),
      .ctx_held_i       (ctx_held),
      .walk_busy_i      (walk_busy),
      .s2_input_i       (s2_valid && s2_op.src == SRC_INPUT),
      .s2_ctx_i         (s2_op.req.ctx),
      .read_i           (s1_valid && (s1_op.src == SRC_INPUT
          || (s1_op.src == SRC_PARK && s1_op.kind == OPK_ATOMIC))),
      .read_idx_i       (s1_op.msg),
      .read_head_i      (s1_op.src == SRC_PARK),
      .read_ctx_i       (s1_op.req.ctx),
      .data_o           (msg_data),
      .mask_o           (msg_mask)
  );

  // ---------------------------------------------------------------------------
  // Pick and pipeline registers

  tg_l2_pick u_pick (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .park_valid_i      (park_valid),
      .park_op_i         (park_op),
      .park_take_o       (park_take),
      .txn_valid_i       (txn_issue_valid),
      .txn_op_i          (txn_issue_op),
      .txn_take_o        (txn_issue_take),
      .msg_valid_i       (msg_valid),
      .msg_i             (msg),
      .msg_idx_i         (msg_idx),
      .msg_issue_o       (msg_issue),
      .walk_step_valid_i (walk_step_valid && !reg_hold[walk_step_ctx]),
      .walk_step_ctx_i   (walk_step_ctx),
      .walk_step_set_i   (walk_step_set),
      .walk_step_take_o  (walk_step_take),
      .range_step_valid_i(range_step_valid && !reg_hold[range_ctx]),
      .range_ctx_i       (range_ctx),
      .range_step_set_i  (range_step_set),
      .range_step_take_o (range_step_take),
      .input_rewind_i    (input_rewind),
      .rsp_credit_ok_i   (rsp_credit_ok),
      .rsp_reserve_o     (rsp_reserve),
      .cam_wb_hit_i      (cam_wb_hit),
      .cam_wb_full_i     (cam_wb_full),
      .cam_wb_idx_i      (cam_wb_idx),
      .cam_hinv_hit_i    (cam_hinv_hit),
      .cam_order_hit_i   (cam_order_hit),
      .s0_valid_o        (s0_valid),
      .s0_op_o           (s0_op),
      .s0_kill_o         (s0_kill),
      .s1_valid_o        (s1_valid),
      .s1_op_o           (s1_op),
      .s2_valid_o        (s2_valid),
      .s2_op_o           (s2_op),
      .s2_wb_hit_o       (s2_wb_hit),
      .s2_wb_full_o      (s2_wb_full),
      .s2_wb_idx_o       (s2_wb_idx),
      .s2_hinv_hit_o     (s2_hinv_hit),
      .s2_order_hit_o    (s2_order_hit)
  );

  // ---------------------------------------------------------------------------
  // S0: tag read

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

  tg_l2tag u_tag (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_valid_i    (s0_valid),
      .lookup_set_i      (l2_set_of(s0_op.req.line)),
      .lookup_tag_i      (l2_tag_of(s0_op.req.line)),
      .lookup_way_mask_i (cfg_q.ctx[s0_op.req.ctx].way_mask),
      .lookup_ctx_i      (s0_op.req.ctx),
      .lookup_range_i    (s0_op.src == SRC_RANGE),
      .range_base_i      (range_base),
      .range_limit_i     (range_limit),
      .range_flush_i     (range_flush),
      .range_invalidate_i(range_invalidate),
      .hit_o             (hit),
      .hit_way_o         (hit_way),
      .hit_state_o       (hit_state),
      .hit_locked_o      (hit_locked),
      .victim_found_o    (victim_found),
      .victim_way_o      (victim_way),
      .victim_valid_o    (victim_valid),
      .victim_state_o    (victim_state),
      .walk_any_o        (walk_any),
      .walk_found_o      (walk_found),
      .walk_more_o       (walk_more),
      .walk_way_o        (walk_way),
      .walk_state_o      (walk_state),
      .upd_valid_i       (upd_tag_valid),
      .upd_set_i         (l2_set_of(s2_op.req.line)),
      .upd_way_i         (upd_way),
      .upd_write_state_i (upd_write_state),
      .upd_state_i       (upd_tag_state),
      .upd_write_valid_i (upd_write_valid),
      .upd_line_valid_i  (upd_line_valid),
      .upd_lock_set_i    (upd_lock_set),
      .upd_lock_clear_i  (upd_lock_clear),
      .upd_touch_i       (upd_touch)
  );

  // ---------------------------------------------------------------------------
  // S2: decision

  // An atomic without an entry takes the free staging buffer with its entry
  always_comb begin
    req = s2_op.req;
    if (s2_op.kind == OPK_ATOMIC && !s2_op.has_txn) req.atom = atom_free_idx;
  end
  assign ctx = req.ctx;
  assign atom_alloc = alloc_valid && s2_op.kind == OPK_ATOMIC;

  // A parked atomic keeps its message place, freed when it leaves the park
  assign park_done_atomic = s2_valid && s2_op.src == SRC_PARK && s2_op.kind == OPK_ATOMIC;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_atomic_q <= '0;
    end else begin
      if (park_put) park_atomic_q[ctx] <= s2_op.kind == OPK_ATOMIC;
      if (park_done) park_atomic_q[ctx] <= 1'b0;
    end
  end

  tg_l2_atom_track u_atom_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .buf_line_i    (atom_line),
      .s1_valid_i    (s1_valid),
      .s1_line_i     (s1_op.req.line),
      .s2_valid_i    (s2_valid),
      .s2_atom_i     (req.atom),
      .s2_order_hit_i(s2_order_hit),
      .clear_i       (atom_clear),
      .rerun_i       (atom_rerun),
      .mark_i        (atom_mark),
      .merged_i      (atom_merged),
      .excl_arm_i    (excl_arm),
      .excl_release_i(excl_release),
      .excl_hit_o    (excl_hit),
      .write_held_o  (write_held),
      .stale_o       (atom_stale),
      .free_valid_i  (atom_free_valid),
      .free_idx_i    (atom_free_buf),
      .excl_o        (atom_excl)
  );

  tg_l2_step u_step (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .valid_i           (s2_valid && s2_op.kind == OPK_WALK),
      .range_i           (s2_op.src == SRC_RANGE),
      .line_i            (req.line),
      .ctx_i             (ctx),
      .found_i           (walk_found),
      .more_i            (walk_more),
      .any_i             (walk_any),
      .state_i           (walk_state),
      .range_flush_i     (range_flush),
      .range_invalidate_i(range_invalidate),
      .range_ctx_i       (range_ctx),
      .wb_ok_i           (wb_step_ok[ctx]),
      .reg_grant_i       (reg_grant_i),
      .probe_credit_i    (probe_credit),
      .take_o            (step_take),
      .state_o           (step_state),
      .line_o            (step_line),
      .wb_o              (step_wb),
      .wb_owner_o        (step_wb_owner),
      .invalidate_o      (step_invalidate),
      .probe_o           (step_probe),
      .more_o            (step_more),
      .clear_o           (step_clear),
      .reg_ask_o         (step_reg_ask),
      .wb_wait_o         (step_wb_wait)
  );

  tg_l2_decide u_decide (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .s2_valid_i         (s2_valid),
      .s2_op_i            (s2_op),
      .hit_i              (hit),
      .hit_way_i          (hit_way),
      .hit_state_i        (hit_state),
      .hit_locked_i       (hit_locked),
      .victim_found_i     (victim_found),
      .victim_way_i       (victim_way),
      .victim_valid_i     (victim_valid),
      .victim_state_i     (victim_state),
      .walk_way_i         (walk_way),
      .walk_state_i       (walk_state),
      .s2_wb_hit_i        (s2_wb_hit),
      .s2_wb_full_i       (s2_wb_full),
      .s2_hinv_hit_i      (s2_hinv_hit),
      .excl_hit_i         (excl_hit),
      .write_held_i       (write_held),
      .order_hit_i        (s2_order_hit),
      .atom_free_i        (atom_free),
      .atom_stale_i       (atom_stale),
      .atom_op_i          (atom_op),
      .result_sc_fail_i   (result_sc_fail),
      .merge_written_i    (merge_written),
      .msg_mask_i         (msg_mask),
      .gen_avail_i        (gen_avail),
      .ctx_room_i         (ctx_room),
      .park_contended_i   (park_contended),
      .alloc_idx_i        (alloc_idx),
      .event_recent_i     (event_recent),
      .wb_gen_avail_i     (wb_gen_avail),
      .wb_any_avail_i     (wb_any_avail),
      .wb_store_ok_i      (wb_store_ok),
      .wb_rel_ok_i        (wb_rel_ok),
      .wb_read_kept_i     (wb_read_kept),
      .wb_read_ok_i       (wb_read_ok),
      .general_credit_i   (general_credit),
      .release_credit_i   (release_credit),
      .probe_credit_i     (probe_credit),
      .sysw_room_i        (sysw_room),
      .walk_busy_i        (walk_busy),
      .step_take_i        (step_take),
      .step_state_i       (step_state),
      .step_line_i        (step_line),
      .step_wb_i          (step_wb),
      .step_wb_owner_i    (step_wb_owner),
      .step_invalidate_i  (step_invalidate),
      .step_probe_i       (step_probe),
      .step_more_i        (step_more),
      .step_clear_i       (step_clear),
      .step_reg_ask_i     (step_reg_ask),
      .reg_req_valid_o    (reg_req_valid_o),
      .reg_req_o          (reg_req_o),
      .reg_grant_i        (reg_grant_i),
      .reg_open_i         (reg_open_i),
      .reg_hold_o         (reg_hold),
      .park_put_o         (park_put),
      .park_retry_o       (park_retry),
      .park_done_o        (park_done),
      .input_rewind_o     (input_rewind),
      .msg_commit_o       (msg_commit),
      .input_wait_o       (input_wait),
      .way_wait_o         (way_wait),
      .set_wait_o         (set_wait),
      .wb_park_o          (wb_park),
      .respond_o          (respond),
      .alloc_valid_o      (alloc_valid),
      .alloc_state_o      (alloc_state),
      .upd_valid_o        (upd_valid),
      .upd_state_o        (upd_state),
      .upd_hinv_wb_o      (upd_hinv_wb),
      .unlock_event_o     (unlock_event),
      .upd_tag_valid_o    (upd_tag_valid),
      .upd_way_o          (upd_way),
      .upd_write_state_o  (upd_write_state),
      .upd_tag_state_o    (upd_tag_state),
      .upd_write_valid_o  (upd_write_valid),
      .upd_line_valid_o   (upd_line_valid),
      .upd_lock_set_o     (upd_lock_set),
      .upd_lock_clear_o   (upd_lock_clear),
      .upd_touch_o        (upd_touch),
      .data_read_o        (data_read),
      .data_write_o       (data_write),
      .run_atom_o         (run_atom),
      .merge_mask_o       (merge_mask),
      .merge_from_fill_o  (merge_from_fill),
      .merge_from_atom_o  (merge_from_atom),
      .merge_from_wb_o    (merge_from_wb),
      .rsp_err_o          (rsp_err),
      .rsp_sc_fail_o      (rsp_sc_fail),
      .wb_alloc_o         (wb_alloc),
      .wb_alloc_reserved_o(wb_alloc_reserved),
      .wb_rel_store_o     (wb_rel_store),
      .wb_charged_o       (wb_charged),
      .wb_counted_o       (wb_counted),
      .wb_wait_o          (wb_wait),
      .wb_line_o          (wb_line),
      .wb_owner_o         (wb_owner),
      .wb_dirty_o         (wb_dirty),
      .wb_valid_o         (wb_valid),
      .wb_multi_o         (wb_multi),
      .wb_read_o          (wb_read),
      .ack_now_o          (ack_now),
      .ack_now_req_o      (ack_now_req),
      .ack_later_o        (ack_later),
      .ack_later_req_o    (ack_later_req),
      .sysw_reserve_o     (sysw_reserve),
      .dirty_set_valid_o  (dirty_set_valid),
      .snoop_valid_o      (snoop_valid),
      .atom_clear_o       (atom_clear),
      .atom_mark_o        (atom_mark),
      .atom_rerun_o       (atom_rerun),
      .atom_merged_o      (atom_merged),
      .excl_arm_o         (excl_arm),
      .excl_release_o     (excl_release),
      .walk_start_o       (walk_start),
      .walk_step_clear_o  (walk_step_clear),
      .range_step_more_o  (range_step_more),
      .range_probe_o      (range_probe)
  );

  assign rsp_unreserve = {
    s0_kill && (s0_op.kind == OPK_READ || s0_op.kind == OPK_FILL),
    s2_valid && (s2_op.kind == OPK_READ || s2_op.kind == OPK_FILL) && !respond
  };

  // ---------------------------------------------------------------------------
  // S3: merge and data write; S4: second response beat

  tg_l2_merge u_merge (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s2_valid_i       (s2_valid),
      .req_i            (req),
      .txn_i            (s2_op.txn),
      .alloc_valid_i    (alloc_valid),
      .alloc_idx_i      (alloc_idx),
      .data_read_i      (data_read),
      .data_write_i     (data_write),
      .respond_i        (respond),
      .run_atom_i       (run_atom),
      .wb_alloc_i       (wb_alloc),
      .wb_alloc_idx_i   (wb_alloc_idx),
      .merge_from_fill_i(merge_from_fill),
      .merge_from_atom_i(merge_from_atom),
      .merge_from_wb_i  (merge_from_wb),
      .merge_mask_i     (merge_mask),
      .way_i            (upd_way),
      .ack_later_i      (ack_later),
      .ack_later_req_i  (ack_later_req),
      .sysw_reserve_i   (sysw_reserve),
      .rsp_err_i        (rsp_err),
      .rsp_sc_fail_i    (rsp_sc_fail),
      .msg_data_i       (msg_data),
      .fill_data_i      (fill_data),
      .merge_line_i     (merge_line),
      .wb_read_data_i   (wb_read_data),
      .s3_run_o         (s3_run),
      .s3_atom_o        (s3_atom),
      .s3_txn_o         (s3_txn),
      .s3_from_atom_o   (s3_from_atom),
      .s3_wb_o          (s3_wb),
      .s3_wb_idx_o      (s3_wb_idx),
      .s3_ack_o         (s3_ack),
      .s3_sys_o         (s3_sys),
      .s3_ack_req_o     (s3_ack_req),
      .ram_rdata_o      (ram_rdata),
      .merged_o         (merged),
      .rsp_data_valid_o (rsp_data_valid),
      .rsp_data_o       (rsp_data)
  );

  // ---------------------------------------------------------------------------
  // Transaction table and write-back buffer

  tg_l2mshr u_mshr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg_q),
      .issue_valid_o(txn_issue_valid),
      .issue_op_o(txn_issue_op),
      .issue_take_i(txn_issue_take),
      .park_valid_o(park_valid),
      .park_op_o(park_op),
      .park_take_i(park_take),
      .charge_valid_i     (alloc_valid && s2_op.src != SRC_PARK
          && (s2_op.kind == OPK_READ || s2_op.kind == OPK_ATOMIC)),
      .charge_ctx_i(ctx),
      .park_put_i(park_put),
      .park_req_i(req),
      .park_done_i(park_done),
      .park_retry_i(park_retry),
      .park_way_wait_i(way_wait && s2_op.src == SRC_PARK),
      .park_set_wait_i(set_wait && s2_op.src == SRC_PARK),
      .park_wb_wait_i(wb_park),
      .park_ctx_i(ctx),
      .park_hold_i(reg_hold | (park_atomic_q & {NumCtx{!atom_free}})),
      .park_busy_o(park_busy),
      .park_contended_o(park_contended),
      .gen_avail_o(gen_avail),
      .ctx_room_o(ctx_room),
      .alloc_idx_o(alloc_idx),
      .alloc_valid_i(alloc_valid),
      .alloc_state_i(alloc_state),
      .alloc_req_i(req),
      .upd_valid_i(upd_valid),
      .upd_idx_i(s2_op.txn),
      .upd_state_i(upd_state),
      .upd_hinv_wb_i(upd_hinv_wb),
      .upd_hinv_wb_idx_i(wb_alloc_idx),
      .event_valid_i(s2_valid && unlock_event),
      .event_set_i(l2_set_of(req.line)),
      .event_recent_o(event_recent),
      .cam_line_i(s1_op.req.line),
      .cam_src_i(s1_op.req.src),
      .cam_ctx_i(s1_op.req.ctx),
      .cam_order_hit_o(cam_order_hit),
      .cam_wb_hit_o(cam_wb_hit),
      .cam_wb_full_o(cam_wb_full),
      .cam_wb_idx_o(cam_wb_idx),
      .cam_hinv_hit_o(cam_hinv_hit),
      .fill_read_i(s2_valid && merge_from_fill),
      .fill_idx_i(s2_op.txn[GenIdxW-1:0]),
      .fill_data_o(fill_data),
      .atom_done_i(atom_done && !atom_excl[atom_done_idx]),
      .atom_done_txn_i(atom_done_txn),
      .excl_done_i(excl_done_valid),
      .excl_done_txn_i(excl_done_txn),
      .excl_done_err_i(excl_done_err),
      .excl_go_o(excl_go),
      .excl_err_o(excl_go_err),
      .probe_done_i(hinv_probe_done),
      .probe_done_txn_i(probe_done_txn),
      .free_valid_i(result_free),
      .free_txn_i(result_txn),
      .txn_req_o(txn_req),
      .wb_gen_avail_o(wb_gen_avail),
      .wb_any_avail_o(wb_any_avail),
      .wb_alloc_idx_o(wb_alloc_idx),
      .wb_alloc_i(wb_alloc),
      .wb_alloc_reserved_i(wb_alloc_reserved),
      .wb_rel_store_i(wb_rel_store),
      .wb_charged_i(wb_charged),
      .wb_counted_i(wb_counted),
      .wb_line_i(wb_line),
      .wb_owner_i(wb_owner),
      .wb_multi_i(wb_multi),
      .wb_dirty_i(wb_dirty),
      .wb_valid_i(wb_valid),
      .wb_read_i(wb_read),
      .wb_read_idx_i(s2_wb_idx),
      .wb_read_data_o(wb_read_data),
      .wb_data_valid_i(s3_wb),
      .wb_data_idx_i(s3_wb_idx),
      .wb_data_i(s3_sys ? merged : ram_rdata),
      .wb_used_o(wb_used),
      .wb_owner_o(wb_used_owner),
      .wb_multi_o(wb_used_multi),
      .wb_done_valid_o(wb_done_valid),
      .wb_done_idx_o(wb_done_idx),
      .wb_done_err_o(wb_done_err),
      .wb_wait_i(wb_wait),
      .wb_s2_input_i(s2_valid && s2_op.src == SRC_INPUT),
      .wb_s2_park_i(s2_valid && s2_op.src == SRC_PARK),
      .wb_s2_ctx_i(ctx),
      .wb_s2_step_i(s2_valid && s2_op.kind == OPK_WALK),
      .wb_step_wait_i(step_wb_wait),
      .wb_store_ok_o(wb_store_ok),
      .wb_step_ok_o(wb_step_ok),
      .wb_rel_ok_o(wb_rel_ok),
      .wb_waiting_o(wb_waiting),
      .wb_read_ok_o(wb_read_ok),
      .wb_read_kept_o(wb_read_kept),
      .mem_rd_valid_o(tbl_rd_valid),
      .mem_rd_o(tbl_rd),
      .mem_rd_ready_i(tbl_rd_ready),
      .mem_wr_valid_o(tbl_wr_valid),
      .mem_wr_o(tbl_wr),
      .mem_wr_ready_i(tbl_wr_ready),
      .mem_rd_rsp_valid_i(tbl_rd_rsp_valid),
      .mem_rd_rsp_i(mem_rd_rsp_i),
      .mem_wr_rsp_valid_i(tbl_wr_rsp_valid),
      .mem_wr_rsp_i(mem_wr_rsp_i),
      .hinv_valid_i(hinv_valid_i),
      .hinv_i(hinv_i),
      .hinv_ready_o(hinv_ready_o),
      .hinv_ack_valid_o(hinv_ack_valid_o),
      .hinv_ack_id_o(hinv_ack_id_o),
      .hinv_ack_ready_i(hinv_ack_ready_i),
      .err_evt_o(tbl_err_evt)
  );

  // ---------------------------------------------------------------------------
  // System-release walks

  logic [NumCtx-1:0][WeightW-1:0] ctx_weights;

  for (genvar c = 0; c < NumCtx; c++) begin : g_weights
    assign ctx_weights[c] = cfg_q.ctx[c].weight;
  end

  for (genvar w = 0; w < L2WbEntries; w++) begin : g_wb_of_ctx
    assign wb_of_ctx[w] = wb_used[w] && (wb_used_owner[w] == ctx || wb_used_multi[w]);
  end

  assign walk_step_done = s2_valid && s2_op.kind == OPK_WALK && s2_op.src == SRC_WALK;

  tg_l2_walk u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .weight_i      (ctx_weights),
      .start_valid_i (s2_valid && walk_start),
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
      .wb_alloc_i    (s2_valid && wb_alloc),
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
  assign range_step_done = s2_valid && s2_op.kind == OPK_WALK && s2_op.src == SRC_RANGE;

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
      .wb_alloc_i     (s2_valid && wb_alloc),
      .wb_alloc_idx_i (wb_alloc_idx),
      .wb_owner_i     (wb_owner),
      .wb_multi_i     (wb_multi),
      .wb_done_i      (wb_done_valid),
      .wb_done_idx_i  (wb_done_idx),
      .wb_done_err_i  (wb_done_err),
      .probe_sent_i   (s2_valid && range_probe),
      .probe_done_i   (range_probe_done),
      .done_o         (range_done_o)
  );

  // An invalidation also ends the reservations on lines it never found in the
  // slice, so its whole range is cleared once it is done here
  logic range_clear;
  assign range_clear = range_done_o.done && range_invalidate;

  // Anything that frees an entry, a write-back place, a staging buffer, an
  // acknowledgment place or a locked line may let a failed head through
  assign input_wake = (s2_valid && unlock_event) || wb_done_valid || result_free
      || excl_done_valid || atom_free_valid || rsp_ack_valid;

  // A context refused by its regulator, or waiting for the write scheduler,
  // is held like a parked one
  assign ctx_held = park_busy | reg_hold | wb_waiting;


  // ---------------------------------------------------------------------------
  // Atomics

  tg_l2_atq u_atq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .free_o             (atom_free),
      .free_idx_o         (atom_free_idx),
      .alloc_valid_i      (atom_alloc),
      .alloc_req_i        (req),
      .alloc_data_i       (msg_data),
      .alloc_info_i       (msg_mask),
      .alloc_op_o         (atom_alloc_op),
      .run_valid_i        (s3_run || excl_run_valid),
      .run_idx_i          (s3_run ? s3_atom : excl_run_idx),
      .run_txn_i          (s3_run ? s3_txn : excl_run_txn),
      .run_line_i         (s3_run ? merged : excl_run_line),
      .done_valid_o       (atom_done),
      .done_txn_o         (atom_done_txn),
      .done_idx_o         (atom_done_idx),
      .merge_idx_i        (s3_from_atom ? s3_atom : req.atom),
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
      .range_clear_valid_i(range_clear),
      .range_base_i       (range_base),
      .range_limit_i      (range_limit),
      .excl_snoop_valid_i (excl_snoop_valid),
      .excl_snoop_line_i  (excl_snoop_line)
  );

  // The pipeline's runs go first
  assign excl_run_ready = !s3_run;

  tg_l2_excl u_excl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .retry_limit_i     (cfg_q.retry_limit),
      .arm_valid_i       (s2_valid && excl_arm),
      .arm_idx_i         (req.atom),
      .arm_txn_i         (s2_op.has_txn ? txn_id_t'(s2_op.txn) : txn_id_t'(alloc_idx)),
      .arm_line_i        (req.line),
      .arm_ctx_i         (ctx),
      .arm_op_i          (s2_op.has_txn ? atom_op[req.atom] : atom_alloc_op),
      .go_i              (excl_go),
      .go_err_i          (excl_go_err),
      .run_valid_o       (excl_run_valid),
      .run_ready_i       (excl_run_ready),
      .run_idx_o         (excl_run_idx),
      .run_txn_o         (excl_run_txn),
      .run_line_o        (excl_run_line),
      .atom_done_i       (atom_done && atom_excl[atom_done_idx]),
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

  tg_l2_ack #(
      .NumCu(NumCu)
  ) u_ack (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .slice_id_i         (slice_id_i),
      .s2_ctx_i           (ctx),
      .general_credit_o   (general_credit),
      .release_credit_o   (release_credit),
      .probe_credit_o     (probe_credit),
      .s2_valid_i         (s2_valid),
      .ack_now_i          (ack_now),
      .ack_now_req_i      (ack_now_req),
      .ack_later_i        (ack_later),
      .ack_later_class_i  (ack_later_req.ack_class),
      .s3_ack_i           (s3_ack),
      .s3_sys_i           (s3_sys),
      .s3_ack_req_i       (s3_ack_req),
      .s3_wb_idx_i        (s3_wb_idx),
      .sysw_room_o        (sysw_room),
      .sysw_reserve_i     (sysw_reserve),
      .wb_done_valid_i    (wb_done_valid),
      .wb_done_idx_i      (wb_done_idx),
      .wb_done_err_i      (wb_done_err),
      .probe_valid_o      (probe_valid_o),
      .probe_o            (probe_o),
      .probe_ready_i      (probe_ready_i),
      .probe_done_i       (probe_done_i),
      .probe_done_id_i    (probe_done_id_i),
      .dirty_set_valid_i  (s2_valid && dirty_set_valid),
      .dirty_set_ctx_i    (ctx),
      .dirty_set_set_i    (l2_set_of(req.line)),
      .dirty_clear_valid_i(walk_step_done && walk_step_clear),
      .dirty_clear_ctx_i  (ctx),
      .dirty_clear_set_i  (l2_set_of(req.line)),
      .dirty_sets_o       (dirty_sets),
      .hinv_probe_done_o  (hinv_probe_done),
      .range_probe_done_o (range_probe_done),
      .probe_done_txn_o   (probe_done_txn),
      .walk_ack_valid_i   (walk_ack_valid),
      .walk_ack_i         (walk_ack),
      .walk_ack_ready_o   (walk_ack_ready),
      .rsp_ack_valid_o    (rsp_ack_valid),
      .rsp_ack_o          (rsp_ack),
      .rsp_ack_ready_i    (ack_rsp_ready)
  );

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

  // ---------------------------------------------------------------------------
  // Checks

  `TG_ASSERT(L2ExclRunNotShared, excl_run_valid && s3_run |-> excl_run_idx != s3_atom)
  `TG_ASSERT(L2ParkFromInputOnly, park_put |-> !park_busy[ctx])
  `TG_ASSERT(L2HeldContextNotPicked, msg_issue |-> !reg_hold[msg.ctx])
  `TG_ASSERT(L2RequestForThisSlice, req_valid_i |-> slice_of(req_flit_i.hdr.line, $clog2(NumSlice)
                                    ) == slice_id_i)
  `TG_ASSERT_KNOWN(L2ReqReadyKnown, req_ready_o)
  `TG_ASSERT(L2NoReadyInReset, $rose(rst_ni) |-> !req_ready_o && !hinv_ready_o)
  `TG_ASSERT_KNOWN(L2RspValidKnown, rsp_valid_o)

endmodule
