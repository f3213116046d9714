// Response crossbar from the slices to the L1s
//
// Every slice input has one shared buffer with a linked queue per destination CU, so a
// busy CU does not hold up responses to the others. Each CU output picks a slice by
// round-robin among complete messages, each slice input accepts one CU, and a multi-beat
// message holds both until its last beat. The L1 never backpressures, so no credits.
module tg_xbar_rsp
  import tg_pkg::*;
#(
    parameter int unsigned NumCu = 16,
    parameter int unsigned NumSlice = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Slice side
    input  logic      [NumSlice-1:0] sl_valid_i,
    input  rsp_flit_t [NumSlice-1:0] sl_flit_i,
    output logic      [NumSlice-1:0] sl_ready_o,

    // L1 side
    output logic      [NumCu-1:0] l1_valid_o,
    output rsp_flit_t [NumCu-1:0] l1_flit_o
);
  `include "tg_assert.svh"

  localparam int unsigned SliceW = (NumSlice > 1) ? $clog2(NumSlice) : 1;
  localparam int unsigned CuW = (NumCu > 1) ? $clog2(NumCu) : 1;
  localparam int unsigned MaxBeats = 4;
  localparam int unsigned Depth = 32;
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic active_q;

  // Input side
  logic [NumSlice-1:0][CountW-1:0] total_count;
  logic [NumSlice-1:0][NumCu-1:0] msg_ready;
  logic [NumSlice-1:0][NumCu-1:0] head_last;
  rsp_flit_t [NumSlice-1:0] pop_data;
  logic [NumSlice-1:0] push_valid;
  logic [NumSlice-1:0] pop_valid;
  logic [NumSlice-1:0][CuW-1:0] pop_dst;
  logic [NumSlice-1:0] pop_last;
  logic [NumSlice-1:0] in_msg_q;
  cu_id_t [NumSlice-1:0] msg_dst_q;
  logic [NumSlice-1:0][1:0] msg_beat_q;

  // Locks held by multi-beat messages
  logic [NumSlice-1:0] in_lock_q;
  logic [NumSlice-1:0][CuW-1:0] in_lock_out_q;
  logic [NumCu-1:0] out_lock_q;
  logic [NumCu-1:0][SliceW-1:0] out_lock_in_q;

  // Allocation
  logic [NumCu-1:0][NumSlice-1:0] in_req;
  logic [NumCu-1:0][SliceW-1:0] in_pick;
  logic [NumCu-1:0] in_valid;
  logic [NumSlice-1:0][NumCu-1:0] offer;
  logic [NumSlice-1:0][CuW-1:0] out_pick;
  logic [NumSlice-1:0] start;
  logic [NumCu-1:0] accept;
  logic [NumSlice-1:0] cont_pop;

  // Output side
  logic [NumCu-1:0] fetch_valid_q;
  logic [NumCu-1:0][SliceW-1:0] fetch_in_q;
  logic [NumCu-1:0] out_valid_q;
  rsp_flit_t [NumCu-1:0] out_flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Slice input buffers
  for (genvar slice = 0; slice < NumSlice; slice++) begin : g_in
    assign sl_ready_o[slice] = active_q && (total_count[slice] < CountW'(Depth));
    assign push_valid[slice] = sl_valid_i[slice] && sl_ready_o[slice];

    tg_xbar_queue #(
        .NumList(NumCu),
        .Depth  (Depth),
        .RouteW (1),
        .T      (rsp_flit_t)
    ) u_queue (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .push_valid_i (push_valid[slice]),
        .push_list_i  (CuW'(sl_flit_i[slice].hdr.dst)),
        .push_route_i (1'b0),
        .push_last_i  (sl_flit_i[slice].hdr.last),
        .push_data_i  (sl_flit_i[slice]),
        .pop_valid_i  (pop_valid[slice]),
        .pop_list_i   (pop_dst[slice]),
        .pop_data_o   (pop_data[slice]),
        // verilator lint_off PINCONNECTEMPTY
        .list_count_o (),                                // only the total sets the ready
        // verilator lint_on PINCONNECTEMPTY
        .total_count_o(total_count[slice]),
        .msg_ready_o  (msg_ready[slice]),
        // verilator lint_off PINCONNECTEMPTY
        .head_route_o (),                                // the queue index is the destination
        // verilator lint_on PINCONNECTEMPTY
        .head_last_o  (head_last[slice]),
        // verilator lint_off PINCONNECTEMPTY
        .next_ready_o (),                                // no proposal is registered ahead
        .next_route_o ()
        // verilator lint_on PINCONNECTEMPTY
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_msg_q[slice]   <= 1'b0;
        msg_dst_q[slice]  <= '0;
        msg_beat_q[slice] <= '0;
      end else if (push_valid[slice]) begin
        in_msg_q[slice]   <= !sl_flit_i[slice].hdr.last;
        msg_dst_q[slice]  <= sl_flit_i[slice].hdr.dst;
        msg_beat_q[slice] <= sl_flit_i[slice].hdr.beat + 1'b1;
      end
    end

    // Destination choice among the CUs that picked this slice
    for (genvar cu = 0; cu < NumCu; cu++) begin : g_offer
      assign offer[slice][cu] = in_valid[cu] && (in_pick[cu] == SliceW'(slice));
    end

    tg_rr_arb #(
        .N(NumCu)
    ) u_out_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (offer[slice]),
        .take_i     (start[slice]),
        // verilator lint_off PINCONNECTEMPTY
        .grant_o    (),                 // the winner index is used instead
        // verilator lint_on PINCONNECTEMPTY
        .grant_idx_o(out_pick[slice]),
        .valid_o    (start[slice])
    );

    // The L1 takes every beat, so a locked input pops each cycle
    assign cont_pop[slice]  = in_lock_q[slice];
    assign pop_valid[slice] = start[slice] || cont_pop[slice];
    assign pop_dst[slice]   = in_lock_q[slice] ? in_lock_out_q[slice] : out_pick[slice];
    assign pop_last[slice]  = head_last[slice][pop_dst[slice]];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_lock_q[slice] <= 1'b0;
        in_lock_out_q[slice] <= '0;
      end else if (start[slice] && !pop_last[slice]) begin
        in_lock_q[slice] <= 1'b1;
        in_lock_out_q[slice] <= out_pick[slice];
      end else if (cont_pop[slice] && pop_last[slice]) begin
        in_lock_q[slice] <= 1'b0;
      end
    end
  end

  // CU outputs
  for (genvar cu = 0; cu < NumCu; cu++) begin : g_out
    for (genvar slice = 0; slice < NumSlice; slice++) begin : g_req
      assign in_req[cu][slice] = !out_lock_q[cu] && msg_ready[slice][cu] && !in_lock_q[slice];
    end

    tg_rr_arb #(
        .N(NumSlice)
    ) u_in_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (in_req[cu]),
        .take_i     (accept[cu]),
        // verilator lint_off PINCONNECTEMPTY
        .grant_o    (),             // the winner index is used instead
        // verilator lint_on PINCONNECTEMPTY
        .grant_idx_o(in_pick[cu]),
        .valid_o    (in_valid[cu])
    );

    assign accept[cu] = in_valid[cu] && start[in_pick[cu]] && (out_pick[in_pick[cu]] == CuW'(cu));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_lock_q[cu] <= 1'b0;
        out_lock_in_q[cu] <= '0;
      end else if (accept[cu] && !pop_last[in_pick[cu]]) begin
        out_lock_q[cu] <= 1'b1;
        out_lock_in_q[cu] <= in_pick[cu];
      end else if (out_lock_q[cu] && pop_last[out_lock_in_q[cu]]) begin
        out_lock_q[cu] <= 1'b0;
      end
    end

    // Buffer read, then output register
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fetch_valid_q[cu] <= 1'b0;
        fetch_in_q[cu] <= '0;
        out_valid_q[cu] <= 1'b0;
      end else begin
        fetch_valid_q[cu] <= accept[cu] || out_lock_q[cu];
        fetch_in_q[cu] <= out_lock_q[cu] ? out_lock_in_q[cu] : in_pick[cu];
        out_valid_q[cu] <= fetch_valid_q[cu];
      end
    end

    always_ff @(posedge clk_i) begin
      if (fetch_valid_q[cu]) begin
        out_flit_q[cu] <= pop_data[fetch_in_q[cu]];
      end
    end

    assign l1_valid_o[cu] = out_valid_q[cu];
    assign l1_flit_o[cu]  = out_flit_q[cu];
  end

  // Assertions
  for (genvar slice = 0; slice < NumSlice; slice++) begin : g_in_check
    `TG_ASSERT_STABLE(RspSliceStable, sl_valid_i[slice], sl_ready_o[slice], sl_flit_i[slice])
    `TG_ASSERT(RspDstInRange, sl_valid_i[slice] |-> int'(sl_flit_i[slice].hdr.dst) < NumCu)
    `TG_ASSERT(
        RspSliceNoInterleave,
        sl_valid_i[slice] && in_msg_q[slice] |-> sl_flit_i[slice].hdr.dst == msg_dst_q[slice])
    `TG_ASSERT(RspSliceBeatOrder,
               push_valid[slice] |->
               sl_flit_i[slice].hdr.beat == (in_msg_q[slice] ? msg_beat_q[slice] : '0))
    `TG_ASSERT(RspBeatLimit, push_valid[slice] |-> int'(sl_flit_i[slice].hdr.beat) < MaxBeats)
    `TG_ASSERT(RspInLockHasOutLock,
               in_lock_q[slice] |->
               out_lock_q[in_lock_out_q[slice]] &&
               (out_lock_in_q[in_lock_out_q[slice]] == SliceW'(slice)))
    `TG_ASSERT(RspOneStartOrContinue, !(start[slice] && in_lock_q[slice]))
    `TG_ASSERT_KNOWN(RspReadyKnown, sl_ready_o[slice])
  end

  for (genvar cu = 0; cu < NumCu; cu++) begin : g_out_check
    `TG_ASSERT(RspLockedOutputNoStart, out_lock_q[cu] |-> !accept[cu])
    `TG_ASSERT(RspOutLockHasInLock,
               out_lock_q[cu] |->
               in_lock_q[out_lock_in_q[cu]] && (in_lock_out_q[out_lock_in_q[cu]] == CuW'(cu)))
    `TG_ASSERT(RspToOwnCu, l1_valid_o[cu] |-> l1_flit_o[cu].hdr.dst == cu_id_t'(cu))
    `TG_ASSERT(RspBeatsBackToBack,
               l1_valid_o[cu] && !l1_flit_o[cu].hdr.last |=>
               l1_valid_o[cu] && (l1_flit_o[cu].hdr.beat == $past(
                   l1_flit_o[cu].hdr.beat
               ) + 1'b1) && (l1_flit_o[cu].hdr.id == $past(
                   l1_flit_o[cu].hdr.id
               )) && (l1_flit_o[cu].hdr.kind == $past(
                   l1_flit_o[cu].hdr.kind
               )))
    `TG_ASSERT_KNOWN(RspL1ValidKnown, l1_valid_o[cu])
  end

endmodule
