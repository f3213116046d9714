// We keep one miss entry reserved for every context and grant the shared
// entries by virtual time. Each reservation advances the context's time by
// 4096 divided by its weight, and a context takes a shared entry only while its
// time is less than two weight-1 lines ahead of the floor, the lowest time
// among the contexts that want entries. The floor comes from a registered
// two-stage tree, and the grants are registered from the next cycle's counts.
module tg_l1mshr_grant
  import tg_pkg::*;
  import tg_l1_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumCtx-1:0][MissCountW-1:0] miss_cap_i,
    input logic [NumCtx-1:0][   WeightW-1:0] weight_i,

    output logic [NumCtx-1:0] can_reserve_o,
    output logic [NumCtx-1:0] can_reserve_group_o,
    input  logic              reserve_i,
    input  ctx_t              reserve_ctx_i,
    input  logic              reserve_group_i,
    input  logic              group_want_i,
    input  logic              unreserve_i,
    input  ctx_t              unreserve_ctx_i,
    // Atomic chunk in the coalescer's output register, not the last of its line
    input  logic              chunk_more_i,
    input  ctx_t              chunk_ctx_i,
    // Contexts that the CU may issue
    input  logic [NumCtx-1:0] ready_i,

    input miss_vec_t                     busy_i,
    input miss_vec_t                     free_i,
    input ctx_t      [L1MissEntries-1:0] entry_ctx_i
);
  `include "tg_assert.svh"

  localparam int unsigned CtxIdxW = $clog2(NumCtx);
  localparam int unsigned TotalW = MissCountW + 1;
  localparam int unsigned QuietW = 5;
  localparam int unsigned NumWeight = 1 << WeightW;
  localparam int unsigned CostShift = 12;
  localparam int unsigned LineCost = 1 << CostShift;
  localparam int unsigned VtW = 17;
  localparam int unsigned Window = 2 * LineCost;
  localparam int unsigned Ceiling = 3 * LineCost;
  localparam int LeadLimit = 12 * LineCost;
  localparam int unsigned NumGroup = 4;
  localparam int unsigned GroupSize = NumCtx / NumGroup;
  localparam int unsigned AsideW = $clog2(AtomChunks);

  typedef logic [VtW-1:0] vt_t;
  typedef logic [NumWeight-1:0][CostShift:0] cost_table_t;

  // Cost of a line per weight, rounded to nearest, weight 0 as 1
  function automatic cost_table_t make_costs();
    cost_table_t table_out;
    for (int unsigned weight = 0; weight < NumWeight; weight++) begin
      int unsigned divisor;
      divisor = (weight == 0) ? 1 : weight;
      table_out[weight] = (CostShift + 1)'((LineCost + divisor / 2) / divisor);
    end
    return table_out;
  endfunction

  localparam cost_table_t Cost = make_costs();

  // Order modulo the time range
  function automatic logic vt_less(vt_t left, vt_t right);
    vt_t diff;
    diff = left - right;
    return diff[VtW-1];
  endfunction

  function automatic int signed_lead(vt_t time_value, vt_t floor_value);
    vt_t diff;
    diff = time_value - floor_value;
    return {{(32 - VtW) {diff[VtW-1]}}, diff};
  endfunction

  // Contexts without an entry
  function automatic logic [CtxIdxW:0] count_idle(logic [NumCtx-1:0] idle);
    logic [NumCtx-1:0][CtxIdxW:0] sum;
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      sum[ctx] = (CtxIdxW + 1)'(idle[ctx]);
    end
    for (int unsigned width = NumCtx / 2; width >= 1; width /= 2) begin
      for (int unsigned ctx = 0; ctx < width; ctx++) begin
        sum[ctx] = sum[2*ctx] + sum[2*ctx+1];
      end
    end
    return sum[0];
  endfunction

  function automatic int unsigned held_sum(logic [NumCtx-1:0][MissCountW-1:0] held);
    held_sum = 0;
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) held_sum += 32'(held[ctx]);
  endfunction

  // Counts and grants
  logic grp_want_valid_q, grp_want_valid_d;
  ctx_t grp_want_ctx_q, grp_want_ctx_d;
  logic [NumCtx-1:0][MissCountW-1:0] held_q, held_d;
  logic [TotalW-1:0] held_total_q, held_total_d;
  logic [NumCtx-1:0] can_reserve_q, can_reserve_d;
  logic [NumCtx-1:0] can_reserve_group_q, can_reserve_group_d;
  logic [CtxIdxW:0] idle_ctx;
  logic shared_free, shared_spare;

  // Entries set aside for the later chunks of the started atomic line
  logic [AsideW-1:0] aside_q, aside_d;
  logic [TotalW-1:0] taken_d;
  logic chunk_take;

  // Virtual time
  vt_t [NumCtx-1:0] vt_q, vt_d;
  vt_t  floor_q;
  logic floor_valid_q;
  logic [NumCtx-1:0] ahead_now, ahead_after, at_ceiling;
  logic [NumCtx-1:0] in_floor;

  // Demand
  logic [NumCtx-1:0] want_q;
  logic [NumCtx-1:0][QuietW-1:0] quiet_q;

  // Line cost of each context. An AND-OR select of the constants, because a
  // case on the weight is read by the flow as a ROM behind the weight register.
  logic [NumCtx-1:0][CostShift:0] ctx_cost;
  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      ctx_cost[ctx] = '0;
      for (int unsigned weight = 0; weight < NumWeight; weight++) begin
        ctx_cost[ctx] |= {(CostShift + 1){weight_i[ctx] == WeightW'(weight)}} & Cost[weight];
      end
    end
  end

  // Leads over the floor. A context reserving in this cycle is judged as if
  // already charged, because its charge reaches the register only next cycle.
  // The only context in the floor's set is the floor itself and never ahead.
  // Judged against floor_q it would trail its own charges of the last two
  // cycles and be held after two quick reservations.
  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      vt_t  lead;
      logic alone;
      lead = vt_q[ctx] - floor_q;
      alone = in_floor == (NumCtx'(1) << ctx);
      ahead_now[ctx] = floor_valid_q && !alone && !vt_less(lead, vt_t'(Window));
      ahead_after[ctx] = floor_valid_q && !alone &&
          !vt_less(lead + vt_t'(ctx_cost[ctx]), vt_t'(Window));
      at_ceiling[ctx] = floor_valid_q && !vt_less(lead, vt_t'(Ceiling));
    end
  end

  // The chunks of an atomic line hold their entries until the line is
  // delivered, so a line starts only with an entry for every chunk. We mark
  // the first context whose line waits, and until it starts the others start
  // no line and take a shared entry only while more than a line's worth stay
  // free. Without the mark the free entries could be taken by others for ever.
  //
  // The first chunk sets aside an entry for every later chunk, and the later
  // chunks take only those. They must not be judged by the cap, the window or
  // the free count again, because a backlog can lower the cap and the others
  // can take free entries after the line started, and a chunk handed back
  // would leave the first one waiting for a line response that never comes.
  // The coalescer keeps one instruction in its grouping stage, so at most one
  // line has entries set aside. What is left of them is dropped once the
  // line's last chunk sits in the output register.
  assign chunk_take = reserve_i && chunk_more_i && reserve_ctx_i == chunk_ctx_i;

  always_comb begin
    if (reserve_i && reserve_group_i) begin
      aside_d = AsideW'(AtomChunks - 1);
    end else if (chunk_more_i) begin
      aside_d = aside_q - AsideW'(chunk_take);
    end else begin
      aside_d = '0;
    end
  end

  always_comb begin
    logic [NumCtx-1:0] idle;
    logic freed;
    // Entries are freed one at a time
    held_total_d = held_total_q + TotalW'(reserve_i) - TotalW'(unreserve_i) - TotalW'(free_i != '0);
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      freed = 1'b0;
      for (int unsigned entry = 0; entry < L1MissEntries; entry++) begin
        freed |= free_i[entry] && entry_ctx_i[entry] == ctx_t'(ctx);
      end
      held_d[ctx] = held_q[ctx] + MissCountW'(reserve_i && reserve_ctx_i == ctx_t'(ctx)) -
                    MissCountW'(unreserve_i && unreserve_ctx_i == ctx_t'(ctx)) - MissCountW'(freed);
      idle[ctx] = held_d[ctx] == '0;
    end
    idle_ctx = count_idle(idle);
    taken_d = held_total_d + TotalW'(aside_d);
    shared_free = TotalW'(L1MissEntries) > taken_d + TotalW'(idle_ctx);
    shared_spare = TotalW'(L1MissEntries) > taken_d + TotalW'(idle_ctx) + TotalW'(AtomChunks);

    grp_want_valid_d = grp_want_valid_q;
    grp_want_ctx_d = grp_want_ctx_q;
    if (reserve_i && reserve_group_i && reserve_ctx_i == grp_want_ctx_q) begin
      grp_want_valid_d = 1'b0;
    end else if (!grp_want_valid_q && group_want_i) begin
      grp_want_valid_d = 1'b1;
      grp_want_ctx_d   = reserve_ctx_i;
    end

    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      logic others_wait, marked, room, ahead;
      others_wait = grp_want_valid_d && grp_want_ctx_d != ctx_t'(ctx);
      marked = grp_want_valid_d && grp_want_ctx_d == ctx_t'(ctx);
      room = held_d[ctx] < miss_cap_i[ctx] && shared_free && (!others_wait || shared_spare);
      ahead = (reserve_i && reserve_ctx_i == ctx_t'(ctx)) ? ahead_after[ctx] : ahead_now[ctx];
      can_reserve_d[ctx] = held_d[ctx] == '0 || (room && (!ahead || marked));
      can_reserve_group_d[ctx] = !others_wait &&
          TotalW'(held_d[ctx]) + TotalW'(AtomChunks) <= TotalW'(miss_cap_i[ctx]) &&
          taken_d + TotalW'(idle_ctx) + TotalW'(AtomChunks) <=
          TotalW'(L1MissEntries) + TotalW'(held_d[ctx] == '0) && (marked || !ahead);
    end
  end

  // Later chunks of a started line
  always_comb begin
    can_reserve_o = can_reserve_q;
    if (chunk_more_i) can_reserve_o[chunk_ctx_i] = aside_q != '0;
  end
  assign can_reserve_group_o = can_reserve_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      held_total_q <= '0;
      can_reserve_q <= '1;
      aside_q <= '0;
      can_reserve_group_q <= '1;
      grp_want_valid_q <= 1'b0;
      grp_want_ctx_q <= '0;
    end else begin
      grp_want_valid_q <= grp_want_valid_d;
      grp_want_ctx_q <= grp_want_ctx_d;
      held_q <= held_d;
      held_total_q <= held_total_d;
      can_reserve_q <= can_reserve_d;
      aside_q <= aside_d;
      can_reserve_group_q <= can_reserve_group_d;
    end
  end

  // A context wants entries from its last reservation until 32 cycles have
  // passed in which it could have reserved, the CU could have issued it and
  // nobody reserved.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q  <= '0;
      quiet_q <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        if (reserve_i && reserve_ctx_i == ctx_t'(ctx)) begin
          want_q[ctx]  <= 1'b1;
          quiet_q[ctx] <= '0;
        end else if (want_q[ctx] && can_reserve_q[ctx] && ready_i[ctx] && !reserve_i) begin
          quiet_q[ctx] <= quiet_q[ctx] + 1'b1;
          if (quiet_q[ctx] == '1) want_q[ctx] <= 1'b0;
        end
      end
    end
  end

  // A context outside the floor's set is pulled up to the floor, so that it
  // banks no credit while it wants nothing. A context three lines ahead is
  // not charged further. It can get there only through its reserved entry or
  // an atomic line, and the stop keeps every lead well inside half the range.
  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      in_floor[ctx] = want_q[ctx] && held_q[ctx] < miss_cap_i[ctx];
      vt_d[ctx] = vt_q[ctx];
      if (!in_floor[ctx] && floor_valid_q && vt_less(vt_q[ctx], floor_q)) vt_d[ctx] = floor_q;
      if (reserve_i && reserve_ctx_i == ctx_t'(ctx) && !at_ceiling[ctx]) begin
        vt_d[ctx] = vt_d[ctx] + vt_t'(ctx_cost[ctx]);
      end
    end
  end

  // Floor tree
  vt_t  [NumGroup-1:0] group_min_q;
  logic [NumGroup-1:0] group_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vt_q <= '0;
      group_min_q <= '0;
      group_valid_q <= '0;
      floor_q <= '0;
      floor_valid_q <= 1'b0;
    end else begin
      vt_q <= vt_d;
      for (int unsigned group = 0; group < NumGroup; group++) begin
        logic valid;
        vt_t  least;
        valid = 1'b0;
        least = '0;
        for (int unsigned member = 0; member < GroupSize; member++) begin
          int unsigned ctx;
          ctx = group * GroupSize + member;
          if (in_floor[ctx] && (!valid || vt_less(vt_q[ctx], least))) begin
            valid = 1'b1;
            least = vt_q[ctx];
          end
        end
        group_min_q[group]   <= least;
        group_valid_q[group] <= valid;
      end
      // The floor holds while no context wants entries
      begin
        logic valid;
        vt_t  least;
        valid = 1'b0;
        least = floor_q;
        for (int unsigned group = 0; group < NumGroup; group++) begin
          if (group_valid_q[group] && (!valid || vt_less(group_min_q[group], least))) begin
            valid = 1'b1;
            least = group_min_q[group];
          end
        end
        floor_q <= least;
        if (valid) floor_valid_q <= 1'b1;
      end
    end
  end

  // Counts
  `TG_ASSERT(GrantHeldBounded, held_total_q <= TotalW'(L1MissEntries))
  `TG_ASSERT(GrantHeldCoversBusy, held_total_q >= TotalW'($countones(busy_i)))
  `TG_ASSERT(GrantHeldTotal, held_total_q == TotalW'(held_sum(held_q)))
  `TG_ASSERT(GrantAsideFits, held_total_q + TotalW'(aside_q) <= TotalW'(L1MissEntries))
  `TG_ASSERT_KNOWN(GrantHeldKnown, held_q)

  // Grants
  `TG_ASSERT(GrantReserveAllowed, reserve_i |-> can_reserve_o[reserve_ctx_i])
  `TG_ASSERT(GrantGroupStartAllowed,
             reserve_i && reserve_group_i |-> can_reserve_group_o[reserve_ctx_i])
  `TG_ASSERT(GrantChunkFromAside, chunk_take |-> aside_q != '0)
  `TG_ASSERT(GrantAsideOneLine, reserve_i && reserve_group_i |-> !chunk_more_i)
  `TG_ASSERT(GrantWaitingGroupFirst,
             reserve_i && reserve_group_i && grp_want_valid_q |-> reserve_ctx_i == grp_want_ctx_q)

  // Times
  `TG_ASSERT(GrantFloorStaysValid, floor_valid_q |=> floor_valid_q)
  `TG_ASSERT_KNOWN(GrantTimeKnown, vt_q)

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx_check
    // A later chunk is excused, because the cap can drop after its line started
    `TG_ASSERT(GrantReserveUnderCap,
               reserve_i && reserve_ctx_i == ctx_t'(ctx) && held_q[ctx] != '0 && !chunk_take |->
               held_q[ctx] < $past(
                   miss_cap_i[ctx]
               ))
    // A shared entry goes only to a context within the window, the marked
    // one or a started atomic line
    `TG_ASSERT(GrantSharedWithinWindow,
               reserve_i && reserve_ctx_i == ctx_t'(ctx) && held_q[ctx] != '0 &&
               !(chunk_more_i && chunk_ctx_i == ctx_t'(ctx)) &&
               !(grp_want_valid_q && grp_want_ctx_q == ctx_t'(ctx)) |->
               !$past(
                   reserve_i && reserve_ctx_i == ctx_t'(ctx) ? ahead_after[ctx] : ahead_now[ctx]
               ))
    // Twelve lines either way leaves a margin of four below the wrap
    `TG_ASSERT(GrantLeadBounded,
               floor_valid_q |-> signed_lead(
                   vt_q[ctx], floor_q
               ) < LeadLimit && signed_lead(
                   vt_q[ctx], floor_q
               ) >= -LeadLimit)
  end

endmodule
