// Context activity of one L1. Each context counts its accepted instructions
// not yet split into line requests plus the response beats owed to the CU, and
// release events are reported with their latency in the cycle after the last
// beat of the release reaches the CU, when it no longer counts as outstanding.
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

    output ctx_mask_t ctx_busy_o,
    output ctx_mask_t ctx_stall_o,
    output ctx_mask_t ctx_request_o,
    output rel_evt_t  rel_evt_o,

    // Start time of each context's release
    output logic [NumCtx-1:0][$bits(rel_evt_o.latency)-1:0] release_start_o
);
  `include "tg_assert.svh"

  localparam int unsigned OutstandingW = 10;
  localparam int unsigned LatencyW = $bits(rel_evt_o.latency);
  typedef logic [OutstandingW-1:0] outstanding_t;
  outstanding_t [NumCtx-1:0] outstanding_q;
  rel_evt_t rel_evt_q;
  logic cu_req_take, cu_rsp_take, lreq_beat;
  logic [LatencyW-1:0] now_q;
  logic [NumCtx-1:0][LatencyW-1:0] release_start_q;

  assign cu_req_take = cu_req_valid_i && cu_req_ready_i[cu_req_i.ctx];
  assign cu_rsp_take = cu_rsp_valid_i && cu_rsp_ready_i;
  // A line request owes a beat, except the chunks of an atomic group before its last
  assign lreq_beat   = lreq_i.kind != LREQ_ATOMIC || lreq_i.grp_last;

  // Atomics and SC with rel at device or system scope
  // Their release step answers nothing, so the release is counted at the last
  // response beat of the instruction. The beats of its line requests can
  // return in any order, so we count the beats still owed.
  localparam int unsigned OwedW = $clog2(NumLane + 1);
  logic [NumCtx-1:0] amo_rel_busy_q, amo_rel_sent_q, amo_rel_system_q;
  logic [NumCtx-1:0][OwedW-1:0] amo_rel_owed_q;
  wave_t [NumCtx-1:0] amo_rel_wave_q;
  instr_tag_t [NumCtx-1:0] amo_rel_tag_q;
  logic [NumCtx-1:0][LatencyW-1:0] amo_rel_start_q;
  logic amo_rel_lreq, amo_rel_beat, amo_rel_end;

  assign amo_rel_lreq = lreq_take_i && lreq_i.rel &&
                        (lreq_i.op == OP_ATOMIC || lreq_i.op == OP_SC) &&
                        (lreq_i.scope == SCOPE_DEVICE || lreq_i.scope == SCOPE_SYSTEM);
  assign amo_rel_beat = cu_rsp_take && amo_rel_busy_q[cu_rsp_i.ctx] &&
                        (cu_rsp_i.op == OP_ATOMIC || cu_rsp_i.op == OP_SC) &&
                        cu_rsp_i.wave == amo_rel_wave_q[cu_rsp_i.ctx] &&
                        cu_rsp_i.tag == amo_rel_tag_q[cu_rsp_i.ctx];
  assign amo_rel_end = amo_rel_beat && amo_rel_sent_q[cu_rsp_i.ctx] &&
                       amo_rel_owed_q[cu_rsp_i.ctx] == OwedW'(1);

  // Each count is the accepted instructions not yet split into line requests
  // plus the beats owed and not yet taken by the CU.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      rel_evt_q <= '0;
      now_q <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        outstanding_q[ctx] <= outstanding_q[ctx] +
            outstanding_t'(cu_req_take && cu_req_i.ctx == ctx_t'(ctx)) +
            outstanding_t'(lreq_take_i && lreq_i.ctx == ctx_t'(ctx) && lreq_beat) -
            outstanding_t'(lreq_take_i && lreq_i.ctx == ctx_t'(ctx) && lreq_i.last) -
            outstanding_t'(cu_rsp_take && cu_rsp_i.ctx == ctx_t'(ctx));
      end
      rel_evt_q <= '0;
      if (cu_rsp_take && cu_rel_evt_i.valid) begin
        rel_evt_q <= cu_rel_evt_i;
        rel_evt_q.latency <= now_q - cu_rel_evt_i.latency;
      end
      if (amo_rel_end) begin
        rel_evt_q.valid <= 1'b1;
        rel_evt_q.ctx <= cu_rsp_i.ctx;
        rel_evt_q.system <= amo_rel_system_q[cu_rsp_i.ctx];
        rel_evt_q.latency <= now_q - amo_rel_start_q[cu_rsp_i.ctx];
      end
      now_q <= now_q + 1'b1;
    end
  end

  // Line requests and beats of each context's tracked instruction
  ctx_mask_t amo_rel_take, amo_rel_taken;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      amo_rel_take[ctx]  = amo_rel_lreq && lreq_i.ctx == ctx_t'(ctx);
      amo_rel_taken[ctx] = amo_rel_beat && cu_rsp_i.ctx == ctx_t'(ctx);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amo_rel_busy_q <= '0;
      amo_rel_sent_q <= '0;
      amo_rel_owed_q <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        amo_rel_owed_q[ctx] <= ((amo_rel_take[ctx] && lreq_i.first) ? '0 : amo_rel_owed_q[ctx]) +
            OwedW'(amo_rel_take[ctx] && lreq_beat) - OwedW'(amo_rel_taken[ctx]);
        if (amo_rel_take[ctx]) begin
          amo_rel_busy_q[ctx] <= 1'b1;
          amo_rel_sent_q[ctx] <= lreq_i.last;
        end
        if (amo_rel_end && cu_rsp_i.ctx == ctx_t'(ctx)) amo_rel_busy_q[ctx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (amo_rel_lreq && lreq_i.first) begin
      amo_rel_wave_q[lreq_i.ctx] <= lreq_i.wave;
      amo_rel_tag_q[lreq_i.ctx] <= lreq_i.tag;
      amo_rel_system_q[lreq_i.ctx] <= lreq_i.scope == SCOPE_SYSTEM;
      amo_rel_start_q[lreq_i.ctx] <= release_start_q[lreq_i.ctx];
    end
  end

  // Release start times; a context has one synchronization at a time
  always_ff @(posedge clk_i) begin
    if (cu_req_take && (cu_req_i.rel || (cu_req_i.op == OP_FENCE && cu_req_i.fence_pred.w))) begin
      release_start_q[cu_req_i.ctx] <= now_q;
    end
  end

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      ctx_busy_o[ctx] = outstanding_q[ctx] != '0 || write_busy_i[ctx];
      ctx_stall_o[ctx] = cu_req_valid_i && cu_req_i.ctx == ctx_t'(ctx) && !cu_req_ready_i[ctx];
      ctx_request_o[ctx] = cu_req_take && cu_req_i.ctx == ctx_t'(ctx);
    end
  end

  assign rel_evt_o = rel_evt_q;
  assign release_start_o = release_start_q;

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx_assert
    `TG_ASSERT(L1OutstandingNoOverflow, outstanding_q[ctx] != '1)
    // Every beat the CU takes was owed
    `TG_ASSERT(L1OutstandingNoUnderflow,
               cu_rsp_take && cu_rsp_i.ctx == ctx_t'(ctx) |-> outstanding_q[ctx] != '0)
  end
  `TG_ASSERT(L1AmoRelBeatOwed, amo_rel_beat |-> amo_rel_owed_q[cu_rsp_i.ctx] != '0)

endmodule
