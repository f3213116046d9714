// Formal harness of tg_xbar_req: order and progress of each L1, context and slice stream
module tg_xbar_req_formal
  import tg_pkg::*;
#(
    parameter  int unsigned NumCu    = 2,
    parameter  int unsigned NumSlice = 2,
    // Cycles a ready head may wait while the slices take every flit and stall nothing
    parameter  int unsigned Bound    = 24,
    // The whole path from L1 to slice, or the allocator between the queues and the output FIFOs
    parameter  bit          EndToEnd = 1'b1,
    // Check the allocator's wait bound instead of its safety
    parameter  bit          CheckWait = 1'b0,
    localparam int unsigned SliceW   = $clog2(NumSlice),
    localparam int unsigned CountW   = 5,
    localparam int unsigned WaitW    = $clog2(Bound + 1)
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic      [NumCtx-1:0][   WeightW-1:0] weight_i,
    input logic      [ NumCu-1:0]                 l1_valid_i,
    input req_flit_t [ NumCu-1:0]                 l1_flit_i,
    input logic      [NumSlice-1:0]               sl_ready_i,
    input logic      [NumSlice-1:0][NumCtx-1:0]   sl_ctx_stall_i,
    input logic                                   mark_i,
    input cu_id_t                                 mark_cu_i,
    input cu_id_t                                 watch_cu_i,
    input ctx_t                                   watch_ctx_i
);
  logic [NumCu-1:0][NumCtx-1:0] l1_ctx_ready;
  logic [NumSlice-1:0] sl_valid;
  req_flit_t [NumSlice-1:0] sl_flit;
  logic [NumSlice-1:0] sl_claim;
  ctx_t [NumSlice-1:0] sl_claim_ctx;

  tg_xbar_req #(
      .NumCu   (NumCu),
      .NumSlice(NumSlice)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .weight_i      (weight_i),
      .l1_valid_i    (l1_valid_i),
      .l1_flit_i     (l1_flit_i),
      .l1_ctx_ready_o(l1_ctx_ready),
      .sl_valid_o    (sl_valid),
      .sl_flit_o     (sl_flit),
      .sl_ready_i    (sl_ready_i),
      .sl_claim_o    (sl_claim),
      .sl_claim_ctx_o(sl_claim_ctx),
      .sl_ctx_stall_i(sl_ctx_stall_i)
  );

  // Reset in the first cycle only
  tg_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o()
  );

  // L1 side
  //
  // Messages have one or two beats on one line, as the slice input holds them.
  // The second beat follows the first at once and stays until it is taken.
  logic [NumCu-1:0] push;
  logic [NumCu-1:0][SliceW-1:0] push_slice;
  logic [NumCu-1:0] mid_q;
  req_flit_t [NumCu-1:0] first_q;

  for (genvar cu = 0; cu < NumCu; cu++) begin : g_l1
    assign push[cu] = l1_valid_i[cu] && l1_ctx_ready[cu][l1_flit_i[cu].hdr.ctx];
    assign push_slice[cu] = SliceW'(slice_of(l1_flit_i[cu].hdr.line, SliceW));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mid_q[cu] <= 1'b0;
        first_q[cu] <= '0;
      end else if (push[cu]) begin
        mid_q[cu] <= !l1_flit_i[cu].hdr.last;
        first_q[cu] <= l1_flit_i[cu];
      end
    end

    always_comb begin
      assume (l1_flit_i[cu].hdr.src == cu_id_t'(cu));
      if (mid_q[cu]) begin
        assume (l1_valid_i[cu]);
        assume (l1_flit_i[cu].hdr.ctx == first_q[cu].hdr.ctx);
        assume (l1_flit_i[cu].hdr.line == first_q[cu].hdr.line);
        assume (l1_flit_i[cu].hdr.beat == 3'd1);
        assume (l1_flit_i[cu].hdr.last);
      end else begin
        assume (l1_flit_i[cu].hdr.beat == 3'd0);
      end
    end
  end

  // Weights are registers and hold still
  logic [NumCtx-1:0][WeightW-1:0] weight_q;

  always_ff @(posedge clk_i) begin
    weight_q <= weight_i;
  end

  always_comb begin
    if (rst_ni) begin
      assume (weight_i == weight_q);
    end
  end

  // Flits of every stream inside the crossbar, and the marked flit
  logic [NumSlice-1:0] pop;
  logic [NumCu-1:0][NumCtx-1:0][NumSlice-1:0][CountW-1:0] stream_count;
  logic marked;
  logic [SliceW-1:0] marked_slice;
  req_flit_t marked_flit;
  logic [CountW-1:0] marked_count;
  logic [CountW-1:0] ahead;
  logic marked_pop;

  assign pop = sl_valid & sl_ready_i;

  tg_xbar_req_track #(
      .NumCu   (NumCu),
      .NumSlice(NumSlice),
      .CountW  (CountW)
  ) u_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (push),
      .push_slice_i  (push_slice),
      .push_flit_i   (l1_flit_i),
      .pop_i         (pop),
      .pop_flit_i    (sl_flit),
      .mark_i        (mark_i),
      .mark_cu_i     (mark_cu_i),
      .count_o       (stream_count),
      .marked_o      (marked),
      .marked_slice_o(marked_slice),
      .marked_flit_o (marked_flit),
      .marked_count_o(marked_count),
      .ahead_o       (ahead),
      .marked_pop_o  (marked_pop)
  );

  // Properties of the whole path
  if (EndToEnd) begin : g_path
    for (genvar slice = 0; slice < NumSlice; slice++) begin : g_out
      logic [CountW-1:0] source_count;
      logic last_q;
      req_flit_t sent_q;

      assign source_count = stream_count[sl_flit[slice].hdr.src][sl_flit[slice].hdr.ctx][slice];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          last_q <= 1'b1;
          sent_q <= '0;
        end else if (pop[slice]) begin
          last_q <= sl_flit[slice].hdr.last;
          sent_q <= sl_flit[slice];
        end
      end

      always_ff @(posedge clk_i) begin
        if (rst_ni) begin
          xbar_flit_was_sent : assert (!sl_valid[slice] || source_count != '0);
          xbar_flit_to_own_slice :
          assert (!sl_valid[slice] || SliceW'(slice_of(sl_flit[slice].hdr.line, SliceW)) ==
                  SliceW'(slice));
          xbar_beats_together :
          assert (last_q || (sl_valid[slice] && sl_flit[slice].hdr.src == sent_q.hdr.src &&
                  sl_flit[slice].hdr.ctx == sent_q.hdr.ctx && sl_flit[slice].hdr.beat == 3'd1));
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        xbar_order : assert (!marked_pop || sl_flit[marked_slice] == marked_flit);
        xbar_marked_inside : assert (!marked || ahead < marked_count);
      end
    end
  end

  // Allocator between the input queues and the output FIFOs
  //
  // Every pop from a list must reach the FIFO of its head's slice in the next
  // cycle with the head's flit, and every FIFO push must come from such a pop.
  // With the queue and FIFO proofs this gives the order of each stream.
  if (!EndToEnd) begin : g_alloc
    logic [NumCu-1:0] popped_q;
    logic [NumCu-1:0][SliceW-1:0] popped_slice_q;
    req_flit_t [NumCu-1:0] popped_flit_q;
    logic [NumSlice-1:0] fifo_push;
    req_flit_t [NumSlice-1:0] fifo_flit;

    for (genvar cu = 0; cu < NumCu; cu++) begin : g_pop
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          popped_q[cu] <= 1'b0;
          popped_slice_q[cu] <= '0;
          popped_flit_q[cu] <= '0;
        end else begin
          popped_q[cu] <= dut.pop_valid[cu];
          popped_slice_q[cu] <= dut.g_in[cu].u_queue.entry_q[dut.pop_ctx[cu]][0].route;
          popped_flit_q[cu] <= dut.g_in[cu].u_queue.entry_q[dut.pop_ctx[cu]][0].data;
        end
      end
    end

    for (genvar slice = 0; slice < NumSlice; slice++) begin : g_push
      logic from_pop;
      logic last_q;
      req_flit_t sent_q;

      assign fifo_push[slice] = dut.fetch_valid_q[slice];
      assign fifo_flit[slice] = dut.pop_data[dut.fetch_in_q[slice]];

      always_comb begin
        from_pop = 1'b0;
        for (int cu = 0; cu < NumCu; cu++) begin
          from_pop |= popped_q[cu] && popped_slice_q[cu] == SliceW'(slice);
        end
      end

      // Beats of a message enter the FIFO with nothing between them
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          last_q <= 1'b1;
          sent_q <= '0;
        end else if (fifo_push[slice]) begin
          last_q <= fifo_flit[slice].hdr.last;
          sent_q <= fifo_flit[slice];
        end
      end

      always_ff @(posedge clk_i) begin
        if (rst_ni) begin
          alloc_push_from_pop : assert (!fifo_push[slice] || from_pop);
          alloc_push_has_room : assert (!fifo_push[slice] || dut.out_in_ready[slice]);
          alloc_beats_together :
          assert (last_q || !fifo_push[slice] || (fifo_flit[slice].hdr.src == sent_q.hdr.src &&
                  fifo_flit[slice].hdr.ctx == sent_q.hdr.ctx && fifo_flit[slice].hdr.beat == 3'd1));
        end
      end
    end

    for (genvar cu = 0; cu < NumCu; cu++) begin : g_check
      always_ff @(posedge clk_i) begin
        if (rst_ni) begin
          alloc_pop_reaches_slice :
          assert (!popped_q[cu] || (fifo_push[popped_slice_q[cu]] &&
                  fifo_flit[popped_slice_q[cu]] == popped_flit_q[cu]));
          alloc_one_pop_per_slice :
          assert (!popped_q[cu] || !popped_q[cu ^ 1] ||
                  popped_slice_q[cu] != popped_slice_q[cu ^ 1]);
        end
      end
    end


    // Invariants for induction
    //
    // They tie the input and output locks together, keep the rest of a
    // started message at the head of its list, and give the stand-in queues
    // the shape the L1 side leaves in them.
    for (genvar cu = 0; cu < NumCu; cu++) begin : g_in_state
      ctx_t lock_ctx;
      logic [SliceW-1:0] lock_out;

      assign lock_ctx = dut.in_lock_ctx_q[cu];
      assign lock_out = dut.in_lock_out_q[cu];

      always_ff @(posedge clk_i) begin
        if (rst_ni) begin
          inv_in_lock_pair :
          assert (!dut.in_lock_q[cu] || (dut.out_lock_q[lock_out] &&
                  dut.out_lock_in_q[lock_out] == cu_id_t'(cu)));
          inv_in_lock_rest :
          assert (!dut.in_lock_q[cu] || (dut.g_in[cu].u_queue.msgs_q[lock_ctx] != '0 &&
                  dut.g_in[cu].u_queue.entry_q[lock_ctx][0].last &&
                  dut.g_in[cu].u_queue.entry_q[lock_ctx][0].route == lock_out &&
                  dut.g_in[cu].u_queue.entry_q[lock_ctx][0].data.hdr.beat == 3'd1));
          inv_popped_read :
          assert (!popped_q[cu] || dut.pop_data[cu] == popped_flit_q[cu]);
        end
      end

      for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_list
        logic [2:0] count;
        logic [6:0] count_full;
        logic [2:0] msgs;
        logic [2:0] lasts;
        logic shape_ok;
        logic tail_open;

        assign count = 3'(dut.g_in[cu].u_queue.count_q[ctx]);
        assign count_full = dut.g_in[cu].u_queue.count_q[ctx];
        assign msgs = 3'(dut.g_in[cu].u_queue.msgs_q[ctx]);

        always_comb begin
          req_flit_t flit;
          req_flit_t after;
          lasts = '0;
          shape_ok = 1'b1;
          tail_open = 1'b0;
          for (int place = 0; place < 4; place++) begin
            flit = dut.g_in[cu].u_queue.entry_q[ctx][place].data;
            after = dut.g_in[cu].u_queue.entry_q[ctx][(place + 1) % 4].data;
            if (3'(place) < count) begin
              lasts = lasts + 3'(flit.hdr.last);
              shape_ok &= flit.hdr.src == cu_id_t'(cu) && flit.hdr.ctx == ctx_t'(ctx);
              shape_ok &= dut.g_in[cu].u_queue.entry_q[ctx][place].last == flit.hdr.last;
              shape_ok &= dut.g_in[cu].u_queue.entry_q[ctx][place].route ==
                  SliceW'(slice_of(flit.hdr.line, SliceW));
              shape_ok &= flit.hdr.beat == (flit.hdr.last && place == 0 &&
                  dut.in_lock_q[cu] && dut.in_lock_ctx_q[cu] == ctx_t'(ctx) ? 3'd1 :
                  (flit.hdr.last && place != 0 &&
                   !dut.g_in[cu].u_queue.entry_q[ctx][place - 1].last) ? 3'd1 : 3'd0);
              if (!flit.hdr.last) begin
                if (3'(place + 1) < count) begin
                  shape_ok &= after.hdr.last && after.hdr.line == flit.hdr.line;
                end else begin
                  tail_open = 1'b1;
                end
              end
            end
          end
        end

        always_ff @(posedge clk_i) begin
          if (rst_ni) begin
            inv_list_count : assert (count_full <= 7'd4 && dut.g_in[cu].u_queue.msgs_q[ctx] <= 7'd4);
            inv_list_msgs : assert (msgs == lasts);
            inv_list_shape : assert (shape_ok);
            inv_list_open :
            assert (tail_open == (mid_q[cu] && first_q[cu].hdr.ctx == ctx_t'(ctx)));
            inv_list_open_line :
            assert (!tail_open || dut.g_in[cu].u_queue.entry_q[ctx][count - 3'd1].data ==
                    first_q[cu]);
          end
        end
      end
    end

    for (genvar slice = 0; slice < NumSlice; slice++) begin : g_out_state
      cu_id_t lock_in;

      assign lock_in = dut.out_lock_in_q[slice];

      always_ff @(posedge clk_i) begin
        if (rst_ni) begin
          inv_out_lock_pair :
          assert (!dut.out_lock_q[slice] || (dut.in_lock_q[lock_in] &&
                  dut.in_lock_out_q[lock_in] == SliceW'(slice)));
          inv_out_room :
          assert (3'(dut.out_count[slice]) + 3'(dut.fetch_valid_q[slice]) <= 3'd3);
          inv_fetch_from_pop :
          assert (!fifo_push[slice] || (popped_q[dut.fetch_in_q[slice]] &&
                  popped_slice_q[dut.fetch_in_q[slice]] == SliceW'(slice)));
          inv_locked_first :
          assert (!dut.out_lock_q[slice] || !fifo_push[slice] ||
                  (g_push[slice].last_q && !fifo_flit[slice].hdr.last &&
                   fifo_flit[slice].hdr.src == lock_in &&
                   fifo_flit[slice].hdr.ctx == dut.in_lock_ctx_q[lock_in]));
          inv_locked_sent :
          assert (!dut.out_lock_q[slice] || fifo_push[slice] ||
                  (!g_push[slice].last_q && g_push[slice].sent_q.hdr.src == lock_in &&
                   g_push[slice].sent_q.hdr.ctx == dut.in_lock_ctx_q[lock_in]));
          inv_open_last :
          assert (dut.out_lock_q[slice] || (fifo_push[slice] ? fifo_flit[slice].hdr.last :
                  g_push[slice].last_q));
        end
      end
    end

    // Cases the proof must reach
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        cover_both_pop : cover (popped_q[0] && popped_q[1]);
        cover_two_beats : cover (fifo_push[0] && !g_push[0].last_q && dut.fetch_valid_q[1]);
        cover_fifo_full : cover (dut.out_count[1] == 2'd3 && fifo_push[0]);
        cover_list_full : cover (dut.g_in[1].u_queue.count_q[1] == 7'd4 && dut.pop_valid[1]);
      end
    end

    // A ready message of the watched list that the slices keep taking is
    // popped within Bound cycles
    ctx_t watch_ctx_q;
    cu_id_t watch_cu_q;
    logic [WaitW-1:0] stuck_q;
    logic watch_ready;
    logic [SliceW-1:0] watch_slice;

    always_ff @(posedge clk_i) begin
      watch_ctx_q <= watch_ctx_i;
      watch_cu_q <= watch_cu_i;
    end

    always_comb begin
      if (rst_ni) begin
        assume (watch_ctx_i == watch_ctx_q && watch_cu_i == watch_cu_q);
      end
    end

    // The bound is checked with slices that take every flit and stall nothing
    if (CheckWait) begin : g_taking
      always_comb begin
        assume (&sl_ready_i);
        assume (sl_ctx_stall_i == '0);
      end
    end

    assign watch_slice = dut.head_slice[watch_cu_i][watch_ctx_i];
    assign watch_ready = dut.msg_ready[watch_cu_i][watch_ctx_i] && (&sl_ready_i) &&
        !sl_ctx_stall_i[watch_slice][watch_ctx_i];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stuck_q <= '0;
      end else if (!watch_ready ||
                   (dut.pop_valid[watch_cu_i] && dut.pop_ctx[watch_cu_i] == watch_ctx_i)) begin
        stuck_q <= '0;
      end else if (stuck_q != WaitW'(Bound)) begin
        stuck_q <= stuck_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        if (CheckWait) begin
          alloc_ready_head_pops : assert (stuck_q != WaitW'(Bound));
        end
      end
    end
  end

endmodule
