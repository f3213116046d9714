// L1 of one compute unit. The coalescer's line requests run through the
// four-stage pipeline of tg_l1_pipe, which answers loads from the read cache
// and the write cache or hands them to the miss entries. Stores end in the
// write cache, and an atomic writes its line through, closes it and leaves as
// an ATOMIC message. Acquires, releases and fences go through tg_l1_syncreq,
// and response beats for the CU are scattered to lanes in the response former.
module tg_l1
  import tg_pkg::*;
  import tg_l1_pkg::*;
#(
    parameter int unsigned NumSlice = 8
) (
    input logic   clk_i,
    input logic   rst_ni,
    input cu_id_t cu_id_i,
    // verilator lint_off UNUSEDSIGNAL
    // The L1 reads the mode, weight and miss-entry cap of each context.
    input cfg_t   cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    // Contexts with a backlog at their quota, from every slice
    input logic [NumSlice-1:0][NumCtx-1:0] ctx_backlog_i,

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

  // Configuration and backlog bits, registered once as they enter. Only the
  // fields that the L1 reads are kept.
  cfg_t cfg_q;
  ctx_mask_t backlog_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
      backlog_q <= '0;
      for (int unsigned index = 0; index < NumCtx; index++) begin
        cfg_q.ctx[index].mode <= MODE_RELEASE_TRACKED;
        cfg_q.ctx[index].weight <= WeightW'(1);
        cfg_q.ctx[index].miss_cap <= MissCapW'(L1CtxMissCap);
      end
    end else begin
      for (int unsigned index = 0; index < NumCtx; index++) begin
        cfg_q.ctx[index].mode <= cfg_i.ctx[index].mode;
        cfg_q.ctx[index].weight <= cfg_i.ctx[index].weight;
        cfg_q.ctx[index].miss_cap <= cfg_i.ctx[index].miss_cap;
        backlog_q[index] <= 1'b0;
        for (int unsigned slice = 0; slice < NumSlice; slice++) begin
          if (ctx_backlog_i[slice][index]) backlog_q[index] <= 1'b1;
        end
      end
    end
  end

  // Coalescer
  logic lreq_valid, lreq_ready;
  lreq_t lreq;
  logic coal_sync_valid, coal_sync_ready;
  sync_req_t coal_sync;
  logic sync_clear_valid;
  wave_t sync_clear_wave;
  sys_place_t [NumWave-1:0] wave_place;
  ctx_mask_t reissue_busy;
  ctx_mask_t ctx_ok, can_reserve, can_reserve_group, oq_room, oq_wt_mid, oq_wt_room;
  ctx_mask_t coal_busy;
  ctx_mask_t store_room, evict_req, sent_ok, pipe_reads;
  line_addr_t store_line;
  logic store_wait;
  logic coal_reserve, coal_promise, coal_reserve_group, coal_group_want;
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
      .entry_group_ok_i  (can_reserve_group),
      .line_ok_i         (store_room),
      .store_line_o      (store_line),
      .store_wait_i      (store_wait),
      .sent_ok_i         (sent_ok),
      .reads_busy_i      (pipe_reads),
      .reserve_o         (coal_reserve),
      .reserve_group_o   (coal_reserve_group),
      .group_want_o      (coal_group_want),
      .promise_o         (coal_promise),
      .take_ctx_o        (coal_take_ctx),
      .evict_req_o       (evict_req),
      .lreq_valid_o      (lreq_valid),
      .lreq_ready_i      (lreq_ready),
      .lreq_o            (lreq),
      .sync_req_valid_o  (coal_sync_valid),
      .sync_req_ready_i  (coal_sync_ready),
      .sync_req_o        (coal_sync),
      .retry_taken_i     (cu_rsp_valid_o && cu_rsp_ready_i && cu_rsp_o.retry),
      .retry_ctx_i       (cu_rsp_o.ctx),
      .sync_clear_valid_i(sync_clear_valid),
      .sync_clear_wave_i (sync_clear_wave),
      .wave_place_o      (wave_place),
      .lines_busy_o      (coal_busy),
      .reissue_busy_o    (reissue_busy),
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
  req_flit_t  wt_flit, wt_flit_out;
  l1_id_t     wt_id;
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
  logic atomic_done_valid;
  wave_t atomic_done_wave;

  tg_l1_write #(
      .NumSlice(NumSlice)
  ) u_write (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cu_id_i            (cu_id_i),
      .cfg_i              (cfg_q),
      .wc_req_valid_i     (wc_req_valid),
      .wc_req_ready_o     (wc_req_ready),
      .wc_req_i           (wc_req),
      .wc_system_i        (wc_system),
      .wc_rel_i           (wc_rel),
      .wc_rsp_valid_o     (wc_rsp_valid),
      .wc_rsp_o           (wc_rsp),
      .promise_valid_i    (coal_promise),
      .promise_ctx_i      (coal_take_ctx),
      .evict_req_i        (evict_req),
      .store_room_o       (store_room),
      .wt_busy_o          (wt_busy),
      .wt_start_valid_o   (wt_start_valid),
      .wt_start_line_o    (wt_start_line),
      .wt_start_ctx_o     (wt_start_ctx),
      .wt_room_i          (oq_wt_room),
      .wt_flit_valid_o    (wt_flit_valid),
      .wt_flit_ready_i    (wt_flit_ready),
      .wt_flit_o          (wt_flit),
      .sync_req_valid_i   (sync_req_valid),
      .sync_req_ready_o   (sync_req_ready),
      .sync_req_i         (sync_req),
      .sync_done_valid_o  (sync_done_valid),
      .sync_done_o        (sync_done),
      .wr_issue_valid_i   (wr_issue_valid),
      .wr_issue_i         (wr_issue),
      .open_epoch_o       (open_epoch),
      .wr_ack_valid_i     (wr_ack_valid),
      .wr_ack_i           (wr_ack),
      .miss_busy_i        (miss_busy),
      .miss_ctx_i         (miss_ctx),
      .miss_free_i        (miss_free),
      .atomic_done_valid_i(atomic_done_valid),
      .atomic_done_wave_i (atomic_done_wave),
      .inv_enq_count_i    (inv_enq_count),
      .inv_deq_count_i    (inv_deq_count),
      .range_flush_valid_i(range_flush_valid_i),
      .range_flush_ctx_i  (range_flush_ctx_i),
      .range_flush_done_o (range_flush_done_o),
      .rel_evt_o          (sync_rel_evt),
      .ctx_busy_o         (write_busy)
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
  line_data_t fill_data;
  line_addr_t p1_line, p2_line, p3_line;
  l1_way_t p3_bank_way, p3_rc_way;

  tg_l1rd #(
      .NumSlice(NumSlice)
  ) u_rd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tag_read_i       (tag_read),
      .tag_read_set_i   (l1_set_of(p1_line)),
      .tag_rdata_o      (tag_rdata),
      .valid_set_i      (l1_set_of(p2_line)),
      .valid_ways_o     (valid_ways),
      .install_i        (rd_install),
      .install_line_i   (p1_line),
      .install_way_o    (install_way),
      .bank_read_i      (bank_read),
      .bank_write_i     (bank_write),
      .bank_row_i       ({l1_set_of(p3_line), p3_bank_way}),
      .bank_wdata_i     (fill_data),
      .bank_rdata_o     (bank_rdata),
      .clear_i          (rc_clear),
      .clear_all_i      (inv_all),
      .clear_set_i      (l1_set_of(p3_line)),
      .clear_way_i      (p3_rc_way),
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
  lreq_t p4_req;
  logic alloc_acq;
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

  logic [NumCtx-1:0][MissCountW-1:0] miss_cap;
  logic [NumCtx-1:0][WeightW-1:0] ctx_weight;
  logic [NumCtx-1:0] ctx_streaming;
  logic chunk_more;

  // A context with a backlog at any slice takes entries as if its cap were
  // the lowest one
  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_miss_cap
    assign miss_cap[ctx] = backlog_q[ctx] ? MissCountW'(MissCapMin) : MissCountW'(cfg_q.ctx[ctx].miss_cap);
    assign ctx_weight[ctx] = cfg_q.ctx[ctx].weight;
    assign ctx_streaming[ctx] = cfg_q.ctx[ctx].mode == MODE_STREAMING;
  end

  assign chunk_more = lreq_valid && lreq.kind == LREQ_ATOMIC && !lreq.grp_last;

  tg_l1mshr u_mshr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cu_id_i            (cu_id_i),
      .miss_cap_i         (miss_cap),
      .weight_i           (ctx_weight),
      .streaming_i        (ctx_streaming),
      .can_reserve_o      (can_reserve),
      .can_reserve_group_o(can_reserve_group),
      .reserve_i          (reserve),
      .reserve_ctx_i      (reserve_ctx),
      .reserve_group_i    (coal_reserve_group),
      .group_want_i       (coal_group_want),
      .unreserve_i        (unreserve),
      .unreserve_ctx_i    (p4_req.ctx),
      .chunk_more_i       (chunk_more),
      .chunk_ctx_i        (lreq.ctx),
      .ready_i            (cu_req_ready_o),
      .cam_line_i         (p1_line),
      .cam_eq_o           (cam_eq),
      .store_line_i       (store_line),
      .store_eq_o         (store_eq),
      .busy_o             (m_busy),
      .open_o             (m_open),
      .install_o          (m_install),
      .full_o             (m_full),
      .close_now_o        (m_close_now),
      .unsent_o           (m_unsent),
      .grp_open_o         (m_grp_open),
      .ctx_o              (m_ctx),
      .free_id_o          (free_id),
      .alloc_i            (alloc),
      .alloc_ctx_i        (p4_req.ctx),
      .alloc_line_i       (p4_req.line),
      .alloc_atomic_i     (p4_req.kind == LREQ_ATOMIC),
      .alloc_acq_i        (alloc_acq),
      .alloc_install_i    (alloc_install),
      .alloc_grp_first_i  (p4_req.grp_first),
      .alloc_grp_last_i   (p4_req.grp_last),
      .alloc_grp_head_i   (grp_head),
      .alloc_payload_i    (alloc_payload),
      .merge_i            (merge),
      .merge_id_i         (merge_id),
      .sub_i              (p4_sub),
      .atomic_close_i     (atomic_close),
      .probe_cam_valid_i  (probe_cam_valid),
      .probe_cam_line_i   (probe_cam_line),
      .wt_cam_valid_i     (wt_cam_valid),
      .close_all_i        (inv_all),
      .wt_cam_line_i      (wt_cam_line),
      .wst_insert_i       (wt_start_valid),
      .wst_insert_line_i  (wt_start_line),
      .wst_ack_i          (wr_ack_valid),
      .wst_ack_line_i     (wr_ack.line),
      .wst_lookup_line_i  (p3_line),
      .wst_hit_o          (wst_hit),
      .wt_busy_i          (wt_busy),
      .room_i             (oq_room),
      .wt_mid_i           (oq_wt_mid),
      .open_epoch_i       (open_epoch),
      .send_valid_o       (send_valid),
      .send_ctx_o         (send_ctx),
      .send_two_o         (send_two),
      .send_flit_o        (send_flit),
      .send_ready_i       (send_ready),
      .wr_issue_valid_o   (wr_issue_valid),
      .wr_issue_o         (wr_issue),
      .rsp_valid_i        (rsp_to_mshr),
      .rsp_flit_i         (rsp_flit_i),
      .probe_apply_i      (probe_apply),
      .inv_pending_i      (inv_pending),
      .atom_ack_valid_o   (atom_ack_valid),
      .atom_ack_o         (atom_ack),
      .inst_req_o         (inst_req),
      .inst_id_o          (inst_id),
      .inst_line_o        (inst_line),
      .inst_ok_o          (inst_ok),
      .inst_take_i        (inst_take),
      .inst_done_i        (inst_done),
      .fill_data_o        (fill_data),
      .dlv_valid_o        (dlv_valid),
      .dlv_ready_i        (dlv_ready),
      .dlv_info_o         (dlv_info),
      .miss_busy_o        (miss_busy),
      .miss_ctx_o         (miss_ctx),
      .miss_free_o        (miss_free)
  );

  // Acknowledgments: writes from the slice, atomics from their result
  assign wr_ack_valid = write_ack || atom_ack_valid;
  assign wr_ack = write_ack ? wr_ack_t
