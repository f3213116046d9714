// Response former of the L1: takes one beat per cycle from the completed
// synchronizations, the fill engine or the pipeline, holds an acquire's beat
// until the invalidations ahead of it are applied, merges the chunks of an
// atomic group and scatters the line to the lanes of the CU response.
module tg_l1_rsp
  import tg_pkg::*;
  import tg_l1_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Beat sources, in priority order
    input  logic       done_beat_i,
    input  beat_info_t done_info_i,
    output logic       done_taken_o,
    input  logic       dlv_valid_i,
    input  beat_info_t dlv_info_i,
    input  line_data_t fill_data_i,
    output logic       dlv_ready_o,
    input  logic       p4_beat_want_i,
    input  beat_info_t p4_info_i,
    input  line_data_t p4_data_i,
    output logic       p4_beat_take_o,

    input logic probe_apply_i,

    // The beat formed this cycle
    output logic form_valid_o,
    output logic form_acq_o,
    output ctx_t form_ctx_o,

    // Compute unit
    output logic     cu_rsp_valid_o,
    input  logic     cu_rsp_ready_i,
    output cu_rsp_t  cu_rsp_o,
    output rel_evt_t cu_rel_evt_o
);
  `include "tg_assert.svh"

  logic r_valid_q, r_take, r_out, r_load;
  beat_info_t r_info_q, r_info_d;
  line_data_t r_data_q, r_data_d;
  logic [AcqWaitW-1:0] r_wait_q;
  logic cu_fifo_ready;
  // verilator lint_off UNUSEDSIGNAL
  // Only the ready side of the CU queue matters.
  logic [1:0] cu_fifo_count;
  // verilator lint_on UNUSEDSIGNAL
  cu_rsp_t r_rsp;
  typedef struct packed {
    cu_rsp_t  rsp;
    rel_evt_t rel_evt;
  } cu_entry_t;
  cu_entry_t cu_head;

  // Chunks of one atomic line are merged into one beat before it goes out
  logic acc_valid_q;
  cu_rsp_t r_merged;
  // verilator lint_off UNUSEDSIGNAL
  // Chunks of an atomic line are never retry beats.
  cu_rsp_t acc_q;
  // verilator lint_on UNUSEDSIGNAL

  assign r_out  = r_valid_q && r_wait_q == '0 && (r_info_q.partial || cu_fifo_ready);
  assign r_take = !r_valid_q || r_out;
  // While an atomic group is being merged only its own chunks enter
  logic group_busy, done_take;

  assign group_busy = acc_valid_q || (r_valid_q && r_info_q.partial);
  assign done_take = done_beat_i && !group_busy;
  assign done_taken_o = r_take && done_take;
  assign dlv_ready_o = r_take && !done_take;
  assign p4_beat_take_o = r_take && !done_take && !dlv_valid_i && !group_busy;
  assign r_load = r_take && (done_take || dlv_valid_i || (p4_beat_want_i && p4_beat_take_o));


  always_comb begin
    if (done_take) begin
      r_info_d = done_info_i;
      r_data_d = '0;
    end else if (dlv_valid_i) begin
      r_info_d = dlv_info_i;
      r_data_d = fill_data_i;
    end else begin
      r_info_d = p4_info_i;
      r_data_d = p4_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_wait_q  <= '0;
    end else begin
      if (r_load) begin
        r_valid_q <= 1'b1;
        r_wait_q <= !r_info_d.acq ? '0 :
                    ((r_info_d.acq_wait != '0 && probe_apply_i) ? r_info_d.acq_wait - 1'b1 :
                     r_info_d.acq_wait);
      end else begin
        if (r_out) r_valid_q <= 1'b0;
        if (r_wait_q != '0 && probe_apply_i) r_wait_q <= r_wait_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_load) begin
      r_info_q <= r_info_d;
      r_data_q <= r_data_d;
    end
  end

  // Scatter to lanes
  always_comb begin
    logic [LineBits+LaneDataW-1:0] padded;
    padded = {{LaneDataW{1'b0}}, r_data_q};
    r_rsp = '0;
    r_rsp.op = r_info_q.op;
    r_rsp.ctx = r_info_q.ctx;
    r_rsp.wave = r_info_q.wave;
    r_rsp.tag = r_info_q.tag;
    if (r_info_q.retry) begin
      r_rsp.retry = 1'b1;
      r_rsp.lane_retry = r_info_q.lanes;
    end else if (r_info_q.reissue) begin
      r_rsp.reissue = 1'b1;
    end else begin
      r_rsp.lane_done = r_info_q.lanes | r_info_q.lane_err;
      r_rsp.lane_err  = r_info_q.lane_err | (r_info_q.err ? r_info_q.lanes : '0);
      r_rsp.sc_fail   = (r_info_q.sc_fail && !r_info_q.err) ? r_info_q.lanes : '0;
    end
    for (int unsigned lane = 0; lane < NumLane; lane++) begin
      logic [LaneDataW-1:0] value;
      value = padded[r_info_q.word[lane]*32+:LaneDataW];
      if (!r_info_q.wide) value[LaneDataW-1:32] = '0;
      if (r_info_q.op != OP_STORE && r_info_q.op != OP_SC && r_info_q.lanes[lane] && !r_info_q.err &&
          !r_info_q.retry) begin
        r_rsp.data[lane] = value;
      end
    end
  end

  always_comb begin
    r_merged = r_rsp;
    if (acc_valid_q) begin
      r_merged.lane_done |= acc_q.lane_done;
      r_merged.lane_err |= acc_q.lane_err;
      r_merged.sc_fail |= acc_q.sc_fail;
      r_merged.data |= acc_q.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
    end else if (r_out) begin
      acc_valid_q <= r_info_q.partial;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_out && r_info_q.partial) acc_q <= r_merged;
  end

  tg_fifo #(
      .Depth(2),
      .T    (cu_entry_t)
  ) u_cu_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (r_out && !r_info_q.partial),
      .in_ready_o (cu_fifo_ready),
      .in_data_i  (cu_entry_t'{rsp: r_merged, rel_evt: r_info_q.rel_evt}),
      .out_valid_o(cu_rsp_valid_o),
      .out_ready_i(cu_rsp_ready_i),
      .out_data_o (cu_head),
      .count_o    (cu_fifo_count)
  );

  assign cu_rsp_o = cu_head.rsp;
  assign cu_rel_evt_o = cu_head.rel_evt;
  assign form_valid_o = r_load;
  assign form_acq_o = r_info_d.acq;
  assign form_ctx_o = r_info_d.ctx;

  // Only the chunks of one atomic line are merged, and back to back from the fill engine
  `TG_ASSERT(
      RspMergeSameInstr,
      r_out && acc_valid_q |-> r_info_q.op == acc_q.op && r_info_q.ctx == acc_q.ctx && r_info_q.wave == acc_q.wave && r_info_q.tag == acc_q.tag)
  `TG_ASSERT(
      RspRetryAlone,
      cu_rsp_valid_o && cu_rsp_o.retry |-> cu_rsp_o.lane_done == '0 && cu_rsp_o.lane_err == '0 && cu_rsp_o.sc_fail == '0 && cu_rsp_o.data == '0)
  `TG_ASSERT(RspRetryLanes, cu_rsp_valid_o && !cu_rsp_o.retry |-> cu_rsp_o.lane_retry == '0)
  `TG_ASSERT(
      RspReissueAlone,
      cu_rsp_valid_o && cu_rsp_o.reissue |-> !cu_rsp_o.retry && cu_rsp_o.lane_done == '0 && cu_rsp_o.lane_err == '0 && cu_rsp_o.sc_fail == '0 && cu_rsp_o.data == '0)
  `TG_ASSERT(RspReissueNoEvent, cu_rsp_valid_o && cu_rsp_o.reissue |-> !cu_rel_evt_o.valid)
  `TG_ASSERT_STABLE(RspCuStable, cu_rsp_valid_o, cu_rsp_ready_i, cu_rsp_o)
  `TG_ASSERT_KNOWN(RspCuValidKnown, cu_rsp_valid_o)

endmodule
