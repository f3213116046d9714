// L2 slice acknowledgments
//
// Probes and write acknowledgments from S2 and S3 and the system-scope write
// acknowledgments queue in front of tg_l2sync, which sends the probes and
// gives every acknowledgment back once its probes are accepted. We mirror the
// places of tg_l2sync in credits, so S2 never queues an acknowledgment that
// would not find one. A context holds at most one of the reserved release
// places, so the release credit offered to S2 is that of the context there.
module tg_l2_ack
  import tg_pkg::*;
  import tg_l2_pkg::*;
#(
    parameter int unsigned NumCu = 16
) (
    input logic      clk_i,
    input logic      rst_ni,
    input slice_id_t slice_id_i,

    // Credits for S2, the release credit for the context in S2
    input  ctx_t s2_ctx_i,
    output logic general_credit_o,
    output logic release_credit_o,
    output logic probe_credit_o,

    // Acknowledgments from S2 and S3
    input logic                    s2_valid_i,
    input logic                    ack_now_i,
    input ack_req_t                ack_now_req_i,
    input logic                    ack_later_i,
    input ack_class_e              ack_later_class_i,
    input logic                    s3_ack_i,
    input logic                    s3_sys_i,
    input ack_req_t                s3_ack_req_i,
    input logic       [WbIdxW-1:0] s3_wb_idx_i,

    // System-scope writes
    output logic sysw_room_o,
    input  logic sysw_reserve_i,

    // Write-back completions
    input logic              wb_done_valid_i,
    input logic [WbIdxW-1:0] wb_done_idx_i,
    input logic              wb_done_err_i,

    // Probes
    output logic       probe_valid_o,
    output probe_req_t probe_o,
    input  logic       probe_ready_i,
    input  logic       probe_done_i,
    input  probe_id_t  probe_done_id_i,

    // Dirty sets
    input  logic                          dirty_set_valid_i,
    input  ctx_t                          dirty_set_ctx_i,
    input  logic [L2SetW-1:0]             dirty_set_set_i,
    input  logic                          dirty_clear_valid_i,
    input  ctx_t                          dirty_clear_ctx_i,
    input  logic [L2SetW-1:0]             dirty_clear_set_i,
    output logic [NumCtx-1:0][L2Sets-1:0] dirty_sets_o,

    // Finished probes
    output logic    hinv_probe_done_o,
    output logic    range_probe_done_o,
    output txn_id_t probe_done_txn_o,

    // Answers to the response unit
    input  logic     walk_ack_valid_i,
    input  rsp_hdr_t walk_ack_i,
    output logic     walk_ack_ready_o,
    output logic     rsp_ack_valid_o,
    output ack_req_t rsp_ack_o,
    input  logic     rsp_ack_ready_i
);
  `include "tg_assert.svh"

  logic [AckCountW-1:0] ack_general_q;
  logic [AckCountW-1:0] ack_release_q;
  logic [AckCountW-1:0] ack_probe_q;
  logic [NumCtx-1:0] release_held_q;
  logic release_take;
  logic release_back;
  logic ack_push;
  ack_req_t ack_push_req;
  logic ack_fifo_ready;
  logic [2:0] ack_fifo_count;
  logic ack_req_valid;
  logic ack_req_ready;
  ack_req_t ack_req;
  logic ack_done_valid;
  logic ack_done_ready;
  ack_req_t ack_done;
  logic ack_done_take;
  logic sysw_ack_valid;
  ack_req_t sysw_ack;
  logic sysw_ack_ready;

  // Acknowledgment credits, mirrored from the places of tg_l2sync
  assign ack_done_take = ack_done_valid && ack_done_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_general_q <= AckCountW'(AckGeneral);
      ack_release_q <= AckCountW'(AckReserved);
      ack_probe_q   <= AckCountW'(AckReserved);
    end else begin
      ack_general_q <= ack_general_q
          - AckCountW'(ack_later_i && ack_later_class_i == ACK_CLASS_GENERAL)
          + AckCountW'(ack_done_take && ack_done.ack_class == ACK_CLASS_GENERAL);
      ack_release_q <= ack_release_q
          - AckCountW'(ack_later_i && ack_later_class_i == ACK_CLASS_RELEASE)
          + AckCountW'(ack_done_take && ack_done.ack_class == ACK_CLASS_RELEASE);
      ack_probe_q <= ack_probe_q - AckCountW'(ack_now_i)
          + AckCountW'(ack_done_take && ack_done.ack_class == ACK_CLASS_PROBE);
    end
  end

  // Reserved release places held per context
  assign release_take = ack_later_i && ack_later_class_i == ACK_CLASS_RELEASE;
  assign release_back = ack_done_take && ack_done.ack_class == ACK_CLASS_RELEASE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_held_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (release_take && s2_ctx_i == ctx_t'(c)) begin
          release_held_q[c] <= 1'b1;
        end else if (release_back && ack_done.rsp.ctx == ctx_t'(c)) begin
          release_held_q[c] <= 1'b0;
        end
      end
    end
  end

  assign general_credit_o = ack_general_q != '0;
  assign release_credit_o = ack_release_q != '0 && !release_held_q[s2_ctx_i];
  assign probe_credit_o   = ack_probe_q != '0;

  // Acknowledgment queue
  always_comb begin
    ack_push = 1'b0;
    ack_push_req = s3_ack_req_i;
    if (s2_valid_i && ack_now_i) begin
      ack_push = 1'b1;
      ack_push_req = ack_now_req_i;
    end else if (s3_ack_i && !s3_sys_i) begin
      ack_push = 1'b1;
    end else if (sysw_ack_valid && ack_fifo_count < 3'd2) begin
      ack_push = 1'b1;
      ack_push_req = sysw_ack;
    end
  end

  assign sysw_ack_ready = ack_push && !(s2_valid_i && ack_now_i) && !(s3_ack_i && !s3_sys_i);

  tg_l2_sysw u_sysw (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .room_o       (sysw_room_o),
      .reserve_i    (s2_valid_i && sysw_reserve_i),
      .put_valid_i  (s3_ack_i && s3_sys_i),
      .put_ack_i    (s3_ack_req_i),
      .put_wb_idx_i (s3_wb_idx_i),
      .wb_done_i    (wb_done_valid_i),
      .wb_done_idx_i(wb_done_idx_i),
      .wb_done_err_i(wb_done_err_i),
      .ack_valid_o  (sysw_ack_valid),
      .ack_o        (sysw_ack),
      .ack_ready_i  (sysw_ack_ready)
  );

  tg_fifo #(
      .Depth(4),
      .T    (ack_req_t)
  ) u_ack_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ack_push),
      .in_ready_o (ack_fifo_ready),
      .in_data_i  (ack_push_req),
      .out_valid_o(ack_req_valid),
      .out_ready_i(ack_req_ready),
      .out_data_o (ack_req),
      .count_o    (ack_fifo_count)
  );

  tg_l2sync #(
      .NumCu(NumCu)
  ) u_sync (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .slice_id_i         (slice_id_i),
      .ack_req_valid_i    (ack_req_valid),
      .ack_req_ready_o    (ack_req_ready),
      .ack_req_i          (ack_req),
      .ack_done_valid_o   (ack_done_valid),
      .ack_done_ready_i   (ack_done_ready),
      .ack_done_o         (ack_done),
      .probe_valid_o      (probe_valid_o),
      .probe_o            (probe_o),
      .probe_ready_i      (probe_ready_i),
      .probe_done_i       (probe_done_i),
      .probe_done_id_i    (probe_done_id_i),
      .dirty_set_valid_i  (dirty_set_valid_i),
      .dirty_set_ctx_i    (dirty_set_ctx_i),
      .dirty_set_set_i    (dirty_set_set_i),
      .dirty_clear_valid_i(dirty_clear_valid_i),
      .dirty_clear_ctx_i  (dirty_clear_ctx_i),
      .dirty_clear_set_i  (dirty_clear_set_i),
      .dirty_sets_o       (dirty_sets_o)
  );

  // Probe-class acknowledgments finish host invalidations and back-invalidations
  assign ack_done_ready = ack_done.respond ? rsp_ack_ready_i : 1'b1;
  assign hinv_probe_done_o = ack_done_take && !ack_done.respond && ack_done.txn != NoTxn
      && ack_done.txn != RangeTxn;
  assign range_probe_done_o = ack_done_take && !ack_done.respond && ack_done.txn == RangeTxn;
  assign probe_done_txn_o = ack_done.txn;

  // Release acknowledgments share the answer queue with write acknowledgments
  always_comb begin
    rsp_ack_valid_o = 1'b0;
    rsp_ack_o = ack_done;
    if (ack_done_valid && ack_done.respond) begin
      rsp_ack_valid_o = 1'b1;
    end else if (walk_ack_valid_i) begin
      rsp_ack_valid_o = 1'b1;
      rsp_ack_o = '0;
      rsp_ack_o.respond = 1'b1;
      rsp_ack_o.rsp = walk_ack_i;
    end
  end

  assign walk_ack_ready_o = rsp_ack_ready_i && !(ack_done_valid && ack_done.respond);

  `TG_ASSERT(L2AckFifoRoom, ack_push |-> ack_fifo_ready && ack_fifo_count < 3'd4)
  `TG_ASSERT(
      L2AckCredits,
      ack_general_q <= AckCountW'(AckGeneral) && ack_release_q <= AckCountW'(AckReserved) && ack_probe_q <= AckCountW'(AckReserved))
  `TG_ASSERT(L2AckOneReleasePerContext, release_take |-> !release_held_q[s2_ctx_i])
  `TG_ASSERT(L2AckReleaseBackHeld, release_back |-> release_held_q[ack_done.rsp.ctx])
  `TG_ASSERT(L2AckReleaseHeldCount, $countones(release_held_q)
             + int'(ack_release_q) == int'(AckReserved))
  `TG_ASSERT(L2NoTwoAckPushes, !(s2_valid_i && ack_now_i && s3_ack_i))
  `TG_ASSERT(
      L2AckDoneWasRequested,
      ack_done_valid |-> ack_done.ack_class != ACK_CLASS_GENERAL || ack_general_q < AckCountW'(AckGeneral))

endmodule
