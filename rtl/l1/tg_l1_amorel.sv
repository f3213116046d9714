// Atomics and SC with rel, one slot per wavefront. The wait-count contract
// leaves a wavefront at most one of them, and it ends at its last response
// beat, which the sync unit needs because later read drains of the context
// wait for it. One at device or system scope also counts as a release, timed
// from its first transfer. The beats can return in any order, so an
// instruction ends once its last line request has left the coalescer and its
// owed count reaches zero. Lanes handed back and issued again keep the slot
// open, so a slot opens only when it is free.
module tg_l1_amorel
  import tg_pkg::*;
#(
    parameter int unsigned LatencyW = 24
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [LatencyW-1:0] now_i,

    // Line requests leaving the coalescer; beat marks one that owes a beat
    input logic       lreq_take_i,
    input op_e        lreq_op_i,
    input scope_e     lreq_scope_i,
    input logic       lreq_rel_i,
    input wave_t      lreq_wave_i,
    input instr_tag_t lreq_tag_i,
    input logic       lreq_last_i,
    input logic       lreq_beat_i,

    // Beats taken by the CU, with the transfer time of the beat's wavefront's
    // latest release
    input logic                      rsp_take_i,
    input op_e                       rsp_op_i,
    input ctx_t                      rsp_ctx_i,
    input wave_t                     rsp_wave_i,
    input instr_tag_t                rsp_tag_i,
    input logic       [LatencyW-1:0] rsp_start_i,

    // Instruction finished, in the cycle after its last beat, and the
    // release it counts as
    output logic     done_valid_o,
    output wave_t    done_wave_o,
    output rel_evt_t evt_o
);
  `include "tg_assert.svh"

  localparam int unsigned OwedW = $clog2(NumLane + 1);

  typedef logic [NumWave-1:0] wave_vec_t;

  function automatic logic tracked(op_e op, logic rel);
    return rel && (op == OP_ATOMIC || op == OP_SC);
  endfunction

  wave_vec_t busy_q, sent_q, system_q, counted_q;
  logic [NumWave-1:0][OwedW-1:0] owed_q;
  instr_tag_t [NumWave-1:0] tag_q;

  logic open, step, beat, beat_match, finish;

  assign step = lreq_take_i && tracked(lreq_op_i, lreq_rel_i);
  assign open = step && !busy_q[lreq_wave_i];
  assign beat = rsp_take_i && (rsp_op_i == OP_ATOMIC || rsp_op_i == OP_SC);
  // Beats of older atomics of the wavefront carry other tags
  assign beat_match = beat && busy_q[rsp_wave_i] && tag_q[rsp_wave_i] == rsp_tag_i;
  assign finish = beat_match && sent_q[rsp_wave_i] && owed_q[rsp_wave_i] == OwedW'(1);

  // Slot updates. A line request and a beat of one instruction can meet in
  // one cycle, so both apply to the owed count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      sent_q <= '0;
      owed_q <= '0;
      evt_o <= '0;
      done_valid_o <= 1'b0;
      done_wave_o <= '0;
    end else begin
      for (int unsigned wave = 0; wave < NumWave; wave++) begin
        logic step_here, beat_here;
        step_here = step && lreq_wave_i == wave_t'(wave);
        beat_here = beat_match && rsp_wave_i == wave_t'(wave);
        owed_q[wave] <= ((step_here && open) ? '0 : owed_q[wave]) +
            OwedW'(step_here && lreq_beat_i) - OwedW'(beat_here);
        if (step_here) begin
          busy_q[wave] <= 1'b1;
          sent_q[wave] <= lreq_last_i;
        end
        if (beat_here && finish) busy_q[wave] <= 1'b0;
      end

      done_valid_o <= finish;
      done_wave_o <= rsp_wave_i;
      evt_o <= '0;
      if (finish) begin
        evt_o.valid <= counted_q[rsp_wave_i];
        evt_o.ctx <= rsp_ctx_i;
        evt_o.system <= system_q[rsp_wave_i];
        evt_o.latency <= now_i - rsp_start_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (open) begin
      tag_q[lreq_wave_i] <= lreq_tag_i;
      system_q[lreq_wave_i] <= lreq_scope_i == SCOPE_SYSTEM;
      counted_q[lreq_wave_i] <= lreq_scope_i == SCOPE_DEVICE || lreq_scope_i == SCOPE_SYSTEM;
    end
  end

  `TG_ASSERT(
      AmoRelStepOpen,
      step && busy_q[lreq_wave_i] |-> !sent_q[lreq_wave_i] && tag_q[lreq_wave_i] == lreq_tag_i)
  `TG_ASSERT(AmoRelBeatOwed, beat_match |-> owed_q[rsp_wave_i] != '0)
  `TG_ASSERT_INIT(AmoRelLatencyWidth, LatencyW == $bits(evt_o.latency))
  `TG_ASSERT_KNOWN(AmoRelValidKnown, evt_o.valid)
  `TG_ASSERT(AmoRelEventIsDone, evt_o.valid |-> done_valid_o)

endmodule
