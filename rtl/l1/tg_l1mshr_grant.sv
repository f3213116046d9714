// Miss-entry grant of one L1. Every context keeps one entry reserved and takes
// a shared one while it holds fewer than its part, its weight's share of the
// entries that the contexts holding entries may use, and fewer than its cap.
// An entry that no context below its part wants goes to any context. The parts
// come from registered counts over three cycles, and the grants are registered
// from the next cycle's counts.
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
    // The coalescer's output register holds an atomic chunk that is not the
    // last of its line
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
  localparam int unsigned SumW = WeightW + CtxIdxW;
  localparam int unsigned ClaimW = MissCountW + CtxIdxW;
  localparam int unsigned RecipShift = 18;
  localparam int unsigned RecipW = RecipShift + 1;
  localparam int unsigned UnitW = RecipW + MissCountW;
  localparam int unsigned PartW = UnitW + WeightW;
  localparam int unsigned QuietW = 5;

  typedef logic [(1 << SumW)-1:0][RecipW-1:0] recip_table_t;

  // floor(2^RecipShift / sum). Rounding down keeps a product below the true
  // part by less than 480 / 2^18, under the 1/240 by which a part that is not
  // whole exceeds the whole number below it, so the ceiling taken later is exact.
  function automatic recip_table_t make_recip();
    recip_table_t table_out;
    table_out[0] = '0;
    for (int unsigned sum = 1; sum < (1 << SumW); sum++) begin
      table_out[sum] = RecipW'((1 << RecipShift) / sum);
    end
    return table_out;
  endfunction

  localparam recip_table_t Recip = make_recip();

  // Contexts without an entry, added as a tree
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

  // Counts and grants
  //
  // The chunks of an atomic line hold their entries until the line is
  // delivered, so a line starts only with an entry for every chunk. Other
  // contexts could keep the free entries taken for ever, so the first context
  // whose line waits is marked, and until its line starts the other contexts
  // start no line and take a shared entry only while more than a line's worth
  // stay free. Entries then gather for it as misses end, whatever its part.
  logic grp_want_valid_q, grp_want_valid_d;
  ctx_t grp_want_ctx_q, grp_want_ctx_d;
  logic [NumCtx-1:0][MissCountW-1:0] held_q, held_d;
  logic [TotalW-1:0] held_total_q, held_total_d;
  logic [NumCtx-1:0] can_reserve_q, can_reserve_d;
  logic [NumCtx-1:0] can_free_q, can_free_d;
  logic [NumCtx-1:0] can_reserve_group_q, can_reserve_group_d;
  logic [NumCtx-1:0] below_q, below_d;
  logic [CtxIdxW:0] idle_ctx;
  logic shared_free, shared_spare;

  // Parts
  logic [NumCtx-1:0][MissCountW-1:0] limit_q;
  logic [SumW-1:0] weight_sum_q;
  logic [MissCountW-1:0] usable_q;
  logic [ClaimW-1:0] claim_q;
  logic [UnitW-1:0] unit_q;

  // Demand
  logic [NumCtx-1:0] want_q;
  logic [NumCtx-1:0][QuietW-1:0] quiet_q;
  logic took_above, took_above_q, spare_free;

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
    shared_free = TotalW'(L1MissEntries) > held_total_d + TotalW'(idle_ctx);
    shared_spare = TotalW'(L1MissEntries) > held_total_d + TotalW'(idle_ctx) + TotalW'(AtomChunks);

    // The claim sum is two cycles old, so the reservations taken at or above
    // the limit since then count against the spare entries here. Otherwise an
    // entry that frees below a part could go to a context already at its part.
    took_above = reserve_i && !below_q[reserve_ctx_i];
    spare_free = (ClaimW + 1)'(claim_q) + (ClaimW + 1)'(took_above_q) + (ClaimW + 1)'(took_above) <
                 (ClaimW + 1)'(usable_q);

    grp_want_valid_d = grp_want_valid_q;
    grp_want_ctx_d = grp_want_ctx_q;
    if (reserve_i && reserve_group_i && reserve_ctx_i == grp_want_ctx_q) begin
      grp_want_valid_d = 1'b0;
    end else if (!grp_want_valid_q && group_want_i) begin
      grp_want_valid_d = 1'b1;
      grp_want_ctx_d   = reserve_ctx_i;
    end

    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      logic others_wait, marked, room;
      others_wait = grp_want_valid_d && grp_want_ctx_d != ctx_t'(ctx);
      marked = grp_want_valid_d && grp_want_ctx_d == ctx_t'(ctx);
      room = held_d[ctx] < miss_cap_i[ctx] && shared_free && (!others_wait || shared_spare);
      below_d[ctx] = held_d[ctx] < limit_q[ctx];
      can_free_d[ctx] = held_d[ctx] == '0 || room;
      can_reserve_d[ctx] = held_d[ctx] == '0 || (room && (below_d[ctx] || spare_free || marked));
      can_reserve_group_d[ctx] = !others_wait &&
          TotalW'(held_d[ctx]) + TotalW'(AtomChunks) <= TotalW'(miss_cap_i[ctx]) &&
          held_total_d + TotalW'(idle_ctx) + TotalW'(AtomChunks) <=
          TotalW'(L1MissEntries) + TotalW'(held_d[ctx] == '0) &&
          (marked || TotalW'(held_d[ctx]) + TotalW'(AtomChunks) <= TotalW'(limit_q[ctx]));
    end
  end

  // A line whose first chunk started takes its later entries whatever the part
  always_comb begin
    can_reserve_o = can_reserve_q;
    if (chunk_more_i) can_reserve_o[chunk_ctx_i] = can_free_q[chunk_ctx_i];
  end
  assign can_reserve_group_o = can_reserve_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      held_total_q <= '0;
      can_reserve_q <= '1;
      can_free_q <= '1;
      can_reserve_group_q <= '1;
      below_q <= '0;
      took_above_q <= 1'b0;
      grp_want_valid_q <= 1'b0;
      grp_want_ctx_q <= '0;
    end else begin
      grp_want_valid_q <= grp_want_valid_d;
      grp_want_ctx_q <= grp_want_ctx_d;
      held_q <= held_d;
      held_total_q <= held_total_d;
      can_reserve_q <= can_reserve_d;
      can_free_q <= can_free_d;
      can_reserve_group_q <= can_reserve_group_d;
      below_q <= below_d;
      took_above_q <= took_above;
    end
  end

  // Demand. A context wants entries from its last reservation until it has
  // let 32 cycles pass in which it could have reserved one, the CU could have
  // issued it, and nobody reserved.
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

  // Sums over the contexts holding entries, then entries per unit of weight,
  // then each context's limit
  logic [SumW-1:0] weight_sum_d;
  logic [MissCountW-1:0] usable_d;
  logic [ClaimW-1:0] claim_d;
  logic [UnitW-1:0] unit_d;
  logic [NumCtx-1:0][MissCountW-1:0] limit_d;
  logic [NumCtx-1:0][WeightW-1:0] weight;

  // A weight of 0 counts as 1
  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      weight[ctx] = weight_i[ctx] | WeightW'(weight_i[ctx] == '0);
    end
  end

  always_comb begin
    logic [NumCtx-1:0] idle;
    weight_sum_d = '0;
    claim_d = '0;
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      idle[ctx] = held_q[ctx] == '0;
      if (!idle[ctx]) begin
        weight_sum_d += SumW'(weight[ctx]);
        if (want_q[ctx] && limit_q[ctx] > held_q[ctx]) claim_d += ClaimW'(limit_q[ctx]);
        else claim_d += ClaimW'(held_q[ctx]);
      end
    end
    usable_d = MissCountW'(L1MissEntries) - MissCountW'(count_idle(idle));
    unit_d   = UnitW'(usable_q) * UnitW'(Recip[weight_sum_q]);
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      logic [PartW-1:0] part;
      logic [MissCountW-1:0] whole;
      part = PartW'(weight[ctx]) * PartW'(unit_q);
      whole = MissCountW'(part[PartW-1:RecipShift]) + MissCountW'(part[RecipShift-1:0] != '0);
      limit_d[ctx] = whole < miss_cap_i[ctx] ? whole : miss_cap_i[ctx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_sum_q <= '0;
      usable_q <= '0;
      claim_q <= '0;
      unit_q <= '0;
      limit_q <= '0;
    end else begin
      weight_sum_q <= weight_sum_d;
      usable_q <= usable_d;
      claim_q <= claim_d;
      unit_q <= unit_d;
      limit_q <= limit_d;
    end
  end

  `TG_ASSERT(GrantHeldBounded, held_total_q <= TotalW'(L1MissEntries))
  `TG_ASSERT(GrantHeldCoversBusy, held_total_q >= TotalW'($countones(busy_i)))
  `TG_ASSERT(GrantReserveAllowed, reserve_i |-> can_reserve_o[reserve_ctx_i])
  `TG_ASSERT(GrantGroupStartAllowed,
             reserve_i && reserve_group_i |-> can_reserve_group_o[reserve_ctx_i])
  // While a line waits, no other context starts one
  `TG_ASSERT(GrantWaitingGroupFirst,
             reserve_i && reserve_group_i && grp_want_valid_q |-> reserve_ctx_i == grp_want_ctx_q)
  `TG_ASSERT(GrantUsableBounded, usable_q <= MissCountW'(L1MissEntries))
  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_cap_check
    `TG_ASSERT(GrantReserveUnderCap,
               reserve_i && reserve_ctx_i == ctx_t'(ctx) && held_q[ctx] != '0 |-> held_q[ctx] < $past(
                   miss_cap_i[ctx]
               ))
  end
  `TG_ASSERT_KNOWN(GrantHeldKnown, held_q)

endmodule
