// L2 slice request input: message places kept per context
//
// Every message waits in a place of its own context, so a context that
// cannot go on holds back only its own later messages. The crossbar claims a
// place when it starts a message towards the slice, and a context is stalled
// there once its claims reach its limit, so every flit that arrives has a
// place and the flit FIFO never waits. Each context keeps its places in
// arrival order, and the contexts whose next message may go take turns at
// the pipeline through a registered pick.
module tg_l2_in
  import tg_pkg::*;
  import tg_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Crossbar request
    input  logic                   req_valid_i,
    input  req_flit_t              req_flit_i,
    output logic                   req_ready_o,
    input  logic                   claim_i,
    input  ctx_t                   claim_ctx_i,
    output logic      [NumCtx-1:0] ctx_stall_o,

    // Contexts with a read or atomic parked at their quota and messages
    // behind it, until their places here are empty
    input  logic [NumCtx-1:0] quota_held_i,
    output logic [NumCtx-1:0] ctx_backlog_o,

    // Issue
    output logic                   msg_valid_o,
    output txn_req_t               msg_o,
    output logic     [MsgSelW-1:0] msg_idx_o,
    input  logic                   msg_issue_i,

    // Outcome in S2 of a message from here
    input logic               done_i,
    input logic               done_park_i,
    input ctx_t               done_ctx_i,
    input logic [MsgSelW-1:0] done_idx_i,
    input logic               done_commit_i,
    input logic               done_rewind_i,
    input logic               done_wait_i,
    input logic               done_set_wait_i,
    input logic [ L2SetW-1:0] done_set_i,
    input logic               wake_i,
    input logic               line_event_i,
    input logic [ L2SetW-1:0] line_event_set_i,

    // Holds
    input logic [NumCtx-1:0] ctx_held_i,
    input logic [NumCtx-1:0] walk_busy_i,
    input logic              s2_input_i,
    input ctx_t              s2_ctx_i,

    // Write and atomic data is read in S1 for the message in S2. A parked
    // atomic reads the head place of its context.
    input  logic                     read_i,
    input  logic       [MsgSelW-1:0] read_idx_i,
    input  logic                     read_head_i,
    input  ctx_t                     read_ctx_i,
    output line_data_t               data_o,
    output line_mask_t               mask_o
);
  `include "tg_assert.svh"

  localparam int unsigned FlitDepth = 4;
  localparam int unsigned CountW = $clog2(CtxPlaces + 1);
  localparam int unsigned SharedW = $clog2(SharedPlaces + 1);
  localparam int unsigned SlotW = CtxPtrW - 1;
  localparam int unsigned WaitTimerW = 5;

  typedef struct packed {
    logic [PlaceIdxW-1:0] place;
    logic                 sysrel;
  } slot_t;

  logic flit_valid;
  logic flit_ready;
  req_flit_t flit;
  logic [$clog2(FlitDepth+1)-1:0] flit_count;

  // No flit is taken before the first cycle out of reset
  logic active_q;
  logic fifo_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign req_ready_o = active_q && fifo_ready;

  tg_fifo #(
      .Depth(FlitDepth),
      .T    (req_flit_t)
  ) u_flit_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_valid_i && active_q),
      .in_ready_o (fifo_ready),
      .in_data_i  (req_flit_i),
      .out_valid_o(flit_valid),
      .out_ready_i(flit_ready),
      .out_data_o (flit),
      .count_o    (flit_count)
  );

  function automatic logic whole_words(beat_mask_t mask);
    logic result;
    result = 1'b1;
    for (int unsigned word = 0; word < BeatBytes / WordBytes; word++) begin
      if (mask[word*WordBytes+:WordBytes] != '0 && mask[word*WordBytes+:WordBytes] != '1) begin
        result = 1'b0;
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Claims and stalls

  logic [NumCtx-1:0][CountW-1:0] count_q;
  logic [SharedW-1:0] shared_q;
  logic [NumCtx-1:0] free_ctx;
  logic free_any;
  ctx_t free_ctx_idx;

  assign free_any = done_i && done_commit_i;
  assign free_ctx_idx = done_ctx_i;

  always_comb begin
    free_ctx = '0;
    if (free_any) begin
      free_ctx[free_ctx_idx] = 1'b1;
    end
  end

  // The first claim of a context takes its reserved place, later ones the pool
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      shared_q <= '0;
    end else begin
      logic shared_up;
      logic shared_down;
      shared_up   = claim_i && count_q[claim_ctx_i] != '0;
      shared_down = free_any && count_q[free_ctx_idx] > CountW'(1);
      if (claim_i && free_any && claim_ctx_i == free_ctx_idx) begin
        shared_up   = 1'b0;
        shared_down = 1'b0;
      end
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (claim_i && claim_ctx_i == ctx_t'(c) && !free_ctx[c]) begin
          count_q[c] <= count_q[c] + 1'b1;
        end else if (free_ctx[c] && !(claim_i && claim_ctx_i == ctx_t'(c))) begin
          count_q[c] <= count_q[c] - 1'b1;
        end
      end
      if (shared_up && !shared_down) begin
        shared_q <= shared_q + 1'b1;
      end else if (shared_down && !shared_up) begin
        shared_q <= shared_q - 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_stall
    assign ctx_stall_o[c] = count_q[c] >= CountW'(CtxPlaces)
        || (count_q[c] != '0 && shared_q == SharedW'(SharedPlaces));
  end

  // Backlog. It is kept until the places are empty, because the head leaves
  // the park a few cycles before the next message parks, and any gap would
  // let the L1s hand the context a burst of miss entries.
  logic [NumCtx-1:0] backlog_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        backlog_q[c] <= count_q[c] != '0 && (quota_held_i[c] || backlog_q[c]);
      end
    end
  end

  assign ctx_backlog_o = backlog_q;

  // ---------------------------------------------------------------------------
  // Places

  logic [PlaceDepth-1:0] used_q;
  txn_req_t [PlaceDepth-1:0] place_req_q;
  logic [PlaceIdxW-1:0] new_place;
  logic new_place_any;
  logic in_message_q;
  logic [PlaceIdxW-1:0] cur_place_q;
  logic [PlaceIdxW-1:0] flit_place;
  logic first_flit;
  logic push;
  logic [PlaceIdxW-1:0] freed_place;

  always_comb begin
    new_place_any = 1'b0;
    new_place = '0;
    for (int i = PlaceDepth - 1; i >= 0; i--) begin
      if (!used_q[i]) begin
        new_place_any = 1'b1;
        new_place = PlaceIdxW'(i);
      end
    end
  end

  assign first_flit = flit_valid && !in_message_q;
  assign flit_ready = flit_valid;
  assign push = flit_ready && flit.hdr.last;
  assign flit_place = in_message_q ? cur_place_q : new_place;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      in_message_q <= 1'b0;
      cur_place_q <= '0;
    end else begin
      if (free_any) begin
        used_q[freed_place] <= 1'b0;
      end
      if (flit_ready) begin
        in_message_q <= !flit.hdr.last;
        if (!in_message_q) begin
          used_q[new_place] <= 1'b1;
          cur_place_q <= new_place;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (flit_ready && !in_message_q) begin
      place_req_q[new_place].src <= flit.hdr.src;
      place_req_q[new_place].ctx <= flit.hdr.ctx;
      place_req_q[new_place].line <= flit.hdr.line;
      place_req_q[new_place].rel <= flit.hdr.rel;
      place_req_q[new_place].sys <= (flit.hdr.kind == REQ_WRITE || flit.hdr.kind == REQ_ATOMIC)
          && flit.hdr.scope == SCOPE_SYSTEM;
      place_req_q[new_place].epoch <= flit.hdr.epoch;
      place_req_q[new_place].id <= flit.hdr.id;
      place_req_q[new_place].atom <= '0;
      unique case (flit.hdr.kind)
        REQ_WRITE: place_req_q[new_place].kind <= OPK_WRITE;
        REQ_ATOMIC: place_req_q[new_place].kind <= OPK_ATOMIC;
        REQ_SYS_RELEASE: place_req_q[new_place].kind <= OPK_SYSREL;
        default: place_req_q[new_place].kind <= OPK_READ;
      endcase
    end
  end

  // Write and atomic beats go to their half of the place. An atomic beat
  // keeps its header fields where a write keeps its byte mask, and its first
  // beat clears the second half's, so a one-beat message has no stale slots.
  logic ram_we;
  logic ram_atomic;
  beat_mask_t ram_info;
  line_mask_t ram_wmask_bytes;
  line_data_t ram_wmask_data;
  line_mask_t ram_wbytes;

  assign ram_atomic = flit.hdr.kind == REQ_ATOMIC;
  assign ram_we = flit_ready && (flit.hdr.kind == REQ_WRITE || ram_atomic);
  assign ram_info = beat_mask_t'(atom_beat_info_t'{
      op: flit.hdr.op,
      amo: flit.hdr.amo,
      size: flit.hdr.size,
      scope: flit.hdr.scope,
      wave: flit.hdr.wave,
      slot_valid: flit.hdr.slot_valid,
      slot_word: flit.hdr.slot_word
  });

  always_comb begin
    ram_wmask_bytes = '0;
    ram_wmask_data  = '0;
    ram_wbytes = ram_atomic ? {ram_info, ram_info} : {flit.mask, flit.mask};
    if (flit.hdr.beat[0]) begin
      ram_wmask_bytes[BeatBytes+:BeatBytes] = '1;
      ram_wmask_data[BeatBits+:BeatBits] = '1;
    end else begin
      ram_wmask_bytes[0+:BeatBytes] = '1;
      ram_wmask_data[0+:BeatBits]   = '1;
      if (ram_atomic) begin
        ram_wmask_bytes[BeatBytes+:BeatBytes] = '1;
        ram_wbytes[BeatBytes+:BeatBytes] = '0;
      end
    end
  end

  // Registered write. The beat bit of the flit FIFO's head would otherwise
  // reach the mask pins of every column through one net, so the mask is kept
  // in one flop per group of 32 bits, and the flops carry keep so synthesis
  // does not merge them back. A message is issued two cycles after its last
  // beat at the earliest, so no read can meet its write in flight.
  localparam int unsigned PlaceBits = LineBits + LineBytes;
  localparam int unsigned MaskGroupBits = 32;
  localparam int unsigned MaskGroups = PlaceBits / MaskGroupBits;

  logic [PlaceBits-1:0] ram_wmask;
  logic write_q;
  logic [PlaceIdxW-1:0] write_place_q;
  beat_data_t write_data_q;
  line_mask_t write_bytes_q;
  logic [MaskGroups-1:0] write_mask_q;
  logic [PlaceBits-1:0] write_mask;

  assign ram_wmask = {ram_wmask_bytes, ram_wmask_data};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_place_q <= '0;
    end else begin
      write_q <= ram_we;
      if (ram_we) begin
        write_place_q <= flit_place;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_we) begin
      write_data_q  <= flit.data;
      write_bytes_q <= ram_wbytes;
    end
  end

  for (genvar g = 0; g < MaskGroups; g++) begin : g_mask
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_mask_q[g] <= 1'b0;
      end else if (ram_we) begin
        write_mask_q[g] <= ram_wmask[g*MaskGroupBits];
      end
    end

    assign write_mask[g*MaskGroupBits+:MaskGroupBits] = {MaskGroupBits{write_mask_q[g]}};

    `TG_ASSERT(L2InMaskGroupWhole, ram_we |-> ram_wmask[g*MaskGroupBits+:MaskGroupBits] == '0
                                   || ram_wmask[g*MaskGroupBits+:MaskGroupBits] == '1)
  end

  logic [PlaceIdxW-1:0] read_place;

  tg_ram_1r1w #(
      .Depth(PlaceDepth),
      .Width(PlaceBits)
  ) u_place_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (read_i),
      .raddr_i(read_place),
      .rdata_o({mask_o, data_o}),
      .we_i   (write_q),
      .waddr_i(write_place_q),
      .wdata_i({write_bytes_q, write_data_q, write_data_q}),
      .wmask_i(write_mask)
  );

  `TG_ASSERT(L2InReadAfterWrite, read_i && write_q |-> read_place != write_place_q)

  // ---------------------------------------------------------------------------
  // Places of each context in arrival order

  slot_t [NumCtx-1:0][CtxPlaces-1:0] slot_q;
  logic [NumCtx-1:0][CtxPtrW-1:0] tail_q;
  logic [NumCtx-1:0][CtxPtrW-1:0] issue_q;
  logic [NumCtx-1:0][CtxPtrW-1:0] head_q;
  logic [NumCtx-1:0] wait_q;
  logic [NumCtx-1:0] set_wait_q;
  logic [NumCtx-1:0][L2SetW-1:0] wait_set_q;
  logic [WaitTimerW-1:0] wait_timer_q;
  ctx_t push_ctx;
  ctx_t flit_ctx;
  logic [NumCtx-1:0] next_sysrel;
  logic [NumCtx-1:0] eligible;
  logic cand_valid_q;
  ctx_t cand_ctx_q;
  logic [CtxPtrW-1:0] cand_ptr_q;
  logic [PlaceIdxW-1:0] cand_place_q;

  assign flit_ctx = flit.hdr.ctx;

  assign push_ctx = place_req_q[cur_place_q].ctx;
  assign freed_place = slot_q[free_ctx_idx][head_q[free_ctx_idx][SlotW-1:0]].place;
  assign read_place = read_head_i ? slot_q[read_ctx_i][head_q[read_ctx_i][SlotW-1:0]].place :
                                    read_idx_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      head_q <= '0;
    end else begin
      if (push) begin
        tail_q[flit_ctx] <= tail_q[flit_ctx] + 1'b1;
      end
      if (free_any) begin
        head_q[free_ctx_idx] <= head_q[free_ctx_idx] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      slot_q[flit_ctx][tail_q[flit_ctx][SlotW-1:0]].place  <= flit_place;
      slot_q[flit_ctx][tail_q[flit_ctx][SlotW-1:0]].sysrel <= flit.hdr.kind == REQ_SYS_RELEASE;
    end
  end

  // A rewind sends the issue pointer back to the oldest message not taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (done_i && done_rewind_i && done_ctx_i == ctx_t'(c)) begin
          issue_q[c] <= head_q[c] + CtxPtrW'(done_commit_i);
        end else if (msg_issue_i && cand_ctx_q == ctx_t'(c)) begin
          issue_q[c] <= issue_q[c] + 1'b1;
        end
      end
    end
  end

  // A head that failed is tried again after a line, entry or write-back event
  // of the slice, or when the timer wraps in case it waits for something else
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      wait_timer_q <= '0;
    end else begin
      wait_timer_q <= wait_timer_q + 1'b1;
      if (wake_i || wait_timer_q == '1) begin
        wait_q <= '0;
      end else if (done_i && !done_park_i && done_wait_i) begin
        wait_q[done_ctx_i] <= 1'b1;
      end
    end
  end

  // A miss that found its set locked also waits for a line of that set to
  // unlock. The event is registered to keep the S2 decision off the compares.
  logic line_event_q;
  logic [L2SetW-1:0] line_event_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_event_q <= 1'b0;
      line_event_set_q <= '0;
      set_wait_q <= '0;
      wait_set_q <= '0;
    end else begin
      line_event_q <= line_event_i;
      line_event_set_q <= line_event_set_i;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (wait_timer_q == '1 || (line_event_q && line_event_set_q == wait_set_q[c])) begin
          set_wait_q[c] <= 1'b0;
        end
      end
      if (done_i && !done_park_i && done_wait_i && done_set_wait_i) begin
        set_wait_q[done_ctx_i] <= 1'b1;
        wait_set_q[done_ctx_i] <= done_set_i;
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    assign next_sysrel[c] = slot_q[c][issue_q[c][SlotW-1:0]].sysrel;
    assign eligible[c] = issue_q[c] != tail_q[c] && !ctx_held_i[c] && !wait_q[c] && !set_wait_q[c]
        && !(next_sysrel[c] && walk_busy_i[c]) && !(s2_input_i && s2_ctx_i == ctx_t'(c));
  end

  // ---------------------------------------------------------------------------
  // Pick over contexts, registered

  // verilator lint_off UNUSEDSIGNAL
  // The arbiter's index output is used; its one-hot grant is not
  logic [NumCtx-1:0] pick_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [CtxW-1:0] pick_idx;
  logic pick_any;
  logic cand_live;

  tg_rr_arb #(
      .N(NumCtx)
  ) u_ctx_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible),
      .take_i     (msg_issue_i),
      .grant_o    (pick_grant),
      .grant_idx_o(pick_idx),
      .valid_o    (pick_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_ctx_q   <= '0;
      cand_ptr_q   <= '0;
      cand_place_q <= '0;
    end else begin
      cand_valid_q <= pick_any && !msg_issue_i;
      cand_ctx_q   <= pick_idx;
      cand_ptr_q   <= issue_q[pick_idx];
      cand_place_q <= slot_q[pick_idx][issue_q[pick_idx][SlotW-1:0]].place;
    end
  end

  // The candidate is checked again against what changed since it was picked
  assign cand_live = cand_valid_q && issue_q[cand_ctx_q] == cand_ptr_q && eligible[cand_ctx_q];

  assign msg_valid_o = cand_live;
  assign msg_idx_o = cand_place_q;
  assign msg_o = place_req_q[cand_place_q];

  `TG_ASSERT(L2InFlitCount, int'(flit_count) <= FlitDepth)
  `TG_ASSERT(L2InWriteTwoBeats,
             flit_ready && flit.hdr.kind == REQ_WRITE |-> flit.hdr.last == flit.hdr.beat[0])
  `TG_ASSERT(L2InWriteWholeWords, flit_ready && flit.hdr.kind == REQ_WRITE |-> whole_words(
                                  flit.mask))
  `TG_ASSERT(L2InIssueValid, msg_issue_i |-> msg_valid_o)
  `TG_ASSERT(L2InClaimNotStalled, claim_i |-> !ctx_stall_o[claim_ctx_i])
  `TG_ASSERT(L2InPlaceForEveryMessage, first_flit |-> new_place_any)
  `TG_ASSERT(L2InFreeHead, free_any && !done_park_i |-> freed_place == done_idx_i)
  // A parked atomic keeps its place, the head of its context, until it leaves the park
  `TG_ASSERT(L2InParkHead, done_i && done_park_i |-> issue_q[done_ctx_i] == head_q[done_ctx_i])
  `TG_ASSERT(L2InAtomicTwoBeats, flit_ready && ram_atomic |-> flit.hdr.beat < ReqBeatW'(2)
                                 && (!flit.hdr.beat[0] || flit.hdr.last))
  `TG_ASSERT(L2InCountBound, count_q[claim_ctx_i] <= CountW'(CtxPlaces))
  `TG_ASSERT(L2InSharedBound, shared_q <= SharedW'(SharedPlaces))
  `TG_ASSERT(L2InCommitHead,
             done_i && !done_park_i && done_commit_i |-> head_q[done_ctx_i] != issue_q[done_ctx_i])
  `TG_ASSERT(L2InFreeUsed, free_any |-> used_q[freed_place])
  `TG_ASSERT(L2InSetWaitAfterFail, done_i && done_set_wait_i |-> done_wait_i && !done_park_i)
  `TG_ASSERT(L2InMessageOneContext, flit_ready && in_message_q |-> flit_ctx == push_ctx)
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_assert
    `TG_ASSERT(L2InHeldWithinClaims, CountW'(tail_q[c] - head_q[c]) <= count_q[c])
    `TG_ASSERT(L2InBacklogWaits, backlog_q[c] |-> $past(count_q[c] != '0))
    `TG_ASSERT(L2InBacklogFromQuota, backlog_q[c] && !$past(backlog_q[c]) |-> $past(quota_held_i[c]))
  end
  `TG_ASSERT(
      L2InPointerOrder,
      (issue_q[claim_ctx_i] - head_q[claim_ctx_i]) <= (tail_q[claim_ctx_i] - head_q[claim_ctx_i]))

endmodule
