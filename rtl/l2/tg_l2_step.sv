// L2 slice walk and range steps in S2
//
// A system-release step copies one line that is dirty for its context into a
// write-back entry and leaves the line valid and clean. A range step writes
// back the line if it is dirty for the range's context, then drops its clean
// sectors and its sharers when the range invalidates. A locked line, or one
// that finds no write-back entry, grant or probe credit, is tried again. A
// step takes a general write-back entry only with the write scheduler's leave
// and otherwise makes its context wait there.
module tg_l2_step
  import tg_pkg::*;
  import tg_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Step in S2
    input logic       valid_i,
    input logic       range_i,
    input line_addr_t line_i,
    input ctx_t       ctx_i,

    // Way found by the walk lookup
    input logic       found_i,
    input logic       more_i,
    input logic       any_i,
    input way_state_t state_i,

    // Range operation
    input logic range_flush_i,
    input logic range_invalidate_i,
    input ctx_t range_ctx_i,

    // Resources
    input logic wb_ok_i,
    input logic reg_grant_i,
    input logic probe_credit_i,

    // Outcome
    output logic       take_o,
    output way_state_t state_o,
    output line_addr_t line_o,
    output logic       wb_o,
    output ctx_t       wb_owner_o,
    output logic       invalidate_o,
    output logic       probe_o,
    output logic       more_o,
    output logic       clear_o,
    output logic       reg_ask_o,
    // A line to write back found no write-back entry free to the step
    output logic       wb_wait_o
);
  `include "tg_assert.svh"

  logic range_wb;

  assign line_o = l2_line_of(state_i.tag, l2_set_of(line_i));
  assign range_wb = range_flush_i && state_i.sector_dirty != '0
      && (state_i.owner == range_ctx_i || state_i.multi);
  assign reg_ask_o = found_i && wb_ok_i && (!range_i || range_wb);
  assign wb_wait_o = valid_i && found_i && !wb_ok_i && (!range_i || range_wb);

  always_comb begin
    take_o = 1'b0;
    state_o = state_i;
    wb_o = 1'b0;
    wb_owner_o = state_i.owner;
    invalidate_o = 1'b0;
    probe_o = 1'b0;
    more_o = 1'b0;
    clear_o = 1'b0;

    if (range_i) begin
      if (found_i && (!range_wb || (wb_ok_i && reg_grant_i))
          && (!(range_invalidate_i && state_i.sharers != '0) || probe_credit_i)) begin
        take_o = 1'b1;
        more_o = more_i;
        if (range_wb) begin
          wb_o = 1'b1;
          state_o.sector_dirty = '0;
          state_o.multi = 1'b0;
        end
        if (range_invalidate_i) begin
          state_o.sector_valid = state_i.sector_valid & state_o.sector_dirty;
          state_o.sharers = '0;
          invalidate_o = state_o.sector_dirty == '0;
          probe_o = state_i.sharers != '0;
        end
      end else begin
        more_o = any_i;
      end
    end else if (found_i && wb_ok_i && reg_grant_i) begin
      // The walk found the line dirty for this context alone or for several,
      // so the releasing context owns the write-back and its bucket pays
      take_o = 1'b1;
      wb_o = 1'b1;
      wb_owner_o = ctx_i;
      state_o.sector_dirty = '0;
      state_o.multi = 1'b0;
      clear_o = !more_i;
    end else begin
      clear_o = !any_i;
    end
  end

  `TG_ASSERT(L2StepWritebackGranted, valid_i && wb_o |-> reg_ask_o && reg_grant_i)
  `TG_ASSERT(L2StepRangeWritebackFlushes, valid_i && range_i && wb_o |-> range_flush_i)
  `TG_ASSERT_KNOWN(L2StepTakeKnown, valid_i ? take_o : 1'b0)

endmodule
