// Per-context epoch counters of outstanding write acknowledgments.
// Each context has four counters used in order: one open epoch that new writes
// join and up to three closed ones. A close moves the open epoch to the next
// counter, which must be free, and the oldest closed epoch retires once its
// count is zero. Counters never wrap onto a live epoch and never join two.
module tg_sync_epoch
  import tg_pkg::*;
#(
    parameter int unsigned CountW = 10
) (
    input logic clk_i,
    input logic rst_ni,

    // Writes issued, two sources
    input logic   issue_a_valid_i,
    input ctx_t   issue_a_ctx_i,
    input epoch_t issue_a_epoch_i,
    input logic   issue_b_valid_i,
    input ctx_t   issue_b_ctx_i,
    input epoch_t issue_b_epoch_i,

    // Acknowledgments
    input logic   ack_valid_i,
    input ctx_t   ack_ctx_i,
    input epoch_t ack_epoch_i,

    // Close and retire
    input  ctx_mask_t              close_i,
    output ctx_mask_t              close_ready_o,
    output epoch_t    [NumCtx-1:0] open_epoch_o,
    output ctx_mask_t              retire_o,
    output epoch_t    [NumCtx-1:0] retire_epoch_o,

    // Some write of the context waits for its acknowledgment
    output ctx_mask_t pending_o
);
  `include "tg_assert.svh"

  localparam int unsigned ClosedW = 2;
  localparam int unsigned MaxClosed = NumEpoch - 1;

  typedef logic [CountW-1:0] count_t;

  epoch_t [NumCtx-1:0] open_q;
  logic [NumCtx-1:0][ClosedW-1:0] closed_q;
  count_t [NumCtx-1:0][NumEpoch-1:0] count_q;

  epoch_t [NumCtx-1:0] oldest;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      oldest[ctx] = open_q[ctx] - epoch_t'(closed_q[ctx]);
      close_ready_o[ctx] = (int'(closed_q[ctx]) < MaxClosed);
      retire_o[ctx] = (closed_q[ctx] != '0) && (count_q[ctx][oldest[ctx]] == '0);
      retire_epoch_o[ctx] = oldest[ctx];
      pending_o[ctx] = count_q[ctx] != '0;
    end
  end

  assign open_epoch_o = open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= '0;
      closed_q <= '0;
      count_q  <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        if (close_i[ctx]) begin
          open_q[ctx] <= open_q[ctx] + 1'b1;
        end
        closed_q[ctx] <= closed_q[ctx] + ClosedW'(close_i[ctx]) - ClosedW'(retire_o[ctx]);
        for (int unsigned epoch = 0; epoch < NumEpoch; epoch++) begin
          count_q[ctx][epoch] <= count_q[ctx][epoch] +
              count_t'(issue_a_valid_i && (issue_a_ctx_i == ctx_t'(ctx)) &&
                       (issue_a_epoch_i == epoch_t'(epoch))) +
              count_t'(issue_b_valid_i && (issue_b_ctx_i == ctx_t'(ctx)) &&
                       (issue_b_epoch_i == epoch_t'(epoch))) -
              count_t'(ack_valid_i && (ack_ctx_i == ctx_t'(ctx)) &&
                       (ack_epoch_i == epoch_t'(epoch)));
        end
      end
    end
  end

  // Assertions
  function automatic logic epoch_live(ctx_t ctx, epoch_t epoch);
    return ClosedW'(open_q[ctx] - epoch) <= closed_q[ctx];
  endfunction

  `TG_ASSERT(EpochIssueAOpen, issue_a_valid_i |-> issue_a_epoch_i == open_q[issue_a_ctx_i])
  `TG_ASSERT(EpochIssueBOpen, issue_b_valid_i |-> issue_b_epoch_i == open_q[issue_b_ctx_i])
  `TG_ASSERT(EpochAckLive, ack_valid_i |-> epoch_live(ack_ctx_i, ack_epoch_i))
  `TG_ASSERT(
      EpochAckNoUnderflow,
      ack_valid_i |-> count_q[ack_ctx_i][ack_epoch_i] != '0 || (issue_a_valid_i && issue_a_ctx_i == ack_ctx_i && issue_a_epoch_i == ack_epoch_i) || (issue_b_valid_i && issue_b_ctx_i == ack_ctx_i && issue_b_epoch_i == ack_epoch_i))

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx_assert
    `TG_ASSERT(EpochCloseNeedsFreeCounter, close_i[ctx] |-> close_ready_o[ctx])
    `TG_ASSERT(EpochNextCounterFree,
               close_i[ctx] |-> count_q[ctx][epoch_t'(open_q[ctx]+1'b1)] == '0)
    for (genvar epoch = 0; epoch < NumEpoch; epoch++) begin : g_epoch_assert
      `TG_ASSERT(EpochCountNoOverflow, count_q[ctx][epoch] < count_t'('1) - count_t'(1))
      `TG_ASSERT(EpochFreeCounterEmpty,
                 !epoch_live(ctx_t'(ctx), epoch_t'(epoch)) |-> count_q[ctx][epoch] == '0)
    end
  end

endmodule
