// Coalescer: turns one wavefront instruction per cycle into line requests.
// An accepted instruction waits in a two-place input queue, and the grouping
// stage then peels off one line group per cycle, the lanes on the line of the
// lowest lane not yet sent. A group takes its miss entry or write-cache line
// as it leaves. When its context has none left, we hand the lanes not yet sent
// back to the CU in a retry beat, together with the context's later queued
// instructions, and keep the context's ready low until the CU has them back
// and the resource is there again. A system-scope release that finds no
// system place goes back the same way. Fences and release steps leave as
// synchronization requests. A release store or atomic with lanes is dropped
// once its step is taken, and comes back from the CU marked released.
module tg_coal
  import tg_pkg::*;
  import tg_l1_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                 cu_req_valid_i,
    output logic    [NumCtx-1:0] cu_req_ready_o,
    input  cu_req_t              cu_req_i,

    // Context has miss entries and output-queue places left
    input logic [NumCtx-1:0] ctx_ok_i,

    // Per context: a miss entry can be reserved, one for every chunk of an
    // atomic line can, a write-cache line promised
    input  ctx_mask_t  entry_ok_i,
    input  ctx_mask_t  entry_group_ok_i,
    input  ctx_mask_t  line_ok_i,
    // The store group's line had an older read of its context not yet sent
    // in the last cycle. Per context, no read of the context is unsent, and
    // reads of the context in the pipeline.
    output line_addr_t store_line_o,
    input  logic       store_wait_i,
    input  ctx_mask_t  sent_ok_i,
    input  ctx_mask_t  reads_busy_i,
    output logic       reserve_o,
    output logic       promise_o,
    output ctx_t       take_ctx_o,
    // The reservation starts an atomic group, or a group's first chunk cannot
    // have an entry for every chunk yet
    output logic       reserve_group_o,
    output logic       group_want_o,
    // Context waits for a write-cache line, so its oldest line should leave
    output ctx_mask_t  evict_req_o,

    output logic  lreq_valid_o,
    input  logic  lreq_ready_i,
    output lreq_t lreq_o,

    output logic      sync_req_valid_o,
    input  logic      sync_req_ready_i,
    output sync_req_t sync_req_o,

    // Retry beat taken by the CU
    input  logic                     retry_taken_i,
    input  ctx_t                     retry_ctx_i,
    // Completion beat of a wavefront's synchronization formed
    input  logic                     sync_clear_valid_i,
    input  wave_t                    sync_clear_wave_i,
    // System place of each wavefront's latest release
    output sys_place_t [NumWave-1:0] wave_place_o,

    // The grouping stage or the output register holds an instruction of the context
    output ctx_mask_t lines_busy_o,
    // Context has a release back in the CU for its reissue
    output ctx_mask_t reissue_busy_o,

    output err_evt_t err_evt_o
);
  `include "tg_assert.svh"

  localparam int unsigned LaneIdxW = $clog2(NumLane);
  localparam int unsigned PendingW = $clog2(NumWave + 1);

  // A system-scope release takes a place, except an issue after its step
  // verilator lint_off UNUSEDSIGNAL
  // The check reads a few fields of the whole request.
  function automatic logic needs_place(cu_req_t req);
    return req.scope == SCOPE_SYSTEM && !req.released &&
        ((req.op == OP_FENCE && req.fence_pred.w) || has_release(req));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Lowest set lane as a one-hot mask, lane 0 for an empty mask. The add keeps
  // the search logarithmic instead of a chain of 32 priority muxes.
  function automatic lane_mask_t first_lane(lane_mask_t mask);
    return (mask == '0) ? lane_mask_t'(1) : mask & (~mask + 1'b1);
  endfunction

  function automatic logic [LaneIdxW-1:0] lane_index(lane_mask_t onehot);
    logic [LaneIdxW-1:0] index;
    index = '0;
    for (int unsigned lane = 0; lane < NumLane; lane++) begin
      if (onehot[lane]) index |= LaneIdxW'(lane);
    end
    return index;
  endfunction

  function automatic logic [LaneIdxW-1:0] lowest(lane_mask_t mask);
    return lane_index(first_lane(mask));
  endfunction

  logic rst_done_q;
  typedef logic [SysPlaces-1:0] place_vec_t;
  place_vec_t place_busy_q, place_busy_d;
  logic place_free, place_shared_free;
  ctx_mask_t place_room;
  logic [NumWave-1:0] wave_system_q, wave_system_d;
  sys_place_t [NumWave-1:0] wave_place_q;

  // verilator lint_off UNUSEDSIGNAL
  // The ready bits follow the queue's count, and only the checks read its ready.
  logic in_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic in_valid, head_valid, head_pop;
  logic [1:0] in_count;
  cu_req_t head;
  logic head_no_place, no_place_take;

  // Queue entry: the request, and whether it is a system-scope release that
  // found no place when it transferred
  typedef struct packed {
    logic    no_place;
    cu_req_t req;
  } in_entry_t;

  in_entry_t in_entry, head_entry;

  assign in_valid = cu_req_valid_i && cu_req_ready_o[cu_req_i.ctx];
  assign head = head_entry.req;
  assign head_no_place = head_entry.no_place;

  // Hand-back state per context: what it ran out of, the retry beats the CU
  // has not taken, and whether its queued instructions go back as well
  need_e [NumCtx-1:0] need_q;
  ctx_mask_t need_group_q, need_place_q, back_q;
  logic [NumCtx-1:0][2:0] owed_q;

  // A context that handed lanes back takes no new instruction, so none
  // overtakes them. The ready bits are registered from the next cycle's queue
  // count and hand-back flags, so that no port and none of the room checks
  // reach them in the same cycle. Only ctx_ok_i, the grant's registered bits
  // and the output queue's room of this cycle, is combined after the register.
  //
  // A context keeps at most one instruction in the input queue, so that one
  // context can never take both places and hold the other contexts' ready
  // bits low. It may send the next one while its queued instruction is sure
  // to leave in the next cycle, which is the case when the grouping stage
  // will be empty and the instruction is no fence or release step.
  logic s1_valid_next, next_head_plain, head_leaves_next, tail_plain_q;
  ctx_mask_t back_d, ready_d, ready_q, queued_q, queued_d, queue_room;
  logic [1:0] in_count_d;

  function automatic logic is_plain(cu_req_t req);
    return req.op != OP_FENCE && !(has_release(req) && !req.released);
  endfunction

  assign in_count_d = in_count + 2'(in_valid) - 2'(head_pop);

  // With two entries, the one behind the head is the last one pushed
  always_comb begin
    if (in_count == 2'd0 || (in_count == 2'd1 && head_pop)) begin
      next_head_plain = is_plain(cu_req_i);
    end else if (!head_pop) begin
      next_head_plain = is_plain(head);
    end else begin
      next_head_plain = tail_plain_q;
    end
  end

  assign head_leaves_next = !s1_valid_next && next_head_plain;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      queued_d[ctx] = (queued_q[ctx] && !(head_pop && head.ctx == ctx_t'(ctx))) ||
          (in_valid && cu_req_i.ctx == ctx_t'(ctx));
      queue_room[ctx] = in_count_d == 2'd0 ||
          (in_count_d == 2'd1 && (!queued_d[ctx] || head_leaves_next));
      ready_d[ctx] = queue_room[ctx] && !back_d[ctx];
      cu_req_ready_o[ctx] = ready_q[ctx] && ctx_ok_i[ctx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      ready_q <= ready_d;
    end
  end

  // Context of each queued instruction
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      tail_plain_q <= 1'b0;
    end else begin
      queued_q <= queued_d;
      if (in_valid) tail_plain_q <= is_plain(cu_req_i);
    end
  end

  assign in_entry.no_place = no_place_take;
  assign in_entry.req = cu_req_i;

  tg_fifo #(
      .Depth(2),
      .T    (in_entry_t)
  ) u_in_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_entry),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head_entry),
      .count_o    (in_count)
  );

  // Head of the queue: synchronization requests. An instruction of a context
  // that is handing lanes back goes back whole, through the grouping stage so
  // that its retry beat keeps its place. A fence or release also waits while
  // the grouping stage holds its context, so that its request comes from
  // flops and not from the room checks. A release with lanes leaves the L1
  // with its step, and one without lanes is answered like a fence. A release
  // that found no system place goes back whole.
  logic head_field_err, head_fence, head_release, head_empty, head_sync, head_whole;
  logic head_sync_go, release_take;
  logic s1_valid_q, s1_load, s1_free, s1_give, s1_back;
  logic s1_single_q, s1_refused_q, s1_whole_q, s1_no_place_q;
  logic s1_last, s1_emit, s2_take;
  lane_mask_t s1_remaining_q;
  // verilator lint_off UNUSEDSIGNAL
  // Fence sets and the lane mask are used before the grouping stage.
  cu_req_t s1_req_q;
  // verilator lint_on UNUSEDSIGNAL
  ctx_t s1_ctx;

  assign head_field_err = req_refused(head);
  assign head_fence = !head_field_err && head.op == OP_FENCE;
  assign head_release = !head_field_err && has_release(head) && !head.released;
  assign head_empty = head.lane_mask == '0;
  assign head_whole = !head_field_err &&
      (back_q[head.ctx] || (s1_give && s1_ctx == head.ctx) || head_no_place);
  assign head_sync = head_fence || head_release;
  assign head_sync_go = head_sync && !back_q[head.ctx] && !head_no_place &&
      !(s1_valid_q && s1_ctx == head.ctx);

  assign sync_req_valid_o = head_valid && head_sync_go;
  always_comb begin
    sync_req_o = '0;
    sync_req_o.op = head.op;
    sync_req_o.ctx = head.ctx;
    sync_req_o.wave = head.wave;
    sync_req_o.tag = head.tag;
    sync_req_o.scope = head.scope;
    if (head_fence) begin
      sync_req_o.rel = head.fence_pred.w;
      sync_req_o.drain_reads = head.fence_pred.r;
      sync_req_o.acq = head.fence_succ.r;
      sync_req_o.last = 1'b1;
    end else begin
      sync_req_o.rel = 1'b1;
      sync_req_o.drain_reads = 1'b1;
      sync_req_o.acq = head_empty && head.acq;
      sync_req_o.last = head_empty;
    end
  end

  assign s1_load  = head_valid && (!head_sync || head_whole) && s1_free;
  assign head_pop = s1_load || (sync_req_valid_o && sync_req_ready_i);
  assign release_take = sync_req_valid_o && sync_req_ready_i && head_release && !head_empty;

  // Releases back in the CU for their reissue: a flag per wavefront and a
  // count per context. The flag clears when the issue marked released
  // transfers; a later hand-back of that issue leaves it clear.
  logic cu_take, system_want, system_take, reissue_take;
  logic [NumWave-1:0] wave_pending_q;
  logic [NumCtx-1:0][PendingW-1:0] pending_q;

  assign cu_take = cu_req_valid_i && cu_req_ready_o[cu_req_i.ctx] && !req_refused(cu_req_i);
  assign system_want = cu_take && needs_place(cu_req_i);
  assign system_take = system_want && place_free;
  assign no_place_take = system_want && !place_free;
  assign reissue_take = cu_take && cu_req_i.released && wave_pending_q[cu_req_i.wave];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wave_pending_q <= '0;
      pending_q <= '0;
    end else begin
      if (reissue_take) wave_pending_q[cu_req_i.wave] <= 1'b0;
      if (release_take) wave_pending_q[head.wave] <= 1'b1;
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        pending_q[ctx] <= pending_q[ctx] + PendingW'(release_take && head.ctx == ctx_t'(ctx)) -
            PendingW'(reissue_take && cu_req_i.ctx == ctx_t'(ctx));
      end
    end
  end

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) reissue_busy_o[ctx] = pending_q[ctx] != '0;
  end

  // System place: the context's own, else the lowest free shared one
  sys_place_t take_place;

  assign place_shared_free = ~place_busy_q[SysPlaces-1:NumCtx] != '0;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      place_room[ctx] = !place_busy_q[sys_place_t'(ctx)] || place_shared_free;
    end
  end

  assign place_free = place_room[cu_req_i.ctx];

  always_comb begin
    take_place = sys_place_t'(cu_req_i.ctx);
    if (place_busy_q[sys_place_t'(cu_req_i.ctx)]) begin
      for (int place = SysPlaces - 1; place >= int'(NumCtx); place--) begin
        if (!place_busy_q[place]) take_place = sys_place_t'(place);
      end
    end
  end

  // A system place is given back when the wavefront's completion beat forms,
  // or a cycle after a release that had taken one and had not started its
  // step went back whole.
  // The register keeps the room checks off the place flags.
  logic give_place_q;
  wave_t give_wave_q;

  always_comb begin
    place_busy_d  = place_busy_q;
    wave_system_d = wave_system_q;
    if (sync_clear_valid_i && wave_system_q[sync_clear_wave_i]) begin
      place_busy_d[wave_place_q[sync_clear_wave_i]] = 1'b0;
      wave_system_d[sync_clear_wave_i] = 1'b0;
    end
    if (give_place_q) begin
      place_busy_d[wave_place_q[give_wave_q]] = 1'b0;
      wave_system_d[give_wave_q] = 1'b0;
    end
    if (system_take) begin
      place_busy_d[take_place] = 1'b1;
      wave_system_d[cu_req_i.wave] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_done_q <= 1'b0;
      place_busy_q <= '0;
      wave_system_q <= '0;
      give_place_q <= 1'b0;
      give_wave_q <= '0;
    end else begin
      rst_done_q <= 1'b1;
      place_busy_q <= place_busy_d;
      wave_system_q <= wave_system_d;
      give_place_q <= s1_load && head_whole && needs_place(head) && !head_no_place;
      give_wave_q <= head.wave;
    end
  end

  always_ff @(posedge clk_i) begin
    if (system_take) wave_place_q[cu_req_i.wave] <= take_place;
  end

  assign wave_place_o = wave_place_q;

  // Next group: the lanes on the leader's line, where the leader is the lowest
  // lane not yet sent. An atomic takes at most eight performed lanes at a
  // time, one miss entry's worth, and the misaligned lanes of its line ride
  // with the first chunk, so every line still gets exactly one beat. The
  // group, its line, every lane on that line and each lane's slot rank are
  // registered, so the request built from the group needs no search.
  typedef struct packed {
    lane_mask_t match;
    lane_mask_t row;
    line_addr_t line;
    logic [NumLane-1:0][AtomSlotW-1:0] rank;
  } group_t;

  localparam int unsigned RankW = AtomSlotW + 1;

  // verilator lint_off UNUSEDSIGNAL
  // Only the lane addresses are read.
  function automatic line_addr_t line_of(cu_lane_t [NumLane-1:0] lanes, lane_mask_t lead);
    line_addr_t line;
    line = '0;
    for (int unsigned lane = 0; lane < NumLane; lane++) begin
      if (lead[lane]) line |= lanes[lane].addr[AddrW-1:LineOffW];
    end
    return line;
  endfunction

  function automatic lane_mask_t lanes_on(cu_lane_t [NumLane-1:0] lanes, line_addr_t line);
    lane_mask_t on_line;
    for (int unsigned lane = 0; lane < NumLane; lane++) begin
      on_line[lane] = lanes[lane].addr[AddrW-1:LineOffW] == line;
    end
    return on_line;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic group_t group_of(lane_mask_t row, line_addr_t line, lane_mask_t remaining,
                                      lane_mask_t misaligned, logic atomic);
    group_t result;
    lane_mask_t group, performed, chunk;
    logic [NumLane-1:0][RankW-1:0] count;
    logic [RankW:0] sum;

    result.row = row;
    result.line = line;
    group = row & remaining;
    performed = group & ~misaligned;

    // Performed lanes up to each lane, saturating past a full chunk, in a
    // logarithmic scan
    for (int unsigned lane = 0; lane < NumLane; lane++) begin
      count[lane] = RankW'(performed[lane]);
    end
    for (int unsigned step = 1; step < NumLane; step *= 2) begin
      for (int lane = NumLane - 1; lane >= int'(step); lane--) begin
        sum = (RankW + 1)'(count[lane]) + (RankW + 1)'(count[lane-step]);
        count[lane] = (sum > (RankW + 1)'(AtomSlots + 1)) ? RankW'(AtomSlots + 1) : RankW'(sum);
      end
    end
    for (int unsigned lane = 0; lane < NumLane; lane++) begin
      chunk[lane] = performed[lane] && count[lane] <= RankW'(AtomSlots);
      result.rank[lane] = AtomSlotW'(count[lane] - 1'b1);
    end

    result.match = (!atomic || performed == '0) ? group : chunk | (group & misaligned);
    return result;
  endfunction

  // Lane checks and the first group, against the leader's line
  lane_mask_t load_mis, load_active, load_lead, load_row;
  logic load_single;
  group_t load_first;
  line_addr_t load_line;

  always_comb begin
    for (int unsigned lane = 0; lane < NumLane; lane++) begin
      logic misaligned;
      misaligned = (head.size == SIZE_8B) ? (head.lane[lane].addr[2:0] != '0) :
                                            (head.lane[lane].addr[1:0] != '0);
      load_mis[lane] = head.lane_mask[lane] && misaligned;
    end
    load_active = head_field_err ? '0 : head.lane_mask;
    // A single request has no group but still names the line of its lowest lane
    load_single = load_active == '0;
    load_lead = first_lane(load_single ? head.lane_mask : load_active);
    load_line = line_of(head.lane, load_lead);
    load_row = lanes_on(head.lane, load_line);
    load_first = group_of(load_row, load_line, load_active, load_mis, is_atomic(head.op));
    if (load_single) load_first.match = '0;
  end

  logic  s2_valid_q;
  lreq_t s2_q;

  // Grouping stage. A refused instruction, or one without lanes, leaves as a
  // single request without lanes. A whole hand-back leaves as one retry.
  lane_mask_t s1_match_q, s1_mis_q, s1_active_q, s1_row_q;
  logic [NumLane-1:0][AtomSlotW-1:0] s1_rank_q;
  line_addr_t s1_line_q;
  lane_mask_t remaining_next, after_lead, after_row;
  line_addr_t after_line;
  logic s1_chunk_more;
  group_t group_after;
  logic s1_want_entry, s1_want_group, s1_want_line, s1_has_room;
  lreq_t build;

  // Store-after-read check. The pipeline's answer is registered and holds
  // only for a group that stayed put, so a new store group waits a cycle for
  // it unless its context had no read in flight at all. While it waits it is
  // not handed back either.
  ctx_mask_t reads_quiet_q;
  ctx_mask_t sent_ok_q;
  logic store_checked_q, s2_read, s1_store_quiet, s1_store_unknown, s1_store_wait;

  function automatic logic is_read_kind(lreq_kind_e kind);
    return kind == LREQ_LOAD || kind == LREQ_ATOMIC;
  endfunction

  assign s2_read = s2_valid_q && is_read_kind(s2_q.kind);
  assign s1_store_quiet = reads_quiet_q[s1_ctx] && !(s2_read && s2_q.ctx == s1_ctx);
  assign s1_store_unknown = !s1_store_quiet && !store_checked_q;
  assign s1_store_wait = !s1_store_quiet && (!store_checked_q || store_wait_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_quiet_q <= '0;
      sent_ok_q <= '0;
      store_checked_q <= 1'b0;
    end else begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        reads_quiet_q[ctx] <= sent_ok_i[ctx] && !reads_busy_i[ctx] &&
            !(s2_read && s2_q.ctx == ctx_t'(ctx));
      end
      sent_ok_q <= sent_ok_i;
      store_checked_q <= s1_valid_q && !s1_emit && !s1_back;
    end
  end

  // Resources of the next group: a miss entry for a load or atomic, a line
  // promised by the write cache for a store. A store also waits here, not in
  // the pipeline, for the older reads of its line to be sent, because its
  // write-through must not overtake them. The first chunk of an atomic line
  // waits until its context can take an entry for every chunk, because the
  // chunks keep their entries until the line's one response beat. Its later
  // chunks then never wait.
  assign s1_ctx = s1_req_q.ctx;
  assign s1_want_entry = build.kind == LREQ_LOAD || build.kind == LREQ_ATOMIC;
  assign s1_want_group = build.kind == LREQ_ATOMIC && build.grp_first && !build.grp_last;
  assign s1_want_line = build.kind == LREQ_STORE;
  assign s1_has_room = !(s1_want_entry && !entry_ok_i[s1_ctx]) &&
                       !(s1_want_group && !entry_group_ok_i[s1_ctx]) &&
                       !(s1_want_line && (!line_ok_i[s1_ctx] || s1_store_wait));
  assign store_line_o = s1_line_q;

  assign remaining_next = s1_remaining_q & ~s1_match_q;
  assign s1_last = s1_single_q || (remaining_next == '0);
  // A group without room hands the rest of its instruction back
  logic s1_short, s1_ran_out;

  assign s2_take = !s2_valid_q || lreq_ready_i;
  assign s1_emit = s1_valid_q && !s1_whole_q && s2_take && s1_has_room;
  assign s1_short = s1_valid_q && !s1_whole_q && !s1_has_room &&
                    !(s1_want_line && s1_store_unknown);
  assign s1_give = s1_valid_q && (s1_whole_q || s1_short);
  assign s1_back = s1_give && s2_take;
  assign s1_ran_out = s1_back && !s1_whole_q;
  assign s1_free = !s1_valid_q || (s1_emit && s1_last) || s1_back;
  assign s1_valid_next = s1_load || (s1_valid_q && !s1_free);

  assign reserve_o = s1_emit && s1_want_entry;
  assign reserve_group_o = s1_emit && s1_want_group;
  assign group_want_o = s1_valid_q && !s1_whole_q && s1_want_group && !entry_group_ok_i[s1_ctx];
  assign promise_o = s1_emit && s1_want_line;
  assign take_ctx_o = s1_ctx;
  // Group after this one. The chunks of an atomic line follow one another,
  // so that its miss entries are adjacent in the context's send list, and
  // they keep the line. Otherwise the lowest lane left leads, and every lane
  // is compared with its line.
  assign s1_chunk_more = build.kind == LREQ_ATOMIC && !build.grp_last;
  assign after_lead = first_lane(remaining_next);
  assign after_line = s1_chunk_more ? s1_line_q : line_of(s1_req_q.lane, after_lead);
  assign after_row = s1_chunk_more ? s1_row_q : lanes_on(s1_req_q.lane, after_line);
  assign group_after = group_of(
      after_row, after_line, remaining_next, s1_mis_q, is_atomic(s1_req_q.op)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (s1_load) begin
      s1_valid_q <= 1'b1;
    end else if (s1_free) begin
      s1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_load) begin
      s1_req_q <= head;
      s1_remaining_q <= load_active;
      s1_active_q <= load_active;
      s1_match_q <= load_first.match;
      s1_row_q <= load_first.row;
      s1_rank_q <= load_first.rank;
      s1_line_q <= load_first.line;
      s1_mis_q <= load_mis;
      s1_single_q <= load_single;
      s1_refused_q <= head_field_err;
      s1_whole_q <= head_whole;
      s1_no_place_q <= head_no_place;
    end else if (s1_emit) begin
      s1_remaining_q <= remaining_next;
      s1_match_q <= group_after.match;
      s1_row_q <= group_after.row;
      s1_rank_q <= group_after.rank;
      s1_line_q <= group_after.line;
    end
  end

  // One error per refused instruction, and one per beat with misaligned lanes
  lane_mask_t emit_err;

  assign emit_err = s1_refused_q ? s1_req_q.lane_mask : (s1_match_q & s1_mis_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_evt_o <= '0;
    end else begin
      err_evt_o.valid <= s1_emit && (s1_refused_q || emit_err != '0);
      err_evt_o.kind  <= s1_refused_q ? ERR_REQ_FIELD : ERR_REQ_ALIGN;
      err_evt_o.ctx   <= s1_req_q.ctx;
      err_evt_o.addr  <= (emit_err == '0) ? '0 : s1_req_q.lane[lowest(emit_err)].addr;
    end
  end

  // Line request: bytes, slots and lane map of the current group
  logic [NumLane-1:0][ WordIdxW-1:0] lane_word;
  logic [NumLane-1:0][AtomSlotW-1:0] lane_rank;

  always_comb begin
    logic is_store;
    logic [AtomSlotBits-1:0] slot_data;
    logic slot_pick;
    slot_data = '0;
    slot_pick = 1'b0;
    is_store  = s1_req_q.op == OP_STORE;

    for (int unsigned lane = 0; lane < NumLane; lane++) begin
      lane_word[lane] = s1_req_q.lane[lane].addr[LineOffW-1:2];
    end
    lane_rank = s1_rank_q;

    build = '0;
    build.op = s1_req_q.op;
    build.amo = s1_req_q.amo;
    build.size = s1_req_q.size;
    build.scope = s1_req_q.scope;
    build.acq = s1_req_q.acq;
    build.rel = s1_req_q.rel;
    build.through = s1_req_q.released && is_store;
    build.ctx = s1_req_q.ctx;
    build.wave = s1_req_q.wave;
    build.tag = s1_req_q.tag;
    build.line = s1_line_q;
    build.last = s1_last;
    build.lane_err = emit_err;
    build.lanes = s1_single_q ? '0 : (s1_match_q & ~s1_mis_q);
    build.grp_first = (s1_row_q & s1_active_q & ~s1_remaining_q) == '0;
    build.grp_last = (s1_row_q & s1_remaining_q & ~s1_match_q) == '0;
    if (build.lanes == '0) begin
      build.kind = LREQ_EMPTY;
    end else if (is_store) begin
      build.kind = LREQ_STORE;
    end else if (is_atomic(s1_req_q.op)) begin
      build.kind = LREQ_ATOMIC;
    end else begin
      build.kind = LREQ_LOAD;
    end

    // Words touched, and the highest lane writing each word
    for (int unsigned word = 0; word < LineWords; word++) begin
      lane_mask_t covers, covers_rev, top_rev, top;
      logic [31:0] word_data;
      for (int unsigned lane = 0; lane < NumLane; lane++) begin
        covers[lane] = build.lanes[lane] && (lane_word[lane] == WordIdxW'(word) ||
            (s1_req_q.size == SIZE_8B && lane_word[lane] + 1'b1 == WordIdxW'(word)));
        covers_rev[NumLane-1-lane] = covers[lane];
      end
      top_rev = covers_rev & (~covers_rev + 1'b1);
      for (int unsigned lane = 0; lane < NumLane; lane++) begin
        top[lane] = top_rev[NumLane-1-lane];
      end
      // One-hot selects as AND-OR, because a chain of 32 multiplexers per
      // bit is what synthesis builds from an if in the loop
      word_data = '0;
      for (int unsigned lane = 0; lane < NumLane; lane++) begin
        word_data |= {32{top[lane]}} & ((lane_word[lane] == WordIdxW'(word)) ?
            s1_req_q.lane[lane].data[31:0] : s1_req_q.lane[lane].data[63:32]);
      end
      build.mask[word*WordBytes+:WordBytes] = {WordBytes{covers != '0}};
      if (is_store) build.data[word*32+:32] = word_data;
    end

    // Atomic slots in lane order
    if (is_atomic(s1_req_q.op)) begin
      for (int unsigned slot = 0; slot < AtomSlots; slot++) begin
        slot_data = '0;
        for (int unsigned lane = 0; lane < NumLane; lane++) begin
          slot_pick = build.lanes[lane] && lane_rank[lane] == AtomSlotW'(slot);
          if (slot_pick) begin
            build.slot_valid[slot] = 1'b1;
            build.slot_word[slot] |= lane_word[lane];
          end
          slot_data |= {$bits(slot_data){slot_pick}} & {s1_req_q.lane[lane].cmp, s1_req_q.lane[lane].data};
        end
        build.data[slot*AtomSlotBits+:AtomSlotBits] = slot_data;
      end
      for (int unsigned lane = 0; lane < NumLane; lane++) begin
        build.word[lane] = {1'b0, lane_rank[lane], 1'b0};
      end
    end else begin
      build.word = lane_word;
    end
  end

  // Output register

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (s2_take) begin
      s2_valid_q <= s1_emit || s1_back;
    end
  end

  // The payload loads whenever the register is free, so that the room checks
  // reach only the valid flag and not the enables of two thousand flops. A
  // retry changes only the few fields that the pipeline and the response
  // former read from an empty request.
  always_ff @(posedge clk_i) begin
    if (s2_take) begin
      s2_q <= build;
      if (s1_give) begin
        s2_q.kind <= LREQ_EMPTY;
        s2_q.lanes <= (s1_req_q.op == OP_FENCE) ? '0 : s1_remaining_q;
        s2_q.lane_err <= '0;
        s2_q.acq <= 1'b0;
        s2_q.rel <= 1'b0;
        s2_q.through <= 1'b0;
        s2_q.last <= 1'b1;
        s2_q.retry <= 1'b1;
      end
    end
  end

  assign lreq_valid_o = s2_valid_q;
  assign lreq_o = s2_q;

  // Hand-back state. A context leaves it once its queued instructions have
  // gone back, the CU has taken every retry beat and the missing resource is
  // there again.
  ctx_mask_t need_met, place_met, s1_cu_ctx;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      need_met[ctx] = need_q[ctx] == NEED_NONE ||
          (need_q[ctx] == NEED_ENTRY && entry_ok_i[ctx] &&
           (!need_group_q[ctx] || entry_group_ok_i[ctx])) ||
          (need_q[ctx] == NEED_LINE && line_ok_i[ctx]) ||
          (need_q[ctx] == NEED_SEND && sent_ok_q[ctx]);
      place_met[ctx] = !need_place_q[ctx] || place_room[ctx];
      s1_cu_ctx[ctx] = s1_valid_q && s1_ctx == ctx_t'(ctx);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q <= '{default: NEED_NONE};
      need_group_q <= '0;
      need_place_q <= '0;
      back_q <= '0;
      owed_q <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        if (need_met[ctx]) begin
          need_q[ctx] <= NEED_NONE;
          need_group_q[ctx] <= 1'b0;
        end
        if (place_met[ctx]) need_place_q[ctx] <= 1'b0;
        owed_q[ctx] <= owed_q[ctx] + 3'(s1_back && s1_ctx == ctx_t'(ctx)) -
            3'(retry_taken_i && retry_ctx_i == ctx_t'(ctx));
      end
      if (s1_ran_out) begin
        need_q[s1_ctx] <= s1_want_entry ? NEED_ENTRY : (line_ok_i[s1_ctx] ? NEED_SEND : NEED_LINE);
        need_group_q[s1_ctx] <= s1_want_group;
      end
      if (s1_back && s1_no_place_q) need_place_q[s1_ctx] <= 1'b1;
      back_q <= back_d;
    end
  end

  always_comb begin
    back_d = back_q;
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      if (need_q[ctx] == NEED_NONE && !need_place_q[ctx] && owed_q[ctx] == '0 &&
          !queued_q[ctx] && !s1_cu_ctx[ctx]) begin
        back_d[ctx] = 1'b0;
      end
    end
    if (s1_back) back_d[s1_ctx] = 1'b1;
  end

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      evict_req_o[ctx] = need_q[ctx] == NEED_LINE;
    end
    if (s1_valid_q && s1_want_line && !line_ok_i[s1_ctx]) evict_req_o[s1_ctx] = 1'b1;
  end

  always_comb begin
    lines_busy_o = '0;
    if (s1_valid_q) lines_busy_o[s1_req_q.ctx] = 1'b1;
    if (s2_valid_q) lines_busy_o[s2_q.ctx] = 1'b1;
  end

  `TG_ASSERT(CoalReadyLowInReset, !rst_done_q |-> cu_req_ready_o == '0)
  `TG_ASSERT(CoalInputAccepted, in_valid |-> in_ready)
  // A context sends a second instruction only while its queued one leaves
  `TG_ASSERT(CoalOneQueuedPerContext,
             in_valid && queued_q[cu_req_i.ctx] |-> head_pop && head.ctx == cu_req_i.ctx)
  `TG_ASSERT(CoalQueuedCount, in_count == 2'($countones(queued_q)))
  `TG_ASSERT_STABLE(CoalLreqStable, lreq_valid_o, lreq_ready_i, lreq_o)
  `TG_ASSERT(CoalSyncStable, $past(sync_req_valid_o && !sync_req_ready_i)
                             |-> sync_req_valid_o && $stable(sync_req_o))
  `TG_ASSERT(CoalGroupNonEmpty, s1_valid_q && !s1_single_q |-> s1_match_q != '0)
  `TG_ASSERT(CoalGroupRemaining,
             s1_valid_q && !s1_single_q |-> (s1_match_q & ~s1_remaining_q) == '0)
  `TG_ASSERT(CoalErrorsInBeat, lreq_valid_o |-> (lreq_o.lanes & lreq_o.lane_err) == '0)
  `TG_ASSERT(CoalAtomicWindow, lreq_valid_o && lreq_o.kind == LREQ_ATOMIC |-> $countones
                               (lreq_o.lanes) <= AtomSlots)
  `TG_ASSERT(CoalChunkNeverWaits,
             s1_valid_q && build.kind == LREQ_ATOMIC && !build.grp_first |-> s1_has_room)
  `TG_ASSERT(CoalChunkFull, s1_emit && build.kind == LREQ_ATOMIC && !build.grp_last |-> $countones
                            (build.lanes) == AtomSlots)
  `TG_ASSERT(CoalSystemPlaceFree,
             system_take |-> !place_busy_q[take_place] && !wave_system_q[cu_req_i.wave])
  `TG_ASSERT_INIT(CoalSystemPlaceId, SysPlaces <= 2 ** $bits(l1_id_t))
  // A release goes without a place only when the context's own and every
  // shared place are taken. Only a wavefront that holds a place gives one
  // back, and a context waits for a place only while it hands back.
  `TG_ASSERT(CoalNoPlaceFull,
             no_place_take |-> place_busy_q[sys_place_t'(cu_req_i.ctx)] &&
                               place_busy_q[SysPlaces-1:NumCtx] == '1)
  `TG_ASSERT(CoalGiveHeldPlace,
             give_place_q |-> wave_system_q[give_wave_q] && place_busy_q[wave_place_q[give_wave_q]])
  `TG_ASSERT(CoalPlaceNeedBack, (need_place_q & ~back_q) == '0)
  // The context-wide summary never clears a store the line check holds
  `TG_ASSERT(CoalStoreQuietAgrees,
             s1_valid_q && s1_want_line && s1_store_quiet && store_checked_q |-> !store_wait_i)
  // Releases back for their reissue: one per wavefront, and the context's
  // count matches its wavefronts' flags
  `TG_ASSERT(CoalReleaseOnePending, release_take |-> !wave_pending_q[head.wave])
  `TG_ASSERT(CoalReissueNotBoth, !(release_take && reissue_take && head.wave == cu_req_i.wave))
  `TG_ASSERT(CoalPendingNoOverflow, release_take |-> pending_q[head.ctx] != PendingW'(NumWave))
  `TG_ASSERT(CoalPendingCounted, reissue_take |-> pending_q[cu_req_i.ctx] != '0)
  // Hand-backs: ready stays low while the context owes retry beats, and a
  // release goes back in a retry beat only before its step
  ctx_mask_t owed_any;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) owed_any[ctx] = owed_q[ctx] != '0;
  end

  `TG_ASSERT(CoalBackNotReady, (cu_req_ready_o & (back_q | owed_any)) == '0)
  `TG_ASSERT(CoalOwedTaken, retry_taken_i |-> owed_q[retry_ctx_i] != '0)
  `TG_ASSERT(CoalOwedNoOverflow, s1_back |-> owed_q[s1_ctx] != '1)
  `TG_ASSERT(CoalBackedOwes, s1_back |=> back_q[$past(s1_ctx)])
  `TG_ASSERT(CoalWholeWhileBack, s1_valid_q && s1_whole_q |-> back_q[s1_ctx] || s1_no_place_q)
  `TG_ASSERT(CoalStepNeverInGroups,
             s1_valid_q && has_release(s1_req_q) && !s1_req_q.released |-> s1_whole_q || s1_refused_q)
  `TG_ASSERT_KNOWN(CoalLreqValidKnown, lreq_valid_o)

`ifndef SYNTHESIS
  // Full queue with a load, store or atomic at its head: the head leaves
  // within two cycles per line group of the grouping stage, not counting the
  // cycles in which the pipeline holds the output register
  localparam int unsigned FullWaitMax = 2 * NumLane;
  localparam int unsigned FullWaitW = $clog2(FullWaitMax + 1);
  logic [FullWaitW-1:0] full_wait_q;
  logic full_wait;

  assign full_wait = in_count == 2'd2 && is_plain(head) && !head_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_wait_q <= '0;
    end else if (!full_wait) begin
      full_wait_q <= '0;
    end else if (s2_take && full_wait_q != '1) begin
      full_wait_q <= full_wait_q + 1'b1;
    end
  end

  `TG_ASSERT(CoalFullQueueBound, full_wait_q < FullWaitW'(FullWaitMax))
`endif

endmodule
