// Request pipeline of one L1. P1 reads the tags, sends the write-cache request
// and compares the miss entries, P2 compares the tags, P3 reads the banks the
// request needs, and P4 answers a load from the read cache, the write cache or
// both, or hands it to the miss entries. Fill installs take a P1 slot ahead of
// the coalescer's next line request.
module tg_l1_pipe
  import tg_pkg::*;
  import tg_l1_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the context modes are read.
    input cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    // Line requests from the coalescer
    input  logic       lreq_valid_i,
    output logic       lreq_ready_o,
    input  lreq_t      lreq_i,
    // Store group about to leave the coalescer
    input  ctx_t       take_ctx_i,
    input  line_addr_t store_line_i,
    output logic       store_wait_o,
    output ctx_mask_t  sent_ok_o,
    // Room for the store group in the table of system-scope store lines
    input  logic       line_wait_i,
    input  ctx_mask_t  line_ok_i,

    // Fill installs
    input  logic       inst_req_i,
    input  l1_id_t     inst_id_i,
    input  line_addr_t inst_line_i,
    input  logic       inst_ok_i,
    output logic       inst_take_o,
    output logic       inst_done_o,

    // Read cache
    output logic                      tag_read_o,
    output line_addr_t                p1_line_o,
    input  l1_tag_t    [  L1Ways-1:0] tag_rdata_i,
    output line_addr_t                p2_line_o,
    input  logic       [  L1Ways-1:0] valid_ways_i,
    output logic                      rd_install_o,
    input  l1_way_t                   install_way_i,
    output logic       [ L1Banks-1:0] bank_read_o,
    output logic                      bank_write_o,
    output line_addr_t                p3_line_o,
    output l1_way_t                   p3_bank_way_o,
    output l1_way_t                   p3_rc_way_o,
    input  line_data_t                bank_rdata_i,
    output logic                      rc_clear_o,
    input  logic       [AcqWaitW-1:0] inv_pending_i,

    // Write cache
    output logic       wc_req_valid_o,
    input  logic       wc_req_ready_i,
    output wc_req_t    wc_req_o,
    output logic       wc_system_o,
    output logic       wc_rel_o,
    output logic       wc_system_take_o,
    output wave_t      wc_wave_o,
    input  logic       wc_rsp_valid_i,
    input  wc_rsp_t    wc_rsp_i,
    input  logic       wt_start_valid_i,
    input  line_addr_t wt_start_line_i,

    // Miss entries
    input  miss_vec_t                         cam_eq_i,
    input  miss_vec_t                         store_eq_i,
    input  miss_vec_t                         miss_busy_i,
    input  miss_vec_t                         miss_open_i,
    input  miss_vec_t                         miss_install_i,
    input  miss_vec_t                         miss_full_i,
    input  miss_vec_t                         miss_close_now_i,
    input  miss_vec_t                         miss_unsent_i,
    input  miss_vec_t                         miss_grp_open_i,
    input  ctx_t          [L1MissEntries-1:0] miss_ctx_i,
    input  l1_id_t                            free_id_i,
    input  miss_vec_t                         miss_free_i,
    input  logic                              wst_hit_i,
    output lreq_t                             p4_req_o,
    output logic                              alloc_o,
    output logic                              alloc_install_o,
    output logic                              alloc_acq_o,
    output l1_id_t                            grp_head_o,
    output atom_payload_t                     alloc_payload_o,
    output logic                              merge_o,
    output l1_id_t                            merge_id_o,
    output sub_t                              sub_o,
    output logic                              unreserve_o,
    output miss_vec_t                         atomic_close_o,

    // Response beats answered in P4
    output logic       beat_want_o,
    output beat_info_t beat_info_o,
    output line_data_t beat_data_o,
    input  logic       beat_take_i,

    // Last step of a release store
    output logic sync_want_o,
    input  logic sync_take_i,

    // Reads of each context in P1 to P4, and its writes in P1
    output ctx_mask_t reads_busy_o,
    output ctx_mask_t writes_busy_o,
    // A line request leaves P1 or P4
    output logic      p1_leave_o,
    output logic      p4_leave_o
);
  `include "tg_assert.svh"

  typedef struct packed {
    logic      valid;
    logic      inst;
    logic      drop;
    lreq_t     req;
    l1_id_t    inst_id;
    l1_way_t   inst_way;
    miss_vec_t eq;
    logic      kill;
    logic      rc_hit;
    logic      present;
    l1_way_t   rc_way;
    logic      wst;
    logic      behind_miss;
    logic      wc_stale;
  } stage_t;

  // verilator lint_off UNUSEDSIGNAL
  // Every stage register has the same fields, and each stage reads only some.
  stage_t p1_q, p2_q, p3_q, p4_q;
  // verilator lint_on UNUSEDSIGNAL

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

  // Lowest set entry, 0 for none, found through an add
  function automatic l1_id_t lowest_id(miss_vec_t vec);
    miss_vec_t first;
    l1_id_t id;
    first = vec & (~vec + 1'b1);
    id = '0;
    for (int unsigned entry = 0; entry < L1MissEntries; entry++) begin
      if (first[entry]) id |= l1_id_t'(entry);
    end
    return id;
  endfunction

  // Stage moves
  logic p1_adv, p2_adv, p3_adv, p4_adv;
  logic p1_free, p2_free, p3_free, p4_free;
  logic p1_take_lreq;

  assign p1_free = !p1_q.valid || p1_adv;
  assign p2_free = !p2_q.valid || p2_adv;
  assign p3_free = !p3_q.valid || p3_adv;
  assign p4_free = !p4_q.valid || p4_adv;

  // Input skid. The coalescer sees a registered ready, so that a stall in P4
  // does not ripple through four stages into the grouping stage in one cycle.
  // A request that P1 cannot take waits here, and P1 takes it first.
  logic skid_valid_q, next_valid;
  lreq_t skid_q, next_req;

  assign lreq_ready_o = !skid_valid_q;
  assign next_valid = skid_valid_q || lreq_valid_i;
  assign next_req = skid_valid_q ? skid_q : lreq_i;

  // Fill installs take the next slot. A load or atomic reserved its miss entry,
  // and a store its write-cache line, as it left the coalescer. A fill that
  // may not install takes the slot as well, as a drop: it looks up its line
  // and clears it in P3, because the data it delivers can be newer than the
  // read-cache copy, whose probe may still be on its way.
  assign inst_take_o = inst_req_i && p1_free;
  assign p1_take_lreq = next_valid && p1_free && !inst_req_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
    end else if (skid_valid_q) begin
      skid_valid_q <= !p1_take_lreq;
    end else begin
      skid_valid_q <= lreq_valid_i && !p1_take_lreq;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!skid_valid_q) skid_q <= lreq_i;
  end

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
  // in P1 for another context's room at the crossbar. The answer is
  // registered, and the coalescer uses it only for a group that stayed put,
  // because by then no older read can have joined the ones compared here.
  logic store_wait, store_wait_q;

  always_comb begin
    store_wait = older_access(lreq_valid_i, 1'b0, lreq_i.kind, lreq_i.ctx, lreq_i.line,
                                take_ctx_i, store_line_i) ||
        older_access(skid_valid_q, 1'b0, skid_q.kind, skid_q.ctx, skid_q.line, take_ctx_i,
                     store_line_i) ||
        older_access(p1_q.valid, p1_q.inst, p1_q.req.kind, p1_q.req.ctx, p1_q.req.line,
                     take_ctx_i, store_line_i) ||
        older_access(p2_q.valid, p2_q.inst, p2_q.req.kind, p2_q.req.ctx, p2_q.req.line,
                     take_ctx_i, store_line_i) ||
        older_access(p3_q.valid, p3_q.inst, p3_q.req.kind, p3_q.req.ctx, p3_q.req.line,
                     take_ctx_i, store_line_i) ||
        older_access(p4_q.valid, p4_q.inst, p4_q.req.kind, p4_q.req.ctx, p4_q.req.line,
                     take_ctx_i, store_line_i);
    sent_ok_o = line_ok_i;
    for (int unsigned miss = 0; miss < L1MissEntries; miss++) begin
      if (store_eq_i[miss] && miss_unsent_i[miss] && miss_ctx_i[miss] == take_ctx_i)
        store_wait = 1'b1;
      if (miss_unsent_i[miss]) sent_ok_o[miss_ctx_i[miss]] = 1'b0;
    end
    if (line_wait_i) store_wait = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_wait_q <= 1'b1;
    end else begin
      store_wait_q <= store_wait;
    end
  end

  assign store_wait_o = store_wait_q;

  always_comb begin
    p1_unsent = 1'b0;
    for (int unsigned miss = 0; miss < L1MissEntries; miss++) begin
      if (p1_eq[miss] && miss_unsent_i[miss] && miss_ctx_i[miss] == p1_q.req.ctx) p1_unsent = 1'b1;
    end
    p1_hazard = older_access(p2_q.valid, p2_q.inst, p2_q.req.kind, p2_q.req.ctx, p2_q.req.line,
                             p1_q.req.ctx, p1_q.req.line) || older_access(
        p3_q.valid, p3_q.inst, p3_q.req.kind, p3_q.req.ctx, p3_q.req.line, p1_q.req.ctx,
            p1_q.req.line) || older_access(p4_q.valid, p4_q.inst, p4_q.req.kind, p4_q.req.ctx,
                                           p4_q.req.line, p1_q.req.ctx, p1_q.req.line) || p1_unsent;
    p1_hazard = p1_hazard && p1_q.req.kind == LREQ_STORE;
  end

  assign p1_wc_want = p1_q.valid && p1_needs_wc && p2_free && !p1_hazard;
  assign p1_owns_wc = p1_wc_wait_q || !p4_wc_want;
  assign p4_owns_wc = !p1_owns_wc;
  assign wc_req_valid_o = p1_owns_wc ? p1_wc_want : p4_wc_want;

  always_comb begin
    wc_req_o = '0;
    wc_system_o = 1'b0;
    wc_rel_o = 1'b0;
    if (p1_owns_wc) begin
      wc_req_o.op = p1_wc_op;
      wc_req_o.ctx = p1_q.req.ctx;
      wc_req_o.line = p1_q.req.line;
      wc_req_o.mask = p1_q.req.mask;
      wc_req_o.data = p1_q.req.data;
      wc_req_o.through = p1_q.req.through ||
          (p1_q.req.kind == LREQ_STORE && through_mode(cfg_i.ctx[p1_q.req.ctx].mode));
      wc_system_o = p1_q.req.through && p1_q.req.scope == SCOPE_SYSTEM;
      wc_rel_o = p1_q.req.through;
    end else begin
      wc_req_o.op   = WC_WRITE_THROUGH;
      wc_req_o.ctx  = p4_q.req.ctx;
      wc_req_o.line = p4_q.req.line;
      wc_req_o.mask = p4_q.req.mask;
    end
  end

  assign wc_system_take_o = wc_req_valid_o && wc_req_ready_i && p1_owns_wc && wc_system_o;
  assign wc_wave_o = p1_q.req.wave;

  assign p1_adv = p1_q.valid && p2_free &&
                  (!p1_needs_wc || (p1_owns_wc && p1_wc_want && wc_req_ready_i));
  assign tag_read_o = p1_adv && (p1_q.inst ? !inst_ok_i :
                    (p1_q.req.kind == LREQ_LOAD || p1_q.req.kind == LREQ_ATOMIC));
  assign rd_install_o = p1_adv && p1_q.inst && inst_ok_i;
  assign p1_eq = track_eq(cam_eq_i, p1_q.req.line, alloc_o, p4_q.req.line, free_id_i, miss_free_i);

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
      wc_sent_q <= {wc_sent_q[0], wc_req_valid_o && wc_req_ready_i};
      wc_keep_q <= {wc_keep_q[0], wc_req_valid_o && wc_req_ready_i && wc_req_o.op == WC_LOOKUP};
      p1_wc_wait_q <= p1_owns_wc && p1_wc_want && !wc_req_ready_i;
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
      .in_valid_i (wc_rsp_valid_i && wc_keep_q[1]),
      .in_ready_o (wc_fifo_ready),
      .in_data_i  (wc_rsp_i),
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
      p2_match[way] = valid_ways_i[way] && tag_rdata_i[way] == p2_q.req.line[LineAddrW-1:L1SetW];
      if (p2_match[way]) p2_way = l1_way_t'(way);
    end
    p2_hit = p2_match != '0;
  end

  // An atomic closes its line's entries from P2 on, including entries that
  // older loads ahead of it allocate meanwhile.
  function automatic miss_vec_t closes(logic valid, logic inst, lreq_kind_e kind, miss_vec_t eq);
    return (valid && !inst && kind == LREQ_ATOMIC) ? eq : '0;
  endfunction

  // A drop closes the other entries of its line too, so that none installs
  // data older than the drop's after it.
  function automatic miss_vec_t drop_closes(logic valid, logic drop, miss_vec_t eq);
    return (valid && drop) ? eq : '0;
  endfunction

  // A partly covered miss closes its context's older entries of the line. The
  // loads behind it read behind the write-through, and one of those entries
  // may have sent its READ before the store the loads must see.
  miss_vec_t flush_closes;

  always_comb begin
    flush_closes = '0;
    for (int unsigned entry = 0; entry < L1MissEntries; entry++) begin
      flush_closes[entry] = p4_wc_want && p4_eq[entry] && miss_ctx_i[entry] == p4_q.req.ctx;
    end
  end

  assign atomic_close_o = closes(
      p2_q.valid, p2_q.inst, p2_q.req.kind, p2_q.eq
  ) | closes(
      p3_q.valid, p3_q.inst, p3_q.req.kind, p3_q.eq
  ) | closes(
      p4_q.valid, p4_q.inst, p4_q.req.kind, p4_eq
  ) | drop_closes(
      p2_q.valid, p2_q.drop, p2_q.eq
  ) | drop_closes(
      p3_q.valid, p3_q.drop, p3_q.eq
  ) | flush_closes;
  assign p2_adv = p2_q.valid && p3_free;

  // P3: banks; an atomic or a drop clears its line in the read cache
  logic p3_forced_miss;
  assign p3_forced_miss = p3_q.kill || acq_device(
      p3_q.req.acq, p3_q.req.scope
  ) || streaming(
      cfg_i.ctx[p3_q.req.ctx].mode
  );
  assign p3_adv = p3_q.valid && (p3_q.inst || p4_free);
  assign bank_read_o = (p3_adv && !p3_q.inst && p3_q.req.kind == LREQ_LOAD && p3_q.rc_hit &&
                      !p3_forced_miss) ? banks_of(
      p3_q.req.mask
  ) : '0;
  assign bank_write_o = p3_adv && p3_q.inst && !p3_q.drop;
  assign inst_done_o = p3_adv && p3_q.inst;
  assign rc_clear_o = p3_adv && p3_q.rc_hit &&
                      (p3_q.drop || (!p3_q.inst && p3_q.req.kind == LREQ_ATOMIC));

  // A load right behind an atomic or a drop on the same line compared its tags
  // before they were cleared, so it must not use the read cache. Neither may a
  // load in flight when a write-through of its line starts: the write cache
  // stops showing the line at once, and the valid bit drops a cycle later.
  function automatic logic wt_kills(logic start, line_addr_t start_line, line_addr_t line);
    return start && start_line == line;
  endfunction

  logic p2_killed;
  assign p2_killed = p3_q.valid && (p3_q.drop || (!p3_q.inst && p3_q.req.kind == LREQ_ATOMIC)) &&
                     p2_q.valid && p2_q.req.line == p3_q.req.line;

  // A load must not use the read cache while a miss entry of its context on
  // its line will not install. That entry's READ can be answered after a newer
  // store, and an older load of the same wavefront may wait on it, so a hit
  // would return an older value than that load. The load merges instead.
  logic p3_behind_miss;

  always_comb begin
    miss_vec_t settled;
    settled = p3_q.eq & ~miss_free_i;
    p3_behind_miss = 1'b0;
    for (int unsigned entry = 0; entry < L1MissEntries; entry++) begin
      if (settled[entry] && !miss_install_i[entry] && miss_ctx_i[entry] == p3_q.req.ctx)
        p3_behind_miss = 1'b1;
    end
    if (alloc_o && !alloc_install_o && p4_q.req.line == p3_q.req.line &&
        p4_q.req.ctx == p3_q.req.ctx)
      p3_behind_miss = 1'b1;
  end

  // A miss that partly overlaps its context's dirty line writes the line
  // through, hides it from later lookups and reads behind it. The loads of
  // the context and line that looked it up before, now in P2 and P3, drop
  // that answer and read behind the write-through as well. Otherwise a
  // younger load could return the dirty word while the older miss returns a
  // store that followed it at the slice.
  logic p4_flush_taken;

  function automatic logic goes_stale(logic valid, logic inst, lreq_kind_e kind, ctx_t ctx,
                                      line_addr_t line, logic flush, ctx_t flush_ctx,
                                      line_addr_t flush_line);
    return flush && valid && !inst && kind == LREQ_LOAD && ctx == flush_ctx && line == flush_line;
  endfunction

  // P4: decision
  logic p4_load, p4_cover, p4_overlap, p4_use_rc, p4_miss, p4_merge_ok, p4_wst;
  line_mask_t p4_wc_mask, p4_overlap_mask;
  miss_vec_t p4_merge_cand, p4_dup;
  line_data_t p4_data;

  assign p4_eq = p4_q.eq & ~miss_free_i;
  assign p4_load = p4_q.valid && p4_q.req.kind == LREQ_LOAD;
  assign p4_wc_mask = (wc_head.hit && !p4_q.wc_stale) ? wc_head.mask : '0;
  assign p4_overlap_mask = p4_wc_mask & p4_q.req.mask;
  assign p4_cover = p4_overlap_mask == p4_q.req.mask;
  assign p4_overlap = p4_overlap_mask != '0;
  assign p4_use_rc = p4_q.rc_hit && !p4_q.kill && !p4_q.behind_miss && !acq_device(
      p4_q.req.acq, p4_q.req.scope
  ) && !streaming(
      cfg_i.ctx[p4_q.req.ctx].mode
  );
  assign p4_miss = p4_load && !p4_cover && !p4_use_rc;
  assign p4_wst = p4_q.wst || (wt_start_valid_i && wt_start_line_i == p4_q.req.line);

  always_comb begin
    miss_vec_t grp_cand;
    for (int unsigned entry = 0; entry < L1MissEntries; entry++) begin
      p4_merge_cand[entry] = p4_eq[entry] && miss_open_i[entry] && !miss_full_i[entry] &&
                             !miss_close_now_i[entry] && miss_ctx_i[entry] == p4_q.req.ctx;
      // Earlier chunks of this atomic line opened a group on the same line and context
      grp_cand[entry] = p4_eq[entry] && miss_grp_open_i[entry] && miss_ctx_i[entry] == p4_q.req.ctx;
    end
    merge_id_o = lowest_id(p4_merge_cand);
    p4_dup = p4_q.eq & miss_busy_i & miss_install_i;
    grp_head_o = lowest_id(grp_cand);
  end

  // A partial overlap writes the line through first; such a load and an
  // acquire or a load that lost its read-cache copy never merge.
  assign p4_merge_ok = !p4_overlap && !p4_q.kill && !acq_device(
      p4_q.req.acq, p4_q.req.scope
  ) && p4_merge_cand != '0;
  assign p4_wc_want = p4_miss && p4_overlap;
  assign p4_flush_taken = p4_adv && p4_wc_want;

  assign beat_want_o = p4_q.valid && !p4_q.inst &&
                        ((p4_load && !p4_miss) || p4_q.req.kind == LREQ_STORE ||
                         p4_q.req.kind == LREQ_EMPTY) && !sync_want_o;
  assign sync_want_o = p4_q.valid && p4_q.req.through && p4_q.req.last &&
                        (p4_q.req.kind == LREQ_STORE || p4_q.req.kind == LREQ_EMPTY);

  always_comb begin
    p4_adv = 1'b0;
    if (p4_q.valid) begin
      if (sync_want_o) p4_adv = sync_take_i;
      else if (beat_want_o) p4_adv = beat_take_i;
      else if (p4_wc_want) p4_adv = p4_owns_wc && wc_req_ready_i;
      else p4_adv = 1'b1;
    end
  end

  assign wc_fifo_pop = p4_adv && p4_load;
  assign merge_o = p4_adv && p4_miss && p4_merge_ok;
  assign alloc_o = p4_adv && ((p4_miss && !p4_merge_ok) || p4_q.req.kind == LREQ_ATOMIC);
  assign unreserve_o = p4_adv && p4_load && !(p4_miss && !p4_merge_ok);
  assign alloc_install_o = p4_q.req.kind == LREQ_LOAD && !p4_wst && !p4_overlap && !p4_q.present && !streaming(
      cfg_i.ctx[p4_q.req.ctx].mode
  ) && !installed_now(
      rd_install_o, p1_q.req.line, p4_q.req.line
  ) && p4_dup == '0;

  always_comb begin
    sub_o = '0;
    sub_o.op = p4_q.req.op;
    sub_o.wave = p4_q.req.wave;
    sub_o.tag = p4_q.req.tag;
    sub_o.wide = p4_q.req.kind == LREQ_ATOMIC || p4_q.req.size == SIZE_8B;
    sub_o.lanes = p4_q.req.lanes;
    sub_o.word = p4_q.req.word;
    sub_o.lane_err = p4_q.req.lane_err;

    alloc_payload_o = '0;
    alloc_payload_o.op = p4_q.req.op;
    alloc_payload_o.amo = p4_q.req.amo;
    alloc_payload_o.size = p4_q.req.size;
    alloc_payload_o.scope = p4_q.req.scope;
    alloc_payload_o.rel = p4_q.req.rel;
    alloc_payload_o.wave = p4_q.req.wave;
    alloc_payload_o.slot_valid = p4_q.req.slot_valid;
    alloc_payload_o.slot_word = p4_q.req.slot_word;
    alloc_payload_o.data = p4_q.req.data;

    beat_info_o = '0;
    beat_info_o.op = p4_q.req.op;
    beat_info_o.ctx = p4_q.req.ctx;
    beat_info_o.wave = p4_q.req.wave;
    beat_info_o.tag = p4_q.req.tag;
    beat_info_o.wide = p4_q.req.size == SIZE_8B;
    beat_info_o.lanes = (p4_load || p4_q.req.kind == LREQ_STORE || p4_q.req.retry) ? p4_q.req.lanes : '0;
    beat_info_o.word = p4_q.req.word;
    beat_info_o.lane_err = p4_q.req.lane_err;
    beat_info_o.retry = p4_q.req.retry;
    beat_info_o.acq = p4_load && acq_device(p4_q.req.acq, p4_q.req.scope);
    beat_info_o.acq_wait = inv_pending_i;

    // Write-cache bytes overlay the read cache
    p4_data = (bank_rdata_i & ~bits_of(p4_wc_mask)) | (wc_head.data & bits_of(p4_wc_mask));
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
          p4_q.present <= p3_q.present || installed_now(rd_install_o, p1_q.req.line, p3_q.req.line);
          p4_q.rc_way <= p3_q.rc_way;
          p4_q.kill <= p3_q.kill || wt_kills(wt_start_valid_i, wt_start_line_i, p3_q.req.line);
          p4_q.eq <= track_eq(
              p3_q.eq, p3_q.req.line, alloc_o, p4_q.req.line, free_id_i, miss_free_i
          );
          p4_q.wst <= wst_hit_i;
          p4_q.behind_miss <= p3_behind_miss;
          p4_q.wc_stale <= p3_q.wc_stale || goes_stale(
              p3_q.valid, p3_q.inst, p3_q.req.kind, p3_q.req.ctx, p3_q.req.line, p4_flush_taken,
              p4_q.req.ctx, p4_q.req.line
          );
        end
      end else begin
        p4_q.eq <= track_eq(p4_q.eq, p4_q.req.line, alloc_o, p4_q.req.line, free_id_i, miss_free_i);
        p4_q.wst <= p4_wst;
        p4_q.present <= p4_q.present || installed_now(rd_install_o, p1_q.req.line, p4_q.req.line);
        p4_q.kill <= p4_q.kill || wt_kills(wt_start_valid_i, wt_start_line_i, p4_q.req.line);
      end

      // P3
      if (p3_free) begin
        p3_q.valid <= p2_adv;
        if (p2_adv) begin
          p3_q.inst <= p2_q.inst;
          p3_q.drop <= p2_q.drop;
          p3_q.req <= p2_q.req;
          p3_q.inst_id <= p2_q.inst_id;
          p3_q.inst_way <= p2_q.inst_way;
          p3_q.rc_hit <= (!p2_q.inst || p2_q.drop) && p2_hit;
          p3_q.present <= p2_hit || installed_now(rd_install_o, p1_q.req.line, p2_q.req.line);
          p3_q.rc_way <= p2_way;
          p3_q.kill <= p2_q.kill || p2_killed || wt_kills(
              wt_start_valid_i, wt_start_line_i, p2_q.req.line
          );
          p3_q.eq <= track_eq(
              p2_q.eq, p2_q.req.line, alloc_o, p4_q.req.line, free_id_i, miss_free_i
          );
          p3_q.wc_stale <= p2_q.wc_stale || goes_stale(
              p2_q.valid, p2_q.inst, p2_q.req.kind, p2_q.req.ctx, p2_q.req.line, p4_flush_taken,
              p4_q.req.ctx, p4_q.req.line
          );
        end
      end else begin
        p3_q.eq <= track_eq(p3_q.eq, p3_q.req.line, alloc_o, p4_q.req.line, free_id_i, miss_free_i);
        p3_q.wc_stale <= p3_q.wc_stale || goes_stale(
            p3_q.valid, p3_q.inst, p3_q.req.kind, p3_q.req.ctx, p3_q.req.line, p4_flush_taken,
            p4_q.req.ctx, p4_q.req.line
        );
        p3_q.present <= p3_q.present || installed_now(rd_install_o, p1_q.req.line, p3_q.req.line);
        p3_q.kill <= p3_q.kill || wt_kills(wt_start_valid_i, wt_start_line_i, p3_q.req.line);
      end

      // P2
      if (p2_free) begin
        p2_q.valid <= p1_adv;
        if (p1_adv) begin
          p2_q.inst <= p1_q.inst;
          p2_q.drop <= p1_q.inst && !inst_ok_i;
          p2_q.req <= p1_q.req;
          p2_q.inst_id <= p1_q.inst_id;
          p2_q.inst_way <= install_way_i;
          p2_q.kill <= p1_q.kill || wt_kills(wt_start_valid_i, wt_start_line_i, p1_q.req.line);
          p2_q.eq <= p1_eq;
          p2_q.wc_stale <= 1'b0;
        end
      end else begin
        p2_q.eq <= track_eq(p2_q.eq, p2_q.req.line, alloc_o, p4_q.req.line, free_id_i, miss_free_i);
        p2_q.wc_stale <= p2_q.wc_stale || goes_stale(
            p2_q.valid, p2_q.inst, p2_q.req.kind, p2_q.req.ctx, p2_q.req.line, p4_flush_taken,
            p4_q.req.ctx, p4_q.req.line
        );
        p2_q.kill <= p2_q.kill || p2_killed || wt_kills(
            wt_start_valid_i, wt_start_line_i, p2_q.req.line
        );
      end

      // P1
      if (p1_free) begin
        p1_q.valid <= inst_take_o || p1_take_lreq;
        if (inst_take_o) begin
          p1_q.inst <= 1'b1;
          p1_q.req <= '0;
          p1_q.req.line <= inst_line_i;
          p1_q.inst_id <= inst_id_i;
        end else if (p1_take_lreq) begin
          p1_q.inst <= 1'b0;
          p1_q.req  <= next_req;
          p1_q.kill <= 1'b0;
        end
      end else begin
        p1_q.kill <= p1_q.kill || wt_kills(wt_start_valid_i, wt_start_line_i, p1_q.req.line);
      end
    end
  end

  // Stage fields for the read cache and the miss entries
  assign p1_line_o = p1_q.req.line;
  assign p2_line_o = p2_q.req.line;
  assign p3_line_o = p3_q.req.line;
  assign p3_bank_way_o = p3_q.inst ? p3_q.inst_way : p3_q.rc_way;
  assign p3_rc_way_o = p3_q.rc_way;
  assign p4_req_o = p4_q.req;
  assign alloc_acq_o = acq_device(p4_q.req.acq, p4_q.req.scope);
  assign beat_data_o = p4_cover ? wc_head.data : p4_data;

  // Holds of the coalescer's synchronization requests. The skid counts as P1.
  function automatic logic is_read(logic valid, logic inst, lreq_kind_e kind, ctx_t stage_ctx,
                                   ctx_t ctx);
    return valid && !inst && stage_ctx == ctx && kind != LREQ_STORE;
  endfunction

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      reads_busy_o[ctx] = is_read(p1_q.valid, p1_q.inst, p1_q.req.kind, p1_q.req.ctx, ctx_t'(ctx))
          || is_read(skid_valid_q, 1'b0, skid_q.kind, skid_q.ctx, ctx_t'(ctx))
          || is_read(p2_q.valid, p2_q.inst, p2_q.req.kind, p2_q.req.ctx, ctx_t'(ctx)) ||
          is_read(p3_q.valid, p3_q.inst, p3_q.req.kind, p3_q.req.ctx, ctx_t'(ctx)) ||
          is_read(p4_q.valid, p4_q.inst, p4_q.req.kind, p4_q.req.ctx, ctx_t'(ctx));
      writes_busy_o[ctx] = (p1_q.valid && !p1_q.inst && p1_q.req.ctx == ctx_t'(ctx) &&
          (p1_q.req.kind == LREQ_STORE || p1_q.req.kind == LREQ_ATOMIC)) ||
          (skid_valid_q && skid_q.ctx == ctx_t'(ctx) &&
          (skid_q.kind == LREQ_STORE || skid_q.kind == LREQ_ATOMIC));
    end
  end


  assign p1_leave_o = p1_adv && !p1_q.inst;
  assign p4_leave_o = p4_adv && !p4_q.inst;

  // Handshakes and invariants
  `TG_ASSERT(L1SkidHeld, skid_valid_q && !p1_take_lreq |=> skid_valid_q && $stable(skid_q))
  `TG_ASSERT_STABLE(L1WcReqStable, wc_req_valid_o, wc_req_ready_i, wc_req_o)
  `TG_ASSERT(L1WcRspInTime, wc_rsp_valid_i == wc_sent_q[1])
  `TG_ASSERT(L1WcAnswerPresent, p4_load |-> wc_fifo_valid)
  `TG_ASSERT(L1WcFifoNoOverflow, wc_rsp_valid_i && wc_keep_q[1] |-> wc_fifo_ready)
  `TG_ASSERT(L1WcAnswersBounded, wc_fifo_count <= 3'd3)
  `TG_ASSERT(L1AllocReserved, alloc_o |-> !miss_busy_i[free_id_i])
  `TG_ASSERT(
      L1OneWayHits,
      p2_q.valid && !p2_q.inst && (p2_q.req.kind == LREQ_LOAD || p2_q.req.kind == LREQ_ATOMIC) |-> $onehot0
      (p2_match))
  // A read-cache hit never serves a load that lost its line to an atomic behind
  `TG_ASSERT(L1KilledNeverHits, p4_load && p4_q.kill |-> !p4_use_rc)
  `TG_ASSERT(L1ForcedMissNoBank, bank_read_o != '0 |-> !p3_forced_miss)
  // A store never enters the write cache ahead of an older overlapping load's write-through
  `TG_ASSERT(L1StoreAfterLoad,
             wc_req_valid_o && p1_owns_wc && wc_req_o.op == WC_STORE |-> !p1_hazard)
  // The coalescer held the store until its line's older reads were sent
  `TG_ASSERT(L1StoreNeverWaitsUnsent,
             p1_q.valid && !p1_q.inst && p1_q.req.kind == LREQ_STORE |-> !p1_unsent)
  // The write-cache port takes one request a cycle, so no lookup passes a
  // partly covered miss's write-through request unmarked
  `TG_ASSERT(L1NoLookupBesideFlush, p4_flush_taken |-> !(p1_adv && p1_needs_wc))
  `TG_ASSERT(L1StaleNeverHits, p4_load && p4_q.wc_stale |-> !p4_use_rc)
  `TG_ASSERT(L1StaleNeverFlushes, p4_load && p4_q.wc_stale |-> !p4_wc_want)

`ifndef SYNTHESIS
  // Entries of partly covered misses, which read behind their line's write-through
  miss_vec_t behind_wt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      behind_wt_q <= '0;
    end else begin
      behind_wt_q <= (behind_wt_q & ~miss_free_i) |
          ((alloc_o && p4_wc_want) ? miss_vec_t'(1) << free_id_i : '0);
    end
  end

  logic p4_behind_unsent;

  always_comb begin
    p4_behind_unsent = 1'b0;
    for (int unsigned entry = 0; entry < L1MissEntries; entry++) begin
      if (p4_eq[entry] && behind_wt_q[entry] && miss_unsent_i[entry] &&
          miss_ctx_i[entry] == p4_q.req.ctx)
        p4_behind_unsent = 1'b1;
    end
  end

  // No load takes write-cache bytes while a partly covered miss of its context
  // and line waits to read behind them
  `TG_ASSERT(L1NoWcAnswerBehindFlush, p4_load && p4_overlap |-> !p4_behind_unsent)
`endif

endmodule
