// L2 slice response path: read-data queue, acknowledgment queue and output
//
// Read data from the pipeline goes into one queue whose places are reserved
// when an operation is picked, so the pipeline never stalls on a response.
// Write acknowledgments and atomic results come from tg_l2sync and go into a
// second queue; an atomic result is expanded into its beats here from the
// atomic buffer. The output takes whole messages from either queue in turn.
module tg_l2_rsp
  import tg_pkg::*;
  import tg_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read data from the pipeline
    input  logic            reserve_i,
    input  logic      [1:0] unreserve_i,
    output logic            credit_ok_o,
    input  logic            data_valid_i,
    input  rsp_flit_t       data_i,

    // Acknowledgments that answer a request
    input  logic     ack_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the class-free fields of an acknowledgment that answers are used here
    input  ack_req_t ack_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic     ack_ready_o,

    // Atomic results
    input  txn_req_t [TxnSlots-1:0]                txn_req_i,
    output logic     [AtomIdxW-1:0]                result_idx_o,
    input  logic     [ NumLane-1:0][LaneDataW-1:0] result_old_i,
    input  logic                                   result_sc_fail_i,
    input  logic     [         1:0]                result_last_beat_i,
    output logic                                   result_free_o,
    output txn_id_t                                result_txn_o,

    // Output to the crossbar
    output logic      rsp_valid_o,
    output rsp_flit_t rsp_flit_o,
    input  logic      rsp_ready_i
);
  `include "tg_assert.svh"

  localparam int unsigned DataDepth = 8;
  localparam int unsigned AckDepth = 8;
  localparam int unsigned CreditW = $clog2(DataDepth + 1);
  localparam int unsigned AckQueueW = $clog2(AckDepth + 1);
  localparam int unsigned BeatSlots = AmoSlotsPerRspBeat;

  // Read-data credits
  logic [CreditW-1:0] credit_q;
  logic data_out_valid;
  logic data_pop;
  rsp_flit_t data_head;
  logic [CreditW-1:0] data_count;
  logic data_fifo_ready;
  logic ack_fifo_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(DataDepth);
    end else begin
      credit_q <= credit_q - (reserve_i ? CreditW'(2) : '0)
          + (unreserve_i[0] ? CreditW'(2) : '0) + (unreserve_i[1] ? CreditW'(2) : '0)
          + CreditW'(data_pop);
    end
  end

  assign credit_ok_o = credit_q >= CreditW'(2);

  tg_fifo #(
      .Depth(DataDepth),
      .T    (rsp_flit_t)
  ) u_data_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (data_valid_i),
      .in_ready_o (data_fifo_ready),
      .in_data_i  (data_i),
      .out_valid_o(data_out_valid),
      .out_ready_i(data_pop),
      .out_data_o (data_head),
      .count_o    (data_count)
  );

  // Acknowledgments and the atomic-result sequencer
  logic seq_q;
  logic [1:0] seq_beat_q;
  logic [1:0] seq_last_q;
  rsp_hdr_t seq_hdr_q;
  txn_id_t seq_txn_q;
  logic ack_push;
  rsp_flit_t ack_flit;
  logic ack_out_valid;
  logic ack_pop;
  rsp_flit_t ack_head;
  logic [AckQueueW-1:0] ack_count;
  logic ack_room;
  logic ack_take;

  assign ack_room = ack_count <= AckQueueW'(AckDepth - 1);
  assign ack_ready_o = !seq_q && ack_room;
  assign ack_take = ack_valid_i && ack_ready_o;
  assign result_idx_o = txn_req_i[seq_txn_q[TxnIdxW-1:0]].atom;

  // The beat count is read from the buffer on the first beat
  logic [1:0] seq_last_now;
  assign seq_last_now = (seq_beat_q == '0) ? result_last_beat_i : seq_last_q;

  always_comb begin
    ack_push = 1'b0;
    ack_flit = '0;
    if (seq_q) begin
      ack_push = ack_room;
      ack_flit.hdr = seq_hdr_q;
      ack_flit.hdr.beat = seq_beat_q;
      ack_flit.hdr.last = seq_beat_q == seq_last_now;
      ack_flit.hdr.sc_fail = result_sc_fail_i;
      for (int unsigned k = 0; k < BeatSlots; k++) begin
        ack_flit.data[k*LaneDataW+:LaneDataW] = result_old_i[BeatSlots*seq_beat_q+k];
      end
    end else if (ack_take && ack_i.rsp.kind != RSP_ATOMIC_RESULT) begin
      ack_push = 1'b1;
      ack_flit.hdr = ack_i.rsp;
      ack_flit.hdr.beat = '0;
      ack_flit.hdr.last = 1'b1;
    end
  end

  assign result_free_o = seq_q && ack_push && seq_beat_q == seq_last_now;
  assign result_txn_o  = seq_txn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= 1'b0;
      seq_beat_q <= '0;
      seq_last_q <= '0;
      seq_txn_q <= '0;
      seq_hdr_q <= '0;
    end else begin
      if (ack_take && ack_i.rsp.kind == RSP_ATOMIC_RESULT) begin
        seq_q <= 1'b1;
        seq_beat_q <= '0;
        seq_txn_q <= ack_i.txn;
        seq_hdr_q <= ack_i.rsp;
      end else if (seq_q && ack_push) begin
        seq_beat_q <= seq_beat_q + 1'b1;
        if (seq_beat_q == seq_last_now) begin
          seq_q <= 1'b0;
        end
      end
      if (seq_q && seq_beat_q == '0) begin
        seq_last_q <= result_last_beat_i;
      end
    end
  end

  tg_fifo #(
      .Depth(AckDepth),
      .T    (rsp_flit_t)
  ) u_ack_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ack_push),
      .in_ready_o (ack_fifo_ready),
      .in_data_i  (ack_flit),
      .out_valid_o(ack_out_valid),
      .out_ready_i(ack_pop),
      .out_data_o (ack_head),
      .count_o    (ack_count)
  );

  // Output: a message starts only once all its beats are queued
  logic lock_q;
  logic lock_ack_q;
  logic data_start;
  logic ack_start;
  logic prefer_ack_q;
  logic use_ack;

  assign data_start = data_out_valid && (data_head.hdr.last || data_count >= CreditW'(2));
  // The oldest queued acknowledgment is whole once any whole one is queued
  logic [AckQueueW-1:0] ack_whole_q;
  assign ack_start = ack_whole_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_whole_q <= '0;
    end else begin
      ack_whole_q <= ack_whole_q + AckQueueW'(ack_push && ack_flit.hdr.last)
          - AckQueueW'(ack_pop && ack_head.hdr.last);
    end
  end

  always_comb begin
    if (lock_q) begin
      use_ack = lock_ack_q;
    end else if (data_start && ack_start) begin
      use_ack = prefer_ack_q;
    end else begin
      use_ack = ack_start;
    end
  end

  assign rsp_valid_o = lock_q ? (lock_ack_q ? ack_out_valid : data_out_valid)
                              : (data_start || ack_start);
  assign rsp_flit_o = use_ack ? ack_head : data_head;
  assign data_pop = rsp_valid_o && rsp_ready_i && !use_ack;
  assign ack_pop = rsp_valid_o && rsp_ready_i && use_ack;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
      lock_ack_q <= 1'b0;
      prefer_ack_q <= 1'b0;
    end else if (rsp_valid_o) begin
      // A waiting beat keeps its queue until it is taken
      lock_q <= !rsp_ready_i || !rsp_flit_o.hdr.last;
      lock_ack_q <= use_ack;
      if (rsp_ready_i && rsp_flit_o.hdr.last) begin
        prefer_ack_q <= !use_ack;
      end
    end
  end

  `TG_ASSERT(L2RspDataRoom, data_valid_i |-> data_fifo_ready)
  `TG_ASSERT(L2RspCreditRange, credit_q <= CreditW'(DataDepth))
  `TG_ASSERT(L2RspAckRoom, ack_push |-> ack_fifo_ready)
  `TG_ASSERT(L2RspAckResponds, ack_valid_i |-> ack_i.respond)
  `TG_ASSERT_STABLE(L2RspOutStable, rsp_valid_o, rsp_ready_i, rsp_flit_o)
  `TG_ASSERT(L2RspWholeCount, ack_whole_q <= ack_count)
  `TG_ASSERT(L2RspBackToBack, rsp_valid_o && rsp_ready_i && !rsp_flit_o.hdr.last |=> rsp_valid_o)
  `TG_ASSERT_KNOWN(L2RspValidKnown, rsp_valid_o)

endmodule
