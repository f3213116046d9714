// Release count of atomics and SC with rel at device or system scope. Their
// release step answers nothing, so each such instruction is counted at its
// last response beat, timed from its transfer. Every context has a small table
// of these instructions, found by wavefront and tag, each counting the beats
// its line requests still owe. The beats can return in any order, so an
// instruction ends once its last line request has left the coalescer and its
// owed count reaches zero. A context takes no new instruction while its table
// could not hold one more.
module tg_l1_amorel
  import tg_pkg::*;
#(
    parameter int unsigned Slots = 4,
    parameter int unsigned LatencyW = 24
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [LatencyW-1:0] now_i,

    // Instructions taken from the CU port
    input logic   cu_req_take_i,
    input op_e    cu_req_op_i,
    input scope_e cu_req_scope_i,
    input logic   cu_req_rel_i,
    input ctx_t   cu_req_ctx_i,

    // Line requests leaving the coalescer; beat marks one that owes a beat
    input logic       lreq_take_i,
    input op_e        lreq_op_i,
    input scope_e     lreq_scope_i,
    input logic       lreq_rel_i,
    input ctx_t       lreq_ctx_i,
    input wave_t      lreq_wave_i,
    input instr_tag_t lreq_tag_i,
    input logic       lreq_first_i,
    input logic       lreq_last_i,
    input logic       lreq_beat_i,
    // Start of the context's latest release, when the first line request leaves
    input logic [LatencyW-1:0] lreq_start_i,

    // Beats taken by the CU
    input logic       rsp_take_i,
    input op_e        rsp_op_i,
    input ctx_t       rsp_ctx_i,
    input wave_t      rsp_wave_i,
    input instr_tag_t rsp_tag_i,

    output ctx_mask_t room_o,

    // Release finished, in the cycle after its last beat
    output rel_evt_t evt_o
);
  `include "tg_assert.svh"

  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned CountW = $clog2(Slots + 1);
  localparam int unsigned OwedW = $clog2(NumLane + 1);

  function automatic logic counted(op_e op, scope_e scope, logic rel);
    return rel && (op == OP_ATOMIC || op == OP_SC) && (scope == SCOPE_DEVICE || scope == SCOPE_SYSTEM);
  endfunction

  logic [NumCtx-1:0][Slots-1:0] busy_q, sent_q, system_q;
  logic [NumCtx-1:0][Slots-1:0][OwedW-1:0] owed_q;
  wave_t [NumCtx-1:0][Slots-1:0] wave_q;
  instr_tag_t [NumCtx-1:0][Slots-1:0] tag_q;
  logic [NumCtx-1:0][Slots-1:0][LatencyW-1:0] start_q;
  // Accepted instructions whose first line request has not left yet
  logic [NumCtx-1:0][CountW-1:0] pending_q;

  logic accept, open, step, beat;
  logic [Slots-1:0] open_match, beat_match, free;
  logic [SlotW-1:0] free_slot, step_slot, beat_slot;
  logic finish;

  assign accept = cu_req_take_i && counted(cu_req_op_i, cu_req_scope_i, cu_req_rel_i);
  assign open = lreq_take_i && lreq_first_i && counted(lreq_op_i, lreq_scope_i, lreq_rel_i);
  assign step = lreq_take_i && counted(lreq_op_i, lreq_scope_i, lreq_rel_i);
  assign beat = rsp_take_i && (rsp_op_i == OP_ATOMIC || rsp_op_i == OP_SC);

  // Slot lookups within one context
  always_comb begin
    free = ~busy_q[lreq_ctx_i];
    free_slot = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (free[slot]) free_slot = SlotW'(slot);
    end
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      open_match[slot] = busy_q[lreq_ctx_i][slot] && !sent_q[lreq_ctx_i][slot] &&
                         wave_q[lreq_ctx_i][slot] == lreq_wave_i && tag_q[lreq_ctx_i][slot] == lreq_tag_i;
      beat_match[slot] = busy_q[rsp_ctx_i][slot] &&
                         wave_q[rsp_ctx_i][slot] == rsp_wave_i && tag_q[rsp_ctx_i][slot] == rsp_tag_i;
    end
    step_slot = '0;
    beat_slot = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (open_match[slot]) step_slot = SlotW'(slot);
      if (beat_match[slot]) beat_slot = SlotW'(slot);
    end
    if (open) step_slot = free_slot;
  end

  assign finish = beat && beat_match != '0 && sent_q[rsp_ctx_i][beat_slot] &&
                  owed_q[rsp_ctx_i][beat_slot] == OwedW'(1);

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      room_o[ctx] = CountW'($countones(busy_q[ctx])) + pending_q[ctx] < CountW'(Slots);
    end
  end

  // Slot hit by this cycle's line request and beat
  logic [NumCtx-1:0][Slots-1:0] step_here;
  logic [NumCtx-1:0][Slots-1:0] beat_here;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        step_here[ctx][slot] = step && (open || open_match != '0) && lreq_ctx_i == ctx_t'(ctx) &&
                               step_slot == SlotW'(slot);
        beat_here[ctx][slot] = beat && beat_match != '0 && rsp_ctx_i == ctx_t'(ctx) &&
                               beat_slot == SlotW'(slot);
      end
    end
  end

  // Table updates. A line request and a beat of one instruction can meet in
  // one cycle, so both apply to the owed count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      sent_q <= '0;
      owed_q <= '0;
      pending_q <= '0;
      evt_o <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        pending_q[ctx] <= pending_q[ctx] + CountW'(accept && cu_req_ctx_i == ctx_t'(ctx)) -
            CountW'(open && lreq_ctx_i == ctx_t'(ctx));
        for (int unsigned slot = 0; slot < Slots; slot++) begin
          owed_q[ctx][slot] <= ((step_here[ctx][slot] && open) ? '0 : owed_q[ctx][slot]) +
              OwedW'(step_here[ctx][slot] && lreq_beat_i) - OwedW'(beat_here[ctx][slot]);
          if (step_here[ctx][slot]) begin
            busy_q[ctx][slot] <= 1'b1;
            sent_q[ctx][slot] <= lreq_last_i;
          end
          if (beat_here[ctx][slot] && finish) busy_q[ctx][slot] <= 1'b0;
        end
      end
      evt_o <= '0;
      if (finish) begin
        evt_o.valid <= 1'b1;
        evt_o.ctx <= rsp_ctx_i;
        evt_o.system <= system_q[rsp_ctx_i][beat_slot];
        evt_o.latency <= now_i - start_q[rsp_ctx_i][beat_slot];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (open) begin
      wave_q[lreq_ctx_i][free_slot] <= lreq_wave_i;
      tag_q[lreq_ctx_i][free_slot] <= lreq_tag_i;
      system_q[lreq_ctx_i][free_slot] <= lreq_scope_i == SCOPE_SYSTEM;
      start_q[lreq_ctx_i][free_slot] <= lreq_start_i;
    end
  end

  `TG_ASSERT(AmoRelOpenHasSlot, open |-> free != '0)
  `TG_ASSERT(AmoRelOpenPending, open |-> pending_q[lreq_ctx_i] != '0)
  `TG_ASSERT(AmoRelStepFound, step && !lreq_first_i |-> $onehot(open_match))
  `TG_ASSERT(AmoRelOneMatch, beat |-> $onehot0(beat_match))
  `TG_ASSERT(AmoRelBeatOwed, beat && beat_match != '0 |-> owed_q[rsp_ctx_i][beat_slot] != '0)
  `TG_ASSERT_INIT(AmoRelLatencyWidth, LatencyW == $bits(evt_o.latency))
  `TG_ASSERT_KNOWN(AmoRelValidKnown, evt_o.valid)

endmodule
