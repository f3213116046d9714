// Message sending of the miss entries. Entries wait in per-context lists in
// allocation order, a round-robin pick takes the head of a context that has
// output-queue room and no write-through under way, and the picked entry is
// registered and sent as one READ flit or one or two ATOMIC flits. Each chunk
// of an atomic group is a message of its own under its own id, and the chunks
// leave in lane order once the group's last chunk has its entry.
module tg_l1mshr_send
  import tg_pkg::*;
  import tg_l1_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input cu_id_t cu_id_i,

    // Allocation
    input logic          alloc_i,
    input ctx_t          alloc_ctx_i,
    input l1_id_t        alloc_id_i,
    input logic          payload_write_i,
    input atom_payload_t alloc_payload_i,

    // Entry state
    input miss_vec_t                                       atomic_i,
    input line_addr_t [L1MissEntries-1:0]                  line_i,
    input miss_vec_t                                       grp_open_i,
    input l1_id_t     [L1MissEntries-1:0]                  grp_head_i,

    // Entry leaving its list
    output logic   take_o,
    output l1_id_t take_id_o,

    // Messages, held while the context writes a line through
    input  ctx_mask_t                    wt_busy_i,
    input  ctx_mask_t                    room_i,
    input  ctx_mask_t                    wt_mid_i,
    input  epoch_t    [      NumCtx-1:0] open_epoch_i,
    output logic                         send_valid_o,
    output ctx_t                         send_ctx_o,
    output logic                         send_two_o,
    output req_flit_t [BeatsPerLine-1:0] send_flit_o,
    input  logic                         send_ready_i,
    output logic                         wr_issue_valid_o,
    output wr_issue_t                    wr_issue_o,
    output l1_id_t                       wr_issue_id_o
);
  `include "tg_assert.svh"

  localparam int unsigned CtxIdxW = $clog2(NumCtx);

  // Per-context send lists
  logic [NumCtx-1:0] list_nonempty_q;
  l1_id_t [NumCtx-1:0] list_head_q, list_tail_q;
  l1_id_t [L1MissEntries-1:0] next_q;
  logic [NumCtx-1:0] send_eligible;
  logic [NumCtx-1:0] send_grant;
  // verilator lint_off UNUSEDSIGNAL
  // The one-hot grant selects; the index is kept for the checks.
  logic [CtxIdxW-1:0] send_pick;
  // verilator lint_on UNUSEDSIGNAL
  logic send_any, a_take, b_valid_q, b_new_q, b_atomic_q;
  epoch_t b_epoch_q, b_epoch;
  l1_id_t b_id_q, a_id;
  ctx_t b_ctx_q;
  atom_payload_t payload;
  ctx_t a_ctx;

  // A chunk waits until its group's last chunk has its entry
  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      l1_id_t head;
      logic group_wait;
      head = list_head_q[ctx];
      group_wait = atomic_i[head] && grp_open_i[grp_head_i[head]];
      send_eligible[ctx] = list_nonempty_q[ctx] && room_i[ctx] && !wt_mid_i[ctx] && !wt_busy_i[ctx] &&
                           !group_wait;
    end
  end

  // Head state per context, ready before the pick. The late grant then
  // selects through a one-hot AND-OR rather than through its index, which
  // keeps the output-queue room off a chain of wide muxes.
  logic [NumCtx-1:0] head_atomic;
  l1_id_t [NumCtx-1:0] head_next;
  logic a_atomic;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      head_atomic[ctx] = atomic_i[list_head_q[ctx]];
      head_next[ctx]   = next_q[list_head_q[ctx]];
    end
  end

  always_comb begin
    a_ctx = '0;
    a_id  = '0;
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      a_ctx |= send_grant[ctx] ? ctx_t'(ctx) : '0;
      a_id  |= send_grant[ctx] ? list_head_q[ctx] : '0;
    end
  end

  assign a_atomic = |(send_grant & head_atomic);
  assign a_take   = send_any && (!b_valid_q || send_ready_i);

  tg_rr_arb #(
      .N(NumCtx)
  ) u_send_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (send_eligible),
      .take_i     (a_take),
      .grant_o    (send_grant),
      .grant_idx_o(send_pick),
      .valid_o    (send_any)
  );
  // Read on every take, keeping the grant off the read enable
  tg_ram_1r1w #(
      .Depth(L1MissEntries),
      .Width($bits(atom_payload_t))
  ) u_payload (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (a_take),
      .raddr_i(a_id),
      .rdata_o(payload),
      .we_i   (payload_write_i),
      .waddr_i(alloc_id_i),
      .wdata_i(alloc_payload_i),
      .wmask_i('1)
  );

  logic [NumCtx-1:0] list_nonempty_d;
  l1_id_t [NumCtx-1:0] list_head_d, list_tail_d;
  l1_id_t [L1MissEntries-1:0] next_d;

  always_comb begin
    list_nonempty_d = list_nonempty_q;
    list_head_d = list_head_q;
    list_tail_d = list_tail_q;
    next_d = next_q;
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      if (a_take && send_grant[ctx]) begin
        if (list_head_q[ctx] == list_tail_q[ctx]) list_nonempty_d[ctx] = 1'b0;
        else list_head_d[ctx] = head_next[ctx];
      end
    end
    if (alloc_i) begin
      if (!list_nonempty_d[alloc_ctx_i]) list_head_d[alloc_ctx_i] = alloc_id_i;
      else next_d[list_tail_q[alloc_ctx_i]] = alloc_id_i;
      list_tail_d[alloc_ctx_i] = alloc_id_i;
      list_nonempty_d[alloc_ctx_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_nonempty_q <= '0;
      list_head_q <= '0;
      list_tail_q <= '0;
      next_q <= '0;
      b_valid_q <= 1'b0;
      b_new_q <= 1'b0;
    end else begin
      list_nonempty_q <= list_nonempty_d;
      list_head_q <= list_head_d;
      list_tail_q <= list_tail_d;
      next_q <= next_d;
      if (a_take) b_valid_q <= 1'b1;
      else if (send_ready_i) b_valid_q <= 1'b0;
      b_new_q <= a_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_take) begin
      b_id_q <= a_id;
      b_ctx_q <= a_ctx;
      b_atomic_q <= a_atomic;
    end
    if (b_new_q) b_epoch_q <= open_epoch_i[b_ctx_q];
  end

  // The flits carry the epoch open in the first cycle of the send register,
  // the one the atomic is counted in, and hold it while they wait
  assign b_epoch = b_new_q ? open_epoch_i[b_ctx_q] : b_epoch_q;

  // Message flits
  always_comb begin
    send_flit_o = '0;
    for (int unsigned beat = 0; beat < BeatsPerLine; beat++) begin
      send_flit_o[beat].hdr.src  = cu_id_i;
      send_flit_o[beat].hdr.ctx  = b_ctx_q;
      send_flit_o[beat].hdr.line = line_i[b_id_q];
      send_flit_o[beat].hdr.id   = b_id_q;
      send_flit_o[beat].hdr.beat = ReqBeatW'(beat);
      if (b_atomic_q) begin
        send_flit_o[beat].hdr.kind = REQ_ATOMIC;
        send_flit_o[beat].hdr.op = payload.op;
        send_flit_o[beat].hdr.amo = payload.amo;
        send_flit_o[beat].hdr.size = payload.size;
        send_flit_o[beat].hdr.scope = payload.scope;
        send_flit_o[beat].hdr.rel = payload.rel;
        send_flit_o[beat].hdr.wave = payload.wave;
        send_flit_o[beat].hdr.epoch = b_epoch;
        send_flit_o[beat].hdr.slot_valid =
            payload.slot_valid[beat*AmoSlotsPerReqBeat+:AmoSlotsPerReqBeat];
        send_flit_o[beat].hdr.slot_word =
            payload.slot_word[beat*AmoSlotsPerReqBeat+:AmoSlotsPerReqBeat];
        send_flit_o[beat].data = payload.data[beat*BeatBits+:BeatBits];
      end else begin
        send_flit_o[beat].hdr.kind = REQ_READ;
        send_flit_o[beat].hdr.op = OP_LOAD;
        send_flit_o[beat].hdr.scope = SCOPE_DEVICE;
      end
    end
    send_two_o = b_atomic_q && payload.slot_valid[AtomSlots-1:AmoSlotsPerReqBeat] != '0;
    send_flit_o[0].hdr.last = !send_two_o;
    send_flit_o[1].hdr.last = 1'b1;
  end

  assign send_valid_o = b_valid_q;
  assign send_ctx_o = b_ctx_q;
  // An atomic is counted from the send register, a cycle after its pick, to
  // keep the output-queue room off the epoch counters. A close in the pick
  // cycle therefore puts it in the next epoch, as a pick one cycle later would.
  assign wr_issue_valid_o = b_new_q && b_atomic_q;
  assign wr_issue_o = '{ctx: b_ctx_q, epoch: open_epoch_i[b_ctx_q]};
  assign wr_issue_id_o = b_id_q;
  assign take_o = a_take;
  assign take_id_o = a_id;

  // The one-hot select matches the picked context
  `TG_ASSERT(MshrSelMatchesPick, a_take |-> a_ctx == ctx_t'(send_pick))
  `TG_ASSERT(MshrSelAtomicMatches, a_take |-> a_atomic == atomic_i[a_id])

  // A READ or ATOMIC never passes a write-through of its context
  `TG_ASSERT(MshrHeldUntilWt, a_take |-> !wt_busy_i[send_pick])
  // Per-context order: only the oldest unsent entry of a context is picked
  `TG_ASSERT(MshrPickHead, a_take |-> a_id == list_head_q[a_ctx])
  // A chunk leaves only once its group is complete
  `TG_ASSERT(MshrChunkGroupClosed, a_take && atomic_i[a_id] |-> !grp_open_i[grp_head_i[a_id]])
  `TG_ASSERT_STABLE(MshrSendStable, send_valid_o, send_ready_i, send_flit_o)
  // Every atomic is counted once, with the epoch its flits carry
  `TG_ASSERT(MshrIssueEveryAtomic, a_take && a_atomic |=> wr_issue_valid_o && wr_issue_id_o == $past(a_id))
  `TG_ASSERT(MshrIssueEpochCarried, wr_issue_valid_o |-> send_flit_o[0].hdr.epoch == wr_issue_o.epoch)

endmodule
