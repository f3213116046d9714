// L1 of one compute unit. Line requests from the coalescer run through a
// four-stage pipeline: P1 reads the tags, sends the write-cache request and
// compares the miss entries, P2 compares the tags, P3 reads the banks the
// request needs, and P4 answers a load from the read cache, the write cache or
// both, or hands it to the miss entries. Stores end in the write cache, and an
// atomic writes its line through, closes it and leaves as an ATOMIC message.
// Response beats for the CU are scattered to lanes in the response former.
module tg_l1
  import tg_pkg::*;
  import tg_l1_pkg::*;
#(
    parameter int unsigned NumSlice = 8
) (
    input logic   clk_i,
    input logic   rst_ni,
    input cu_id_t cu_id_i,
    input cfg_t   cfg_i,

    // Compute unit
    input  logic                 cu_req_valid_i,
    output logic    [NumCtx-1:0] cu_req_ready_o,
    input  cu_req_t              cu_req_i,
    output logic                 cu_rsp_valid_o,
    input  logic                 cu_rsp_ready_i,
    output cu_rsp_t              cu_rsp_o,

    // Crossbar
    output logic                     req_valid_o,
    output req_flit_t                req_flit_o,
    input  logic      [  NumCtx-1:0] req_ctx_ready_i,
    input  logic                     rsp_valid_i,
    input  rsp_flit_t                rsp_flit_i,
    input  logic                     probe_valid_i,
    input  probe_t                   probe_i,
    output logic      [NumSlice-1:0] probe_credit_o,

    // Context activity
    output ctx_mask_t ctx_busy_o,
    output ctx_mask_t ctx_stall_o,
    output ctx_mask_t ctx_request_o,

    // Range flush of one context's write-cache lines
    input  logic range_flush_valid_i,
    input  ctx_t range_flush_ctx_i,
    output logic range_flush_done_o,

    output rel_evt_t rel_evt_o,
    output err_evt_t err_evt_o
);
  `include "tg_assert.svh"

  typedef struct packed {
    logic      valid;
    logic      inst;
    lreq_t     req;
    l1_id_t    inst_id;
    l1_way_t   inst_way;
    miss_vec_t eq;
    logic      kill;
    logic      rc_hit;
    logic      present;
    l1_way_t   rc_way;
    logic      wst;
  } stage_t;

  function automatic logic acq_device(logic acq, scope_e scope);
    return acq && (scope == SCOPE_DEVICE || scope == SCOPE_SYSTEM);
  endfunction

  // Modes: stores are written through at once outside release-tracked mode,
  // and streaming loads are performed at the L2 and never installed
  function automatic logic through_mode(mode_e mode);
    return mode != MODE_RELEASE_TRACKED;
  endfunction

  function automatic logic streaming(mode_e mode);
    return mode == MODE_STREAMING;
  endfunction

  // Coalescer
  logic lreq_valid, lreq_ready;
  lreq_t lreq;
  logic coal_sync_valid, coal_sync_ready;
  sync_req_t coal_sync;
  logic resume_valid, sync_clear_valid;
  ctx_t resume_ctx, sync_clear_ctx;
  ctx_mask_t ctx_ok, can_reserve, oq_room, oq_wt_mid, oq_wt_room;
  ctx_mask_t coal_busy;
  ctx_mask_t store_room, evict_req, sent_ok;
  line_addr_t store_line;
  logic store_wait;
  logic coal_reserve, coal_promise;
  ctx_t coal_take_ctx;

  assign ctx_ok = can_reserve & oq_room;

  tg_coal u_coal (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cu_req_valid_i    (cu_req_valid_i),
      .cu_req_ready_o    (cu_req_ready_o),
      .cu_req_i          (cu_req_i),
      .ctx_ok_i          (ctx_ok),
      .entry_ok_i        (can_reserve),
      .line_ok_i         (store_room),
      .store_line_o      (store_line),
      .store_wait_i      (store_wait),
      .sent_ok_i         (sent_ok),
      .reserve_o         (coal_reserve),
      .promise_o         (coal_promise),
      .take_ctx_o        (coal_take_ctx),
      .evict_req_o       (evict_req),
      .lreq_valid_o      (lreq_valid),
      .lreq_ready_i      (lreq_ready),
      .lreq_o            (lreq),
      .sync_req_valid_o  (coal_sync_valid),
      .sync_req_ready_i  (coal_sync_ready),
      .sync_req_o        (coal_sync),
      .resume_valid_i    (resume_valid),
      .resume_ctx_i      (resume_ctx),
      .sync_clear_valid_i(sync_clear_valid),
      .sync_clear_ctx_i  (sync_clear_ctx),
      .lines_busy_o      (coal_busy),
      .err_evt_o         (err_evt_o)
  );

  // Write cache and synchronization engine
  logic wc_req_valid, wc_req_ready, wc_rsp_valid;
  wc_req_t   wc_req;
  logic      wc_system;
  logic      wc_rel;
  wc_rsp_t   wc_rsp;
  ctx_mask_t wt_busy;
  logic wt_start_valid, wt_flit_valid, wt_flit_ready;
  line_addr_t wt_start_line;
  ctx_t       wt_start_ctx;
  req_flit_t  wt_flit;
  logic sync_req_valid, sync_req_ready, sync_done_valid;
  sync_req_t  sync_req;
  sync_done_t sync_done;
  logic wr_issue_valid, wr_ack_valid;
  wr_issue_t wr_issue;
  wr_ack_t wr_ack;
  epoch_t [NumCtx-1:0] open_epoch;
  miss_vec_t miss_busy, miss_free;
  ctx_t [L1MissEntries-1:0] miss_ctx;
  logic [InvCountW-1:0] inv_enq_count, inv_deq_count;
  logic inv_all;
  rel_evt_t sync_rel_evt;
  ctx_mask_t write_busy;

  tg_l1_write #(
      .NumSlice(NumSlice)
  ) u_write (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cu_id_i          (cu_id_i),
      .cfg_i            (cfg_i),
      .wc_req_valid_i   (wc_req_valid),
      .wc_req_ready_o   (wc_req_ready),
      .wc_req_i         (wc_req),
      .wc_system_i      (wc_system),
      .wc_rel_i         (wc_rel),
      .wc_rsp_valid_o   (wc_rsp_valid),
      .wc_rsp_o         (wc_rsp),
      .promise_valid_i  (coal_promise),
      .promise_ctx_i    (coal_take_ctx),
      .evict_req_i      (evict_req),
      .store_room_o     (store_room),
      .wt_busy_o        (wt_busy),
      .wt_start_valid_o (wt_start_valid),
      .wt_start_line_o  (wt_start_line),
      .wt_start_ctx_o   (wt_start_ctx),
      .wt_room_i        (oq_wt_room),
      .wt_flit_valid_o  (wt_flit_valid),
      .wt_flit_ready_i  (wt_flit_ready),
      .wt_flit_o        (wt_flit),
      .sync_req_valid_i (sync_req_valid),
      .sync_req_ready_o (sync_req_ready),
      .sync_req_i       (sync_req),
      .sync_done_valid_o(sync_done_valid),
      .sync_done_o      (sync_done),
      .wr_issue_valid_i (wr_issue_valid),
      .wr_issue_i       (wr_issue),
      .open_epoch_o     (open_epoch),
      .wr_ack_valid_i   (wr_ack_valid),
      .wr_ack_i         (wr_ack),
      .miss_busy_i      (miss_busy),
      .miss_ctx_i       (miss_ctx),
      .miss_free_i      (miss_free),
      .inv_enq_count_i  (inv_enq_count),
      .inv_deq_count_i  (inv_deq_count),
      .range_flush_valid_i(range_flush_valid_i),
      .range_flush_ctx_i  (range_flush_ctx_i),
      .range_flush_done_o (range_flush_done_o),
      .rel_evt_o        (sync_rel_evt),
      .ctx_busy_o       (write_busy)
  );

  // Read cache
  logic tag_read;
  l1_tag_t [L1Ways-1:0] tag_rdata;
  logic [L1Ways-1:0] valid_ways;
  logic rd_install;
  l1_way_t install_way;
  logic [L1Banks-1:0] bank_read;
  logic bank_write;
  line_data_t bank_rdata;
  logic rc_clear;
  logic probe_cam_valid, probe_apply, wt_cam_valid;
  line_addr_t probe_cam_line, wt_cam_line;
  logic [AcqWaitW-1:0] inv_pending;
  // verilator lint_off UNUSEDSIGNAL
  // Every stage register has the same fields, and each stage reads only some.
  stage_t p1_q, p2_q, p3_q, p4_q;
  // verilator lint_on UNUSEDSIGNAL
  line_data_t fill_data;

  tg_l1rd #(
      .NumSlice(NumSlice)
  ) u_rd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tag_read_i       (tag_read),
      .tag_read_set_i   (l1_set_of(p1_q.req.line)),
      .tag_rdata_o      (tag_rdata),
      .valid_set_i      (l1_set_of(p2_q.req.line)),
      .valid_ways_o     (valid_ways),
      .install_i        (rd_install),
      .install_line_i   (p1_q.req.line),
      .install_way_o    (install_way),
      .bank_read_i      (bank_read),
      .bank_write_i     (bank_write),
      .bank_row_i       ({l1_set_of(p3_q.req.line), p3_q.inst ? p3_q.inst_way : p3_q.rc_way}),
      .bank_wdata_i     (fill_data),
      .bank_rdata_o     (bank_rdata),
      .clear_i          (rc_clear),
      .clear_all_i      (inv_all),
      .clear_set_i      (l1_set_of(p3_q.req.line)),
      .clear_way_i      (p3_q.rc_way),
      .probe_valid_i    (probe_valid_i),
      .probe_i          (probe_i),
      .probe_credit_o   (probe_credit_o),
      .probe_cam_valid_o(probe_cam_valid),
      .probe_cam_line_o (probe_cam_line),
      .probe_apply_o    (probe_apply),
      .inv_enq_count_o  (inv_enq_count),
      .inv_deq_count_o  (inv_deq_count),
      .inv_pending_o    (inv_pending),
      .wt_start_valid_i (wt_start_valid),
      .wt_start_line_i  (wt_start_line),
      .wt_cam_valid_o   (wt_cam_valid),
      .wt_cam_line_o    (wt_cam_line)
  );

  // Miss entries
  logic reserve, unreserve;
  ctx_t reserve_ctx;
  miss_vec_t cam_eq, m_busy, m_open, m_install, m_full, m_close_now, m_unsent, m_grp_open;
  miss_vec_t atomic_close, store_eq;
  l1_id_t grp_head;
  ctx_t [L1MissEntries-1:0] m_ctx;
  l1_id_t free_id;
  logic alloc, alloc_install, merge;
  l1_id_t merge_id;
  atom_payload_t alloc_payload;
  sub_t p4_sub;
  logic wst_hit;
  logic send_valid, send_two, send_ready;
  logic sys_send_valid, sys_send_ready;
  ctx_t sys_send_ctx;
  req_flit_t sys_send_flit;
  ctx_t send_ctx;
  req_flit_t [BeatsPerLine-1:0] send_flit;
  logic rsp_to_mshr, atom_ack_valid;
  wr_ack_t atom_ack;
  logic inst_req, inst_ok, inst_take, inst_done;
  l1_id_t inst_id;
  line_addr_t inst_line;
  logic dlv_valid, dlv_ready;
  beat_info_t dlv_info;
  logic write_ack;

  // Responses are never refused. Read data and atomic results land in the line
  // buffer that their entry owns from allocation on, and write acknowledgments
  // go straight to the write path and the write-status table, so a stalled CU
  // port backs up only the response former, the fill engine and the pipeline.
  assign rsp_to_mshr = rsp_valid_i && (rsp_flit_i.hdr.kind == RSP_READ_DATA ||
                                       rsp_flit_i.hdr.kind == RSP_ATOMIC_RESULT);
  assign write_ack = rsp_valid_i && rsp_flit_i.hdr.kind == RSP_WRITE_ACK;

  tg_l1mshr u_mshr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cu_id_i          (cu_id_i),
      .can_reserve_o    (can_reserve),
      .reserve_i        (reserve),
      .reserve_ctx_i    (reserve_ctx),
      .unreserve_i      (unreserve),
      .unreserve_ctx_i  (p4_q.req.ctx),
      .cam_line_i       (p1_q.req.line),
      .cam_eq_o         (cam_eq),
      .store_line_i     (store_line),
      .store_eq_o       (store_eq),
      .busy_o           (m_busy),
      .open_o           (m_open),
      .install_o        (m_install),
      .full_o           (m_full),
      .close_now_o      (m_close_now),
      .unsent_o         (m_unsent),
      .grp_open_o       (m_grp_open),
      .ctx_o            (m_ctx),
      .free_id_o        (free_id),
      .alloc_i          (alloc),
      .alloc_ctx_i      (p4_q.req.ctx),
      .alloc_line_i     (p4_q.req.line),
      .alloc_atomic_i   (p4_q.req.kind == LREQ_ATOMIC),
      .alloc_acq_i      (acq_device(p4_q.req.acq, p4_q.req.scope)),
      .alloc_install_i  (alloc_install),
      .alloc_grp_first_i(p4_q.req.grp_first),
      .alloc_grp_last_i (p4_q.req.grp_last),
      .alloc_grp_head_i (grp_head),
      .alloc_payload_i  (alloc_payload),
      .merge_i          (merge),
      .merge_id_i       (merge_id),
      .sub_i            (p4_sub),
      .atomic_close_i   (atomic_close),
      .probe_cam_valid_i(probe_cam_valid),
      .probe_cam_line_i (probe_cam_line),
      .wt_cam_valid_i   (wt_cam_valid),
      .close_all_i      (inv_all),
      .wt_cam_line_i    (wt_cam_line),
      .wst_insert_i     (wt_start_valid),
      .wst_insert_line_i(wt_start_line),
      .wst_ack_i        (wr_ack_valid),
      .wst_ack_line_i   (wr_ack.line),
      .wst_lookup_line_i(p3_q.req.line),
      .wst_hit_o        (wst_hit),
      .wt_busy_i        (wt_busy),
      .room_i           (oq_room),
      .wt_mid_i         (oq_wt_mid),
      .open_epoch_i     (open_epoch),
      .send_valid_o     (send_valid),
      .send_ctx_o       (send_ctx),
      .send_two_o       (send_two),
      .send_flit_o      (send_flit),
      .send_ready_i     (send_ready),
      .wr_issue_valid_o (wr_issue_valid),
      .wr_issue_o       (wr_issue),
      .rsp_valid_i      (rsp_to_mshr),
      .rsp_flit_i       (rsp_flit_i),
      .probe_apply_i    (probe_apply),
      .inv_pending_i    (inv_pending),
      .atom_ack_valid_o (atom_ack_valid),
      .atom_ack_o       (atom_ack),
      .inst_req_o       (inst_req),
      .inst_id_o        (inst_id),
      .inst_line_o      (inst_line),
      .inst_ok_o        (inst_ok),
      .inst_take_i      (inst_take),
      .inst_done_i      (inst_done),
      .fill_data_o      (fill_data),
      .dlv_valid_o      (dlv_valid),
      .dlv_ready_i      (dlv_ready),
      .dlv_info_o       (dlv_info),
      .miss_busy_o      (miss_busy),
      .miss_ctx_o       (miss_ctx),
      .miss_free_o      (miss_free)
  );

  // Acknowledgments: writes from the slice, atomics from their result
  assign wr_ack_valid = write_ack || atom_ack_valid;
  assign wr_ack = write_ack ? wr_ack_t
'{ctx: rsp_flit_i.hdr.ctx, epoch: rsp_flit_i.hdr.epoch, line: rsp_flit_i.hdr.line}
      : atom_ack;

  // Output queue
  // SYS_RELEASE messages go ahead of the miss entries' messages
  logic oq_send_valid, oq_send_two, oq_send_ready;
  ctx_t oq_send_ctx;
  req_flit_t [BeatsPerLine-1:0] oq_send_flit;

  assign oq_send_valid = sys_send_valid || send_valid;
  assign oq_send_ctx = sys_send_valid ? sys_send_ctx : send_ctx;
  assign oq_send_two = !sys_send_valid && send_two;
  assign oq_send_flit = sys_send_valid ? {sys_send_flit, sys_send_flit} : send_flit;
  assign sys_send_ready = oq_send_ready;
  assign send_ready = oq_send_ready && !sys_send_valid;

  tg_l1_oq u_oq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .send_valid_i   (oq_send_valid),
      .send_ctx_i     (oq_send_ctx),
      .send_two_i     (oq_send_two),
      .send_flit_i    (oq_send_flit),
      .send_ready_o   (oq_send_ready),
      .wt_valid_i     (wt_flit_valid),
      .wt_flit_i      (wt_flit),
      .wt_ready_o     (wt_flit_ready),
      .wt_claim_i     (wt_start_valid),
      .wt_claim_ctx_i (wt_start_ctx),
      .wt_room_o      (oq_wt_room),
      .room_o         (oq_room),
      .wt_mid_o       (oq_wt_mid),
      .req_valid_o    (req_valid_o),
      .req_flit_o     (req_flit_o),
      .req_ctx_ready_i(req_ctx_ready_i)
  );

  // Stage moves
  logic p1_adv, p2_adv, p3_adv, p4_adv;
  logic p1_free, p2_free, p3_free, p4_free;
  logic p1_take_lreq;

  assign p1_free = !p1_q.valid || p1_adv;
  assign p2_free = !p2_q.valid || p2_adv;
  assign p3_free = !p3_q.valid || p3_adv;
  assign p4_free = !p4_q.valid || p4_adv;

  // Fill installs take the next slot. A load or atomic reserved its miss entry,
  // and a store its write-cache line, as it left the coalescer.
  assign inst_take = inst_req && p1_free;
  assign lreq_ready = p1_free && !inst_req;
  assign p1_take_lreq = lreq_valid && lreq_ready;
  assign reserve = coal_reserve;
  assign reserve_ctx = coal_take_ctx;

  // Allocation and free events seen by requests already past the compare
  function automatic miss_vec_t track_eq(miss_vec_t eq, line_addr_t line, logic alloc_now,
                                         line_addr_t alloc_line, l1_id_t alloc_id,
                                         miss_vec_t freed);
    miss_vec_t result;
    result = eq & ~freed;
    if (alloc_now && alloc_line == line) result[alloc_id] = 1'b1;
    return result;
  endfunction

  // A fill installed while a request waits past its tag compare still counts
  // as present, so the request's own fill never installs the line twice.
  function automatic logic installed_now(logic install, line_addr_t install_line, line_addr_t line);
    return install && install_line == line;
  endfunction

  // P1: tags, write-cache request, miss-entry compare
  logic p1_needs_wc, p1_hazard, p1_wc_want, p1_wc_wait_q, p1_owns_wc;
  logic p4_wc_want, p4_owns_wc;
  wc_op_e p1_wc_op;
  miss_vec_t p1_eq;

  always_comb begin
    p1_needs_wc = !p1_q.inst && p1_q.req.kind != LREQ_EMPTY;
    unique case (p1_q.req.kind)
      LREQ_STORE:  p1_wc_op = WC_STORE;
      LREQ_ATOMIC: p1_wc_op = WC_WRITE_THROUGH;
      default:     p1_wc_op = WC_LOOKUP;
    endcase
  end

  // A store waits behind an older load or atomic of its context and line until
  // that one's READ or ATOMIC is in the output queue. A write-through started
  // meanwhile would carry the store ahead of the older access, which would
  // then see it.
  function automatic logic older_access(logic valid, logic inst, lreq_kind_e kind, ctx_t ctx,
                                        line_addr_t line, ctx_t our_ctx, line_addr_t our_line);
    return valid && !inst && (kind == LREQ_LOAD || kind == LREQ_ATOMIC) && ctx == our_ctx &&
           line == our_line;
  endfunction

  logic p1_unsent;

  // The store group in the coalescer waits while a read of its context and
  // line is in the pipeline or unsent in the miss entries, so it never waits
  // in P1 for another context's room at the crossbar.
  always_comb begin
    store_wait = older_access(lreq_valid, 1'b0, lreq.kind, lreq.ctx, lreq.line, coal_take_ctx,
                              store_line) ||
        older_access(p1_q.valid, p1_q.inst, p1_q.req.kind, p1_q.req.ctx, p1_q.req.line,
                     coal_take_ctx, store_line) ||
        older_access(p2_q.valid, p2_q.inst, p2_q.req.kind, p2_q.req.ctx, p2_q.req.line,
                     coal_take_ctx, store_line) ||
        older_access(p3_q.valid, p3_q.inst, p3_q.req.kind, p3_q.req.ctx, p3_q.req.line,
                     coal_take_ctx, store_line) ||
        older_access(p4_q.valid, p4_q.inst, p4_q.req.kind, p4_q.req.ctx, p4_q.req.line,
                     coal_take_ctx, store_line);
    sent_ok = '1;
    for (int unsigned miss = 0; miss < L1MissEntries; miss++) begin
      if (store_eq[miss] && m_unsent[miss] && m_ctx[miss] == coal_take_ctx) store_wait = 1'b1;
      if (m_unsent[miss]) sent_ok[m_ctx[miss]] = 1'b0;
    end
  end

  always_comb begin
    p1_unsent = 1'b0;
    for (int unsigned miss = 0; miss < L1MissEntries; miss++) begin
      if (p1_eq[miss] && m_unsent[miss] && m_ctx[miss] == p1_q.req.ctx) p1_unsent = 1'b1;
    end
    p1_hazard = older_access(p2_q.valid, p2_q.inst, p2_q.req.kind, p2_q.req.ctx, p2_q.req.line,
                             p1_q.req.ctx, p1_q.req.line) || older_access(
        p3_q.valid, p3_q.inst, p3_q.req.kind, p3_q.req.ctx, p3_q.req.line, p1_q.req.ctx,
            p1_q.req.line) || older_access(p4_q.valid, p4_q.inst, p4_q.req.kind, p4_q.req.ctx,
                                           p4_q.req.line, p1_q.req.ctx, p1_q.req.line) || p1_unsent;
    p1_hazard = p1_hazard && p1_q.req.kind == LREQ_STORE;
  end

  assign p1_wc_want   = p1_q.valid && p1_needs_wc && p2_free && !p1_hazard;
  assign p1_owns_wc   = p1_wc_wait_q || !p4_wc_want;
  assign p4_owns_wc   = !p1_owns_wc;
  assign wc_req_valid = p1_owns_wc ? p1_wc_want : p4_wc_want;

  always_comb begin
    wc_req = '0;
    wc_system = 1'b0;
    wc_rel = 1'b0;
    if (p1_owns_wc) begin
      wc_req.op = p1_wc_op;
      wc_req.ctx = p1_q.req.ctx;
      wc_req.line = p1_q.req.line;
      wc_req.mask = p1_q.req.mask;
      wc_req.data = p1_q.req.data;
      wc_req.through = p1_q.req.through ||
          (p1_q.req.kind == LREQ_STORE && through_mode(cfg_i.ctx[p1_q.req.ctx].mode));
      wc_system = p1_q.req.through && p1_q.req.scope == SCOPE_SYSTEM;
      wc_rel = p1_q.req.through;
    end else begin
      wc_req.op   = WC_WRITE_THROUGH;
      wc_req.ctx  = p4_q.req.ctx;
      wc_req.line = p4_q.req.line;
    end
  end

  assign p1_adv = p1_q.valid && p2_free &&
                  (!p1_needs_wc || (p1_owns_wc && p1_wc_want && wc_req_ready));
  assign tag_read = p1_adv && !p1_q.inst &&
                    (p1_q.req.kind == LREQ_LOAD || p1_q.req.kind == LREQ_ATOMIC);
  assign rd_install = p1_adv && p1_q.inst && inst_ok;
  assign p1_eq = track_eq(cam_eq, p1_q.req.line, alloc, p4_q.req.line, free_id, miss_free);

  // Write-cache answers come two cycles after acceptance; only lookups keep them
  logic [1:0] wc_sent_q, wc_keep_q;
  logic wc_fifo_valid, wc_fifo_pop, wc_fifo_ready;
  logic [2:0] wc_fifo_count;
  wc_rsp_t wc_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wc_sent_q <= '0;
      wc_keep_q <= '0;
      p1_wc_wait_q <= 1'b0;
    end else begin
      wc_sent_q <= {wc_sent_q[0], wc_req_valid && wc_req_ready};
      wc_keep_q <= {wc_keep_q[0], wc_req_valid && wc_req_ready && wc_req.op == WC_LOOKUP};
      p1_wc_wait_q <= p1_owns_wc && p1_wc_want && !wc_req_ready;
    end
  end

  // Lookups in P2, P3 and P4 hold at most three answers
  tg_fifo #(
      .Depth(4),
      .T    (wc_rsp_t)
  ) u_wc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wc_rsp_valid && wc_keep_q[1]),
      .in_ready_o (wc_fifo_ready),
      .in_data_i  (wc_rsp),
      .out_valid_o(wc_fifo_valid),
      .out_ready_i(wc_fifo_pop),
      .out_data_o (wc_head),
      .count_o    (wc_fifo_count)
  );

  // P2: tag compare; an atomic closes the line's miss entries
  logic [L1Ways-1:0] p2_match;
  logic p2_hit;
  l1_way_t p2_way;
  miss_vec_t p4_eq;

  always_comb begin
    p2_way = '0;
    for (int way = L1Ways - 1; way >= 0; way--) begin
      p2_match[way] = valid_ways[way] && tag_rdata[way] == p2_q.req.line[LineAddrW-1:L1SetW];
      if (p2_match[way]) p2_way = l1_way_t'(way);
    end
    p2_hit = p2_match != '0;
  end

  // An atomic closes its line's entries from P2 on, including entries that
  // older loads ahead of it allocate meanwhile.
  function automatic miss_vec_t closes(logic valid, logic inst, lreq_kind_e kind, miss_vec_t eq);
    return (valid && !inst && kind == LREQ_ATOMIC) ? eq : '0;
  endfunction

  assign atomic_close = closes(
      p2_q.valid, p2_q.inst, p2_q.req.kind, p2_q.eq
  ) | closes(
      p3_q.valid, p3_q.inst, p3_q.req.kind, p3_q.eq
  ) | closes(
      p4_q.valid, p4_q.inst, p4_q.req.kind, p4_eq
  );
  assign p2_adv = p2_q.valid && p3_free;

  // P3: banks; an atomic clears its line in the read cache
  logic p3_forced_miss;
  assign p3_forced_miss = p3_q.kill || acq_device(
      p3_q.req.acq, p3_q.req.scope
  ) || streaming(
      cfg_i.ctx[p3_q.req.ctx].mode
  );
  assign p3_adv = p3_q.valid && (p3_q.inst || p4_free);
  assign bank_read = (p3_adv && !p3_q.inst && p3_q.req.kind == LREQ_LOAD && p3_q.rc_hit &&
                      !p3_forced_miss) ? banks_of(
      p3_q.req.mask
  ) : '0;
  assign bank_write = p3_adv && p3_q.inst;
  assign inst_done = bank_write || (p1_adv && p1_q.inst && !inst_ok);
  assign rc_clear = p3_adv && !p3_q.inst && p3_q.req.kind == LREQ_ATOMIC && p3_q.rc_hit;

  // A load right behind an atomic on the same line compared its tags before
  // the atomic cleared them, so it must not use the read cache. Neither may a
  // load in flight when a write-through of its line starts: the write cache
  // stops showing the line at once, and the valid bit drops a cycle later.
  function automatic logic wt_kills(logic start, line_addr_t start_line, line_addr_t line);
    return start && start_line == line;
  endfunction

  logic p2_killed;
  assign p2_killed = p3_q.valid && !p3_q.inst && p3_q.req.kind == LREQ_ATOMIC &&
                     p2_q.valid && p2_q.req.line == p3_q.req.line;

  // P4: decision
  logic p4_load, p4_cover, p4_overlap, p4_use_rc, p4_miss, p4_merge_ok, p4_wst;
  logic p4_beat_want, p4_beat_take, p4_sync_want, p4_sync_take;
  line_mask_t p4_wc_mask, p4_overlap_mask;
  miss_vec_t p4_merge_cand, p4_dup;
  beat_info_t p4_info;
  line_data_t p4_data;

  assign p4_eq = p4_q.eq & ~miss_free;
  assign p4_load = p4_q.valid && p4_q.req.kind == LREQ_LOAD;
  assign p4_wc_mask = wc_head.hit ? wc_head.mask : '0;
  assign p4_overlap_mask = p4_wc_mask & p4_q.req.mask;
  assign p4_cover = p4_overlap_mask == p4_q.req.mask;
  assign p4_overlap = p4_overlap_mask != '0;
  assign p4_use_rc = p4_q.rc_hit && !p4_q.kill && !acq_device(
      p4_q.req.acq, p4_q.req.scope
  ) && !streaming(
      cfg_i.ctx[p4_q.req.ctx].mode
  );
  assign p4_miss = p4_load && !p4_cover && !p4_use_rc;
  assign p4_wst = p4_q.wst || (wt_start_valid && wt_start_line == p4_q.req.line);

  always_comb begin
    for (int unsigned entry = 0; entry < L1MissEntries; entry++) begin
      p4_merge_cand[entry] = p4_eq[entry] && m_open[entry] && !m_full[entry] &&
                             !m_close_now[entry] && m_ctx[entry] == p4_q.req.ctx;
    end
    merge_id = '0;
    for (int entry = L1MissEntries - 1; entry >= 0; entry--) begin
      if (p4_merge_cand[entry]) merge_id = l1_id_t'(entry);
    end
    p4_dup   = p4_q.eq & m_busy & m_install;
    // Earlier chunks of this atomic line opened a group on the same line and context
    grp_head = '0;
    for (int entry = L1MissEntries - 1; entry >= 0; entry--) begin
      if (p4_eq[entry] && m_grp_open[entry] && m_ctx[entry] == p4_q.req.ctx) begin
        grp_head = l1_id_t'(entry);
      end
    end
  end

  // A partial overlap writes the line through first; such a load and an
  // acquire or a load that lost its read-cache copy never merge.
  assign p4_merge_ok = !p4_overlap && !p4_q.kill && !acq_device(
      p4_q.req.acq, p4_q.req.scope
  ) && p4_merge_cand != '0;
  assign p4_wc_want = p4_miss && p4_overlap;

  assign p4_beat_want = p4_q.valid && !p4_q.inst &&
                        ((p4_load && !p4_miss) || p4_q.req.kind == LREQ_STORE ||
                         p4_q.req.kind == LREQ_EMPTY) && !p4_sync_want;
  assign p4_sync_want = p4_q.valid && p4_q.req.through && p4_q.req.last &&
                        (p4_q.req.kind == LREQ_STORE || p4_q.req.kind == LREQ_EMPTY);

  always_comb begin
    p4_adv = 1'b0;
    if (p4_q.valid) begin
      if (p4_sync_want) p4_adv = p4_sync_take;
      else if (p4_beat_want) p4_adv = p4_beat_take;
      else if (p4_wc_want) p4_adv = p4_owns_wc && wc_req_ready;
      else p4_adv = 1'b1;
    end
  end

  assign wc_fifo_pop = p4_adv && p4_load;
  assign merge = p4_adv && p4_miss && p4_merge_ok;
  assign alloc = p4_adv && ((p4_miss && !p4_merge_ok) || p4_q.req.kind == LREQ_ATOMIC);
  assign unreserve = p4_adv && p4_load && !(p4_miss && !p4_merge_ok);
  assign alloc_install = p4_q.req.kind == LREQ_LOAD && !p4_wst && !p4_q.present && !streaming(
      cfg_i.ctx[p4_q.req.ctx].mode
  ) && !installed_now(
      rd_install, p1_q.req.line, p4_q.req.line
  ) && p4_dup == '0;

  always_comb begin
    p4_sub = '0;
    p4_sub.op = p4_q.req.op;
    p4_sub.wave = p4_q.req.wave;
    p4_sub.tag = p4_q.req.tag;
    p4_sub.wide = p4_q.req.kind == LREQ_ATOMIC || p4_q.req.size == SIZE_8B;
    p4_sub.lanes = p4_q.req.lanes;
    p4_sub.word = p4_q.req.word;
    p4_sub.lane_err = p4_q.req.lane_err;

    alloc_payload = '0;
    alloc_payload.op = p4_q.req.op;
    alloc_payload.amo = p4_q.req.amo;
    alloc_payload.size = p4_q.req.size;
    alloc_payload.scope = p4_q.req.scope;
    alloc_payload.rel = p4_q.req.rel;
    alloc_payload.wave = p4_q.req.wave;
    alloc_payload.slot_valid = p4_q.req.slot_valid;
    alloc_payload.slot_word = p4_q.req.slot_word;
    alloc_payload.data = p4_q.req.data;

    p4_info = '0;
    p4_info.op = p4_q.req.op;
    p4_info.ctx = p4_q.req.ctx;
    p4_info.wave = p4_q.req.wave;
    p4_info.tag = p4_q.req.tag;
    p4_info.wide = p4_q.req.size == SIZE_8B;
    p4_info.lanes = p4_load ? p4_q.req.lanes : ((p4_q.req.kind == LREQ_STORE) ? p4_q.req.lanes : '0);
    p4_info.word = p4_q.req.word;
    p4_info.lane_err = p4_q.req.lane_err;
    p4_info.acq = p4_load && acq_device(p4_q.req.acq, p4_q.req.scope);
    p4_info.acq_wait = inv_pending;

    // Write-cache bytes overlay the read cache
    p4_data = (bank_rdata & ~bits_of(p4_wc_mask)) | (wc_head.data & bits_of(p4_wc_mask));
  end

  // Stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_q <= '0;
      p2_q <= '0;
      p3_q <= '0;
      p4_q <= '0;
    end else begin
      // P4
      if (p4_free) begin
        p4_q.valid <= p3_adv && !p3_q.inst;
        if (p3_adv && !p3_q.inst) begin
          p4_q.inst <= 1'b0;
          p4_q.req <= p3_q.req;
          p4_q.rc_hit <= p3_q.rc_hit;
          p4_q.present <= p3_q.present || installed_now(rd_install, p1_q.req.line, p3_q.req.line);
          p4_q.rc_way <= p3_q.rc_way;
          p4_q.kill <= p3_q.kill || wt_kills(wt_start_valid, wt_start_line, p3_q.req.line);
          p4_q.eq <= track_eq(p3_q.eq, p3_q.req.line, alloc, p4_q.req.line, free_id, miss_free);
          p4_q.wst <= wst_hit;
        end
      end else begin
        p4_q.eq <= track_eq(p4_q.eq, p4_q.req.line, alloc, p4_q.req.line, free_id, miss_free);
        p4_q.wst <= p4_wst;
        p4_q.present <= p4_q.present || installed_now(rd_install, p1_q.req.line, p4_q.req.line);
        p4_q.kill <= p4_q.kill || wt_kills(wt_start_valid, wt_start_line, p4_q.req.line);
      end

      // P3
      if (p3_free) begin
        p3_q.valid <= p2_adv;
        if (p2_adv) begin
          p3_q.inst <= p2_q.inst;
          p3_q.req <= p2_q.req;
          p3_q.inst_id <= p2_q.inst_id;
          p3_q.inst_way <= p2_q.inst_way;
          p3_q.rc_hit <= !p2_q.inst && p2_hit;
          p3_q.present <= p2_hit || installed_now(rd_install, p1_q.req.line, p2_q.req.line);
          p3_q.rc_way <= p2_way;
          p3_q.kill <= p2_q.kill || p2_killed || wt_kills(
              wt_start_valid, wt_start_line, p2_q.req.line
          );
          p3_q.eq <= track_eq(p2_q.eq, p2_q.req.line, alloc, p4_q.req.line, free_id, miss_free);
        end
      end else begin
        p3_q.eq <= track_eq(p3_q.eq, p3_q.req.line, alloc, p4_q.req.line, free_id, miss_free);
        p3_q.present <= p3_q.present || installed_now(rd_install, p1_q.req.line, p3_q.req.line);
        p3_q.kill <= p3_q.kill || wt_kills(wt_start_valid, wt_start_line, p3_q.req.line);
      end

      // P2
      if (p2_free) begin
        p2_q.valid <= p1_adv && !(p1_q.inst && !inst_ok);
        if (p1_adv) begin
          p2_q.inst <= p1_q.inst;
          p2_q.req <= p1_q.req;
          p2_q.inst_id <= p1_q.inst_id;
          p2_q.inst_way <= install_way;
          p2_q.kill <= p1_q.kill || wt_kills(wt_start_valid, wt_start_line, p1_q.req.line);
          p2_q.eq <= p1_eq;
        end
      end else begin
        p2_q.eq <= track_eq(p2_q.eq, p2_q.req.line, alloc, p4_q.req.line, free_id, miss_free);
        p2_q.kill <= p2_q.kill || p2_killed || wt_kills(
            wt_start_valid, wt_start_line, p2_q.req.line
        );
      end

      // P1
      if (p1_free) begin
        p1_q.valid <= inst_take || p1_take_lreq;
        if (inst_take) begin
          p1_q.inst <= 1'b1;
          p1_q.req <= '0;
          p1_q.req.line <= inst_line;
          p1_q.inst_id <= inst_id;
        end else if (p1_take_lreq) begin
          p1_q.inst <= 1'b0;
          p1_q.req  <= lreq;
          p1_q.kill <= 1'b0;
        end
      end else begin
        p1_q.kill <= p1_q.kill || wt_kills(wt_start_valid, wt_start_line, p1_q.req.line);
      end
    end
  end

  // Synchronization requests: the coalescer's, and a release store's last step
  logic sync_coal_wait_q, coal_owns_sync;
  lane_mask_t [NumCtx-1:0] store_lanes_q, store_err_q;

  // A read drain waits until the context's older loads and atomics have left
  // the coalescer and the pipeline, so the miss-entry snapshot sees them all.
  // Requests without lanes count too, so their beats are not overtaken.
  ctx_mask_t reads_in_flight;
  logic coal_sync_hold;

  function automatic logic is_read(logic valid, logic inst, lreq_kind_e kind, ctx_t stage_ctx,
                                   ctx_t ctx);
    return valid && !inst && stage_ctx == ctx && kind != LREQ_STORE;
  endfunction

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      reads_in_flight[ctx] = coal_busy[ctx] ||
          is_read(p1_q.valid, p1_q.inst, p1_q.req.kind, p1_q.req.ctx, ctx_t'(ctx)) ||
          is_read(p2_q.valid, p2_q.inst, p2_q.req.kind, p2_q.req.ctx, ctx_t'(ctx)) ||
          is_read(p3_q.valid, p3_q.inst, p3_q.req.kind, p3_q.req.ctx, ctx_t'(ctx)) ||
          is_read(p4_q.valid, p4_q.inst, p4_q.req.kind, p4_q.req.ctx, ctx_t'(ctx));
    end
  end

  // A device or system release also waits until the context's older stores
  // and atomics have left P1. One still waiting there for the write cache
  // would otherwise reach it after the release marker and be left out of
  // the epoch the release drains.
  ctx_mask_t writes_in_flight;
  logic coal_release;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      writes_in_flight[ctx] = coal_busy[ctx] || (p1_q.valid && !p1_q.inst &&
          p1_q.req.ctx == ctx_t'(ctx) &&
          (p1_q.req.kind == LREQ_STORE || p1_q.req.kind == LREQ_ATOMIC));
    end
  end

  assign coal_release = coal_sync.rel &&
      (coal_sync.scope == SCOPE_DEVICE || coal_sync.scope == SCOPE_SYSTEM);
  assign coal_sync_hold = (coal_sync.drain_reads && reads_in_flight[coal_sync.ctx]) ||
      (coal_release && writes_in_flight[coal_sync.ctx]);
  assign coal_owns_sync = sync_coal_wait_q || !p4_sync_want;
  assign sync_req_valid = coal_owns_sync ? coal_sync_valid && !coal_sync_hold : p4_sync_want;
  assign coal_sync_ready = coal_owns_sync && sync_req_ready && !coal_sync_hold;
  assign p4_sync_take = !coal_owns_sync && sync_req_ready;

  always_comb begin
    if (coal_owns_sync) begin
      sync_req = coal_sync;
    end else begin
      sync_req = '0;
      sync_req.op = p4_q.req.op;
      sync_req.ctx = p4_q.req.ctx;
      sync_req.wave = p4_q.req.wave;
      sync_req.tag = p4_q.req.tag;
      sync_req.scope = p4_q.req.scope;
      sync_req.rel = 1'b1;
      sync_req.last = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_coal_wait_q <= 1'b0;
      store_lanes_q <= '0;
      store_err_q <= '0;
    end else begin
      sync_coal_wait_q <= coal_owns_sync && coal_sync_valid && !coal_sync_hold && !sync_req_ready;
      if (p4_sync_take) begin
        store_lanes_q[p4_q.req.ctx] <= p4_q.req.lanes;
        store_err_q[p4_q.req.ctx]   <= p4_q.req.lane_err;
      end
    end
  end

  // Completed synchronizations: replay, or a response beat
  logic done_valid, done_pop, done_beat, done_fifo_ready;
  // verilator lint_off UNUSEDSIGNAL
  // Occupancy is bounded by one synchronization per context.
  logic [$clog2(SyncDoneDepth+1)-1:0] done_count;
  // verilator lint_on UNUSEDSIGNAL
  typedef struct packed {
    sync_done_t done;
    rel_evt_t   rel_evt;
  } done_entry_t;
  done_entry_t fifo_entry;
  sync_done_t  done_head;
  rel_evt_t    done_rel_evt;
  beat_info_t  done_info;
  logic fifo_valid, fifo_pop;

  tg_fifo #(
      .Depth(SyncDoneDepth),
      .T    (done_entry_t)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (sync_done_valid),
      .in_ready_o (done_fifo_ready),
      .in_data_i  (done_entry_t'{done: sync_done, rel_evt: sync_rel_evt}),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_entry),
      .count_o    (done_count)
  );

  // System-scope releases: one flag per wavefront, set when the coalescer's
  // release step is accepted and cleared when its completion is parked
  logic [NumWave-1:0] system_wave_q;
  logic coal_sync_take;
  ctx_mask_t sys_err_q;
  logic [NumCtx-1:0][$bits(rel_evt_o.latency)-1:0] release_start_q;

  assign coal_sync_take = coal_sync_valid && coal_sync_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      system_wave_q <= '0;
    end else begin
      if (fifo_pop) system_wave_q[fifo_entry.done.wave] <= 1'b0;
      if (coal_sync_take && coal_sync.rel && coal_sync.scope == SCOPE_SYSTEM) begin
        system_wave_q[coal_sync.wave] <= 1'b1;
      end
    end
  end

  tg_l1_sysrel #(
      .NumSlice(NumSlice)
  ) u_sysrel (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cu_id_i       (cu_id_i),
      .head_valid_i  (fifo_valid),
      .head_system_i (system_wave_q[fifo_entry.done.wave]),
      .head_i        (fifo_entry.done),
      .head_rel_evt_i(fifo_entry.rel_evt),
      .head_pop_o    (fifo_pop),
      .out_valid_o   (done_valid),
      .out_o         (done_head),
      .out_rel_evt_o (done_rel_evt),
      .out_pop_i     (done_pop),
      .send_valid_o  (sys_send_valid),
      .send_ctx_o    (sys_send_ctx),
      .send_flit_o   (sys_send_flit),
      .send_ready_i  (sys_send_ready),
      .rsp_valid_i   (rsp_valid_i),
      .rsp_hdr_i     (rsp_flit_i.hdr)
  );

  // A failed walk of a store-release shows in the store's last beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sys_err_q <= '0;
    end else begin
      if (sync_clear_valid) sys_err_q[sync_clear_ctx] <= 1'b0;
      if (resume_valid && done_head.err) sys_err_q[done_head.ctx] <= 1'b1;
    end
  end

  assign done_beat = done_valid && (done_head.op == OP_FENCE || done_head.last);
  assign resume_valid = done_valid && !done_beat;
  assign resume_ctx = done_head.ctx;
  assign sync_clear_valid = done_beat && done_pop;
  assign sync_clear_ctx = done_head.ctx;

  always_comb begin
    done_info = '0;
    done_info.op = done_head.op;
    done_info.ctx = done_head.ctx;
    done_info.wave = done_head.wave;
    done_info.tag = done_head.tag;
    done_info.err = done_head.err || sys_err_q[done_head.ctx];
    // The beat carries the release's start time, and the latency is taken
    // when the CU accepts it
    done_info.rel_evt = done_rel_evt;
    done_info.rel_evt.latency = release_start_q[done_head.ctx];
    if (done_head.op != OP_FENCE) begin
      done_info.lanes = store_lanes_q[done_head.ctx];
      done_info.lane_err = store_err_q[done_head.ctx];
    end
  end

  // Response former
  logic done_taken, form_valid, form_acq;
  ctx_t form_ctx;
  rel_evt_t cu_rel_evt;

  assign done_pop = done_valid && (!done_beat || done_taken);

  tg_l1_rsp u_rsp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .done_beat_i   (done_beat),
      .done_info_i   (done_info),
      .done_taken_o  (done_taken),
      .dlv_valid_i   (dlv_valid),
      .dlv_info_i    (dlv_info),
      .fill_data_i   (fill_data),
      .dlv_ready_o   (dlv_ready),
      .p4_beat_want_i(p4_beat_want),
      .p4_info_i     (p4_info),
      .p4_data_i     (p4_cover ? wc_head.data : p4_data),
      .p4_beat_take_o(p4_beat_take),
      .probe_apply_i (probe_apply),
      .form_valid_o  (form_valid),
      .form_acq_o    (form_acq),
      .form_ctx_o    (form_ctx),
      .cu_rsp_valid_o(cu_rsp_valid_o),
      .cu_rsp_ready_i(cu_rsp_ready_i),
      .cu_rsp_o      (cu_rsp_o),
      .cu_rel_evt_o  (cu_rel_evt)
  );

  // An acquire of a write-through context empties the read cache and closes
  // every miss entry as its beat forms, before the wavefront can go on.
  assign inv_all = form_valid && (form_acq || (done_taken && done_head.op == OP_FENCE)) &&
                   cfg_i.ctx[form_ctx].mode == MODE_WRITE_THROUGH;

  // Context activity. A release is reported in the cycle after its last beat
  // reaches the CU, when the beat no longer counts as outstanding.
  localparam int unsigned OutstandingW = 10;
  localparam int unsigned LatencyW = $bits(rel_evt_o.latency);
  typedef logic [OutstandingW-1:0] outstanding_t;
  outstanding_t [NumCtx-1:0] outstanding_q;
  rel_evt_t rel_evt_q;
  logic cu_req_take, cu_rsp_take, lreq_beat;
  logic [LatencyW-1:0] now_q;

  assign cu_req_take = cu_req_valid_i && cu_req_ready_o[cu_req_i.ctx];
  assign cu_rsp_take = cu_rsp_valid_o && cu_rsp_ready_i;
  // A line request owes a beat, except the chunks of an atomic group before its last
  assign lreq_beat   = lreq.kind != LREQ_ATOMIC || lreq.grp_last;

  // Atomics and SC with rel at device or system scope
  // Their release step answers nothing, so the release is counted at the last
  // response beat of the instruction. The beats of its line requests can
  // return in any order, so we count the beats still owed.
  localparam int unsigned OwedW = $clog2(NumLane + 1);
  logic [NumCtx-1:0] amo_rel_busy_q, amo_rel_sent_q, amo_rel_system_q;
  logic [NumCtx-1:0][OwedW-1:0] amo_rel_owed_q;
  wave_t [NumCtx-1:0] amo_rel_wave_q;
  instr_tag_t [NumCtx-1:0] amo_rel_tag_q;
  logic [NumCtx-1:0][LatencyW-1:0] amo_rel_start_q;
  logic amo_rel_lreq, amo_rel_beat, amo_rel_end;

  assign amo_rel_lreq = p1_take_lreq && lreq.rel && (lreq.op == OP_ATOMIC || lreq.op == OP_SC) &&
                        (lreq.scope == SCOPE_DEVICE || lreq.scope == SCOPE_SYSTEM);
  assign amo_rel_beat = cu_rsp_take && amo_rel_busy_q[cu_rsp_o.ctx] &&
                        (cu_rsp_o.op == OP_ATOMIC || cu_rsp_o.op == OP_SC) &&
                        cu_rsp_o.wave == amo_rel_wave_q[cu_rsp_o.ctx] &&
                        cu_rsp_o.tag == amo_rel_tag_q[cu_rsp_o.ctx];
  assign amo_rel_end = amo_rel_beat && amo_rel_sent_q[cu_rsp_o.ctx] &&
                       amo_rel_owed_q[cu_rsp_o.ctx] == OwedW'(1);

  // Each count is the accepted instructions not yet split into line requests
  // plus the beats owed and not yet taken by the CU.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      rel_evt_q <= '0;
      now_q <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        outstanding_q[ctx] <= outstanding_q[ctx] +
            outstanding_t'(cu_req_take && cu_req_i.ctx == ctx_t'(ctx)) +
            outstanding_t'(p1_take_lreq && lreq.ctx == ctx_t'(ctx) && lreq_beat) -
            outstanding_t'(p1_take_lreq && lreq.ctx == ctx_t'(ctx) && lreq.last) -
            outstanding_t'(cu_rsp_take && cu_rsp_o.ctx == ctx_t'(ctx));
      end
      rel_evt_q <= '0;
      if (cu_rsp_take && cu_rel_evt.valid) begin
        rel_evt_q <= cu_rel_evt;
        rel_evt_q.latency <= now_q - cu_rel_evt.latency;
      end
      if (amo_rel_end) begin
        rel_evt_q.valid <= 1'b1;
        rel_evt_q.ctx <= cu_rsp_o.ctx;
        rel_evt_q.system <= amo_rel_system_q[cu_rsp_o.ctx];
        rel_evt_q.latency <= now_q - amo_rel_start_q[cu_rsp_o.ctx];
      end
      now_q <= now_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amo_rel_busy_q <= '0;
      amo_rel_sent_q <= '0;
      amo_rel_owed_q <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        logic take_here, beat_here;
        take_here = amo_rel_lreq && lreq.ctx == ctx_t'(ctx);
        beat_here = amo_rel_beat && cu_rsp_o.ctx == ctx_t'(ctx);
        amo_rel_owed_q[ctx] <= ((take_here && lreq.first) ? '0 : amo_rel_owed_q[ctx]) +
            OwedW'(take_here && lreq_beat) - OwedW'(beat_here);
        if (take_here) begin
          amo_rel_busy_q[ctx] <= 1'b1;
          amo_rel_sent_q[ctx] <= lreq.last;
        end
        if (amo_rel_end && cu_rsp_o.ctx == ctx_t'(ctx)) amo_rel_busy_q[ctx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (amo_rel_lreq && lreq.first) begin
      amo_rel_wave_q[lreq.ctx] <= lreq.wave;
      amo_rel_tag_q[lreq.ctx] <= lreq.tag;
      amo_rel_system_q[lreq.ctx] <= lreq.scope == SCOPE_SYSTEM;
      amo_rel_start_q[lreq.ctx] <= release_start_q[lreq.ctx];
    end
  end

  // Release start times; a context has one synchronization at a time
  always_ff @(posedge clk_i) begin
    if (cu_req_take && (cu_req_i.rel || (cu_req_i.op == OP_FENCE && cu_req_i.fence_pred.w))) begin
      release_start_q[cu_req_i.ctx] <= now_q;
    end
  end

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      ctx_busy_o[ctx] = outstanding_q[ctx] != '0 || write_busy[ctx];
      ctx_stall_o[ctx] = cu_req_valid_i && cu_req_i.ctx == ctx_t'(ctx) && !cu_req_ready_o[ctx];
      ctx_request_o[ctx] = cu_req_take && cu_req_i.ctx == ctx_t'(ctx);
    end
  end

  assign rel_evt_o = rel_evt_q;

  // Handshakes and invariants
  `TG_ASSERT_STABLE(L1CuRspStable, cu_rsp_valid_o, cu_rsp_ready_i, cu_rsp_o)
  `TG_ASSERT_STABLE(L1WcReqStable, wc_req_valid, wc_req_ready, wc_req)
  `TG_ASSERT_STABLE(L1SyncReqStable, sync_req_valid, sync_req_ready, sync_req)
  `TG_ASSERT(L1RspForUs, rsp_valid_i |-> rsp_flit_i.hdr.dst == cu_id_i)
  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx_assert
    `TG_ASSERT(L1OutstandingNoOverflow, outstanding_q[ctx] != '1)
    // Every beat the CU takes was owed
    `TG_ASSERT(L1OutstandingNoUnderflow,
               cu_rsp_take && cu_rsp_o.ctx == ctx_t'(ctx) |-> outstanding_q[ctx] != '0)
  end
  `TG_ASSERT(L1WcRspInTime, wc_rsp_valid == wc_sent_q[1])
  `TG_ASSERT(L1AmoRelBeatOwed, amo_rel_beat |-> amo_rel_owed_q[cu_rsp_o.ctx] != '0)
  `TG_ASSERT(L1WcAnswerPresent, p4_load |-> wc_fifo_valid)
  `TG_ASSERT(L1WcFifoNoOverflow, wc_rsp_valid && wc_keep_q[1] |-> wc_fifo_ready)
  `TG_ASSERT(L1WcAnswersBounded, wc_fifo_count <= 3'd3)
  `TG_ASSERT(L1DoneFifoNoOverflow, sync_done_valid |-> done_fifo_ready)
  `TG_ASSERT(L1SyncReqAccepted, sync_req_valid |-> sync_req_ready || $past(sync_req_valid))
  `TG_ASSERT(L1AllocReserved, alloc |-> !m_busy[free_id])
  `TG_ASSERT(
      L1OneWayHits,
      p2_q.valid && !p2_q.inst && (p2_q.req.kind == LREQ_LOAD || p2_q.req.kind == LREQ_ATOMIC) |-> $onehot0
      (p2_match))
  // A read-cache hit never serves a load that lost its line to an atomic behind
  `TG_ASSERT(L1KilledNeverHits, p4_load && p4_q.kill |-> !p4_use_rc)
  `TG_ASSERT(L1ForcedMissNoBank, bank_read != '0 |-> !p3_forced_miss)
  // A store never enters the write cache ahead of an older overlapping load's write-through
  `TG_ASSERT(L1StoreAfterLoad, wc_req_valid && p1_owns_wc && wc_req.op == WC_STORE |-> !p1_hazard)
  // The coalescer held the store until its line's older reads were sent
  `TG_ASSERT(L1StoreNeverWaitsUnsent,
             p1_q.valid && !p1_q.inst && p1_q.req.kind == LREQ_STORE |-> !p1_unsent)
  `TG_ASSERT_KNOWN(L1CuRspValidKnown, cu_rsp_valid_o)
  `TG_ASSERT_KNOWN(L1ReqValidKnown, req_valid_o)

endmodule
