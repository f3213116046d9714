// Context activity of one L1. Each context counts its accepted instructions
// not yet split into line requests plus the response beats owed to the CU, and
// is busy while that count is nonzero or a release of it is back in the CU for
// its reissue. Release events are reported with their latency two cycles
// after the last beat of the release reaches the CU, one cycle after it no
// longer counts as outstanding. Atomics and SC with rel are followed in
// tg_l1_amorel.
module tg_l1_activity
  import tg_pkg::*;
  import tg_l1_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Compute unit port
    input logic                  cu_req_valid_i,
    input logic     [NumCtx-1:0] cu_req_ready_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the instruction fields are counted.
    input cu_req_t               cu_req_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                  cu_rsp_valid_i,
    input logic                  cu_rsp_ready_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the beat's instruction fields are counted.
    input cu_rsp_t               cu_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    input rel_evt_t              cu_rel_evt_i,

    // Line requests entering P1
    input logic  lreq_take_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the instruction fields are counted.
    input lreq_t lreq_i,
    // verilator lint_on UNUSEDSIGNAL

    input ctx_mask_t write_busy_i,
    input ctx_mask_t reissue_busy_i,

    output ctx_mask_t ctx_busy_o,
    output ctx_mask_t ctx_stall_o,
    output ctx_mask_t ctx_request_o,
    output rel_evt_t  rel_evt_o,

    // Last beat of an atomic or SC with rel taken
    output logic  atomic_done_valid_o,
    output wave_t atomic_done_wave_o,

    // Start time of each wavefront's release
    output logic [NumWave-1:0][$bits(rel_evt_o.latency)-1:0] release_start_o
);
  `include "tg_assert.svh"

  localparam int unsigned OutstandingW = 10;
  localparam int unsigned LatencyW = $bits(rel_evt_o.latency);
  typedef logic [OutstandingW-1:0] outstanding_t;
  outstanding_t [NumCtx-1:0] outstanding_q;
  rel_evt_t rel_evt_q;
  logic cu_req_take, cu_rsp_take, lreq_beat;
  logic [LatencyW-1:0] now_q;
  logic [NumWave-1:0][LatencyW-1:0] release_start_q;

  assign cu_req_take = cu_req_valid_i && cu_req_ready_i[cu_req_i.ctx];
  assign cu_rsp_take = cu_rsp_valid_i && cu_rsp_ready_i;
  // A line request owes a beat, except the chunks of an atomic group before its last
  assign lreq_beat   = lreq_i.kind != LREQ_ATOMIC || lreq_i.grp_last;

  // Retry and reissue beats complete nothing
  logic cu_rsp_done;

  assign cu_rsp_done = cu_rsp_take && !cu_rsp_i.retry && !cu_rsp_i.reissue;

  // Atomics and SC with rel at device or system scope
  rel_evt_t amo_rel_evt;

  tg_l1_amorel #(
      .LatencyW(LatencyW)
  ) u_amorel (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .now_i       (now_q),
      .lreq_take_i (lreq_take_i),
      .lreq_op_i   (lreq_i.op),
      .lreq_scope_i(lreq_i.scope),
      .lreq_rel_i  (lreq_i.rel),
      .lreq_wave_i (lreq_i.wave),
      .lreq_tag_i  (lreq_i.tag),
      .lreq_last_i (lreq_i.last),
      .lreq_beat_i (lreq_beat),
      .rsp_take_i  (cu_rsp_done),
      .rsp_op_i    (cu_rsp_i.op),
      .rsp_ctx_i   (cu_rsp_i.ctx),
      .rsp_wave_i  (cu_rsp_i.wave),
      .rsp_tag_i   (cu_rsp_i.tag),
      .rsp_start_i (release_start_q[cu_rsp_i.wave]),
      .done_valid_o(atomic_done_valid_o),
      .done_wave_o (atomic_done_wave_o),
      .evt_o       (amo_rel_evt)
  );

  // Each count is the accepted instructions not yet split into line requests
  // plus the beats owed and not yet taken by the CU.
  outstanding_t [NumCtx-1:0] outstanding_d;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      outstanding_d[ctx] = outstanding_q[ctx] +
          outstanding_t'(cu_req_take && cu_req_i.ctx == ctx_t'(ctx)) +
          outstanding_t'(lreq_take_i && lreq_i.ctx == ctx_t'(ctx) && lreq_beat) -
          outstanding_t'(lreq_take_i && lreq_i.ctx == ctx_t'(ctx) && lreq_i.last) -
          outstanding_t'(cu_rsp_take && cu_rsp_i.ctx == ctx_t'(ctx));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      rel_evt_q <= '0;
      now_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
      rel_evt_q <= '0;
      if (cu_rsp_take && cu_rel_evt_i.valid) begin
        rel_evt_q <= cu_rel_evt_i;
        rel_evt_q.latency <= now_q - cu_rel_evt_i.latency;
      end
      now_q <= now_q + 1'b1;
    end
  end

  // Release start times; a wavefront has one release at a time. A release
  // that was handed back, or that comes back marked released, keeps the time
  // of its first transfer, so that its latency counts the time it spent back
  // in the CU. The wavefront's own hand-backs after its release always
  // include the release, because the release is younger than anything else
  // of the wavefront. A refused instruction is never performed or handed
  // back, so it leaves the release flags alone.
  logic req_release, req_performed;
  logic [NumWave-1:0] release_last_q, release_back_q;

  assign req_performed = cu_req_take && !req_refused(cu_req_i);
  assign req_release = cu_req_i.rel || (cu_req_i.op == OP_FENCE && cu_req_i.fence_pred.w);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_last_q <= '0;
      release_back_q <= '0;
    end else begin
      if (cu_rsp_take && cu_rsp_i.retry && release_last_q[cu_rsp_i.wave]) begin
        release_back_q[cu_rsp_i.wave] <= 1'b1;
      end
      if (req_performed) begin
        release_last_q[cu_req_i.wave] <= req_release;
        if (req_release) release_back_q[cu_req_i.wave] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_performed && req_release && !release_back_q[cu_req_i.wave] && !cu_req_i.released) begin
      release_start_q[cu_req_i.wave] <= now_q;
    end
  end

  // Activity outputs. Stall and request bits and the release event leave a
  // cycle after the CU port shows them, from flops, so that neither the CU
  // request nor the coalescer's ready logic reaches tg_csr in the same
  // cycle. The busy count is registered from its next value and keeps its
  // timing, and the write path's and the reissue flags are flops already.
  ctx_mask_t busy_q, stall_q, request_q;
  rel_evt_t rel_out_q;

  // Every ready bit rises in the same cycle when initialization ends. Before
  // that the coalescer's registered ready bits are low, and a waiting request
  // must not count as a stall.
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (cu_req_ready_i != '0) begin
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      stall_q <= '0;
      request_q <= '0;
      rel_out_q <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        busy_q[ctx] <= outstanding_d[ctx] != '0;
        stall_q[ctx] <= started_q && cu_req_valid_i && cu_req_i.ctx == ctx_t'(ctx) &&
            !cu_req_ready_i[ctx];
        request_q[ctx] <= cu_req_take && cu_req_i.ctx == ctx_t'(ctx);
      end
      // An atomic's beat never carries a synchronization's release as well
      rel_out_q <= rel_evt_q.valid ? rel_evt_q : amo_rel_evt;
    end
  end

  assign ctx_busy_o = busy_q | write_busy_i | reissue_busy_i;
  assign ctx_stall_o = stall_q;
  assign ctx_request_o = request_q;
  assign rel_evt_o = rel_out_q;
  assign release_start_o = release_start_q;

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx_assert
    `TG_ASSERT(L1OutstandingNoOverflow, outstanding_q[ctx] != '1)
    `TG_ASSERT(L1BusyFollowsCount, busy_q[ctx] == (outstanding_q[ctx] != '0))
    // Every beat the CU takes was owed
    `TG_ASSERT(L1OutstandingNoUnderflow,
               cu_rsp_take && cu_rsp_i.ctx == ctx_t'(ctx) |-> outstanding_q[ctx] != '0)
  end
  `TG_ASSERT(L1OneReleaseEvent, !(rel_evt_q.valid && amo_rel_evt.valid))

endmodule
