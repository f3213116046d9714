// L2 slice system-release walks
//
// A system release of context c takes a snapshot of c's dirty-set bits and of
// the write-back entries that hold data of c or of several contexts. The walk
// then sends one step per cycle slot into the pipeline, each step cleaning one
// line of a set in the snapshot, and a set leaves the snapshot once no line in
// it is dirty for c. Every write-back entry that is allocated for data of c or
// of several contexts while the walk runs joins its wait list, which covers
// both the walk's own copies and victims evicted during the walk. The release
// is acknowledged when the snapshot is empty and every entry on the wait list
// has its write response. Each context has its own walk, and the contexts
// take turns by weight.
module tg_l2_walk
  import tg_pkg::*;
  import tg_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NumCtx-1:0][WeightW-1:0] weight_i,

    // A system release accepted in S2
    input  logic                       start_valid_i,
    input  txn_req_t                   start_req_i,
    input  logic     [     L2Sets-1:0] start_sets_i,
    input  logic     [L2WbEntries-1:0] start_wb_i,
    output logic     [     NumCtx-1:0] busy_o,

    // Steps into the pipeline
    output logic              step_valid_o,
    output ctx_t              step_ctx_o,
    output logic [L2SetW-1:0] step_set_o,
    input  logic              step_take_i,

    // Outcome of a step in S2
    input logic step_done_i,
    input logic step_clear_i,

    // Write-back entries
    input logic              wb_alloc_i,
    input logic [WbIdxW-1:0] wb_alloc_idx_i,
    input ctx_t              wb_owner_i,
    input logic              wb_multi_i,
    input logic              wb_done_i,
    input logic [WbIdxW-1:0] wb_done_idx_i,
    input logic              wb_done_err_i,

    // Acknowledgment of a finished release
    output logic     ack_valid_o,
    output rsp_hdr_t ack_o,
    input  logic     ack_ready_i
);
  `include "tg_assert.svh"

  typedef logic [L2WbEntries-1:0] wb_mask_t;

  logic [NumCtx-1:0] active_q;
  logic [NumCtx-1:0][L2Sets-1:0] sets_q;
  wb_mask_t [NumCtx-1:0] wait_q;
  logic [NumCtx-1:0] err_q;
  txn_req_t [NumCtx-1:0] req_q;

  logic cand_valid_q;
  ctx_t cand_ctx_q;
  logic [L2SetW-1:0] cand_set_q;
  logic inflight_q;
  ctx_t inflight_ctx_q;
  logic [L2SetW-1:0] inflight_set_q;

  wb_mask_t done_mask;
  wb_mask_t alloc_mask;

  assign done_mask  = wb_done_i ? wb_mask_t'(1) << wb_done_idx_i : '0;
  assign alloc_mask = wb_alloc_i ? wb_mask_t'(1) << wb_alloc_idx_i : '0;

  // Step candidate: a context by weight, then its first set
  logic [NumCtx-1:0] step_req;
  // verilator lint_off UNUSEDSIGNAL
  // The arbiter's index is used, not its one-hot grant
  logic [NumCtx-1:0] step_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [CtxW-1:0] step_idx;
  logic step_any;
  logic cand_load;
  logic [L2SetW-1:0] first_set;

  for (genvar c = 0; c < NumCtx; c++) begin : g_req
    assign step_req[c] = active_q[c] && sets_q[c] != '0;
  end

  assign cand_load = !cand_valid_q && !inflight_q && step_any;

  tg_wrr_arb #(
      .N      (NumCtx),
      .WeightW(WeightW)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (step_req),
      .weight_i   (weight_i),
      .take_i     (cand_load),
      .grant_o    (step_grant),
      .grant_idx_o(step_idx),
      .valid_o    (step_any)
  );

  always_comb begin
    first_set = '0;
    for (int set = L2Sets - 1; set >= 0; set--) begin
      if (sets_q[step_idx][set]) begin
        first_set = L2SetW'(set);
      end
    end
  end

  assign step_valid_o = cand_valid_q;
  assign step_ctx_o   = cand_ctx_q;
  assign step_set_o   = cand_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_ctx_q <= '0;
      cand_set_q <= '0;
      inflight_q <= 1'b0;
      inflight_ctx_q <= '0;
      inflight_set_q <= '0;
    end else begin
      if (cand_load) begin
        cand_valid_q <= 1'b1;
        cand_ctx_q   <= step_idx;
        cand_set_q   <= first_set;
      end else if (step_take_i) begin
        cand_valid_q <= 1'b0;
      end
      if (step_take_i) begin
        inflight_q <= 1'b1;
        inflight_ctx_q <= cand_ctx_q;
        inflight_set_q <= cand_set_q;
      end else if (step_done_i) begin
        inflight_q <= 1'b0;
      end
    end
  end

  // Finished walks, acknowledged one at a time
  logic [NumCtx-1:0] finished;
  logic ack_any;
  ctx_t ack_ctx;

  for (genvar c = 0; c < NumCtx; c++) begin : g_finished
    assign finished[c] = active_q[c] && sets_q[c] == '0 && wait_q[c] == '0
        && !(inflight_q && inflight_ctx_q == ctx_t'(c));
  end

  always_comb begin
    ack_any = 1'b0;
    ack_ctx = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (finished[c]) begin
        ack_any = 1'b1;
        ack_ctx = ctx_t'(c);
      end
    end
  end

  always_comb begin
    ack_o = '0;
    ack_o.kind = RSP_SYS_RELEASE_ACK;
    ack_o.dst = req_q[ack_ctx].src;
    ack_o.ctx = ack_ctx;
    ack_o.line = req_q[ack_ctx].line;
    ack_o.epoch = req_q[ack_ctx].epoch;
    ack_o.id = req_q[ack_ctx].id;
    ack_o.last = 1'b1;
    ack_o.err = err_q[ack_ctx];
  end

  assign ack_valid_o = ack_any;

  // Walk state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      sets_q <= '0;
      wait_q <= '0;
      err_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (wb_done_i && wb_done_err_i && wait_q[c][wb_done_idx_i]) begin
          err_q[c] <= 1'b1;
        end
        wait_q[c] <= wait_q[c] & ~done_mask;
        if (active_q[c] && (wb_owner_i == ctx_t'(c) || wb_multi_i)) begin
          wait_q[c] <= (wait_q[c] & ~done_mask) | alloc_mask;
        end
      end
      if (step_done_i && step_clear_i) begin
        sets_q[inflight_ctx_q][inflight_set_q] <= 1'b0;
      end
      if (ack_valid_o && ack_ready_i) begin
        active_q[ack_ctx] <= 1'b0;
      end
      if (start_valid_i) begin
        active_q[start_req_i.ctx] <= 1'b1;
        sets_q[start_req_i.ctx] <= start_sets_i;
        wait_q[start_req_i.ctx] <= start_wb_i & ~done_mask;
        err_q[start_req_i.ctx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_valid_i) begin
      req_q[start_req_i.ctx] <= start_req_i;
    end
  end

  assign busy_o = active_q;

  `TG_ASSERT(L2WalkStartIdle, start_valid_i |-> !active_q[start_req_i.ctx])
  `TG_ASSERT(L2WalkTakeValid, step_take_i |-> step_valid_o && !inflight_q)
  `TG_ASSERT(L2WalkDoneInFlight, step_done_i |-> inflight_q)
  `TG_ASSERT(L2WalkStepActive,
             step_valid_o |-> active_q[step_ctx_o] && sets_q[step_ctx_o][step_set_o])
  `TG_ASSERT(L2WalkNoAllocAtStart, start_valid_i |-> !wb_alloc_i)
  `TG_ASSERT_KNOWN(L2WalkAckValidKnown, ack_valid_o)

endmodule
