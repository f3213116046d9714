// Formal harness of tg_wfq: grant shape and freshness, and the pick's minimum
// with the span of the virtual times that the wrap-safe order needs
module tg_wfq_formal #(
    parameter  int unsigned N          = 4,
    parameter  int unsigned WeightW    = 2,
    parameter  int unsigned VtW        = 9,
    parameter  int unsigned BeatUnit   = 4,
    parameter  int unsigned AheadLimit = 32,
    // The span and the pick's minimum hold only together, so they are
    // checked as a pair
    parameter  bit          CheckSpan  = 1'b1,
    parameter  bit          LateAccept = 1'b0,
    parameter  bit          LateCharge = 1'b0,
    localparam int unsigned IdxW       = $clog2(N),
    localparam int unsigned MaxBeats   = 4
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic [N-1:0]              eligible_i,
    input logic [N-1:0]              waiting_i,
    input logic [N-1:0][WeightW-1:0] weight_i,
    input logic                      take_i,
    input logic [             2:0]   accept_beats_i,
    input logic                      charge_valid_i,
    input logic [          IdxW-1:0] charge_ctx_i,
    input logic [             2:0]   charge_beats_i
);
  typedef logic [VtW-1:0] vt_t;

  localparam int unsigned Quantum = MaxBeats * BeatUnit;
  localparam int unsigned SpanHigh = AheadLimit + 4 * Quantum;
  localparam int unsigned SpanLow = SpanHigh + AheadLimit;

  logic grant_valid;
  logic [N-1:0] grant;
  logic [IdxW-1:0] grant_ctx;
  logic accept;

  // Reset in the first cycle only
  logic started_q;

  tg_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o(started_q)
  );

  always_comb begin
    assume (accept_beats_i <= 3'(MaxBeats));
    assume (charge_beats_i <= 3'(MaxBeats));
  end

  assign accept = take_i && grant_valid;

  tg_wfq #(
      .N         (N),
      .WeightW   (WeightW),
      .VtW       (VtW),
      .BeatUnit  (BeatUnit),
      .AheadLimit(AheadLimit),
      .LateAccept(LateAccept),
      .LateCharge(LateCharge)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .eligible_i    (eligible_i),
      .waiting_i     (waiting_i),
      .weight_i      (weight_i),
      .grant_valid_o (grant_valid),
      .grant_o       (grant),
      .grant_ctx_o   (grant_ctx),
      .accept_i      (accept),
      .accept_bytes_i({accept_beats_i, 5'd0}),
      .charge_valid_i(charge_valid_i),
      .charge_ctx_i  (charge_ctx_i),
      .charge_bytes_i({charge_beats_i, 5'd0})
  );

  function automatic logic vt_less(vt_t left, vt_t right);
    vt_t diff;
    diff = left - right;
    return diff[VtW-1];
  endfunction

  // Eligibility and virtual times of the two cycles before
  logic [N-1:0] eligible1_q, eligible2_q;
  vt_t [N-1:0] vt1_q, vt2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible1_q <= '0;
      eligible2_q <= '0;
      vt1_q       <= '0;
      vt2_q       <= '0;
    end else begin
      eligible1_q <= eligible_i;
      eligible2_q <= eligible1_q;
      vt1_q       <= dut.vt_q;
      vt2_q       <= vt1_q;
    end
  end

  // The pick is the lowest eligible time of its sample, the lowest index on
  // a tie, and exists exactly when some context was eligible then
  logic [N-1:0] pick_beaten;

  always_comb begin
    for (int unsigned ctx = 0; ctx < N; ctx++) begin
      pick_beaten[ctx] = eligible2_q[ctx] && (vt_less(vt2_q[ctx], dut.pick_q.vt) ||
          (vt2_q[ctx] == dut.pick_q.vt && IdxW'(ctx) < dut.pick_q.ctx));
    end
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      wfq_grant_eligible : assert (!grant_valid || eligible_i[grant_ctx]);
      wfq_grant_onehot : assert ((grant & (grant - 1'b1)) == '0);
      wfq_grant_index : assert (grant_valid == (grant != '0) && (!grant_valid || grant[grant_ctx]));
      wfq_grant_fresh : assert (!grant_valid || dut.pick_q.vt == dut.vt_q[dut.pick_q.ctx]);
      if (CheckSpan) begin
        wfq_now_monotonic : assert (!vt_less(dut.now_d, dut.now_q));
      end
      if (CheckSpan && started_q) begin
        wfq_pick_valid : assert (dut.pick_q.valid == (eligible2_q != '0));
        wfq_pick_lowest : assert (!dut.pick_q.valid || pick_beaten == '0);
        wfq_pick_eligible : assert (!dut.pick_q.valid || eligible2_q[dut.pick_q.ctx]);
        wfq_pick_time : assert (!dut.pick_q.valid || dut.pick_q.vt == vt2_q[dut.pick_q.ctx]);
      end
    end
  end

  // A candidate in the tree still holds its context's time unless that
  // context was charged since the sample, and a clear ahead flag bounds the
  // lead
  for (genvar group = 0; group < (N >> (IdxW / 2)); group++) begin : g_group
    always_ff @(posedge clk_i) begin
      if (rst_ni && dut.group_q[group].valid && !dut.charged1_q[dut.group_q[group].ctx]) begin
        wfq_group_time : assert (dut.group_q[group].vt == dut.vt_q[dut.group_q[group].ctx]);
      end
    end
  end

  for (genvar ctx = 0; ctx < N; ctx++) begin : g_context
    always_ff @(posedge clk_i) begin
      if (rst_ni && CheckSpan) begin
        wfq_ahead_flag : assert (dut.ahead_q[ctx] ||
                                 vt_less(dut.vt_q[ctx], dut.now_q + vt_t'(AheadLimit + 2 * Quantum)));
        wfq_span_low : assert (!vt_less(dut.vt_q[ctx], dut.now_q - vt_t'(SpanLow)));
        wfq_span_high : assert (vt_less(dut.vt_q[ctx], dut.now_q + vt_t'(SpanHigh)));
        wfq_idle_floor : assert (eligible_i[ctx] || waiting_i[ctx] ||
                                 !vt_less(dut.vt_d[ctx] + dut.quantum[ctx], dut.now_d));
        wfq_wait_floor : assert (eligible_i[ctx] ||
                                 !vt_less(dut.vt_d[ctx] + vt_t'(AheadLimit), dut.now_d));
      end
    end
  end

endmodule
