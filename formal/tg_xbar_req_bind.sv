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

  // Flits of every stream inside the crossbar
  logic [CountW-1:0] count_q[NumCu][NumCtx][NumSlice];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int cu = 0; cu < NumCu; cu++) begin
        for (int ctx = 0; ctx < NumCtx; ctx++) begin
          for (int slice = 0; slice < NumSlice; slice++) begin
            count_q[cu][ctx][slice] <= '0;
          end
        end
      end
    end else begin
      for (int cu = 0; cu < NumCu; cu++) begin
        if (push[cu]) begin
          count_q[cu][l1_flit_i[cu].hdr.ctx][push_slice[cu]] <=
              count_q[cu][l1_flit_i[cu].hdr.ctx][push_slice[cu]] + 1'b1 -
              CountW'(pop[push_slice[cu]] &&
                      sl_flit_o[push_slice[cu]].hdr.src == cu_id_t'(cu) &&
                      sl_flit_o[push_slice[cu]].hdr.ctx == l1_flit_i[cu].hdr.ctx);
        end
      end
      for (int slice = 0; slice < NumSlice; slice++) begin
        if (pop[slice] && !(push[sl_flit_o[slice].hdr.src] &&
            l1_flit_i[sl_flit_o[slice].hdr.src].hdr.ctx == sl_flit_o[slice].hdr.ctx &&
            push_slice[sl_flit_o[slice].hdr.src] == SliceW'(slice))) begin
          count_q[sl_flit_o[slice].hdr.src][sl_flit_o[slice].hdr.ctx][slice] <=
              count_q[sl_flit_o[slice].hdr.src][sl_flit_o[slice].hdr.ctx][slice] - 1'b1;
        end
      end
    end
  end

  // Marked flit, picked at random among the pushes
  logic marked_q;
  cu_id_t marked_cu_q;
  ctx_t marked_ctx_q;
  logic [SliceW-1:0] marked_slice_q;
  req_flit_t marked_flit_q;
  logic [CountW-1:0] ahead_q;
  logic marked_out;
  logic marked_pop;
  int unsigned marked_left;

  assign marked_out = marked_q && pop[marked_slice_q] &&
      sl_flit_o[marked_slice_q].hdr.src == marked_cu_q &&
      sl_flit_o[marked_slice_q].hdr.ctx == marked_ctx_q;
  assign marked_pop = marked_out && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q <= 1'b0;
      ahead_q <= '0;
    end else if (!marked_q) begin
      for (int cu = 0; cu < NumCu; cu++) begin
        if (!marked_q && push[cu] && $urandom_range(7) == 0) begin
          marked_q <= 1'b1;
          marked_cu_q <= cu_id_t'(cu);
          marked_ctx_q <= l1_flit_i[cu].hdr.ctx;
          marked_slice_q <= push_slice[cu];
          marked_flit_q <= l1_flit_i[cu];
          ahead_q <= count_q[cu][l1_flit_i[cu].hdr.ctx][push_slice[cu]] -
              CountW'(pop[push_slice[cu]] && sl_flit_o[push_slice[cu]].hdr.src == cu_id_t'(cu) &&
                      sl_flit_o[push_slice[cu]].hdr.ctx == l1_flit_i[cu].hdr.ctx);
          break;
        end
      end
    end else if (marked_out) begin
      if (ahead_q == '0) begin
        marked_q <= 1'b0;
        marked_left <= marked_left + 1;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  initial marked_left = 0;

  final begin
    if (marked_left == 0) begin
      $error("%m: no marked flit reached its slice");
    end else begin
      $display("%m: %0d marked flits left in order", marked_left);
    end
  end

  XbarMarkedInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      marked_pop |-> sl_flit_o[marked_slice_q] == marked_flit_q);
  XbarMarkedInside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      marked_q |-> ahead_q < count_q[marked_cu_q][marked_ctx_q][marked_slice_q]);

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
        count_q[sl_flit_o[slice].hdr.src][sl_flit_o[slice].hdr.ctx][slice] != '0);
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
