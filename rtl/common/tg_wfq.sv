// Weighted fair queueing by virtual time. Every context's virtual time grows
// by the bytes charged to it times a per-weight constant, and the eligible
// context with the lowest time gets the grant. A context that is not eligible
// is pulled up to one quantum behind the scheduler's time, so it cannot bank
// credit while idle. A context that is not eligible only because it waits for
// a shared resource is marked waiting and keeps its time, so it is served in
// order once the resource frees. The minimum comes from a two-stage
// registered tree, so a grant reflects the eligibility and times of two
// cycles earlier. With LateAccept or LateCharge set, that port is registered
// and its charge lands a cycle later, which keeps a deep accept or charge
// off the virtual-time adders.
module tg_wfq #(
    parameter  int unsigned N          = 16,
    parameter  int unsigned WeightW    = 4,
    parameter  int unsigned BytesW     = 8,
    parameter  int unsigned BeatBytes  = 32,
    parameter  int unsigned MaxBeats   = 4,
    parameter  int unsigned VtW        = 25,
    // Virtual time of one beat at weight 1
    parameter  int unsigned BeatUnit   = 8192,
    // A context this far ahead of the scheduler's virtual time takes no charge
    parameter  int unsigned AheadLimit = 1 << 22,
    parameter  bit          LateAccept = 1'b0,
    parameter  bit          LateCharge = 1'b0,
    localparam int unsigned IdxW       = $clog2(N)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [N-1:0]              eligible_i,
    input logic [N-1:0]              waiting_i,
    input logic [N-1:0][WeightW-1:0] weight_i,

    output logic            grant_valid_o,
    output logic [   N-1:0] grant_o,
    output logic [IdxW-1:0] grant_ctx_o,

    // Charge of the granted context, in the cycle it takes the grant
    input logic              accept_i,
    input logic [BytesW-1:0] accept_bytes_i,

    // Charge of any context, such as a write-back charged to its dirty owner
    input logic              charge_valid_i,
    input logic [  IdxW-1:0] charge_ctx_i,
    input logic [BytesW-1:0] charge_bytes_i
);
  `include "tg_assert.svh"

  localparam int unsigned NumWeight = 1 << WeightW;
  localparam int unsigned BeatW = $clog2(MaxBeats + 1);
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned CostW = $clog2(MaxBeats * BeatUnit + 1);
  localparam int unsigned FirstLevels = IdxW / 2;
  localparam int unsigned NumGroup = N >> FirstLevels;

  typedef logic [VtW-1:0] vt_t;
  typedef logic [CostW-1:0] cost_t;
  typedef cost_t [NumWeight-1:0][MaxBeats:0] cost_table_t;

  typedef struct packed {
    logic valid;
    logic [IdxW-1:0] ctx;
    vt_t vt;
  } cand_t;

  // Cost of 0 to MaxBeats beats per weight, rounded to the nearest unit. A
  // weight of 0 counts as 1.
  function automatic cost_table_t make_costs();
    cost_table_t table_out;
    for (int unsigned weight = 0; weight < NumWeight; weight++) begin
      int unsigned divisor;
      int unsigned per_beat;
      divisor  = (weight == 0) ? 1 : weight;
      per_beat = (BeatUnit + divisor / 2) / divisor;
      for (int unsigned beats = 0; beats <= MaxBeats; beats++) begin
        table_out[weight][beats] = cost_t'(beats * per_beat);
      end
    end
    return table_out;
  endfunction

  localparam cost_table_t Cost = make_costs();

  // Wrap-safe order: every virtual time stays within half the range of the
  // scheduler's, so the sign of the difference decides
  function automatic logic vt_less(vt_t left, vt_t right);
    vt_t diff;
    diff = left - right;
    return diff[VtW-1];
  endfunction

  // The left input holds the lower contexts and wins a tie
  function automatic cand_t better(cand_t left, cand_t right);
    return (left.valid && (!right.valid || !vt_less(right.vt, left.vt))) ? left : right;
  endfunction

  function automatic cost_t beat_cost(logic [WeightW-1:0] weight, logic [BytesW-1:0] bytes);
    return Cost[weight][BeatW'(bytes>>BeatShift)];
  endfunction

  vt_t [N-1:0] vt_q, vt_d;
  vt_t now_q, now_d;
  logic [N-1:0] ahead_q;
  cand_t [NumGroup-1:0] group_q;
  cand_t pick_q;
  logic [N-1:0] charged;
  vt_t [N-1:0] quantum;
  logic [N-1:0] eligible1_q, charged1_q, charged2_q;
  cost_t accept_cost, charge_cost;

  // Charges as they land, in the cycle of the port or a cycle later
  logic take_accept_valid, take_charge_valid;
  logic [IdxW-1:0] take_accept_ctx, take_charge_ctx;
  logic [BytesW-1:0] take_accept_bytes, take_charge_bytes;
  vt_t take_accept_vt;
  logic [N-1:0] pending;

  if (LateAccept) begin : g_late_accept
    logic valid_q;
    logic [IdxW-1:0] ctx_q;
    logic [BytesW-1:0] bytes_q;
    vt_t start_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
        ctx_q   <= '0;
        bytes_q <= '0;
        start_q <= '0;
      end else begin
        valid_q <= accept_i;
        ctx_q   <= pick_q.ctx;
        bytes_q <= accept_bytes_i;
        start_q <= pick_q.vt;
      end
    end

    assign take_accept_valid = valid_q;
    assign take_accept_ctx = ctx_q;
    assign take_accept_bytes = bytes_q;
    assign take_accept_vt = start_q;
  end else begin : g_accept
    assign take_accept_valid = accept_i;
    assign take_accept_ctx = pick_q.ctx;
    assign take_accept_bytes = accept_bytes_i;
    assign take_accept_vt = pick_q.vt;
  end

  if (LateCharge) begin : g_late_charge
    logic valid_q;
    logic [IdxW-1:0] ctx_q;
    logic [BytesW-1:0] bytes_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
        ctx_q   <= '0;
        bytes_q <= '0;
      end else begin
        valid_q <= charge_valid_i;
        ctx_q   <= charge_ctx_i;
        bytes_q <= charge_bytes_i;
      end
    end

    assign take_charge_valid = valid_q;
    assign take_charge_ctx = ctx_q;
    assign take_charge_bytes = bytes_q;
  end else begin : g_charge
    assign take_charge_valid = charge_valid_i;
    assign take_charge_ctx = charge_ctx_i;
    assign take_charge_bytes = charge_bytes_i;
  end

  // A context whose late charge lands this cycle was picked on its time
  // before that charge, so its pick is stale as well
  always_comb begin
    pending = '0;
    if (LateAccept && take_accept_valid) pending[take_accept_ctx] = 1'b1;
    if (LateCharge && take_charge_valid) pending[take_charge_ctx] = 1'b1;
  end

  // First stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
    end else begin
      cand_t [N-1:0] node;
      for (int unsigned ctx = 0; ctx < N; ctx++) begin
        node[ctx] = '{valid: eligible_i[ctx], ctx: IdxW'(ctx), vt: vt_q[ctx]};
      end
      for (int unsigned width = N / 2; width >= NumGroup; width /= 2) begin
        for (int unsigned index = 0; index < width; index++) begin
          node[index] = better(node[2*index], node[2*index+1]);
        end
      end
      group_q <= node[NumGroup-1:0];
    end
  end

  // Second stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
    end else begin
      cand_t [NumGroup-1:0] node;
      node = group_q;
      for (int unsigned width = NumGroup / 2; width >= 1; width /= 2) begin
        for (int unsigned index = 0; index < width; index++) begin
          node[index] = better(node[2*index], node[2*index+1]);
        end
      end
      pick_q <= node[0];
    end
  end

  // Freshness of the pick. Its virtual time was sampled two cycles ago, so
  // we drop it if its context was charged in either of those cycles or was
  // not eligible in the cycle between (and so may have been pulled up). The
  // tree offers the context again two cycles later if it is still lowest, so
  // one context takes at most one grant every three cycles, or every four
  // with LateAccept.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible1_q <= '0;
      charged1_q  <= '0;
      charged2_q  <= '0;
    end else begin
      eligible1_q <= eligible_i;
      charged1_q  <= charged;
      charged2_q  <= charged1_q;
    end
  end

  assign grant_valid_o = pick_q.valid && eligible_i[pick_q.ctx] && eligible1_q[pick_q.ctx] &&
      !charged1_q[pick_q.ctx] && !charged2_q[pick_q.ctx] && !pending[pick_q.ctx];
  assign grant_ctx_o = pick_q.ctx;
  assign grant_o = grant_valid_o ? (N'(1) << pick_q.ctx) : '0;

  // Charges
  assign accept_cost = beat_cost(weight_i[take_accept_ctx], take_accept_bytes);
  assign charge_cost = beat_cost(weight_i[take_charge_ctx], take_charge_bytes);

  // The scheduler's virtual time follows the start of every grant taken
  assign now_d = (take_accept_valid && vt_less(now_q, take_accept_vt)) ? take_accept_vt : now_q;

  // A context without work is held at most one quantum behind the new
  // virtual time, and a waiting one at most AheadLimit behind, which keeps
  // its order for any wait we expect and still bounds the span. We compare
  // the time plus the lag against now_d rather than subtract first, which
  // keeps one carry chain off the path.
  always_comb begin
    for (int unsigned ctx = 0; ctx < N; ctx++) begin
      logic take_accept, take_charge;
      vt_t sum, lag;
      take_accept = take_accept_valid && (take_accept_ctx == IdxW'(ctx));
      take_charge = take_charge_valid && (take_charge_ctx == IdxW'(ctx));
      charged[ctx] = take_accept || take_charge;
      quantum[ctx] = vt_t'(Cost[weight_i[ctx]][MaxBeats]);
      lag = waiting_i[ctx] ? vt_t'(AheadLimit) : quantum[ctx];
      sum = vt_q[ctx];
      if (!ahead_q[ctx]) begin
        sum = sum + (take_accept ? vt_t'(accept_cost) : '0) + (take_charge ? vt_t'(charge_cost) : '0);
      end
      vt_d[ctx] = (!eligible_i[ctx] && vt_less(sum + lag, now_d)) ? now_d - lag : sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vt_q    <= '0;
      now_q   <= '0;
      ahead_q <= '0;
    end else begin
      vt_q  <= vt_d;
      now_q <= now_d;
      for (int unsigned ctx = 0; ctx < N; ctx++) begin
        ahead_q[ctx] <= !vt_less(vt_q[ctx] - vt_t'(AheadLimit), now_q);
      end
    end
  end

  `TG_ASSERT_INIT(WfqSizePowerOfTwo, (N >= 4) && (N == (1 << IdxW)))
  `TG_ASSERT_INIT(WfqRoomForSpan, (3 * AheadLimit + 9 * MaxBeats * BeatUnit) < (1 << (VtW - 1)))

  `TG_ASSERT(WfqGrantEligible, grant_valid_o |-> eligible_i[grant_ctx_o])
  `TG_ASSERT_ONEHOT0(WfqGrantOneHot, grant_o)
  `TG_ASSERT(WfqGrantIndex, grant_valid_o |-> grant_o[grant_ctx_o])
  `TG_ASSERT(WfqAcceptGranted, accept_i |-> grant_valid_o)
  `TG_ASSERT(WfqGrantFresh, grant_valid_o |-> pick_q.vt == vt_q[pick_q.ctx])
  `TG_ASSERT(
      WfqAcceptBeats,
      accept_i |-> accept_bytes_i[BeatShift-1:0] == '0 && accept_bytes_i <= BytesW'(MaxBeats * BeatBytes))
  `TG_ASSERT(
      WfqChargeBeats,
      charge_valid_i |-> charge_bytes_i[BeatShift-1:0] == '0 && charge_bytes_i <= BytesW'(MaxBeats * BeatBytes))
  `TG_ASSERT(WfqNowMonotonic, !vt_less(now_d, now_q))
  `TG_ASSERT_KNOWN(WfqGrantKnown, {grant_valid_o, grant_ctx_o})

  // Span of the virtual times around the scheduler's, which the wrap-safe
  // order relies on. A waiting context that turns eligible may see the
  // scheduler jump by SpanHigh before its first grant.
  localparam int unsigned SpanHigh = AheadLimit + 4 * MaxBeats * BeatUnit;
  localparam int unsigned SpanLow = SpanHigh + AheadLimit;

  for (genvar ctx = 0; ctx < N; ctx++) begin : g_span
    `TG_ASSERT(WfqSpanLow, !vt_less(vt_q[ctx], now_q - vt_t'(SpanLow)))
    `TG_ASSERT(WfqSpanHigh, vt_less(vt_q[ctx], now_q + vt_t'(SpanHigh)))
    `TG_ASSERT(WfqIdleFloor, !eligible_i[ctx] && !waiting_i[ctx] |-> !vt_less(vt_d[ctx] + quantum[ctx], now_d))
    `TG_ASSERT(WfqWaitFloor, !eligible_i[ctx] |-> !vt_less(vt_d[ctx] + vt_t'(AheadLimit), now_d))
  end

endmodule
