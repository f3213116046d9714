// L2 slice range flush and invalidate
//
// A start from tg_csr is turned into a mask of the sets that the range can
// touch in this slice (only the sets dirty for the context when the operation
// only flushes). We then send one step per pipeline slot, each step acting on
// one line of a set, without waiting for earlier steps, and put a set back in
// the mask when its step reports more lines to do. Write-back entries that
// hold data of the context, or are allocated for it while we run, and the
// back-invalidations we send, are waited for before the slice reports done.
module tg_l2_range
  import tg_pkg::*;
  import tg_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input range_cmd_t                          cmd_i,
    input logic       [NumCtx-1:0][L2Sets-1:0] dirty_sets_i,

    // Operation for the tag compare
    output line_addr_t base_o,
    output line_addr_t limit_o,
    output ctx_t       ctx_o,
    output logic       flush_o,
    output logic       invalidate_o,

    // Steps into the pipeline
    output logic              step_valid_o,
    output logic [L2SetW-1:0] step_set_o,
    input  logic              step_take_i,

    // Outcome of a step in S2
    input logic              step_done_i,
    input logic [L2SetW-1:0] step_done_set_i,
    input logic              step_more_i,

    // Write-back entries
    input logic       [L2WbEntries-1:0] wb_used_i,
    input ctx_t       [L2WbEntries-1:0] wb_used_owner_i,
    input logic       [L2WbEntries-1:0] wb_used_multi_i,
    input logic                         wb_alloc_i,
    input logic       [     WbIdxW-1:0] wb_alloc_idx_i,
    input ctx_t                         wb_owner_i,
    input logic                         wb_multi_i,
    input logic                         wb_done_i,
    input logic       [     WbIdxW-1:0] wb_done_idx_i,
    input logic                         wb_done_err_i,

    // Back-invalidations
    input logic probe_sent_i,
    input logic probe_done_i,

    output range_done_t done_o
);
  `include "tg_assert.svh"

  localparam int unsigned SetLineW = LineAddrW - 3;
  localparam int unsigned InflightW = 2;
  localparam int unsigned ProbeCountW = $clog2(L2TxnReserved + 1);

  typedef enum logic [1:0] {
    RANGE_IDLE = 2'd0,
    RANGE_SPAN = 2'd1,
    RANGE_MASK = 2'd2,
    RANGE_WALK = 2'd3
  } range_state_e;

  typedef logic [L2WbEntries-1:0] wb_mask_t;

  range_state_e state_q;
  line_addr_t base_q;
  line_addr_t limit_q;
  ctx_t ctx_q;
  logic flush_q;
  logic invalidate_q;
  logic empty_q;
  logic every_set_q;
  logic [L2SetW-1:0] first_q;
  logic [L2SetW-1:0] span_q;
  logic [L2Sets-1:0] sets_q;
  logic cand_valid_q;
  logic [L2SetW-1:0] cand_set_q;
  logic [InflightW-1:0] inflight_q;
  wb_mask_t wait_q;
  logic err_q;
  logic [ProbeCountW-1:0] probes_q;

  logic start;
  wb_mask_t done_mask;
  wb_mask_t alloc_mask;
  wb_mask_t start_wb;
  logic alloc_of_ctx;

  assign start = cmd_i.start;
  assign done_mask = wb_done_i ? wb_mask_t'(1) << wb_done_idx_i : '0;
  assign alloc_mask = wb_alloc_i ? wb_mask_t'(1) << wb_alloc_idx_i : '0;

  // Entries that hold data of the context
  for (genvar w = 0; w < L2WbEntries; w++) begin : g_start_wb
    assign start_wb[w] = wb_used_i[w] && (wb_used_owner_i[w] == cmd_i.ctx || wb_used_multi_i[w]);
  end

  assign alloc_of_ctx = wb_owner_i == (start ? cmd_i.ctx : ctx_q) || wb_multi_i;

  // Span of set indices the range covers
  logic [SetLineW-1:0] set_span;
  assign set_span = limit_q[LineAddrW-1:3] - base_q[LineAddrW-1:3];

  logic [L2Sets-1:0] start_sets;

  always_comb begin
    for (int unsigned set = 0; set < L2Sets; set++) begin
      logic [L2SetW-1:0] offset;
      offset = L2SetW'(set) - first_q;
      start_sets[set] = !empty_q && (every_set_q || offset <= span_q)
          && (invalidate_q || dirty_sets_i[ctx_q][set]);
    end
  end

  // Next set: the lowest one still to visit
  logic [L2SetW-1:0] first_set;
  logic cand_load;

  always_comb begin
    first_set = '0;
    for (int set = L2Sets - 1; set >= 0; set--) begin
      if (sets_q[set]) begin
        first_set = L2SetW'(set);
      end
    end
  end

  assign cand_load = state_q == RANGE_WALK && !cand_valid_q && sets_q != '0;

  logic finished;
  assign finished = state_q == RANGE_WALK && sets_q == '0 && !cand_valid_q && inflight_q == '0
      && wait_q == '0 && probes_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RANGE_IDLE;
      ctx_q <= '0;
      flush_q <= 1'b0;
      invalidate_q <= 1'b0;
      empty_q <= 1'b0;
      every_set_q <= 1'b0;
      first_q <= '0;
      span_q <= '0;
      sets_q <= '0;
      cand_valid_q <= 1'b0;
      cand_set_q <= '0;
      inflight_q <= '0;
      wait_q <= '0;
      err_q <= 1'b0;
      probes_q <= '0;
    end else begin
      unique case (state_q)
        RANGE_IDLE: begin
          if (start) begin
            state_q <= RANGE_SPAN;
            ctx_q <= cmd_i.ctx;
            flush_q <= cmd_i.flush;
            invalidate_q <= cmd_i.invalidate;
          end
        end
        RANGE_SPAN: begin
          state_q <= RANGE_MASK;
          empty_q <= base_q > limit_q;
          every_set_q <= set_span >= SetLineW'(L2Sets);
          first_q <= base_q[3+:L2SetW];
          span_q <= set_span[L2SetW-1:0];
        end
        RANGE_MASK: begin
          state_q <= RANGE_WALK;
          sets_q  <= start_sets;
        end
        RANGE_WALK: begin
          if (finished) begin
            state_q <= RANGE_IDLE;
          end
        end
        default: state_q <= RANGE_IDLE;
      endcase

      // Steps: a set leaves the mask when its step is picked and comes back
      // if the step found more to do
      if (cand_load) begin
        cand_valid_q <= 1'b1;
        cand_set_q <= first_set;
        sets_q[first_set] <= 1'b0;
      end else if (step_take_i) begin
        cand_valid_q <= 1'b0;
      end
      if (step_done_i && step_more_i) begin
        sets_q[step_done_set_i] <= 1'b1;
      end
      inflight_q <= inflight_q + InflightW'(step_take_i) - InflightW'(step_done_i);

      // Write-backs to wait for, and their errors
      if (wb_done_i && wb_done_err_i && wait_q[wb_done_idx_i]) begin
        err_q <= 1'b1;
      end
      wait_q <= wait_q & ~done_mask;
      if ((start || state_q != RANGE_IDLE) && (start ? cmd_i.flush : flush_q) && alloc_of_ctx) begin
        wait_q <= (wait_q & ~done_mask) | alloc_mask;
      end
      if (start) begin
        err_q <= 1'b0;
        if (cmd_i.flush) begin
          wait_q <= (start_wb & ~done_mask) | (alloc_of_ctx ? alloc_mask : '0);
        end
      end

      probes_q <= probes_q + ProbeCountW'(probe_sent_i) - ProbeCountW'(probe_done_i);
    end
  end

  // The bounds need no reset: they are loaded by every start
  always_ff @(posedge clk_i) begin
    if (start && state_q == RANGE_IDLE) begin
      base_q  <= cmd_i.base;
      limit_q <= cmd_i.limit;
    end
  end

  assign base_o = base_q;
  assign limit_o = limit_q;
  assign ctx_o = ctx_q;
  assign flush_o = flush_q;
  assign invalidate_o = invalidate_q;
  assign step_valid_o = cand_valid_q;
  assign step_set_o = cand_set_q;
  assign done_o = '{done: finished, err: err_q};

  `TG_ASSERT(L2RangeStartIdle, start |-> state_q == RANGE_IDLE)
  `TG_ASSERT(L2RangeTakeValid, step_take_i |-> step_valid_o)
  `TG_ASSERT(L2RangeDoneInFlight, step_done_i |-> inflight_q != '0)
  `TG_ASSERT(L2RangeInflightBound, inflight_q < InflightW'(3))
  `TG_ASSERT(L2RangeProbeBound, probes_q <= ProbeCountW'(L2TxnReserved))
  `TG_ASSERT(L2RangeProbeDoneSent, probe_done_i |-> probes_q != '0 || probe_sent_i)
  `TG_ASSERT(L2RangeStepWalking, step_valid_o |-> state_q == RANGE_WALK)
  `TG_ASSERT(L2RangeMoreNotPending, step_done_i && step_more_i |-> !sets_q[step_done_set_i])
  `TG_ASSERT_KNOWN(L2RangeDoneKnown, done_o.done)

endmodule
