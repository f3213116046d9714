// Output queue of one L1 towards the crossbar: per-context flit lists in one
// shared buffer, with two places reserved per context and a shared pool. A
// write-through claims its two places when the write cache reads the line out,
// so a line in the write cache's buffer always finds its places and never
// holds another context's line behind it. A message starts only once all its
// beats are queued. The output register offers a copy of a context's head and
// pops it on transfer, so an unstarted message can give way to another context.
module tg_l1_oq
  import tg_pkg::*;
  import tg_l1_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Messages from the miss entries, one or two beats of one context
    input  logic                         send_valid_i,
    input  ctx_t                         send_ctx_i,
    input  logic                         send_two_i,
    input  req_flit_t [BeatsPerLine-1:0] send_flit_i,
    output logic                         send_ready_o,

    // Write-through flits, two per line, whose places were claimed earlier
    input  logic      wt_valid_i,
    input  req_flit_t wt_flit_i,
    output logic      wt_ready_o,
    input  logic      wt_claim_i,
    input  ctx_t      wt_claim_ctx_i,
    output ctx_mask_t wt_room_o,

    // Context has three places free
    output ctx_mask_t room_o,
    // A write-through message of the context is half queued
    output ctx_mask_t wt_mid_o,

    output logic      req_valid_o,
    output req_flit_t req_flit_o,
    input  ctx_mask_t req_ctx_ready_i
);
  `include "tg_assert.svh"

  localparam int unsigned CtxIdxW = $clog2(NumCtx);
  localparam int unsigned SharedW = $clog2(OqShared + 1);
  localparam int unsigned ClaimW = 3;

  req_flit_t [OqSlots-1:0] slot_q;
  logic [OqSlots-1:0][OqSlotW-1:0] next_q;
  logic [OqSlots-1:0] used_q;
  logic [NumCtx-1:0][OqSlotW-1:0] head_q, tail_q;
  logic [NumCtx-1:0][OqCountW-1:0] count_q, msgs_q;
  // Places taken per context: queued flits plus claimed write-through beats
  logic [NumCtx-1:0][OqCountW-1:0] taken_q;
  logic [NumCtx-1:0][ClaimW-1:0] claim_q;
  logic [SharedW-1:0] shared_q;
  logic rst_done_q;

  // Places a context can still take
  function automatic logic [OqCountW:0] places(logic [OqCountW-1:0] taken,
                                               logic [SharedW-1:0] shared);
    logic [OqCountW:0] own;
    own = (taken < OqCountW'(OqReserved)) ? (OqCountW + 1)'(OqReserved) - taken : '0;
    return own + (OqCountW + 1)'(OqShared) - (OqCountW + 1)'(shared);
  endfunction

  // Shared places that n more beats of a context take
  function automatic logic [SharedW-1:0] beyond(logic [OqCountW-1:0] taken, logic [1:0] beats);
    logic [OqCountW:0] total, reserved, excess_before, excess_after;
    total = (OqCountW + 1)'(taken) + (OqCountW + 1)'(beats);
    reserved = (OqCountW + 1)'(OqReserved);
    excess_before = ((OqCountW + 1)'(taken) > reserved) ? (OqCountW + 1)'(taken) - reserved : '0;
    excess_after = (total > reserved) ? total - reserved : '0;
    return SharedW'(excess_after - excess_before);
  endfunction

  // Admission
  //
  // A write-through claims its places from the counts at the start of the
  // cycle, and a message of the same cycle gets the places left after the
  // claim. The claim therefore never waits for this cycle's message, which
  // keeps the queue's admission off the write cache's pick. A write-through
  // flit, whose places are already claimed, takes the second push port when
  // the message leaves it free.
  //
  // The places each context can still take are kept in places_q beside the
  // counts, so the admission and the room for the next pick start at flops.
  localparam int unsigned PlaceW = $clog2(OqReserved + OqShared + 1);
  typedef logic [PlaceW-1:0] place_t;

  logic send_take, wt_take;
  logic [1:0] send_need;
  place_t [NumCtx-1:0] places_q;

  assign send_need = send_two_i ? 2'd2 : 2'd1;

  // No write-through claims places while an atomic message is half queued,
  // so the places its later chunks found at its start stay free for them
  ctx_mask_t wt_mid_q, send_mid_q;
  assign wt_mid_o = wt_mid_q;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      wt_room_o[ctx] = rst_done_q && places_q[ctx] >= place_t'(2) && send_mid_q == '0;
    end
  end

  // Own places per context, and the shared places that a claim takes
  logic [NumCtx-1:0][1:0] own;
  logic [NumCtx-1:0][1:0] claim_beyond;
  ctx_mask_t empty;
  logic [NumCtx-1:0][7:0] at_least;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      own[ctx] = (taken_q[ctx] < OqCountW'(OqReserved)) ? 2'(OqReserved - 32'(taken_q[ctx])) : 2'd0;
      claim_beyond[ctx] = 2'd2 - own[ctx];
      empty[ctx] = taken_q[ctx] == '0;
      for (int unsigned level = 0; level < 8; level++) begin
        at_least[ctx][level] = places_q[ctx] >= place_t'(level);
      end
    end
  end

  // Late selects
  //
  // The claim and the message only move the threshold that a context's places
  // are compared with, so every compare is made on places_q and the inputs
  // pick among the results. A claim takes its shared places out of every
  // other context's count and never more than are free, because it needs two
  // places of its own context, so the thresholds stay exact.
  ctx_mask_t claim_hit, send_hit, room_held, room_sent;
  logic [1:0] claim_shared, send_own, send_beyond;
  logic claim_on_send, send_fits;
  logic [4:1] send_at_least;
  // Three places or more after the claim, plus none, one or two
  logic [NumCtx-1:0][2:0] claimed_at_least;

  always_comb begin
    claim_shared = '0;
    send_own = '0;
    send_at_least = '0;
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      claim_hit[ctx] = wt_claim_i && wt_claim_ctx_i == ctx_t'(ctx);
      send_hit[ctx] = send_ctx_i == ctx_t'(ctx);
      claim_shared |= (wt_claim_ctx_i == ctx_t'(ctx)) ? claim_beyond[ctx] : '0;
      send_own |= send_hit[ctx] ? own[ctx] : '0;
      send_at_least |= send_hit[ctx] ? at_least[ctx][4:1] : '0;
    end
    claim_on_send = wt_claim_i && wt_claim_ctx_i == send_ctx_i;

    if (!wt_claim_i) send_fits = send_at_least[3'(send_need)];
    else if (claim_on_send) send_fits = send_at_least[3'(send_need)+3'd2];
    else send_fits = send_at_least[3'(send_need)+3'(claim_shared)];

    if (claim_on_send) send_beyond = send_need;
    else send_beyond = (send_need > send_own) ? send_need - send_own : 2'd0;

    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      logic [1:0] claim_step;
      logic held_empty;
      claim_step = claim_hit[ctx] ? 2'd2 : (wt_claim_i ? claim_shared : 2'd0);
      case (claim_step)
        2'd0: claimed_at_least[ctx] = at_least[ctx][5:3];
        2'd1: claimed_at_least[ctx] = at_least[ctx][6:4];
        default: claimed_at_least[ctx] = at_least[ctx][7:5];
      endcase
      held_empty = empty[ctx] && !claim_hit[ctx];
      room_held[ctx] = rst_done_q && (held_empty || claimed_at_least[ctx][0]);
      if (send_hit[ctx]) begin
        room_sent[ctx] = rst_done_q && claimed_at_least[ctx][send_need];
      end else begin
        room_sent[ctx] = rst_done_q && (held_empty || claimed_at_least[ctx][send_beyond]);
      end
    end
  end

  // A message never lands between the two beats of a write-through, and a
  // write-through never lands inside an atomic message whose later chunks are
  // still to come
  assign send_ready_o = rst_done_q && send_fits && !wt_mid_q[send_ctx_i];
  assign send_take = send_valid_i && send_ready_o;
  assign wt_ready_o = rst_done_q && !(send_take && send_two_i) && !send_mid_q[wt_flit_i.hdr.ctx];
  assign wt_take = wt_valid_i && wt_ready_o;

  // Room for the next pick, after this cycle's claim and message
  assign room_o = send_take ? room_sent : room_held;

  // Counts after the claim and the message
  logic [SharedW:0] shared_next;
  logic [NumCtx-1:0][OqCountW-1:0] taken_next;

  always_comb begin
    taken_next  = taken_q;
    shared_next = (SharedW + 1)'(shared_q);
    if (wt_claim_i) begin
      shared_next += (SharedW + 1)'(beyond(taken_next[wt_claim_ctx_i], 2'd2));
      taken_next[wt_claim_ctx_i] += OqCountW'(2);
    end
    if (send_take) begin
      shared_next += (SharedW + 1)'(beyond(taken_next[send_ctx_i], send_need));
      taken_next[send_ctx_i] += OqCountW'(send_need);
    end
  end

  // Up to two pushes per cycle
  logic [1:0] push_valid;
  ctx_t [1:0] push_ctx;
  req_flit_t [1:0] push_flit;
  logic [1:0][OqSlotW-1:0] push_slot;

  // Only the valid bits follow the takes. The flits and contexts are left
  // ungated, because a take that gates some 600 flit bits is buffered into a
  // long chain ahead of the room output.
  always_comb begin
    push_valid[0] = send_take;
    push_valid[1] = (send_take && send_two_i) || wt_take;
    push_ctx[0]   = send_ctx_i;
    push_flit[0]  = send_flit_i[0];
    if (wt_take) begin
      push_ctx[1]  = wt_flit_i.hdr.ctx;
      push_flit[1] = wt_flit_i;
    end else begin
      push_ctx[1]  = send_ctx_i;
      push_flit[1] = send_flit_i[1];
    end
    push_slot = '0;
    for (int slot = OqSlots - 1; slot >= 0; slot--) begin
      if (!used_q[slot]) push_slot[0] = OqSlotW'(slot);
    end
    for (int slot = 0; slot < OqSlots; slot++) begin
      if (!used_q[slot] && OqSlotW'(slot) != push_slot[0]) push_slot[1] = OqSlotW'(slot);
    end
  end

  // Output register
  //
  // The register holds a copy of its context's head, which is popped only
  // when the flit transfers. A first beat whose ready bit has dropped gives way
  // to another context's message, because the crossbar can hold one context
  // for a long time, while a started message keeps the register to its end.
  logic out_valid_q;
  ctx_t out_ctx_q;
  req_flit_t out_flit_q;
  logic transfer, pop_last, give_way, load, load_next, pick_any, pick_load;
  logic [NumCtx-1:0] pick_req;
  // verilator lint_off UNUSEDSIGNAL
  // The index of the grant is enough.
  logic [NumCtx-1:0] pick_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [CtxIdxW-1:0] pick_idx;
  ctx_t load_ctx;
  logic [OqSlotW-1:0] out_second, load_slot;

  assign transfer = out_valid_q && req_ctx_ready_i[out_ctx_q];
  assign pop_last = transfer && out_flit_q.hdr.last;
  assign out_second = next_q[head_q[out_ctx_q]];

  // Whole messages behind the one leaving now
  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      pick_req[ctx] = req_ctx_ready_i[ctx] &&
          (msgs_q[ctx] > OqCountW'(pop_last && out_ctx_q == ctx_t'(ctx)));
    end
  end

  tg_rr_arb #(
      .N(NumCtx)
  ) u_out_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (pick_req),
      .take_i     (pick_load),
      .grant_o    (pick_grant),
      .grant_idx_o(pick_idx),
      .valid_o    (pick_any)
  );

  assign give_way = out_valid_q && !req_ctx_ready_i[out_ctx_q] && out_flit_q.hdr.beat == '0;
  assign load_next = transfer && !out_flit_q.hdr.last;
  assign pick_load = !load_next && (!out_valid_q || transfer || give_way) && pick_any;
  assign load = load_next || pick_load;
  assign load_ctx = load_next ? out_ctx_q : ctx_t'(pick_idx);
  assign load_slot = (transfer && load_ctx == out_ctx_q) ? out_second : head_q[load_ctx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_ctx_q <= '0;
    end else begin
      if (load) begin
        out_valid_q <= 1'b1;
        out_ctx_q <= load_ctx;
      end else if (transfer) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) out_flit_q <= slot_q[load_slot];
  end

  assign req_valid_o = out_valid_q;
  assign req_flit_o  = out_flit_q;

  // Lists
  logic [OqSlots-1:0] used_d;
  logic [OqSlots-1:0][OqSlotW-1:0] next_d;
  logic [NumCtx-1:0][OqSlotW-1:0] head_d, tail_d;
  logic [NumCtx-1:0][OqCountW-1:0] count_d, msgs_d, taken_d;
  logic [NumCtx-1:0][ClaimW-1:0] claim_d;
  logic [SharedW-1:0] shared_d;
  ctx_mask_t wt_mid_d, send_mid_d;

  // Places are counted as taken from the message or the claim on, and given
  // back as flits transfer
  always_comb begin
    used_d   = used_q;
    next_d   = next_q;
    head_d   = head_q;
    tail_d   = tail_q;
    count_d  = count_q;
    msgs_d   = msgs_q;
    claim_d  = claim_q;
    taken_d  = taken_next;
    shared_d = SharedW'(shared_next);
    wt_mid_d = wt_mid_q;
    send_mid_d = send_mid_q;
    if (send_take) begin
      send_mid_d[send_ctx_i] = send_two_i ? !send_flit_i[1].hdr.last : !send_flit_i[0].hdr.last;
    end
    if (wt_take) begin
      wt_mid_d[wt_flit_i.hdr.ctx] = !wt_flit_i.hdr.last;
      claim_d[wt_flit_i.hdr.ctx] -= 1'b1;
    end
    if (wt_claim_i) claim_d[wt_claim_ctx_i] += ClaimW'(2);
    if (transfer) begin
      used_d[head_q[out_ctx_q]] = 1'b0;
      head_d[out_ctx_q] = out_second;
      if (taken_d[out_ctx_q] > OqCountW'(OqReserved)) shared_d -= 1'b1;
      taken_d[out_ctx_q] -= 1'b1;
      count_d[out_ctx_q] -= 1'b1;
      if (out_flit_q.hdr.last) msgs_d[out_ctx_q] -= 1'b1;
    end
    for (int unsigned port = 0; port < 2; port++) begin
      if (push_valid[port]) begin
        used_d[push_slot[port]] = 1'b1;
        if (count_d[push_ctx[port]] == '0) head_d[push_ctx[port]] = push_slot[port];
        else next_d[tail_d[push_ctx[port]]] = push_slot[port];
        tail_d[push_ctx[port]] = push_slot[port];
        count_d[push_ctx[port]] += 1'b1;
        if (push_flit[port].hdr.last) msgs_d[push_ctx[port]] += 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_done_q <= 1'b0;
      wt_mid_q <= '0;
      send_mid_q <= '0;
      used_q <= '0;
      next_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      msgs_q <= '0;
      taken_q <= '0;
      claim_q <= '0;
      shared_q <= '0;
      places_q <= '{default: place_t'(OqReserved + OqShared)};
    end else begin
      rst_done_q <= 1'b1;
      wt_mid_q <= wt_mid_d;
      send_mid_q <= send_mid_d;
      used_q <= used_d;
      next_q <= next_d;
      head_q <= head_d;
      tail_q <= tail_d;
      count_q <= count_d;
      msgs_q <= msgs_d;
      taken_q <= taken_d;
      claim_q <= claim_d;
      shared_q <= shared_d;
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        places_q[ctx] <= place_t'(places(taken_d[ctx], shared_d));
      end
    end
  end

  // Flit storage needs no reset
  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < 2; port++) begin
      if (push_valid[port]) slot_q[push_slot[port]] <= push_flit[port];
    end
  end

  `TG_ASSERT(OqReadyLowInReset,
             !rst_done_q |-> !send_ready_o && !wt_ready_o && room_o == '0 && wt_room_o == '0)
  `TG_ASSERT(OqSharedBounded, shared_q <= SharedW'(OqShared))
  `TG_ASSERT(OqNextBounded, shared_next <= (SharedW + 1)'(OqShared))
  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_places_assert
    `TG_ASSERT(OqPlacesKept, rst_done_q |-> 32'(places_q[ctx]) == 32'(places(taken_q[ctx], shared_q)))
  end
`ifndef SYNTHESIS
  // The room selected late matches the count after the claim and the message
  ctx_mask_t room_check;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      room_check[ctx] = rst_done_q && (taken_next[ctx] == '0 ||
          (shared_next <= (SharedW + 1)'(OqShared) &&
           places(taken_next[ctx], SharedW'(shared_next)) >= (OqCountW + 1)'(3)));
    end
  end

  `TG_ASSERT(OqRoomCounted, room_o == room_check)

  // The admission selected late matches the count after the claim
  logic [SharedW:0] shared_claimed;
  logic [OqCountW-1:0] send_taken;
  logic admit_check;

  always_comb begin
    shared_claimed = (SharedW + 1)'(shared_q);
    send_taken = taken_q[send_ctx_i];
    if (wt_claim_i) begin
      shared_claimed += (SharedW + 1)'(beyond(taken_q[wt_claim_ctx_i], 2'd2));
      if (wt_claim_ctx_i == send_ctx_i) send_taken += OqCountW'(2);
    end
    admit_check = rst_done_q && !wt_mid_q[send_ctx_i] &&
        shared_claimed <= (SharedW + 1)'(OqShared) &&
        places(send_taken, SharedW'(shared_claimed)) >= (OqCountW + 1)'(send_need);
  end

  `TG_ASSERT(OqAdmitCounted, send_ready_o == admit_check)
`endif
  `TG_ASSERT(OqClaimRoom, wt_claim_i |-> wt_room_o[wt_claim_ctx_i])
  `TG_ASSERT(OqOneHalfMessage, $onehot0(send_mid_q))
  `TG_ASSERT(OqFlitClaimed, wt_valid_i |-> claim_q[wt_flit_i.hdr.ctx] != '0)
  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx_assert
    `TG_ASSERT(OqTakenCounts, taken_q[ctx] == count_q[ctx] + OqCountW'(claim_q[ctx]))
  end
  `TG_ASSERT(OqSlotsFree,
             push_valid[1] |-> used_q[push_slot[1]] == 1'b0 && push_slot[0] != push_slot[1])
  `TG_ASSERT(OqLoadHasFlit,
             load |-> count_q[load_ctx] > OqCountW'(transfer && load_ctx == out_ctx_q))
  `TG_ASSERT(OqOutIsHead,
             out_valid_q |-> count_q[out_ctx_q] != '0 && used_q[head_q[out_ctx_q]] &&
             slot_q[head_q[out_ctx_q]] == out_flit_q)
  `TG_ASSERT(OqGiveWayElsewhere, give_way && load |-> load_ctx != out_ctx_q)
  // Only a first beat may be withdrawn
  `TG_ASSERT_STABLE(OqOutStable, req_valid_o && req_flit_o.hdr.beat != '0,
                    req_ctx_ready_i[out_ctx_q], req_flit_o)
  `TG_ASSERT(OqOutCtx, req_valid_o |-> req_flit_o.hdr.ctx == out_ctx_q)
  // Beats of one message leave back to back
  `TG_ASSERT(OqBackToBack,
             transfer && !req_flit_o.hdr.last |=> req_valid_o && req_flit_o.hdr.ctx == $past
             (req_flit_o.hdr.ctx) && req_flit_o.hdr.beat == $past(req_flit_o.hdr.beat) + 1'b1)
  `TG_ASSERT_KNOWN(OqValidKnown, req_valid_o)

endmodule
