// Request crossbar from the L1s to the slices
//
// Every L1 input has one shared buffer with a linked queue per context. Each context owns
// two places, the rest is shared under a per-context cap, and a tail pool is kept for the
// continuation beats of the one message an L1 can be in the middle of. Allocation takes two
// cycles: each slice output registers a proposal (context by weighted round-robin, then an
// input), and in the next cycle each input accepts one of the proposals offered to it. A
// multi-beat message holds its input and output until its last beat. Granted flits are read
// from the buffer and land in a three-entry output FIFO.
module tg_xbar_req
  import tg_pkg::*;
#(
    parameter int unsigned NumCu = 16,
    parameter int unsigned NumSlice = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumCtx-1:0][WeightW-1:0] weight_i,

    // L1 side
    input  logic      [NumCu-1:0]             l1_valid_i,
    input  req_flit_t [NumCu-1:0]             l1_flit_i,
    output logic      [NumCu-1:0][NumCtx-1:0] l1_ctx_ready_o,

    // Slice side
    output logic      [NumSlice-1:0]             sl_valid_o,
    output req_flit_t [NumSlice-1:0]             sl_flit_o,
    input  logic      [NumSlice-1:0]             sl_ready_i,
    output logic      [NumSlice-1:0]             sl_claim_o,
    output ctx_t      [NumSlice-1:0]             sl_claim_ctx_o,
    input  logic      [NumSlice-1:0][NumCtx-1:0] sl_ctx_stall_i
);
  `include "tg_assert.svh"

  localparam int unsigned SliceBits = $clog2(NumSlice);
  localparam int unsigned SliceW = (NumSlice > 1) ? SliceBits : 1;
  localparam int unsigned CuW = (NumCu > 1) ? $clog2(NumCu) : 1;
  localparam int unsigned MaxBeats = 8;
  // Sixty-four places fill one row of register-file macros, which the flit width needs anyway
  localparam int unsigned Depth = 64;
  localparam int unsigned ReservedPlaces = 2;
  localparam int unsigned TailPlaces = MaxBeats - 1;
  localparam int unsigned SharedPlaces = Depth - ReservedPlaces * NumCtx - TailPlaces;
  localparam int unsigned SharedCap = SharedPlaces / 2;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  logic active_q;

  // Input side
  logic [NumCu-1:0][NumCtx-1:0][CountW-1:0] list_count;
  logic [NumCu-1:0][NumCtx-1:0] msg_ready;
  logic [NumCu-1:0][NumCtx-1:0][SliceW-1:0] head_slice;
  logic [NumCu-1:0][NumCtx-1:0] head_last;
  logic [NumCu-1:0][NumCtx-1:0] next_ready;
  logic [NumCu-1:0][NumCtx-1:0][SliceW-1:0] next_slice;
  logic [NumCu-1:0][NumCtx-1:0] proposed;
  logic [NumCu-1:0][NumCtx-1:0] view_ready;
  logic [NumCu-1:0][NumCtx-1:0][SliceW-1:0] view_slice;
  req_flit_t [NumCu-1:0] pop_data;
  logic [NumCu-1:0] push_valid;
  logic [NumCu-1:0][SliceW-1:0] push_slice;
  logic [NumCu-1:0] pop_valid;
  ctx_t [NumCu-1:0] pop_ctx;
  logic [NumCu-1:0] pop_last;

  // Message in progress from each L1
  logic [NumCu-1:0] in_msg_q;
  ctx_t [NumCu-1:0] msg_ctx_q;
  logic [NumCu-1:0][ReqBeatW-1:0] msg_beat_q;
  logic [NumCu-1:0][CountW-1:0] excess_q;

  // Locks held by multi-beat messages
  logic [NumCu-1:0] in_lock_q;
  ctx_t [NumCu-1:0] in_lock_ctx_q;
  logic [NumCu-1:0][SliceW-1:0] in_lock_out_q;
  logic [NumSlice-1:0] out_lock_q;
  logic [NumSlice-1:0][CuW-1:0] out_lock_in_q;

  // Allocation
  logic [NumSlice-1:0] out_credit;
  logic [NumSlice-1:0] out_open;
  logic [NumSlice-1:0][NumCtx-1:0][NumCu-1:0] candidate;
  logic [NumSlice-1:0] pick_valid;
  logic [NumSlice-1:0][CtxW-1:0] pick_ctx;
  logic [NumSlice-1:0][CuW-1:0] pick_cu;
  logic [NumSlice-1:0] prop_valid_q;
  logic [NumSlice-1:0][CtxW-1:0] prop_ctx_q;
  logic [NumSlice-1:0][CuW-1:0] prop_cu_q;
  logic [NumSlice-1:0] prop_live;
  logic [NumSlice-1:0] prop_load;
  logic [NumCu-1:0][NumSlice-1:0] offer;
  logic [NumCu-1:0][SliceW-1:0] out_pick;
  logic [NumCu-1:0] start;
  logic [NumCu-1:0][NumSlice-1:0] win_at;
  logic [NumCu-1:0][NumSlice-1:0] in_first_q;
  logic [NumSlice-1:0] offer_open;
  logic [NumSlice-1:0][NumSlice-1:0] goes_before;
  ctx_t [NumCu-1:0] start_ctx;
  logic [NumSlice-1:0] accept;
  logic [NumSlice-1:0] lost;
  logic [NumCu-1:0] lock_start;
  logic [NumSlice-1:0] cont_go;
  logic [NumCu-1:0] cont_pop;

  // Output side
  logic [NumSlice-1:0] fetch_valid_q;
  logic [NumSlice-1:0][CuW-1:0] fetch_in_q;
  logic [NumSlice-1:0][OutCountW-1:0] out_count;
  logic [NumSlice-1:0] out_in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Input buffers
  for (genvar cu = 0; cu < NumCu; cu++) begin : g_in
    ctx_t flit_ctx;
    logic push_excess;
    logic pop_excess;

    assign flit_ctx = l1_flit_i[cu].hdr.ctx;

    // Reservation rule
    for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ready
      logic reserved_room;
      logic continuing;
      logic shared_room;
      assign reserved_room = list_count[cu][ctx] < CountW'(ReservedPlaces);
      assign continuing = in_msg_q[cu] && (msg_ctx_q[cu] == ctx_t'(ctx));
      assign shared_room = continuing ? (excess_q[cu] < CountW'(SharedPlaces + TailPlaces)) :
          (excess_q[cu] < CountW'(SharedPlaces)) &&
          (list_count[cu][ctx] < CountW'(ReservedPlaces + SharedCap));
      assign l1_ctx_ready_o[cu][ctx] = active_q && (reserved_room || shared_room);
    end

    assign push_valid[cu] = l1_valid_i[cu] && l1_ctx_ready_o[cu][flit_ctx];
    assign push_slice[cu] = SliceW'(slice_of(l1_flit_i[cu].hdr.line, SliceBits));

    tg_xbar_queue #(
        .NumList(NumCtx),
        .Depth  (Depth),
        .RouteW (SliceW),
        .T      (req_flit_t)
    ) u_queue (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .push_valid_i (push_valid[cu]),
        .push_list_i  (flit_ctx),
        .push_route_i (push_slice[cu]),
        .push_last_i  (l1_flit_i[cu].hdr.last),
        .push_data_i  (l1_flit_i[cu]),
        .pop_valid_i  (pop_valid[cu]),
        .pop_list_i   (pop_ctx[cu]),
        .pop_data_o   (pop_data[cu]),
        .list_count_o (list_count[cu]),
        // verilator lint_off PINCONNECTEMPTY
        .total_count_o(),                        // the reservation rule uses per-context counts
        // verilator lint_on PINCONNECTEMPTY
        .msg_ready_o  (msg_ready[cu]),
        .head_route_o (head_slice[cu]),
        .head_last_o  (head_last[cu]),
        .next_ready_o (next_ready[cu]),
        .next_route_o (next_slice[cu])
    );

    // Shared-place use
    assign push_excess = push_valid[cu] && (list_count[cu][flit_ctx] >= CountW'(ReservedPlaces));
    assign pop_excess  = pop_valid[cu] && (list_count[cu][pop_ctx[cu]] > CountW'(ReservedPlaces));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        excess_q[cu]   <= '0;
        in_msg_q[cu]   <= 1'b0;
        msg_ctx_q[cu]  <= '0;
        msg_beat_q[cu] <= '0;
      end else begin
        if (!(push_valid[cu] && pop_valid[cu] && (flit_ctx == pop_ctx[cu]))) begin
          excess_q[cu] <= excess_q[cu] + CountW'(push_excess) - CountW'(pop_excess);
        end
        if (push_valid[cu]) begin
          in_msg_q[cu]   <= !l1_flit_i[cu].hdr.last;
          msg_ctx_q[cu]  <= flit_ctx;
          msg_beat_q[cu] <= l1_flit_i[cu].hdr.beat + 1'b1;
        end
      end
    end

    // Heads as the proposals now on offer will leave them
    for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_view
      logic [NumSlice-1:0] proposed_by;
      for (genvar slice = 0; slice < NumSlice; slice++) begin : g_by
        assign proposed_by[slice] = prop_valid_q[slice] && out_open[slice] &&
            (prop_cu_q[slice] == CuW'(cu)) && (prop_ctx_q[slice] == CtxW'(ctx)) &&
            msg_ready[cu][ctx] && (head_slice[cu][ctx] == SliceW'(slice)) && !in_lock_q[cu];
      end
      assign proposed[cu][ctx] = |proposed_by;
      assign view_ready[cu][ctx] = proposed[cu][ctx] ? next_ready[cu][ctx] : msg_ready[cu][ctx];
      assign view_slice[cu][ctx] = proposed[cu][ctx] ? next_slice[cu][ctx] : head_slice[cu][ctx];
    end

    // Output choice among the slices that picked this input, by round robin.
    // Each output works out from flops which outputs go before it at its
    // input, so a slice's stall reaches the accept through one OR and not
    // through an arbiter and its index.
    for (genvar slice = 0; slice < NumSlice; slice++) begin : g_offer
      assign offer[cu][slice] = offer_open[slice] && (prop_cu_q[slice] == CuW'(cu));
      assign win_at[cu][slice] = accept[slice] && (prop_cu_q[slice] == CuW'(cu));
    end
    assign start[cu] = |offer[cu];

    always_comb begin
      out_pick[cu] = '0;
      start_ctx[cu] = '0;
      for (int unsigned slice = 0; slice < NumSlice; slice++) begin
        out_pick[cu] |= win_at[cu][slice] ? SliceW'(slice) : '0;
        start_ctx[cu] |= win_at[cu][slice] ? prop_ctx_q[slice] : '0;
      end
    end

    // Outputs after the winner go first next time
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_first_q[cu] <= '1;
      end else if (start[cu]) begin
        for (int unsigned slice = 0; slice < NumSlice; slice++) begin
          in_first_q[cu][slice] <= SliceW'(slice) > out_pick[cu];
        end
      end
    end
    assign cont_pop[cu]  = in_lock_q[cu] && cont_go[in_lock_out_q[cu]];
    assign pop_valid[cu] = start[cu] || cont_pop[cu];
    assign pop_ctx[cu]   = in_lock_q[cu] ? in_lock_ctx_q[cu] : start_ctx[cu];
    assign pop_last[cu]  = head_last[cu][pop_ctx[cu]];

    // Input lock
    assign lock_start[cu] = start[cu] && !pop_last[cu];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_lock_q[cu] <= 1'b0;
        in_lock_ctx_q[cu] <= '0;
        in_lock_out_q[cu] <= '0;
      end else if (lock_start[cu]) begin
        in_lock_q[cu] <= 1'b1;
        in_lock_ctx_q[cu] <= start_ctx[cu];
        in_lock_out_q[cu] <= out_pick[cu];
      end else if (cont_pop[cu] && pop_last[cu]) begin
        in_lock_q[cu] <= 1'b0;
      end
    end
  end

  // Slice outputs
  for (genvar slice = 0; slice < NumSlice; slice++) begin : g_out
    assign out_credit[slice] = (out_count[slice] + OutCountW'(fetch_valid_q[slice])) <
        OutCountW'(OutDepth);
    assign out_open[slice] = out_credit[slice] && !out_lock_q[slice];

    // Heads bound for this slice
    for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx
      for (genvar cu = 0; cu < NumCu; cu++) begin : g_cu
        assign candidate[slice][ctx][cu] = view_ready[cu][ctx] && !in_lock_q[cu] &&
            (view_slice[cu][ctx] == SliceW'(slice)) && !sl_ctx_stall_i[slice][ctx];
      end
    end

    tg_xbar_req_pick #(
        .NumCu(NumCu)
    ) u_pick (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .candidate_i(candidate[slice]),
        .weight_i   (weight_i),
        .take_i     (prop_load[slice]),
        .valid_o    (pick_valid[slice]),
        .ctx_o      (pick_ctx[slice]),
        .cu_o       (pick_cu[slice])
    );

    // Proposal register
    //
    // The next proposal is chosen as if every open output's proposal were accepted, so a head
    // proposed now is seen as the message behind it. A proposal keeps its place until its
    // input accepts it, because only this output can pop that head. It is dropped when the
    // guess behind it failed (the head it names is not bound here), when its input locks for
    // another output, or when its context stalls. A proposal whose input is starting a
    // multi-beat message elsewhere is replaced in the same cycle, because it would only be
    // dropped in the next one and leave the output idle for a cycle.
    assign prop_live[slice] = prop_valid_q[slice] && !in_lock_q[prop_cu_q[slice]] &&
        !sl_ctx_stall_i[slice][prop_ctx_q[slice]] &&
        msg_ready[prop_cu_q[slice]][prop_ctx_q[slice]] &&
        (head_slice[prop_cu_q[slice]][prop_ctx_q[slice]] == SliceW'(slice));
    assign offer_open[slice] = prop_live[slice] && out_open[slice];

    // Outputs whose offer to the same input goes before this one: those after the
    // input's last winner, then the rest, each group in slice order
    always_comb begin
      logic [NumSlice-1:0] first;
      first = in_first_q[prop_cu_q[slice]];
      for (int other = 0; other < NumSlice; other++) begin
        goes_before[slice][other] = (other != slice) && (prop_cu_q[other] == prop_cu_q[slice]) &&
            ((first[other] && !first[slice]) || (first[other] == first[slice] && other < slice));
      end
    end
    assign accept[slice] = offer_open[slice] && !(|(offer_open & goes_before[slice]));
    assign lost[slice] = lock_start[prop_cu_q[slice]] && !accept[slice];

    // An accepted proposal claims a place of its context at the slice
    assign sl_claim_o[slice] = accept[slice];
    assign sl_claim_ctx_o[slice] = prop_ctx_q[slice];
    assign prop_load[slice] = !prop_live[slice] || accept[slice] || lost[slice];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prop_valid_q[slice] <= 1'b0;
        prop_ctx_q[slice] <= '0;
        prop_cu_q[slice] <= '0;
      end else if (prop_load[slice]) begin
        prop_valid_q[slice] <= pick_valid[slice];
        prop_ctx_q[slice] <= pick_ctx[slice];
        prop_cu_q[slice] <= pick_cu[slice];
      end
    end

    assign cont_go[slice] = out_lock_q[slice] && out_credit[slice];

    // Output lock
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_lock_q[slice] <= 1'b0;
        out_lock_in_q[slice] <= '0;
      end else if (accept[slice] && !pop_last[prop_cu_q[slice]]) begin
        out_lock_q[slice] <= 1'b1;
        out_lock_in_q[slice] <= prop_cu_q[slice];
      end else if (cont_go[slice] && pop_last[out_lock_in_q[slice]]) begin
        out_lock_q[slice] <= 1'b0;
      end
    end

    // Buffer read, then output FIFO
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fetch_valid_q[slice] <= 1'b0;
        fetch_in_q[slice] <= '0;
      end else begin
        fetch_valid_q[slice] <= accept[slice] || cont_go[slice];
        fetch_in_q[slice] <= out_lock_q[slice] ? out_lock_in_q[slice] : prop_cu_q[slice];
      end
    end

    tg_fifo #(
        .Depth(OutDepth),
        .T    (req_flit_t)
    ) u_out_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (fetch_valid_q[slice]),
        .in_ready_o (out_in_ready[slice]),
        .in_data_i  (pop_data[fetch_in_q[slice]]),
        .out_valid_o(sl_valid_o[slice]),
        .out_ready_i(sl_ready_i[slice]),
        .out_data_o (sl_flit_o[slice]),
        .count_o    (out_count[slice])
    );
  end

  // Assertions
  `TG_ASSERT_INIT(ReqTailCoversMessage, TailPlaces + 1 >= MaxBeats)
  `TG_ASSERT_INIT(ReqSharedPoolFits, Depth > ReservedPlaces * NumCtx + TailPlaces)
  `TG_ASSERT_INIT(ReqSliceCountPow2, (1 << SliceBits) == NumSlice)

  for (genvar cu = 0; cu < NumCu; cu++) begin : g_in_check
    logic [CountW-1:0] excess_sum;
    always_comb begin
      excess_sum = '0;
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (list_count[cu][ctx] > CountW'(ReservedPlaces)) begin
          excess_sum = excess_sum + list_count[cu][ctx] - CountW'(ReservedPlaces);
        end
      end
    end

    // An L1 may withdraw a first beat whose context is not ready, never a later one
    `TG_ASSERT_STABLE(ReqL1Stable, l1_valid_i[cu] && in_msg_q[cu],
                      l1_ctx_ready_o[cu][l1_flit_i[cu].hdr.ctx], l1_flit_i[cu])
    `TG_ASSERT(ReqL1NoInterleave,
               l1_valid_i[cu] && in_msg_q[cu] |-> l1_flit_i[cu].hdr.ctx == msg_ctx_q[cu])
    `TG_ASSERT(ReqL1BeatOrder,
               push_valid[cu] |-> l1_flit_i[cu].hdr.beat == (in_msg_q[cu] ? msg_beat_q[cu] : '0))
    `TG_ASSERT(ReqL1BeatLimit, push_valid[cu] |-> int'(l1_flit_i[cu].hdr.beat) < MaxBeats)
    `TG_ASSERT(ReqExcessMatchesCounts, excess_q[cu] == excess_sum)
    `TG_ASSERT(ReqExcessBound, excess_q[cu] <= CountW'(SharedPlaces + TailPlaces))
    `TG_ASSERT(ReqInLockHasOutLock,
               in_lock_q[cu] |->
               out_lock_q[in_lock_out_q[cu]] && (out_lock_in_q[in_lock_out_q[cu]] == CuW'(cu)))
    `TG_ASSERT(ReqOneStartOrContinue, !(start[cu] && in_lock_q[cu]))
    `TG_ASSERT_ONEHOT0(ReqOneWinPerInput, win_at[cu])
    `TG_ASSERT(ReqStartHasWinner, start[cu] == (win_at[cu] != '0))

`ifndef SYNTHESIS
    // The input's choice matches a round-robin arbiter over the same offers
    logic [NumSlice-1:0] ref_grant;
    logic ref_valid;
    tg_rr_arb #(
        .N(NumSlice)
    ) u_ref_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (offer[cu]),
        .take_i     (start[cu]),
        .grant_o    (ref_grant),
        // verilator lint_off PINCONNECTEMPTY
        .grant_idx_o(),
        // verilator lint_on PINCONNECTEMPTY
        .valid_o    (ref_valid)
    );
    `TG_ASSERT(ReqWinMatchesRoundRobin, ref_valid == start[cu] && ref_grant == win_at[cu])
`endif
    `TG_ASSERT_KNOWN(ReqReadyKnown, l1_ctx_ready_o[cu])
  end

  for (genvar slice = 0; slice < NumSlice; slice++) begin : g_out_check
    `TG_ASSERT_STABLE(ReqSliceStable, sl_valid_o[slice], sl_ready_i[slice], sl_flit_o[slice])
    `TG_ASSERT(ReqOutFifoRoom, fetch_valid_q[slice] |-> out_in_ready[slice])
    `TG_ASSERT(ReqNoStartWhileStalled, accept[slice] |-> !sl_ctx_stall_i[slice][prop_ctx_q[slice]])
    `TG_ASSERT(ReqWaitingHeadKept,
               prop_valid_q[slice] && !prop_load[slice] |=>
               msg_ready[prop_cu_q[slice]][prop_ctx_q[slice]] &&
               (head_slice[prop_cu_q[slice]][prop_ctx_q[slice]] == SliceW'(slice)))
    `TG_ASSERT(ReqLockedOutputNoStart, out_lock_q[slice] |-> !accept[slice])
    `TG_ASSERT(ReqOutLockHasInLock,
               out_lock_q[slice] |->
               in_lock_q[out_lock_in_q[slice]] &&
               (in_lock_out_q[out_lock_in_q[slice]] == SliceW'(slice)))
    `TG_ASSERT(ReqBeatsBackToBack,
               sl_valid_o[slice] && sl_ready_i[slice] && !sl_flit_o[slice].hdr.last |=>
               sl_valid_o[slice] && (sl_flit_o[slice].hdr.src == $past(
                   sl_flit_o[slice].hdr.src
               )) && (sl_flit_o[slice].hdr.ctx == $past(
                   sl_flit_o[slice].hdr.ctx
               )) && (sl_flit_o[slice].hdr.beat == $past(
                   sl_flit_o[slice].hdr.beat
               ) + 1'b1))
    `TG_ASSERT(ReqFlitToOwnSlice,
               sl_valid_o[slice] |-> SliceW'(slice_of(
                   sl_flit_o[slice].hdr.line, SliceBits
               )) == SliceW'(slice))
    `TG_ASSERT_KNOWN(ReqSliceValidKnown, sl_valid_o[slice])
  end

endmodule