'{ctx: rsp_flit_i.hdr.ctx, epoch: rsp_flit_i.hdr.epoch, line: rsp_flit_i.hdr.line}
      : atom_ack;

  // Output queue
  // SYS_RELEASE messages go ahead of the miss entries' messages, but never
  // between the beats of one, because the system-scope releases of a context
  // can be sending while its atomics go out
  logic oq_send_valid, oq_send_two, oq_send_ready;
  ctx_t oq_send_ctx;
  req_flit_t [BeatsPerLine-1:0] oq_send_flit;

  logic send_mid_q, sys_go;

  assign sys_go = sys_send_valid && !send_mid_q;
  assign oq_send_valid = sys_go || send_valid;
  assign oq_send_ctx = sys_go ? sys_send_ctx : send_ctx;
  assign oq_send_two = !sys_go && send_two;
  assign oq_send_flit = sys_go ? {sys_send_flit, sys_send_flit} : send_flit;
  assign sys_send_ready = oq_send_ready && !send_mid_q;
  assign send_ready = oq_send_ready && !sys_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_mid_q <= 1'b0;
    end else if (send_valid && send_ready) begin
      send_mid_q <= !(send_two ? send_flit[1].hdr.last : send_flit[0].hdr.last);
    end
  end

  // A write-through leaves with the id that its acknowledgment is matched by
  always_comb begin
    wt_flit_out = wt_flit;
    wt_flit_out.hdr.id = wt_id;
  end

  tg_l1_oq u_oq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .send_valid_i   (oq_send_valid),
      .send_ctx_i     (oq_send_ctx),
      .send_two_i     (oq_send_two),
      .send_flit_i    (oq_send_flit),
      .send_ready_o   (oq_send_ready),
      .wt_valid_i     (wt_flit_valid),
      .wt_flit_i      (wt_flit_out),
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

  // Request pipeline
  logic p4_beat_want, p4_beat_take, p4_sync_want, p4_sync_take;
  beat_info_t p4_info;
  line_data_t p4_data;
  ctx_mask_t  pipe_writes;
  logic p1_leave, p4_leave;
  logic p4_held, line_wait, wc_system_take;
  ctx_mask_t line_ok;
  wave_t wc_wave;

  assign reserve = coal_reserve;
  assign reserve_ctx = coal_take_ctx;

  tg_l1_pipe u_pipe (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_q),
      .lreq_valid_i    (lreq_valid),
      .lreq_ready_o    (lreq_ready),
      .lreq_i          (lreq),
      .take_ctx_i      (coal_take_ctx),
      .store_line_i    (store_line),
      .store_wait_o    (store_wait),
      .sent_ok_o       (sent_ok),
      .line_wait_i     (line_wait),
      .line_ok_i       (line_ok),
      .inst_req_i      (inst_req),
      .inst_id_i       (inst_id),
      .inst_line_i     (inst_line),
      .inst_ok_i       (inst_ok),
      .inst_take_o     (inst_take),
      .inst_done_o     (inst_done),
      .tag_read_o      (tag_read),
      .p1_line_o       (p1_line),
      .tag_rdata_i     (tag_rdata),
      .p2_line_o       (p2_line),
      .valid_ways_i    (valid_ways),
      .rd_install_o    (rd_install),
      .install_way_i   (install_way),
      .bank_read_o     (bank_read),
      .bank_write_o    (bank_write),
      .p3_line_o       (p3_line),
      .p3_bank_way_o   (p3_bank_way),
      .p3_rc_way_o     (p3_rc_way),
      .bank_rdata_i    (bank_rdata),
      .rc_clear_o      (rc_clear),
      .inv_pending_i   (inv_pending),
      .wc_req_valid_o  (wc_req_valid),
      .wc_req_ready_i  (wc_req_ready),
      .wc_req_o        (wc_req),
      .wc_system_o     (wc_system),
      .wc_rel_o        (wc_rel),
      .wc_system_take_o(wc_system_take),
      .wc_wave_o       (wc_wave),
      .wc_rsp_valid_i  (wc_rsp_valid),
      .wc_rsp_i        (wc_rsp),
      .wt_start_valid_i(wt_start_valid),
      .wt_start_line_i (wt_start_line),
      .cam_eq_i        (cam_eq),
      .store_eq_i      (store_eq),
      .miss_busy_i     (m_busy),
      .miss_open_i     (m_open),
      .miss_install_i  (m_install),
      .miss_full_i     (m_full),
      .miss_close_now_i(m_close_now),
      .miss_unsent_i   (m_unsent),
      .miss_grp_open_i (m_grp_open),
      .miss_ctx_i      (m_ctx),
      .free_id_i       (free_id),
      .miss_free_i     (miss_free),
      .wst_hit_i       (wst_hit),
      .p4_req_o        (p4_req),
      .alloc_o         (alloc),
      .alloc_install_o (alloc_install),
      .alloc_acq_o     (alloc_acq),
      .grp_head_o      (grp_head),
      .alloc_payload_o (alloc_payload),
      .merge_o         (merge),
      .merge_id_o      (merge_id),
      .sub_o           (p4_sub),
      .unreserve_o     (unreserve),
      .atomic_close_o  (atomic_close),
      .beat_want_o     (p4_beat_want),
      .beat_info_o     (p4_info),
      .beat_data_o     (p4_data),
      .beat_take_i     (p4_beat_take || p4_held),
      .sync_want_o     (p4_sync_want),
      .sync_take_i     (p4_sync_take),
      .reads_busy_o    (pipe_reads),
      .writes_busy_o   (pipe_writes),
      .p1_leave_o      (p1_leave),
      .p4_leave_o      (p4_leave)
  );

  // Synchronization requests and completions
  logic done_beat, done_taken, done_empty;
  beat_info_t done_info;
  logic [NumWave-1:0][$bits(rel_evt_o.latency)-1:0] release_start;

  tg_l1_syncreq #(
      .NumSlice(NumSlice)
  ) u_syncreq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cu_id_i           (cu_id_i),
      .coal_sync_valid_i (coal_sync_valid),
      .coal_sync_ready_o (coal_sync_ready),
      .coal_sync_i       (coal_sync),
      .coal_busy_i       (coal_busy),
      .sync_clear_valid_o(sync_clear_valid),
      .sync_clear_wave_o (sync_clear_wave),
      .wave_place_i      (wave_place),
      .reads_busy_i      (pipe_reads),
      .writes_busy_i     (pipe_writes),
      .lreq_valid_i      (lreq_valid),
      .lreq_take_i       (lreq_valid && lreq_ready),
      .lreq_i            (lreq),
      .store_ctx_i       (coal_take_ctx),
      .store_wait_o      (line_wait),
      .store_ok_o        (line_ok),
      .sys_store_valid_i (wc_system_take),
      .sys_store_ctx_i   (wc_req.ctx),
      .sys_store_wave_i  (wc_wave),
      .sys_store_line_i  (wc_req.line),
      .p1_leave_i        (p1_leave),
      .p4_leave_i        (p4_leave),
      .sync_want_i       (p4_sync_want),
      .p4_req_i          (p4_req),
      .sync_take_o       (p4_sync_take),
      .p4_held_o         (p4_held),
      .sync_req_valid_o  (sync_req_valid),
      .sync_req_ready_i  (sync_req_ready),
      .sync_req_o        (sync_req),
      .sync_done_valid_i (sync_done_valid),
      .sync_done_i       (sync_done),
      .sync_rel_evt_i    (sync_rel_evt),
      .wt_start_valid_i  (wt_start_valid),
      .wt_start_ctx_i    (wt_start_ctx),
      .wt_start_line_i   (wt_start_line),
      .wt_valid_i        (wt_flit_valid),
      .wt_ready_i        (wt_flit_ready),
      .wt_hdr_i          (wt_flit.hdr),
      .wt_id_o           (wt_id),
      .send_valid_o      (sys_send_valid),
      .send_ctx_o        (sys_send_ctx),
      .send_flit_o       (sys_send_flit),
      .send_ready_i      (sys_send_ready),
      .rsp_valid_i       (rsp_valid_i),
      .rsp_hdr_i         (rsp_flit_i.hdr),
      .done_beat_o       (done_beat),
      .done_info_o       (done_info),
      .done_empty_o      (done_empty),
      .done_taken_i      (done_taken),
      .release_start_i   (release_start)
  );

  // Response former
  logic form_valid, form_acq;
  ctx_t form_ctx;
  rel_evt_t cu_rel_evt;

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
      .p4_beat_want_i(p4_beat_want && !p4_held),
      .p4_info_i     (p4_info),
      .p4_data_i     (p4_data),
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
  assign inv_all = form_valid && (form_acq || (done_taken && done_empty)) &&
                   cfg_q.ctx[form_ctx].mode == MODE_WRITE_THROUGH;

  // Context activity
  tg_l1_activity u_activity (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cu_req_valid_i     (cu_req_valid_i),
      .cu_req_ready_i     (cu_req_ready_o),
      .cu_req_i           (cu_req_i),
      .cu_rsp_valid_i     (cu_rsp_valid_o),
      .cu_rsp_ready_i     (cu_rsp_ready_i),
      .cu_rsp_i           (cu_rsp_o),
      .cu_rel_evt_i       (cu_rel_evt),
      .lreq_take_i        (lreq_valid && lreq_ready),
      .lreq_i             (lreq),
      .write_busy_i       (write_busy),
      .reissue_busy_i     (reissue_busy),
      .ctx_busy_o         (ctx_busy_o),
      .ctx_stall_o        (ctx_stall_o),
      .ctx_request_o      (ctx_request_o),
      .rel_evt_o          (rel_evt_o),
      .atomic_done_valid_o(atomic_done_valid),
      .atomic_done_wave_o (atomic_done_wave),
      .release_start_o    (release_start)
  );

