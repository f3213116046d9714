// Far atomic unit of an L2 slice
//
// We take one line and up to 32 atomic slots, then apply the slots in lane
// order, one per cycle, to a copy of the line held here, and hand back the new
// line, the written sectors and every slot's old value. A slot goes through a
// select stage and two arithmetic stages: the low 32 bits are computed in the
// first with their carry and compare flags registered, the high 32 bits and the
// final decision in the second. LR/SC reservations (eight, keyed by CU and
// wavefront) are checked and updated when a request is accepted, and each
// records whether its LR was at system scope. A system-scope SC drops the
// line's other reservations only when its exclusive pair has ended without
// failing, which the slice reports on the SC write port.
module tg_atom
  import tg_pkg::*;
  import tg_mem_pkg::excl_hash;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       start_valid_i,
    output logic       start_ready_o,
    input  atom_req_t  start_i,
    input  line_data_t line_i,
    output logic       done_valid_o,
    input  logic       done_ready_i,
    output atom_rsp_t  done_o,
    // any write merged into the slice's lines, or a host invalidation, to
    // clear LR reservations
    input  logic       wr_snoop_valid_i,
    input  line_addr_t wr_snoop_line_i,
    // a range invalidation that has finished in this slice
    input  logic       range_clear_valid_i,
    input  line_addr_t range_base_i,
    input  line_addr_t range_limit_i,
    // an exclusive access sent to memory, to clear system reservations that
    // share its AXI ID
    input  logic       excl_snoop_valid_i,
    input  line_addr_t excl_snoop_line_i,
    // a system-scope SC whose exclusive pair has ended without sc_fail
    input  logic       sc_write_valid_i,
    input  line_addr_t sc_write_line_i
);
  `include "tg_assert.svh"

  localparam int unsigned HalfW = LaneDataW / 2;
  localparam int unsigned SlotIdxW = $clog2(NumLane);
  localparam int unsigned ResIdxW = $clog2(LrReservations);

  typedef logic [HalfW-1:0] half_t;

  // Low-half result of one slot
  typedef struct packed {
    half_t old_lo;
    half_t new_lo;
    logic  carry;
    logic  less_lo;
    logic  equal_lo;
  } low_step_t;

  function automatic half_t word_of(line_data_t line, logic [WordIdxW-1:0] word);
    half_t value;
    value = '0;
    for (int unsigned index = 0; index < LineWords; index++) begin
      if (word == WordIdxW'(index)) begin
        value = line[index*HalfW+:HalfW];
      end
    end
    return value;
  endfunction

  function automatic half_t logic_op(amo_e amo, half_t old_value, half_t data, half_t sum);
    unique case (amo)
      AMO_ADD: return sum;
      AMO_AND: return old_value & data;
      AMO_OR:  return old_value | data;
      AMO_XOR: return old_value ^ data;
      default: return data;
    endcase
  endfunction

  function automatic low_step_t low_step(amo_e amo, half_t old_lo, half_t data_lo, half_t key_lo);
    low_step_t step;
    logic [HalfW:0] sum;
    sum = {1'b0, old_lo} + {1'b0, data_lo};
    step.old_lo = old_lo;
    step.new_lo = logic_op(amo, old_lo, data_lo, sum[HalfW-1:0]);
    step.carry = sum[HalfW];
    step.less_lo = data_lo < old_lo;
    step.equal_lo = key_lo == old_lo;
    return step;
  endfunction

  // Request held while its slots run
  logic busy_q;
  logic active_q;
  op_e op_q;
  amo_e amo_q;
  size_e size_q;
  txn_id_t txn_q;
  logic sc_ok_q;
  amo_slot_t [NumLane-1:0] slot_q;
  logic [NumLane-1:0] remaining_q;
  line_data_t line_q;
  sector_mask_t written_q;
  logic [NumLane-1:0][LaneDataW-1:0] old_value_q;

  // Slot pipeline registers
  logic s1_valid_q;
  logic [SlotIdxW-1:0] s1_index_q;
  logic [WordIdxW-1:0] s1_word_q;
  logic [LaneDataW-1:0] s1_data_q;
  logic [LaneDataW-1:0] s1_key_q;

  logic s2_valid_q;
  logic [SlotIdxW-1:0] s2_index_q;
  logic [WordIdxW-1:0] s2_word_q;
  half_t s2_data_hi_q;
  half_t s2_key_hi_q;
  low_step_t s2_low_q;
  logic s2_data_sign_q;

  logic start_fire, done_fire;

  assign start_ready_o = active_q && !busy_q;
  assign start_fire = start_valid_i && start_ready_o;
  assign done_valid_o = busy_q && (remaining_q == '0) && !s1_valid_q && !s2_valid_q;
  assign done_fire = done_valid_o && done_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // LR/SC reservations
  logic [LrReservations-1:0] res_valid_q;
  logic [LrReservations-1:0] res_system_q;
  cu_id_t [LrReservations-1:0] res_cu_q;
  ctx_t [LrReservations-1:0] res_ctx_q;
  wave_t [LrReservations-1:0] res_wave_q;
  line_addr_t [LrReservations-1:0] res_line_q;
  logic [LrReservations-1:0][WordIdxW-1:0] res_word_q;
  // older_q[i][j] is set while reservation i was set before reservation j
  logic [LrReservations-1:0][LrReservations-1:0] older_q;

  logic [LrReservations-1:0] match_wave, match_line, match_word, match_snoop, res_clear, oldest;
  logic [LrReservations-1:0] match_scope, match_excl, match_range, match_sc_write;
  logic start_system;
  logic [WordIdxW-1:0] start_word;

  // LR and SC carry one lane: the address is the word of their only valid slot
  always_comb begin
    start_word = '0;
    for (int index = NumLane - 1; index >= 0; index--) begin
      if (start_i.slot[index].valid) begin
        start_word = start_i.slot[index].word;
      end
    end
  end
  logic [LrReservations-1:0] free_first, res_alloc, res_drop;

  assign start_system = start_i.scope == SCOPE_SYSTEM;
  logic snoop_hits_start, sc_ok, lr_set;
  logic [ResIdxW-1:0] alloc_index;

  always_comb begin
    for (int unsigned index = 0; index < LrReservations; index++) begin
      match_wave[index] = res_valid_q[index] && (res_cu_q[index] == start_i.cu)
          && (res_ctx_q[index] == start_i.ctx) && (res_wave_q[index] == start_i.wave);
      match_line[index] = res_valid_q[index] && (res_line_q[index] == start_i.line);
      match_word[index] = res_word_q[index] == start_word;
      match_snoop[index] = res_valid_q[index] && wr_snoop_valid_i
          && (res_line_q[index] == wr_snoop_line_i);
      match_scope[index] = res_system_q[index] == start_system;
      match_excl[index] = res_valid_q[index] && res_system_q[index] && excl_snoop_valid_i
          && (excl_hash(res_line_q[index]) == excl_hash(excl_snoop_line_i));
      match_range[index] = res_valid_q[index] && range_clear_valid_i
          && (res_line_q[index] >= range_base_i) && (res_line_q[index] <= range_limit_i);
      match_sc_write[index] = res_valid_q[index] && sc_write_valid_i
          && (res_line_q[index] == sc_write_line_i);
      oldest[index] = 1'b1;
      for (int unsigned other = 0; other < LrReservations; other++) begin
        if (other != index && !older_q[index][other]) begin
          oldest[index] = 1'b0;
        end
      end
    end
  end

  // A write snooped in the same cycle may or may not be in line_i, so it
  // fails an SC and keeps an LR from setting its reservation. A range clear
  // or a system-scope SC write in that cycle is treated the same way.
  assign snoop_hits_start = (wr_snoop_valid_i && (wr_snoop_line_i == start_i.line))
      || (range_clear_valid_i && (start_i.line >= range_base_i) && (start_i.line <= range_limit_i))
      || (sc_write_valid_i && (sc_write_line_i == start_i.line));
  assign sc_ok = (start_i.op == OP_SC) && ((match_wave & match_line & match_word & match_scope) != '0)
      && !snoop_hits_start;
  assign lr_set = start_fire && (start_i.op == OP_LR) && !snoop_hits_start;
  assign res_drop = match_snoop | match_excl | match_range | match_sc_write;
  assign free_first = (~res_valid_q | res_drop) & ~((~res_valid_q | res_drop) - 1'b1);

  always_comb begin
    res_clear = res_drop;
    if (start_fire) begin
      if (start_i.op == OP_LR || start_i.op == OP_SC) begin
        res_clear |= match_wave;
      end

      // A system-scope SC can still fail at memory, so it leaves the line's
      // other reservations until its pair has ended.
      if (start_i.op == OP_ATOMIC || (sc_ok && !start_system)) begin
        res_clear |= match_line;
      end
    end

    // the wavefront's own entry first, then a free one, then the oldest
    if (match_wave != '0) begin
      res_alloc = match_wave;
    end else if (free_first != '0) begin
      res_alloc = free_first;
    end else begin
      res_alloc = oldest;
    end
    if (!lr_set) begin
      res_alloc = '0;
    end

    alloc_index = '0;
    for (int unsigned index = 0; index < LrReservations; index++) begin
      if (res_alloc[index]) begin
        alloc_index = ResIdxW'(index);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= '0;
      older_q <= '0;
    end else begin
      res_valid_q <= (res_valid_q & ~res_clear) | res_alloc;
      if (lr_set) begin
        for (int unsigned index = 0; index < LrReservations; index++) begin
          older_q[alloc_index][index] <= 1'b0;
          older_q[index][alloc_index] <= (ResIdxW'(index) != alloc_index);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lr_set) begin
      res_cu_q[alloc_index] <= start_i.cu;
      res_ctx_q[alloc_index] <= start_i.ctx;
      res_wave_q[alloc_index] <= start_i.wave;
      res_line_q[alloc_index] <= start_i.line;
      res_system_q[alloc_index] <= start_system;
      res_word_q[alloc_index] <= start_word;
    end
  end

  // Slot select
  logic [NumLane-1:0] pick;
  amo_slot_t pick_slot;

  assign pick = remaining_q & ~(remaining_q - 1'b1);

  always_comb begin
    pick_slot = '0;
    for (int unsigned index = 0; index < NumLane; index++) begin
      if (pick[index]) begin
        pick_slot = pick_slot | slot_q[index];
      end
    end
  end

  logic [SlotIdxW-1:0] pick_index;

  always_comb begin
    pick_index = '0;
    for (int unsigned index = 0; index < NumLane; index++) begin
      if (pick[index]) begin
        pick_index = SlotIdxW'(index);
      end
    end
  end

  // Low half, with forwarding from the slot ahead
  // When the slot in the second stage works on the same word, its result is
  // not in line_q yet. We compute from both of its possible outcomes (written
  // or kept) and pick with its late write decision, so the slot-to-slot path
  // stays one 32-bit operation.
  logic [WordIdxW-1:0] s1_word_lo, s2_word_lo, s2_word_hi;
  logic s1_same_word, s2_write;
  half_t s1_line_lo;
  low_step_t s1_step_new, s1_step_kept, s1_step;

  assign s1_word_lo = (size_q == SIZE_8B) ? {s1_word_q[WordIdxW-1:1], 1'b0} : s1_word_q;
  assign s2_word_lo = (size_q == SIZE_8B) ? {s2_word_q[WordIdxW-1:1], 1'b0} : s2_word_q;
  assign s2_word_hi = {s2_word_q[WordIdxW-1:1], 1'b1};
  assign s1_same_word = s2_valid_q && (s1_word_lo == s2_word_lo);
  assign s1_line_lo = word_of(line_q, s1_word_lo);

  assign s1_step_new = low_step(
      amo_q, s1_same_word ? s2_low_q.new_lo : s1_line_lo, s1_data_q[HalfW-1:0], s1_key_q[HalfW-1:0]
  );
  assign s1_step_kept = low_step(amo_q, s2_low_q.old_lo, s1_data_q[HalfW-1:0], s1_key_q[HalfW-1:0]);
  assign s1_step = (s1_same_word && !s2_write) ? s1_step_kept : s1_step_new;

  // High half and decision
  half_t s2_old_hi, s2_new_hi;
  half_t s2_sum_hi;
  logic s2_less_hi, s2_signed_less_hi, s2_equal_hi, s2_less, s2_equal;
  logic s2_signed;
  logic [LaneDataW-1:0] s2_old_value, s2_new_value;

  assign s2_old_hi = word_of(line_q, s2_word_hi);
  assign s2_sum_hi = s2_old_hi + s2_data_hi_q + HalfW'(s2_low_q.carry);
  assign s2_new_hi = logic_op(amo_q, s2_old_hi, s2_data_hi_q, s2_sum_hi);
  assign s2_less_hi = s2_data_hi_q < s2_old_hi;
  assign s2_signed_less_hi = $signed(s2_data_hi_q) < $signed(s2_old_hi);
  assign s2_equal_hi = s2_key_hi_q == s2_old_hi;
  assign s2_signed = (amo_q == AMO_SMIN) || (amo_q == AMO_SMAX);

  always_comb begin
    if (size_q == SIZE_8B) begin
      s2_less  = (s2_signed ? s2_signed_less_hi : s2_less_hi) || (s2_equal_hi && s2_low_q.less_lo);
      s2_equal = s2_equal_hi && s2_low_q.equal_lo;
    end else begin
      // The sign bits differ: the negative one is smaller
      s2_less = (s2_signed && (s2_data_sign_q != s2_low_q.old_lo[HalfW-1])) ? s2_data_sign_q
          : s2_low_q.less_lo;
      s2_equal = s2_low_q.equal_lo;
    end

    unique case (op_q)
      OP_LR: s2_write = 1'b0;
      OP_SC: s2_write = sc_ok_q;
      default: begin
        unique case (amo_q)
          AMO_SMIN, AMO_UMIN: s2_write = s2_less;
          AMO_SMAX, AMO_UMAX: s2_write = !s2_less && !s2_equal;
          AMO_CAS: s2_write = s2_equal;
          default: s2_write = 1'b1;
        endcase
      end
    endcase
    s2_write = s2_write && s2_valid_q;

    if (size_q == SIZE_8B) begin
      s2_old_value = {s2_old_hi, s2_low_q.old_lo};
      s2_new_value = {s2_new_hi, s2_low_q.new_lo};
    end else begin
      s2_old_value = {{HalfW{1'b0}}, s2_low_q.old_lo};
      s2_new_value = {{HalfW{1'b0}}, s2_low_q.new_lo};
    end
  end

  // Pipeline and line update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      remaining_q <= '0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      if (start_fire) begin
        busy_q <= 1'b1;
        for (int unsigned index = 0; index < NumLane; index++) begin
          remaining_q[index] <= start_i.slot[index].valid;
        end
      end else begin
        if (done_fire) begin
          busy_q <= 1'b0;
        end
        remaining_q <= remaining_q & ~pick;
      end
      s1_valid_q <= remaining_q != '0;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_fire) begin
      op_q <= start_i.op;
      // LR and SC move data like a swap
      amo_q <= (start_i.op == OP_ATOMIC) ? start_i.amo : AMO_SWAP;
      size_q <= start_i.size;
      txn_q <= start_i.txn;
      sc_ok_q <= sc_ok;
      slot_q <= start_i.slot;
      line_q <= line_i;
      written_q <= '0;
      old_value_q <= '0;
    end else if (s2_write) begin
      line_q[s2_word_lo*HalfW+:HalfW] <= s2_new_value[HalfW-1:0];
      written_q[s2_word_lo] <= 1'b1;
      if (size_q == SIZE_8B) begin
        line_q[s2_word_hi*HalfW+:HalfW] <= s2_new_value[LaneDataW-1:HalfW];
        written_q[s2_word_hi] <= 1'b1;
      end
    end
    if (s2_valid_q && !start_fire) begin
      old_value_q[s2_index_q] <= s2_old_value;
    end

    s1_index_q <= pick_index;
    s1_word_q <= pick_slot.word;
    s1_data_q <= pick_slot.data;
    s1_key_q <= (amo_q == AMO_CAS) ? pick_slot.cmp : pick_slot.data;

    s2_index_q <= s1_index_q;
    s2_word_q <= s1_word_q;
    s2_data_hi_q <= s1_data_q[LaneDataW-1:HalfW];
    s2_key_hi_q <= s1_key_q[LaneDataW-1:HalfW];
    s2_low_q <= s1_step;
    s2_data_sign_q <= s1_data_q[HalfW-1];
  end

  // Result
  assign done_o.txn = txn_q;
  assign done_o.line_data = line_q;
  assign done_o.written = written_q;
  assign done_o.old_value = old_value_q;
  assign done_o.sc_fail = (op_q == OP_SC) && !sc_ok_q;

  // Checks
  `TG_ASSERT_KNOWN(AtomStartValidKnown, start_valid_i)
  `TG_ASSERT_KNOWN(AtomDoneReadyKnown, done_ready_i)
  `TG_ASSERT_KNOWN(AtomSnoopValidKnown, wr_snoop_valid_i)
  `TG_ASSERT_KNOWN(AtomExclSnoopValidKnown, excl_snoop_valid_i)
  `TG_ASSERT_KNOWN(AtomRangeClearValidKnown, range_clear_valid_i)
  `TG_ASSERT_KNOWN(AtomScWriteValidKnown, sc_write_valid_i)
  `TG_ASSERT(AtomWriteClearsLineReservations,
             start_fire && (start_i.op == OP_ATOMIC || (sc_ok && !start_system))
             |=> (res_valid_q & $past(match_line)) == '0)
  `TG_ASSERT(AtomScWriteClearsLineReservations,
             sc_write_valid_i |=> (res_valid_q & $past(match_sc_write & ~res_alloc)) == '0)
  `TG_ASSERT(AtomSystemScKeepsOtherReservations,
             start_fire && start_i.op == OP_SC && start_system
             |=> (~res_valid_q & $past(match_line & ~match_wave & ~res_drop)) == '0)
  `TG_ASSERT(AtomRangeClearsReservations,
             range_clear_valid_i |=> (res_valid_q & $past(match_range & ~res_alloc)) == '0)
  `TG_ASSERT_STABLE(AtomStartStable, start_valid_i, start_ready_o, start_i)
  `TG_ASSERT_STABLE(AtomDoneStable, done_valid_o, done_ready_i, done_o)
  `TG_ASSERT(AtomStartKnownOp, start_valid_i |-> start_i.op inside {OP_ATOMIC, OP_LR, OP_SC})
  `TG_ASSERT(AtomStartAmoInRange,
             start_valid_i && start_i.op == OP_ATOMIC |-> start_i.amo inside {[AMO_ADD : AMO_CAS]})
  `TG_ASSERT(AtomLrScOneSlot, start_valid_i && start_i.op != OP_ATOMIC |-> $onehot
                              (remaining_of(start_i.slot)))
  `TG_ASSERT(AtomWideSlotAligned, start_valid_i && start_i.size == SIZE_8B |-> (wide_misaligned(
                                  start_i.slot) == '0))
  `TG_ASSERT(AtomSlotsInLaneOrder, s2_valid_q && $past(s2_valid_q) |-> s2_index_q > $past
                                   (s2_index_q))
  `TG_ASSERT_ONEHOT0(AtomAllocOneHot, res_alloc)
  `TG_ASSERT(AtomNoReadyInReset, !active_q |-> !start_ready_o)
  `TG_ASSERT(AtomDoneAfterStart, done_valid_o |-> busy_q)

  function automatic logic [NumLane-1:0] remaining_of(amo_slot_t [NumLane-1:0] slot);
    logic [NumLane-1:0] valid;
    for (int unsigned index = 0; index < NumLane; index++) begin
      valid[index] = slot[index].valid;
    end
    return valid;
  endfunction

  function automatic logic [NumLane-1:0] wide_misaligned(amo_slot_t [NumLane-1:0] slot);
    logic [NumLane-1:0] bad;
    for (int unsigned index = 0; index < NumLane; index++) begin
      bad[index] = slot[index].valid && slot[index].word[0];
    end
    return bad;
  endfunction

endmodule
