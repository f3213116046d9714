// Output queue of one L1 towards the crossbar: per-context flit lists in one
// shared buffer, with two places reserved per context and a shared pool. A
// message starts only once all its beats are queued, so its beats leave back
// to back. The output register takes a context whose ready bit is high and
// holds its flit until it transfers.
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

    // Write-through flits
    input  logic      wt_valid_i,
    input  req_flit_t wt_flit_i,
    output logic      wt_ready_o,

    // Context has two places free, even after one write-through flit of
    // another context takes a shared place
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

  req_flit_t [OqSlots-1:0] slot_q;
  logic [OqSlots-1:0][OqSlotW-1:0] next_q;
  logic [OqSlots-1:0] used_q;
  logic [NumCtx-1:0][OqSlotW-1:0] head_q, tail_q;
  logic [NumCtx-1:0][OqCountW-1:0] count_q, msgs_q;
  logic [SharedW-1:0] shared_q;
  logic rst_done_q;

  // Places a context can still take
  function automatic logic [OqCountW:0] places(logic [OqCountW-1:0] count,
                                               logic [SharedW-1:0] shared);
    logic [OqCountW:0] own;
    own = (count < OqCountW'(OqReserved)) ? (OqCountW + 1)'(OqReserved) - count : '0;
    return own + (OqCountW + 1)'(OqShared) - (OqCountW + 1)'(shared);
  endfunction

  // Room counts this cycle's pushes as taken, shared ones included, so a
  // message picked now still finds its places when it arrives next cycle.
  logic [1:0] push_valid;
  ctx_t [1:0] push_ctx;

  always_comb begin
    logic [SharedW:0] shared_next;
    shared_next = (SharedW + 1)'(shared_q) + (SharedW + 1)'(push_valid[0]) +
                  (SharedW + 1)'(push_valid[1]);
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      logic [OqCountW-1:0] count_next;
      count_next = count_q[ctx];
      for (int unsigned port = 0; port < 2; port++) begin
        if (push_valid[port] && push_ctx[port] == ctx_t'(ctx)) count_next += 1'b1;
      end
      room_o[ctx] = rst_done_q && (count_next == '0 ||
          (shared_next <= (SharedW + 1)'(OqShared) &&
           places(count_next, SharedW'(shared_next)) >= (OqCountW + 1)'(3)));
    end
  end

  // Admission: the miss entries go first, a write-through flit takes what is left
  logic send_take, wt_take;
  logic [OqCountW:0] send_need, wt_need;

  assign send_need = send_two_i ? (OqCountW + 1)'(2) : (OqCountW + 1)'(1);
  // A message never lands between the two beats of a write-through
  ctx_mask_t wt_mid_q;
  assign wt_mid_o = wt_mid_q;
  assign send_ready_o = rst_done_q && places(
      count_q[send_ctx_i], shared_q
  ) >= send_need && !wt_mid_q[send_ctx_i];
  assign send_take = send_valid_i && send_ready_o;

  always_comb begin
    logic [SharedW-1:0] used_shared;
    used_shared = '0;
    wt_need = (OqCountW + 1)'(1);
    if (send_take && send_ctx_i == wt_flit_i.hdr.ctx) wt_need += send_need;
    if (send_take && send_ctx_i != wt_flit_i.hdr.ctx) begin
      if (count_q[send_ctx_i] >= OqCountW'(OqReserved)) begin
        used_shared = SharedW'(send_need);
      end else if ((OqCountW + 1)'(count_q[send_ctx_i]) + send_need > (OqCountW + 1)'(OqReserved)) begin
        used_shared = SharedW'(1);
      end
    end
    wt_ready_o = rst_done_q && !(send_take && send_two_i) &&
        places(count_q[wt_flit_i.hdr.ctx], shared_q + used_shared) >= wt_need;
  end
  assign wt_take = wt_valid_i && wt_ready_o;

  // Up to two pushes per cycle
  req_flit_t [1:0] push_flit;
  logic [1:0][OqSlotW-1:0] push_slot;

  always_comb begin
    push_valid = '0;
    push_ctx   = '0;
    push_flit  = '0;
    if (send_take) begin
      push_valid[0] = 1'b1;
      push_ctx[0]   = send_ctx_i;
      push_flit[0]  = send_flit_i[0];
      if (send_two_i) begin
        push_valid[1] = 1'b1;
        push_ctx[1]   = send_ctx_i;
        push_flit[1]  = send_flit_i[1];
      end
    end
    if (wt_take) begin
      push_valid[1] = 1'b1;
      push_ctx[1]   = wt_flit_i.hdr.ctx;
      push_flit[1]  = wt_flit_i;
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
  logic out_valid_q, lock_q;
  ctx_t out_ctx_q, lock_ctx_q;
  req_flit_t out_flit_q;
  logic transfer, load, pick_any;
  logic [NumCtx-1:0] pick_req;
  // verilator lint_off UNUSEDSIGNAL
  // The index of the grant is enough.
  logic [NumCtx-1:0] pick_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [CtxIdxW-1:0] pick_idx;
  ctx_t load_ctx;

  assign transfer = out_valid_q && req_ctx_ready_i[out_ctx_q];

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      pick_req[ctx] = msgs_q[ctx] != '0 && req_ctx_ready_i[ctx];
    end
  end

  tg_rr_arb #(
      .N(NumCtx)
  ) u_out_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (pick_req),
      .take_i     (load && !lock_q),
      .grant_o    (pick_grant),
      .grant_idx_o(pick_idx),
      .valid_o    (pick_any)
  );

  assign load_ctx = lock_q ? lock_ctx_q : ctx_t'(pick_idx);
  assign load = (!out_valid_q || transfer) && (lock_q || pick_any);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_ctx_q <= '0;
      lock_q <= 1'b0;
      lock_ctx_q <= '0;
    end else begin
      if (load) begin
        out_valid_q <= 1'b1;
        out_ctx_q <= load_ctx;
        lock_q <= !slot_q[head_q[load_ctx]].hdr.last;
        lock_ctx_q <= load_ctx;
      end else if (transfer) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) out_flit_q <= slot_q[head_q[load_ctx]];
  end

  assign req_valid_o = out_valid_q;
  assign req_flit_o  = out_flit_q;

  // Lists
  logic [OqSlots-1:0] used_d;
  logic [OqSlots-1:0][OqSlotW-1:0] next_d;
  logic [NumCtx-1:0][OqSlotW-1:0] head_d, tail_d;
  logic [NumCtx-1:0][OqCountW-1:0] count_d, msgs_d;
  logic [SharedW-1:0] shared_d;
  ctx_mask_t wt_mid_d;

  always_comb begin
    used_d   = used_q;
    next_d   = next_q;
    head_d   = head_q;
    tail_d   = tail_q;
    count_d  = count_q;
    msgs_d   = msgs_q;
    shared_d = shared_q;
    wt_mid_d = wt_mid_q;
    if (wt_take) wt_mid_d[wt_flit_i.hdr.ctx] = !wt_flit_i.hdr.last;
    if (load) begin
      used_d[head_q[load_ctx]] = 1'b0;
      head_d[load_ctx] = next_q[head_q[load_ctx]];
      if (count_q[load_ctx] > OqCountW'(OqReserved)) shared_d -= 1'b1;
      count_d[load_ctx] -= 1'b1;
      if (slot_q[head_q[load_ctx]].hdr.last) msgs_d[load_ctx] -= 1'b1;
    end
    for (int unsigned port = 0; port < 2; port++) begin
      if (push_valid[port]) begin
        used_d[push_slot[port]] = 1'b1;
        if (count_d[push_ctx[port]] == '0) head_d[push_ctx[port]] = push_slot[port];
        else next_d[tail_d[push_ctx[port]]] = push_slot[port];
        tail_d[push_ctx[port]] = push_slot[port];
        if (count_d[push_ctx[port]] >= OqCountW'(OqReserved)) shared_d += 1'b1;
        count_d[push_ctx[port]] += 1'b1;
        if (push_flit[port].hdr.last) msgs_d[push_ctx[port]] += 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_done_q <= 1'b0;
      wt_mid_q <= '0;
      used_q <= '0;
      next_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      msgs_q <= '0;
      shared_q <= '0;
    end else begin
      rst_done_q <= 1'b1;
      wt_mid_q <= wt_mid_d;
      used_q <= used_d;
      next_q <= next_d;
      head_q <= head_d;
      tail_q <= tail_d;
      count_q <= count_d;
      msgs_q <= msgs_d;
      shared_q <= shared_d;
    end
  end

  // Flit storage needs no reset
  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < 2; port++) begin
      if (push_valid[port]) slot_q[push_slot[port]] <= push_flit[port];
    end
  end

  `TG_ASSERT(OqReadyLowInReset, !rst_done_q |-> !send_ready_o && !wt_ready_o && room_o == '0)
  `TG_ASSERT(OqSharedBounded, shared_q <= SharedW'(OqShared))
  `TG_ASSERT(OqSlotsFree,
             push_valid[1] |-> used_q[push_slot[1]] == 1'b0 && push_slot[0] != push_slot[1])
  `TG_ASSERT(OqLoadHasFlit, load |-> count_q[load_ctx] != '0)
  `TG_ASSERT_STABLE(OqOutStable, req_valid_o, req_ctx_ready_i[out_ctx_q], req_flit_o)
  `TG_ASSERT(OqOutCtx, req_valid_o |-> req_flit_o.hdr.ctx == out_ctx_q)
  // Beats of one message leave back to back
  `TG_ASSERT(OqBackToBack,
             transfer && !req_flit_o.hdr.last |=> req_valid_o && req_flit_o.hdr.ctx == $past
             (req_flit_o.hdr.ctx) && req_flit_o.hdr.beat == $past(req_flit_o.hdr.beat) + 1'b1)
  `TG_ASSERT_KNOWN(OqValidKnown, req_valid_o)

endmodule
