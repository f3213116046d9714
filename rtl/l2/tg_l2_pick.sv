// L2 slice pick and pipeline registers
//
// One operation enters every other cycle, taken in turn from the granted park
// places, ready transactions, the message places of the input and the walk
// slot. The operation then moves through S0 (tag read) and S1 (same-line
// checks) to S2, and a message picked behind one of its own context that
// replays in S2 is dropped in S0 and picked again.
module tg_l2_pick
  import tg_pkg::*;
  import tg_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Sources
    input  logic                   park_valid_i,
    input  pipe_op_t               park_op_i,
    output logic                   park_take_o,
    input  logic                   txn_valid_i,
    input  pipe_op_t               txn_op_i,
    output logic                   txn_take_o,
    input  logic                   msg_valid_i,
    input  txn_req_t               msg_i,
    input  logic     [MsgSelW-1:0] msg_idx_i,
    output logic                   msg_issue_o,
    input  logic                   walk_step_valid_i,
    input  ctx_t                   walk_step_ctx_i,
    input  logic     [ L2SetW-1:0] walk_step_set_i,
    output logic                   walk_step_take_o,
    input  logic                   range_step_valid_i,
    input  ctx_t                   range_ctx_i,
    input  logic     [ L2SetW-1:0] range_step_set_i,
    output logic                   range_step_take_o,

    // Replay of a message in S2
    input logic input_rewind_i,

    // Response places
    input  logic rsp_credit_ok_i,
    output logic rsp_reserve_o,

    // Same-line checks in S1
    input logic              cam_wb_hit_i,
    input logic              cam_wb_full_i,
    input logic [WbIdxW-1:0] cam_wb_idx_i,
    input logic              cam_hinv_hit_i,
    input logic              cam_order_hit_i,

    // Stages
    output logic                  s0_valid_o,
    output pipe_op_t              s0_op_o,
    output logic                  s0_kill_o,
    output logic                  s1_valid_o,
    output pipe_op_t              s1_op_o,
    output logic                  s2_valid_o,
    output pipe_op_t              s2_op_o,
    output logic                  s2_wb_hit_o,
    output logic                  s2_wb_full_o,
    output logic     [WbIdxW-1:0] s2_wb_idx_o,
    output logic                  s2_hinv_hit_o,
    output logic                  s2_order_hit_o
);
  `include "tg_assert.svh"

  logic s0_valid_q;
  pipe_op_t s0_op_q;
  logic s1_valid_q;
  pipe_op_t s1_op_q;
  logic s2_valid_q;
  pipe_op_t s2_op_q;
  logic range_turn_q;

  // ---------------------------------------------------------------------------
  // Pick: a granted park place, a ready transaction or the next message

  logic pick_park;
  logic pick_txn;
  logic pick_input;
  logic pick_walk;
  logic pick_any;
  pipe_op_t pick_op;
  logic park_ok;
  logic txn_ok;
  logic input_ok;

  function automatic logic responds(op_kind_e kind);
    return kind == OPK_READ || kind == OPK_FILL;
  endfunction

  logic msg_responds;

  // Only one operation every other cycle; a read needs its response places
  assign msg_responds = responds(msg_i.kind);
  assign park_ok = park_valid_i && (!responds(park_op_i.kind) || rsp_credit_ok_i);
  assign txn_ok = txn_valid_i && (!responds(txn_op_i.kind) || rsp_credit_ok_i);
  assign input_ok = msg_valid_i && (!msg_responds || rsp_credit_ok_i);

  // Granted park places, transactions and new messages take turns: an
  // operation that keeps failing in S2 must not keep out the fill it waits for
  logic [3:0] source_req;
  logic [3:0] source_grant;
  // verilator lint_off UNUSEDSIGNAL
  // The one-hot grant is used, not its index or valid
  logic [1:0] source_idx;
  logic source_any;
  // verilator lint_on UNUSEDSIGNAL

  assign source_req = {walk_step_valid_i || range_step_valid_i, input_ok, txn_ok, park_ok};

  tg_rr_arb #(
      .N(4)
  ) u_source_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (source_req),
      .take_i     (!s0_valid_q),
      .grant_o    (source_grant),
      .grant_idx_o(source_idx),
      .valid_o    (source_any)
  );

  assign pick_park  = !s0_valid_q && source_grant[0];
  assign pick_txn   = !s0_valid_q && source_grant[1];
  assign pick_input = !s0_valid_q && source_grant[2];
  assign pick_walk  = !s0_valid_q && source_grant[3];

  // System-release walks and the range walk take turns at the walk slot
  logic pick_range;
  assign pick_range = pick_walk && range_step_valid_i && (!walk_step_valid_i || range_turn_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_turn_q <= 1'b0;
    end else if (pick_walk) begin
      range_turn_q <= !pick_range;
    end
  end
  assign pick_any = pick_park || pick_txn || pick_input || pick_walk;

  always_comb begin
    pick_op = '0;
    if (pick_park) begin
      pick_op = park_op_i;
    end else if (pick_txn) begin
      pick_op = txn_op_i;
    end else if (pick_range) begin
      pick_op.kind = OPK_WALK;
      pick_op.src = SRC_RANGE;
      pick_op.req.kind = OPK_WALK;
      pick_op.req.ctx = range_ctx_i;
      pick_op.req.line[3+:L2SetW] = range_step_set_i;
    end else if (pick_walk) begin
      // A walk step names its set through the set bits of the line
      pick_op.kind = OPK_WALK;
      pick_op.src = SRC_WALK;
      pick_op.req.kind = OPK_WALK;
      pick_op.req.ctx = walk_step_ctx_i;
      pick_op.req.line[3+:L2SetW] = walk_step_set_i;
    end else begin
      pick_op.kind = msg_i.kind;
      pick_op.src  = SRC_INPUT;
      pick_op.req  = msg_i;
      pick_op.msg  = msg_idx_i;
    end
  end

  assign park_take_o = pick_park;
  assign txn_take_o = pick_txn;
  assign msg_issue_o = pick_input;
  assign walk_step_take_o = pick_walk && !pick_range;
  assign range_step_take_o = pick_range;
  assign rsp_reserve_o = pick_any && responds(pick_op.kind);

  // ---------------------------------------------------------------------------
  // S0: tag read

  logic s0_kill;

  // A message picked behind one of its context that replays is dropped here
  // and picked again
  assign s0_kill = s0_valid_q && s0_op_q.src == SRC_INPUT && input_rewind_i
      && s0_op_q.req.ctx == s2_op_q.req.ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s0_op_q <= '0;
      s1_op_q <= '0;
      s2_op_q <= '0;
    end else begin
      s0_valid_q <= pick_any;
      s1_valid_q <= s0_valid_q && !s0_kill;
      s2_valid_q <= s1_valid_q;
      if (pick_any) begin
        s0_op_q <= pick_op;
      end
      if (s0_valid_q) begin
        s1_op_q <= s0_op_q;
      end
      if (s1_valid_q) begin
        s2_op_q <= s1_op_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S1: same-line checks against the write-back buffer, host invalidations
  // and the ordering of writes

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_wb_hit_o <= 1'b0;
      s2_wb_full_o <= 1'b0;
      s2_wb_idx_o <= '0;
      s2_hinv_hit_o <= 1'b0;
      s2_order_hit_o <= 1'b0;
    end else if (s1_valid_q) begin
      s2_wb_hit_o <= cam_wb_hit_i;
      s2_wb_full_o <= cam_wb_full_i;
      s2_wb_idx_o <= cam_wb_idx_i;
      s2_hinv_hit_o <= cam_hinv_hit_i;
      s2_order_hit_o <= cam_order_hit_i;
    end
  end

  assign s0_valid_o = s0_valid_q;
  assign s0_op_o = s0_op_q;
  assign s0_kill_o = s0_kill;
  assign s1_valid_o = s1_valid_q;
  assign s1_op_o = s1_op_q;
  assign s2_valid_o = s2_valid_q;
  assign s2_op_o = s2_op_q;

  `TG_ASSERT(L2OneOpEveryOtherCycle, s0_valid_q |-> !pick_any)
  `TG_ASSERT(L2PickOneSource, $onehot0({pick_park, pick_txn, pick_input, pick_walk}))
  `TG_ASSERT(L2KillOnlyInput, s0_kill |-> s0_op_q.src == SRC_INPUT)

endmodule
