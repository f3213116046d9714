// Concurrent forms of the request crossbar proofs, bound into every tg_xbar_req
module tg_xbar_req_check
  import tg_pkg::*;
#(
    parameter  int unsigned NumCu    = 16,
    parameter  int unsigned NumSlice = 8,
    // Cycles a ready head may wait while every slice takes and nothing stalls:
    // a turn of its context within (NumCtx - 1) * (2^WeightW - 1) + 1 takes, of
    // its input within NumCu turns of the context, each of up to eight beats
    parameter  int unsigned Bound    = ((NumCtx - 1) * ((1 << WeightW) - 1) + 1) * NumCu * 8 + 64,
    localparam int unsigned SliceW   = (NumSlice > 1) ? $clog2(NumSlice) : 1,
    localparam int unsigned CuW      = (NumCu > 1) ? $clog2(NumCu) : 1,
    localparam int unsigned CountW   = 8,
    localparam int unsigned WaitW    = $clog2(Bound + 1)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic      [   NumCu-1:0]              l1_valid_i,
    input req_flit_t [   NumCu-1:0]              l1_flit_i,
    input logic      [   NumCu-1:0][NumCtx-1:0]  l1_ctx_ready_o,
    input logic      [NumSlice-1:0]              sl_valid_o,
    input req_flit_t [NumSlice-1:0]              sl_flit_o,
    input logic      [NumSlice-1:0]              sl_ready_i,
    input logic      [NumSlice-1:0][NumCtx-1:0]  sl_ctx_stall_i,
    input logic      [   NumCu-1:0]              pop_valid,
    input ctx_t      [   NumCu-1:0]              pop_ctx,
    input logic      [   NumCu-1:0][NumCtx-1:0]  msg_ready,
    input logic      [   NumCu-1:0][NumCtx-1:0][SliceW-1:0] head_slice,
    input logic      [NumSlice-1:0]              fetch_valid_q,
    input logic      [NumSlice-1:0][CuW-1:0]     fetch_in_q
);
  localparam int unsigned SliceBits = $clog2(NumSlice);

  logic [NumCu-1:0] push;
  logic [NumCu-1:0][SliceW-1:0] push_slice;
  logic [NumSlice-1:0] pop;

  for (genvar cu = 0; cu < NumCu; cu++) begin : g_push
    assign push[cu] = l1_valid_i[cu] && l1_ctx_ready_o[cu][l1_flit_i[cu].hdr.ctx];
    assign push_slice[cu] = SliceW'(slice_of(l1_flit_i[cu].hdr.line, SliceBits));
  end
  assign pop = sl_valid_o & sl_ready_i;

  // Flits of every stream inside the crossbar, and a flit marked at random
  // among the pushes. The draws are registered, because a draw in
  // combinational logic would change each time the block is evaluated.
  logic [NumCu-1:0] drawn_q;
  logic mark;
  cu_id_t mark_cu;
  logic [NumCu-1:0][NumCtx-1:0][NumSlice-1:0][CountW-1:0] count;
  logic marked;
  logic [SliceW-1:0] marked_slice;
  req_flit_t marked_flit;
  logic [CountW-1:0] marked_count;
  logic [CountW-1:0] ahead;
  logic marked_pop;
  int unsigned marked_left;

  always_ff @(posedge clk_i) begin
    for (int cu = 0; cu < NumCu; cu++) begin
      drawn_q[cu] <= $urandom_range(7) == 0;
    end
  end

  always_comb begin
    mark = 1'b0;
    mark_cu = '0;
    for (int cu = NumCu - 1; cu >= 0; cu--) begin
      if (push[cu] && drawn_q[cu]) begin
        mark = 1'b1;
        mark_cu = cu_id_t'(cu);
      end
    end
  end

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
      .pop_flit_i    (sl_flit_o),
      .mark_i        (mark),
      .mark_cu_i     (mark_cu),
      .count_o       (count),
      .marked_o      (marked),
      .marked_slice_o(marked_slice),
      .marked_flit_o (marked_flit),
      .marked_count_o(marked_count),
      .ahead_o       (ahead),
      .marked_pop_o  (marked_pop)
  );

  initial marked_left = 0;

  always_ff @(posedge clk_i) begin
    if (marked_pop) begin
      marked_left <= marked_left + 1;
    end
  end

  final begin
    if (marked_left == 0) begin
      $error("%m: no marked flit reached its slice");
    end else begin
      $display("%m: %0d marked flits left in order", marked_left);
    end
  end

  XbarMarkedInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      marked_pop |-> sl_flit_o[marked_slice] == marked_flit);
  XbarMarkedInside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      marked |-> ahead < marked_count);

  // Pops of the previous cycle, which the output FIFOs take now
  logic [NumCu-1:0] popped_q;
  logic [NumCu-1:0][SliceW-1:0] popped_slice_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_q <= '0;
      popped_slice_q <= '0;
    end else begin
      for (int cu = 0; cu < NumCu; cu++) begin
        popped_q[cu] <= pop_valid[cu];
        popped_slice_q[cu] <= head_slice[cu][pop_ctx[cu]];
      end
    end
  end

  for (genvar slice = 0; slice < NumSlice; slice++) begin : g_out
    XbarFlitWasSent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sl_valid_o[slice] |->
        count[sl_flit_o[slice].hdr.src][sl_flit_o[slice].hdr.ctx][slice] != '0);
    XbarPushFromPop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fetch_valid_q[slice] |-> popped_q[fetch_in_q[slice]] &&
        popped_slice_q[fetch_in_q[slice]] == SliceW'(slice));
  end

  for (genvar cu = 0; cu < NumCu; cu++) begin : g_in
    XbarPopReachesSlice :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        popped_q[cu] |-> fetch_valid_q[popped_slice_q[cu]] &&
        fetch_in_q[popped_slice_q[cu]] == CuW'(cu));
  end

  // Wait of a ready head while every slice takes and nothing stalls
  for (genvar cu = 0; cu < NumCu; cu++) begin : g_wait
    for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx
      logic [WaitW-1:0] stuck_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          stuck_q <= '0;
        end else if (!msg_ready[cu][ctx] || !(&sl_ready_i) || sl_ctx_stall_i != '0 ||
                     (pop_valid[cu] && pop_ctx[cu] == ctx_t'(ctx))) begin
          stuck_q <= '0;
        end else if (stuck_q != WaitW'(Bound)) begin
          stuck_q <= stuck_q + 1'b1;
        end
      end

      XbarReadyHeadPops :
      assert property (@(posedge clk_i) disable iff (!rst_ni) stuck_q != WaitW'(Bound));
    end
  end

endmodule

bind tg_xbar_req tg_xbar_req_check #(
    .NumCu   (NumCu),
    .NumSlice(NumSlice)
) u_check (.*);
