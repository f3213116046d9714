// Host invalidation port. Each request goes to the slice that owns its line,
// through a small queue per slice so that a busy slice holds up only the
// requests behind it at the input; acknowledgments from the slices are merged
// round robin.
module tg_hinv
  import tg_pkg::*;
#(
    parameter int unsigned NumSlice = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Host side
    input  logic      hinv_req_valid_i,
    output logic      hinv_req_ready_o,
    input  hinv_req_t hinv_req_i,
    output logic      hinv_ack_valid_o,
    input  logic      hinv_ack_ready_i,
    output hinv_id_t  hinv_ack_id_o,

    // Slice side
    output logic      [NumSlice-1:0] sl_hinv_valid_o,
    output hinv_req_t [NumSlice-1:0] sl_hinv_o,
    input  logic      [NumSlice-1:0] sl_hinv_ready_i,
    input  logic      [NumSlice-1:0] sl_hinv_ack_valid_i,
    input  hinv_id_t  [NumSlice-1:0] sl_hinv_ack_id_i,
    output logic      [NumSlice-1:0] sl_hinv_ack_ready_o
);
  `include "tg_assert.svh"

  localparam int unsigned SliceBits = $clog2(NumSlice);
  localparam int unsigned SliceIdxW = (SliceBits > 0) ? SliceBits : 1;

  typedef struct packed {
    hinv_req_t req;
    logic [SliceIdxW-1:0] slice;
  } routed_t;

  logic active_q;
  logic in_ready;
  logic head_valid;
  routed_t head;
  logic head_take;
  logic [NumSlice-1:0] slice_room;
  logic [NumSlice-1:0] ack_grant;
  logic [SliceIdxW-1:0] ack_grant_idx;
  logic ack_any;
  logic ack_room;
  logic ack_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Input queue; the owning slice is worked out on the way in
  assign hinv_req_ready_o = active_q && in_ready;

  tg_fifo #(
      .Depth(2),
      .T    (routed_t)
  ) u_in_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (hinv_req_valid_i && hinv_req_ready_o),
      .in_ready_o (in_ready),
      .in_data_i  ('{req: hinv_req_i, slice: SliceIdxW'(slice_of(hinv_req_i.line, SliceBits))}),
      .out_valid_o(head_valid),
      .out_ready_i(head_take),
      .out_data_o (head),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy is not needed
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign head_take = head_valid && slice_room[head.slice];

  // One queue per slice
  for (genvar slice = 0; slice < NumSlice; slice++) begin : g_slice
    tg_fifo #(
        .Depth(2),
        .T    (hinv_req_t)
    ) u_slice_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (head_take && (head.slice == SliceIdxW'(slice))),
        .in_ready_o (slice_room[slice]),
        .in_data_i  (head.req),
        .out_valid_o(sl_hinv_valid_o[slice]),
        .out_ready_i(sl_hinv_ready_i[slice]),
        .out_data_o (sl_hinv_o[slice]),
        // verilator lint_off PINCONNECTEMPTY
        // occupancy is not needed
        .count_o    ()
        // verilator lint_on PINCONNECTEMPTY
    );

    `TG_ASSERT_STABLE(SliceReqStable, sl_hinv_valid_o[slice], sl_hinv_ready_i[slice],
                      sl_hinv_o[slice])
    `TG_ASSERT_STABLE(SliceAckStable, sl_hinv_ack_valid_i[slice], sl_hinv_ack_ready_o[slice],
                      sl_hinv_ack_id_i[slice])
    `TG_ASSERT(
        SliceOwnsLine,
        sl_hinv_valid_o[slice] |-> slice_of(sl_hinv_o[slice].line, SliceBits) == slice_id_t'(slice))
  end

  // Acknowledgments, round robin over the slices
  tg_rr_arb #(
      .N(NumSlice)
  ) u_ack_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (sl_hinv_ack_valid_i),
      .take_i     (ack_push),
      .grant_o    (ack_grant),
      .grant_idx_o(ack_grant_idx),
      .valid_o    (ack_any)
  );

  assign ack_push = active_q && ack_any && ack_room;
  assign sl_hinv_ack_ready_o = (active_q && ack_room) ? ack_grant : '0;

  tg_fifo #(
      .Depth(2),
      .T    (hinv_id_t)
  ) u_ack_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ack_push),
      .in_ready_o (ack_room),
      .in_data_i  (sl_hinv_ack_id_i[ack_grant_idx]),
      .out_valid_o(hinv_ack_valid_o),
      .out_ready_i(hinv_ack_ready_i),
      .out_data_o (hinv_ack_id_o),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy is not needed
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  `TG_ASSERT_STABLE(HostReqStable, hinv_req_valid_i, hinv_req_ready_o, hinv_req_i)
  `TG_ASSERT_STABLE(HostAckStable, hinv_ack_valid_o, hinv_ack_ready_i, hinv_ack_id_o)
  `TG_ASSERT(HostReadyNotInReset, !active_q |-> !hinv_req_ready_o && sl_hinv_ack_ready_o == '0)
  `TG_ASSERT_ONEHOT0(AckReadyOneHot, sl_hinv_ack_ready_o)
  `TG_ASSERT_INIT(HinvSlicePowerOfTwo, (NumSlice >= 2) && ((1 << SliceBits) == NumSlice))

endmodule
