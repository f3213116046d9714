// Formal harness of tg_l1wr_track: records in order, counts and release markers
module tg_l1wr_track_formal
  import tg_pkg::*;
#(
    parameter  int unsigned GenW       = 1,
    localparam int unsigned FifoCountW = $clog2(WtFifoDepth + 1)
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              push_valid_i,
    input ctx_t                              push_ctx_i,
    input logic      [ WcIdxW-1:0]           push_idx_i,
    input logic      [   GenW-1:0]           push_gen_i,
    input logic      [WcLines-1:0]           live_i,
    input logic      [WcLines-1:0]           pending_i,
    input ctx_t      [WcLines-1:0]           entry_ctx_i,
    input logic      [WcLines-1:0][GenW-1:0] entry_gen_i,
    input ctx_mask_t                         evict_i,
    input ctx_mask_t                         marker_req_i,
    input logic                              mark_i
);
  logic [NumCtx-1:0][FifoCountW-1:0] count;
  logic pend_valid;
  logic [WcIdxW-1:0] pend_idx;
  logic pend_rel;
  ctx_mask_t marker_placed;
  ctx_mask_t lines_done;

  tg_l1wr_track #(
      .GenW(GenW)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_valid_i   (push_valid_i),
      .push_ctx_i     (push_ctx_i),
      .push_idx_i     (push_idx_i),
      .push_gen_i     (push_gen_i),
      .count_o        (count),
      .live_i         (live_i),
      .pending_i      (pending_i),
      .entry_ctx_i    (entry_ctx_i),
      .entry_gen_i    (entry_gen_i),
      .evict_i        (evict_i),
      .pend_valid_o   (pend_valid),
      .pend_idx_o     (pend_idx),
      .pend_rel_o     (pend_rel),
      .marker_req_i   (marker_req_i),
      .marker_placed_o(marker_placed),
      .lines_done_o   (lines_done)
  );

  // Reset in the first cycle only
  tg_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o()
  );

  // The write cache keeps one place for the marker, as its room check does
  always_comb begin
    assume (!push_valid_i || int'(count[push_ctx_i]) < WtFifoDepth - 1);
  end

  // Record written and record leaving, seen at the walker's decision
  logic write_any;
  ctx_t write_ctx;
  logic popped_marker;
  logic [GenW-1:0] popped_gen;
  logic [WcIdxW-1:0] popped_idx;
  ctx_t popped_ctx;
  logic [NumCtx-1:0] pop_ctx;

  always_comb begin
    write_ctx = push_ctx_i;
    if (!push_valid_i) begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        if (marker_placed[ctx]) begin
          write_ctx = ctx_t'(ctx);
        end
      end
    end
  end

  assign write_any = push_valid_i || marker_placed != '0;
  assign popped_marker = dut.ram_rdata.marker;
  assign popped_gen = dut.ram_rdata.gen;
  assign popped_idx = dut.ram_rdata.idx;
  assign popped_ctx = dut.rd_ctx_q;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      pop_ctx[ctx] = dut.pop && popped_ctx == ctx_t'(ctx);
    end
  end

  // Records per context by writes and pops
  logic [NumCtx-1:0][FifoCountW-1:0] model_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        model_count_q[ctx] <= model_count_q[ctx] +
            FifoCountW'(write_any && write_ctx == ctx_t'(ctx)) - FifoCountW'(pop_ctx[ctx]);
      end
    end
  end

  // Marked record and the records of its context ahead of it
  logic marked_q;
  ctx_t marked_ctx_q;
  logic marked_marker_q;
  logic [GenW-1:0] marked_gen_q;
  logic [WcIdxW-1:0] marked_idx_q;
  logic [FifoCountW-1:0] ahead_q;
  logic marked_pop;
  logic marked_live;

  assign marked_pop = marked_q && pop_ctx[marked_ctx_q] && ahead_q == '0;
  assign marked_live = live_i[marked_idx_q] && entry_ctx_i[marked_idx_q] == marked_ctx_q &&
      entry_gen_i[marked_idx_q] == marked_gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q <= 1'b0;
      marked_ctx_q <= '0;
      marked_marker_q <= 1'b0;
      marked_gen_q <= '0;
      marked_idx_q <= '0;
      ahead_q <= '0;
    end else if (!marked_q) begin
      if (write_any && mark_i) begin
        marked_q <= 1'b1;
        marked_ctx_q <= write_ctx;
        marked_marker_q <= !push_valid_i;
        marked_gen_q <= push_valid_i ? push_gen_i : '0;
        marked_idx_q <= push_valid_i ? push_idx_i : '0;
        ahead_q <= model_count_q[write_ctx] - FifoCountW'(pop_ctx[write_ctx]);
      end
    end else if (pop_ctx[marked_ctx_q]) begin
      if (ahead_q == '0) begin
        marked_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Release markers from placement to lines done, the lines each waits for, and
  // the cycles a releasing context with records waits for its next pop, at
  // most one for each context that the walker may serve first
  localparam int unsigned WalkBound = NumCtx;
  localparam int unsigned WalkWaitW = $clog2(WalkBound + 2);

  ctx_mask_t marker_busy_q;
  ctx_mask_t flushing_q;
  ctx_mask_t flush_started_q;
  logic [NumCtx-1:0][WcLines-1:0] waiting_q;
  logic [NumCtx-1:0][WalkWaitW-1:0] walk_wait_q;
  logic [NumCtx-1:0] marker_pop;
  logic [NumCtx-1:0] empty;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      marker_pop[ctx] = pop_ctx[ctx] && popped_marker;
      empty[ctx] = model_count_q[ctx] == '0;
    end
  end

  tg_l1wr_track_markers #(
      .WalkBound(WalkBound)
  ) u_markers (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .marker_placed_i(marker_placed),
      .lines_done_i   (lines_done),
      .pop_i          (pop_ctx),
      .marker_pop_i   (marker_pop),
      .empty_i        (empty),
      .pending_i      (pending_i),
      .entry_ctx_i    (entry_ctx_i),
      .marker_busy_o  (marker_busy_q),
      .flushing_o     (flushing_q),
      .flush_started_o(flush_started_q),
      .waiting_o      (waiting_q),
      .walk_wait_o    (walk_wait_q)
  );

  // Invariants for induction
  //
  // Records are read back from the register file at their places, so the
  // proof starts only from states where every place between head and tail
  // holds what the reference order says, and the walker's read in flight
  // agrees with the register file.
  localparam int unsigned SlotW = $clog2(WtFifoDepth);
  localparam int unsigned PtrW = SlotW + 1;
  localparam int unsigned LaneW = 3;
  localparam int unsigned RecordW = 1 + GenW + WcIdxW;
  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StateQueued = 2'd1;
  localparam logic [1:0] StateFlush = 2'd2;

  typedef logic [PtrW-1:0] ptr_t;

  function automatic logic [RecordW-1:0] stored_record(ctx_t ctx, ptr_t place);
    logic [CtxW+SlotW-LaneW-1:0] word;
    logic [LaneW-1:0] lane;
    word = {ctx, place[SlotW-1:LaneW]};
    lane = place[LaneW-1:0];
    return dut.u_records.g_flop.mem_q[word][RecordW*lane+:RecordW];
  endfunction

  logic [NumCtx-1:0][FifoCountW-1:0] markers_inside;
  logic [RecordW-1:0] marked_stored;
  logic [RecordW-1:0] marked_record;
  logic [RecordW-1:0] flight_stored;
  logic [RecordW-1:0] flight_record;
  ptr_t flight_ahead;
  logic [NumCtx-1:0][1:0] marker_state;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      marker_state[ctx]   = dut.marker_state_q[ctx];
      markers_inside[ctx] = '0;
      for (int unsigned place = 0; place < WtFifoDepth; place++) begin
        logic [RecordW-1:0] stored;
        stored = stored_record(ctx_t'(ctx), dut.head_q[ctx] + ptr_t'(place));
        if (FifoCountW'(place) < model_count_q[ctx] && stored[RecordW-1]) begin
          markers_inside[ctx] = markers_inside[ctx] + 1'b1;
        end
      end
    end
  end

  assign marked_stored = stored_record(marked_ctx_q, dut.head_q[marked_ctx_q] + ptr_t'(ahead_q));
  assign marked_record = {marked_marker_q, marked_gen_q, marked_idx_q};
  assign flight_ahead  = dut.rd_ptr_q - dut.head_q[popped_ctx];
  assign flight_stored = stored_record(popped_ctx, dut.rd_ptr_q);
  assign flight_record = {popped_marker, popped_gen, popped_idx};

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      track_marked_stored :
      assert (!marked_q || marked_stored == (marked_marker_q ?
              {1'b1, (RecordW - 1)'(0)} : marked_record));
      track_flight_at_head : assert (!dut.rd_valid_q || flight_ahead == '0);
      track_flight_range :
      assert (!dut.rd_valid_q || FifoCountW'(flight_ahead + 1'b1) <= model_count_q[popped_ctx]);
      track_flight_stored :
      assert (!dut.rd_valid_q || FifoCountW'(flight_ahead) >=
              model_count_q[popped_ctx] || flight_record == flight_stored);
    end
  end

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx_invariants
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        track_state_legal : assert (marker_state[ctx] != 2'd3);
        track_busy_state :
        assert (marker_busy_q[ctx] == (marker_state[ctx] != StateIdle || lines_done[ctx]));
        track_flushing_state :
        assert (flushing_q[ctx] == (marker_state[ctx] == StateFlush || lines_done[ctx]));
        track_done_idle : assert (!lines_done[ctx] || marker_state[ctx] == StateIdle);
        track_waiting_snapshot :
        assert (marker_state[ctx] != StateFlush || waiting_q[ctx] == dut.snapshot_q[ctx]);
        track_markers_inside :
        assert (markers_inside[ctx] == FifoCountW'(marker_state[ctx] == StateQueued));
        track_room_for_marker :
        assert (int'(model_count_q[ctx]) < WtFifoDepth || marker_state[ctx] == StateQueued);
        track_read_behind_tail :
        assert (FifoCountW'(dut.read_ptr_q[ctx] - dut.head_q[ctx]) <=
                model_count_q[ctx] &&
                ptr_t'(dut.read_ptr_q[ctx] - dut.head_q[ctx]) <=
                ptr_t'(WtFifoDepth));
        track_read_at_head :
        assert (dut.read_ptr_q[ctx] == dut.head_q[ctx] ||
                (dut.read_ptr_q[ctx] == dut.head_q[ctx] + 1'b1 &&
                dut.rd_valid_q && popped_ctx == ctx_t'(ctx) &&
                dut.rd_ptr_q == dut.head_q[ctx]));
      end
    end
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      track_order :
      assert (!marked_pop || (popped_marker == marked_marker_q &&
              (marked_marker_q || (popped_idx == marked_idx_q &&
              popped_gen == marked_gen_q))));
      track_marked_inside : assert (!marked_q || ahead_q < model_count_q[marked_ctx_q]);
      track_live_handed_out :
      assert (!marked_pop || marked_marker_q || !marked_live ||
              (pend_valid && pend_idx == marked_idx_q));
      track_pend_only_popped :
      assert (!pend_valid || (dut.pop && !popped_marker && pend_idx == popped_idx));
      track_marker_alone : assert (!push_valid_i || marker_placed == '0);
      track_marker_onehot : assert ((marker_placed & (marker_placed - 1'b1)) == '0);
      track_marker_requested : assert ((marker_placed & ~marker_req_i) == '0);
    end
  end

  // Reachable cases, for the cover task
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      track_cover_handed_out : cover (marked_pop && !marked_marker_q && pend_valid);
      track_cover_dropped : cover (marked_pop && !marked_marker_q && !marked_live);
      track_cover_done : cover (lines_done[1] && marked_q && marked_ctx_q == 1'b1);
      track_cover_full : cover (int'(model_count_q[0]) == WtFifoDepth);
    end
  end

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        track_count_exact : assert (count[ctx] == model_count_q[ctx]);
        track_count_range : assert (int'(model_count_q[ctx]) <= WtFifoDepth);
        track_pop_has_record : assert (!pop_ctx[ctx] || model_count_q[ctx] != '0);
        track_marker_once : assert (!marker_placed[ctx] || !marker_busy_q[ctx] || lines_done[ctx]);
        track_marker_pop_placed :
        assert (!marker_pop[ctx] || (marker_busy_q[ctx] && !flushing_q[ctx]));
        track_walk_progress : assert (walk_wait_q[ctx] <= WalkWaitW'(WalkBound));
        track_done_exact :
        assert (lines_done[ctx] == (flushing_q[ctx] && flush_started_q[ctx] &&
                waiting_q[ctx] == '0));
      end
    end
  end

endmodule
