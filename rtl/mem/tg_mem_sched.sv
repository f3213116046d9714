// Per-slice, per-context issue queues of one AXI direction. Contexts are
// ordered by weighted round robin, and a context with requests from both
// slices alternates between them. Each queue is FIFO, so requests of one slice
// and context leave in arrival order. The picked head waits in an issue
// register, so arbitration and the payload mux end at a flop and the AXI ID
// and address FIFO see only registered data.
module tg_mem_sched
  import tg_pkg::*;
  import tg_mem_pkg::*;
#(
    parameter type T = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumCtx-1:0][WeightW-1:0] weight_i,

    // Slice side
    output logic [MemSlices-1:0][NumCtx-1:0] room_o,
    input  logic [MemSlices-1:0]             push_valid_i,
    input  ctx_t [MemSlices-1:0]             push_ctx_i,
    input  T     [MemSlices-1:0]             push_data_i,

    // Queue heads, and heads that may not leave yet
    output T     [MemSlices-1:0][NumCtx-1:0] head_o,
    input  logic [MemSlices-1:0][NumCtx-1:0] block_i,

    // Pick from the queues, a cycle ahead of issue
    output logic pick_valid_o,
    output logic pick_slice_o,
    output T     pick_data_o,

    // Issue
    input  logic issue_ready_i,
    output logic issue_valid_o,
    output logic issue_slice_o,
    output ctx_t issue_ctx_o,
    output T     issue_data_o
);
  `include "tg_assert.svh"

  logic [MemSlices-1:0][NumCtx-1:0] pop;
  logic [MemSlices-1:0][NumCtx-1:0] head_valid;
  logic [MemSlices-1:0][NumCtx-1:0] eligible;
  logic [NumCtx-1:0] ctx_req;
  logic [NumCtx-1:0] ctx_grant;
  ctx_t grant_ctx;
  logic grant_valid;
  logic take;
  logic [NumCtx-1:0] last_slice_q;
  logic pick_slice;
  logic stage_free;
  logic stage_valid_q;
  logic stage_slice_q;
  ctx_t stage_ctx_q;
  T stage_data_q;

  // Queues
  for (genvar slice = 0; slice < MemSlices; slice++) begin : g_slice
    for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx
      logic push;
      assign push = push_valid_i[slice] && (push_ctx_i[slice] == ctx_t'(ctx));

      tg_fifo #(
          .Depth(QueueDepth),
          .T    (T)
      ) u_queue (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (1'b0),
          .in_valid_i (push),
          .in_ready_o (room_o[slice][ctx]),
          .in_data_i  (push_data_i[slice]),
          .out_valid_o(head_valid[slice][ctx]),
          .out_ready_i(pop[slice][ctx]),
          .out_data_o (head_o[slice][ctx]),
          // verilator lint_off PINCONNECTEMPTY
          // occupancy is not needed
          .count_o    ()
          // verilator lint_on PINCONNECTEMPTY
      );

      `TG_ASSERT(SchedPushHasRoom, push |-> room_o[slice][ctx])
    end
  end

  assign eligible = head_valid & ~block_i;

  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      ctx_req[ctx] = eligible[0][ctx] || eligible[1][ctx];
    end
  end

  tg_wrr_arb #(
      .N      (NumCtx),
      .WeightW(WeightW)
  ) u_ctx_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ctx_req),
      .weight_i   (weight_i),
      .take_i     (take),
      .grant_o    (ctx_grant),
      .grant_idx_o(grant_ctx),
      .valid_o    (grant_valid)
  );

  // Slice turn within the context
  always_comb begin
    if (eligible[0][grant_ctx] && eligible[1][grant_ctx]) begin
      pick_slice = !last_slice_q[grant_ctx];
    end else begin
      pick_slice = eligible[1][grant_ctx];
    end
  end

  assign stage_free   = !stage_valid_q || issue_ready_i;
  assign take         = grant_valid && stage_free;
  assign pick_valid_o = take;
  assign pick_slice_o = pick_slice;
  assign pick_data_o  = head_o[pick_slice][grant_ctx];

  // Issue register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (stage_free) begin
      stage_valid_q <= grant_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      stage_slice_q <= pick_slice;
      stage_ctx_q   <= grant_ctx;
      stage_data_q  <= pick_data_o;
    end
  end

  assign issue_valid_o = stage_valid_q;
  assign issue_slice_o = stage_slice_q;
  assign issue_ctx_o   = stage_ctx_q;
  assign issue_data_o  = stage_data_q;

  always_comb begin
    pop = '0;
    if (take) begin
      pop[pick_slice][grant_ctx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_slice_q <= '0;
    end else if (take) begin
      last_slice_q[grant_ctx] <= pick_slice;
    end
  end

  `TG_ASSERT(SchedPickEligible, take |-> eligible[pick_slice][grant_ctx])
  `TG_ASSERT(SchedIssueHeld, issue_valid_o && !issue_ready_i |=> issue_valid_o && $stable
                             ({issue_slice_o, issue_ctx_o}))
  `TG_ASSERT_ONEHOT0(SchedGrantOneHot, ctx_grant)
  `TG_ASSERT_ONEHOT0(SchedPopOneHot, pop)

endmodule
