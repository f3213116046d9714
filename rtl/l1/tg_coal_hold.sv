// Holding queues of the coalescer, one per context, in one RAM. The grouping
// stage pushes an instruction to the front of its context's queue when the
// context has no miss entry or write-cache line for its next line request, and
// the input queue pushes the context's younger instructions to the back. The
// head of a queue goes back into the input queue once its context has the
// resource it waited for and nothing else of the context is in the coalescer.
module tg_coal_hold
  import tg_pkg::*;
  import tg_l1_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Front: an instruction out of the grouping stage
    input logic       park_valid_i,
    input ctx_t       park_ctx_i,
    input hold_need_e park_need_i,
    input logic       park_group_i,
    input hold_t      park_data_i,

    // Back: a younger instruction from the input queue
    input logic  divert_valid_i,
    input ctx_t  divert_ctx_i,
    input hold_t divert_data_i,

    // Resources and coalescer occupancy per context
    input ctx_mask_t entry_ok_i,
    input ctx_mask_t entry_group_ok_i,
    input ctx_mask_t line_ok_i,
    input ctx_mask_t sent_ok_i,
    input ctx_mask_t idle_i,

    // Resumed instruction, held until the input queue takes it
    output logic  out_valid_o,
    output ctx_t  out_ctx_o,
    output hold_t out_data_o,
    input  logic  out_take_i,

    output ctx_mask_t held_o,
    output ctx_mask_t need_line_o
);
  `include "tg_assert.svh"

  localparam int unsigned CountW = HoldIdxW + 1;
  localparam int unsigned CtxIdxW = $clog2(NumCtx);

  logic [NumCtx-1:0][HoldIdxW-1:0] head_q;
  logic [NumCtx-1:0][CountW-1:0] count_q;
  hold_need_e [NumCtx-1:0] need_q;
  ctx_mask_t need_group_q;
  logic out_valid_q;
  ctx_t out_ctx_q;

  // Resume pick
  ctx_mask_t ready;
  // verilator lint_off UNUSEDSIGNAL
  // The index of the grant is enough.
  ctx_mask_t grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [CtxIdxW-1:0] pick;
  logic pick_valid, read;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      held_o[ctx] = count_q[ctx] != '0;
      need_line_o[ctx] = held_o[ctx] && need_q[ctx] == HOLD_LINE;
      ready[ctx] = held_o[ctx] && idle_i[ctx] &&
          (need_q[ctx] == HOLD_NONE ||
           (need_q[ctx] == HOLD_ENTRY && entry_ok_i[ctx] && (!need_group_q[ctx] || entry_group_ok_i[ctx])) ||
           (need_q[ctx] == HOLD_LINE && line_ok_i[ctx]) ||
           (need_q[ctx] == HOLD_SEND && sent_ok_i[ctx]));
    end
  end

  tg_rr_arb #(
      .N(NumCtx)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ready),
      .take_i     (read),
      .grant_o    (grant),
      .grant_idx_o(pick),
      .valid_o    (pick_valid)
  );

  assign read = pick_valid && !out_valid_q;

  // One RAM row per place; a front push goes below the head
  logic we;
  logic [CtxIdxW+HoldIdxW-1:0] waddr;
  hold_t wdata;

  always_comb begin
    we = park_valid_i || divert_valid_i;
    if (park_valid_i) begin
      waddr = {park_ctx_i, head_q[park_ctx_i] - 1'b1};
      wdata = park_data_i;
    end else begin
      waddr = {divert_ctx_i, head_q[divert_ctx_i] + HoldIdxW'(count_q[divert_ctx_i])};
      wdata = divert_data_i;
    end
  end

  tg_ram_1r1w #(
      .Depth(NumCtx * HoldDepth),
      .Width($bits(hold_t))
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (read),
      .raddr_i({ctx_t'(pick), head_q[pick]}),
      .rdata_o(out_data_o),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .wmask_i('1)
  );

  // Queue state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      count_q <= '0;
      need_q <= '{default: HOLD_NONE};
      need_group_q <= '0;
      out_valid_q <= 1'b0;
      out_ctx_q <= '0;
    end else begin
      if (park_valid_i) begin
        head_q[park_ctx_i]  <= head_q[park_ctx_i] - 1'b1;
        count_q[park_ctx_i] <= count_q[park_ctx_i] + 1'b1;
        need_q[park_ctx_i]  <= park_need_i;
        need_group_q[park_ctx_i] <= park_group_i;
      end else if (divert_valid_i) begin
        count_q[divert_ctx_i] <= count_q[divert_ctx_i] + 1'b1;
      end
      if (read) begin
        head_q[pick] <= head_q[pick] + 1'b1;
        count_q[pick] <= count_q[pick] - 1'b1;
        need_q[pick] <= HOLD_NONE;
        need_group_q[pick] <= 1'b0;
        out_valid_q <= 1'b1;
        out_ctx_q <= ctx_t'(pick);
      end else if (out_take_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_ctx_o   = out_ctx_q;

  `TG_ASSERT(HoldOneWrite, !(park_valid_i && divert_valid_i))
  `TG_ASSERT(HoldParkRoom, park_valid_i |-> count_q[park_ctx_i] < CountW'(HoldDepth))
  `TG_ASSERT(HoldDivertRoom, divert_valid_i |-> count_q[divert_ctx_i] < CountW'(HoldDepth))
  `TG_ASSERT(HoldDivertBehind, divert_valid_i |-> count_q[divert_ctx_i] != '0)
  `TG_ASSERT(HoldReadNotWritten, read |-> !(we && waddr[HoldIdxW+:CtxIdxW] == pick))
  `TG_ASSERT(HoldTakeValid, out_take_i |-> out_valid_q)
  `TG_ASSERT_KNOWN(HoldValidKnown, out_valid_o)

endmodule