`ifndef SYNTHESIS
  // Retry beats of a context reach the CU in the order in which their
  // instructions last transferred. The order is checked into a flop and
  // asserted a cycle later, because the simulator copies every variable that
  // a concurrent assertion reads at each time step, the whole table included.
  int unsigned transfer_count[NumCtx];
  int unsigned transfer_of[NumWave*256];
  int unsigned last_retry[NumCtx];
  logic retry_out_of_order_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        transfer_count[ctx] <= 0;
        last_retry[ctx] <= 0;
      end
      retry_out_of_order_q <= 1'b0;
    end else begin
      retry_out_of_order_q <= cu_rsp_valid_o && cu_rsp_o.retry &&
          transfer_of[{cu_rsp_o.wave, cu_rsp_o.tag}] <= last_retry[cu_rsp_o.ctx];
      if (cu_rsp_valid_o && cu_rsp_ready_i && cu_rsp_o.retry) begin
        last_retry[cu_rsp_o.ctx] <= transfer_of[{cu_rsp_o.wave, cu_rsp_o.tag}];
      end
      if (cu_req_valid_i && cu_req_ready_o[cu_req_i.ctx]) begin
        transfer_count[cu_req_i.ctx] <= transfer_count[cu_req_i.ctx] + 1;
        transfer_of[{cu_req_i.wave, cu_req_i.tag}] <= transfer_count[cu_req_i.ctx] + 1;
      end
    end
  end

  `TG_ASSERT(L1RetryOrder, !retry_out_of_order_q)
`endif

  // Handshakes and invariants
  `TG_ASSERT_STABLE(L1CuRspStable, cu_rsp_valid_o, cu_rsp_ready_i, cu_rsp_o)
  `TG_ASSERT(L1RspForUs, rsp_valid_i |-> rsp_flit_i.hdr.dst == cu_id_i)
  `TG_ASSERT_KNOWN(L1CuRspValidKnown, cu_rsp_valid_o)
  `TG_ASSERT_KNOWN(L1ReqValidKnown, req_valid_o)

endmodule
