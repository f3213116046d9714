// Synchronization engine of one L1: releases, read drains and acquires.
// Every wavefront has one slot, so a request is always taken. A release at
// device or system scope asks the write cache for a marker, waits until the
// lines ahead of it have left, closes the context's open epoch and completes
// when that epoch and every older one have drained. Read drains and acquires
// wait on a snapshot taken when the request is accepted, and a read drain
// also waits for the context's atomics with rel that were accepted before it
// and have not yet answered, parked ones included.
module tg_sync
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Requests and completions
    input  logic       sync_req_valid_i,
    output logic       sync_req_ready_o,
    input  sync_req_t  sync_req_i,
    output logic       sync_done_valid_o,
    output sync_done_t sync_done_o,

    // Writes and acknowledgments
    input  logic                   wr_issue_valid_i,
    input  wr_issue_t              wr_issue_i,
    input  logic                   wt_count_valid_i,
    input  ctx_t                   wt_count_ctx_i,
    input  epoch_t                 wt_count_epoch_i,
    output epoch_t    [NumCtx-1:0] open_epoch_o,
    input  logic                   wr_ack_valid_i,
    input  ctx_t                   wr_ack_ctx_i,
    input  epoch_t                 wr_ack_epoch_i,

    // Miss entries and invalidation queue
    input logic [L1MissEntries-1:0] miss_busy_i,
    input ctx_t [L1MissEntries-1:0] miss_ctx_i,
    input logic [L1MissEntries-1:0] miss_free_i,
    input logic [    InvCountW-1:0] inv_enq_count_i,
    input logic [    InvCountW-1:0] inv_deq_count_i,

    // Last beat of an atomic or SC with rel taken by the CU
    input logic  atomic_done_valid_i,
    input wave_t atomic_done_wave_i,

    // Release markers in the write cache
    output ctx_mask_t marker_req_o,
    input  ctx_mask_t marker_placed_i,
    input  ctx_mask_t lines_done_i,

    // Range flush of one context's lines
    input  logic range_flush_valid_i,
    input  ctx_t range_flush_ctx_i,
    output logic range_flush_done_o,

    output rel_evt_t  rel_evt_o,
    output ctx_mask_t wr_pending_o
);
  `include "tg_assert.svh"

  localparam int unsigned LatencyW = $bits(rel_evt_o.latency);

  typedef logic [NumWave-1:0] wave_vec_t;
  typedef logic [LatencyW-1:0] latency_t;
  typedef logic [InvCountW-1:0] inv_count_t;

  typedef enum logic [1:0] {
    ReleaseIdle,
    ReleaseMarker,
    ReleaseLines,
    ReleaseClose
  } release_state_e;

  // Slots, one per wavefront
  wave_vec_t busy_q;
  wave_vec_t rel_pending_q;
  wave_vec_t bound_q;
  wave_vec_t closed_q;
  wave_vec_t acq_pending_q;
  wave_vec_t counts_release_q;
  op_e [NumWave-1:0] op_q;
  ctx_t [NumWave-1:0] ctx_q;
  instr_tag_t [NumWave-1:0] tag_q;
  logic [NumWave-1:0] last_q;
  wave_vec_t system_q;
  epoch_t [NumWave-1:0] epoch_q;
  logic [NumWave-1:0][L1MissEntries-1:0] reads_q;
  wave_vec_t [NumWave-1:0] atomics_q;
  inv_count_t [NumWave-1:0] inv_target_q;

  // Release latency
  wave_vec_t span_q;
  latency_t [NumWave-1:0] start_q;
  latency_t now_q;

  // Release sequence per context
  release_state_e [NumCtx-1:0] release_state_q;
  ctx_mask_t unbound_q;
  ctx_mask_t close;
  ctx_mask_t close_ready;
  ctx_mask_t retire;
  epoch_t [NumCtx-1:0] retire_epoch;
  epoch_t [NumCtx-1:0] open_epoch;

  logic ready_enable_q;
  logic accept;
  logic device_scope;
  wave_t wave;

  assign wave = sync_req_i.wave;
  assign sync_req_ready_o = ready_enable_q && !busy_q[wave];
  assign accept = sync_req_valid_i && sync_req_ready_o;
  assign device_scope = (sync_req_i.scope == SCOPE_DEVICE) || (sync_req_i.scope == SCOPE_SYSTEM);

  // Atomics with rel from their release step to their last beat. The
  // coalescer sends a context's requests in transfer order, so a drain only
  // ever waits for older atomics, whose release steps never wait for it.
  wave_vec_t atomic_open_q, atomic_done, atomic_drain;

  assign atomic_done = atomic_done_valid_i ? (wave_vec_t'(1) << atomic_done_wave_i) : '0;

  always_comb begin
    for (int unsigned slot = 0; slot < NumWave; slot++) begin
      atomic_drain[slot] = atomic_open_q[slot] && !atomic_done[slot] &&
          (ctx_q[slot] == sync_req_i.ctx);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_open_q <= '0;
    end else begin
      atomic_open_q <= atomic_open_q & ~atomic_done;
      // One without lanes is answered by its own completion and has no
      // last beat to close the flag
      if (accept && (sync_req_i.op == OP_ATOMIC || sync_req_i.op == OP_SC) && !sync_req_i.last) begin
        atomic_open_q[wave] <= 1'b1;
      end
    end
  end

  // Epoch counters
  tg_sync_epoch u_epoch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_a_valid_i(wt_count_valid_i),
      .issue_a_ctx_i  (wt_count_ctx_i),
      .issue_a_epoch_i(wt_count_epoch_i),
      .issue_b_valid_i(wr_issue_valid_i),
      .issue_b_ctx_i  (wr_issue_i.ctx),
      .issue_b_epoch_i(wr_issue_i.epoch),
      .ack_valid_i    (wr_ack_valid_i),
      .ack_ctx_i      (wr_ack_ctx_i),
      .ack_epoch_i    (wr_ack_epoch_i),
      .close_i        (close),
      .close_ready_o  (close_ready),
      .open_epoch_o   (open_epoch),
      .retire_o       (retire),
      .retire_epoch_o (retire_epoch),
      .pending_o      (wr_pending_o)
  );

  assign open_epoch_o = open_epoch;

  // Release sequence
  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      marker_req_o[ctx] = (release_state_q[ctx] == ReleaseMarker);
      close[ctx] = (release_state_q[ctx] == ReleaseClose) && close_ready[ctx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_state_q <= {NumCtx{ReleaseIdle}};
    end else begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        unique case (release_state_q[ctx])
          ReleaseIdle: begin
            if (unbound_q[ctx]) begin
              release_state_q[ctx] <= ReleaseMarker;
            end
          end
          ReleaseMarker: begin
            if (marker_placed_i[ctx]) begin
              release_state_q[ctx] <= ReleaseLines;
            end
          end
          ReleaseLines: begin
            if (lines_done_i[ctx]) begin
              release_state_q[ctx] <= ReleaseClose;
            end
          end
          ReleaseClose: begin
            if (close_ready[ctx]) begin
              release_state_q[ctx] <= ReleaseIdle;
            end
          end
          default: release_state_q[ctx] <= ReleaseIdle;
        endcase
      end
    end
  end

  // Range flush
  // A range flush runs the release sequence for its context without a slot,
  // so every line the context has in the write cache is written through, not
  // only those in the range. It is done once its epoch has drained.
  ctx_mask_t flush_pending_q;
  ctx_mask_t flush_bound_q;
  ctx_mask_t flush_closed_q;
  epoch_t [NumCtx-1:0] flush_epoch_q;
  ctx_mask_t flush_retire;
  ctx_mask_t unbound_next;

  always_comb begin
    unbound_next = '0;
    for (int unsigned slot = 0; slot < NumWave; slot++) begin
      if (rel_pending_q[slot] && !bound_q[slot]) begin
        unbound_next[ctx_q[slot]] = 1'b1;
      end
    end
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      if (flush_pending_q[ctx] && !flush_bound_q[ctx]) begin
        unbound_next[ctx] = 1'b1;
      end
      flush_retire[ctx] = flush_closed_q[ctx] && retire[ctx] &&
          (retire_epoch[ctx] == flush_epoch_q[ctx]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_pending_q <= '0;
      flush_bound_q <= '0;
      flush_closed_q <= '0;
      range_flush_done_o <= 1'b0;
    end else begin
      range_flush_done_o <= flush_retire != '0;
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        if (range_flush_valid_i && range_flush_ctx_i == ctx_t'(ctx)) begin
          flush_pending_q[ctx] <= 1'b1;
          flush_bound_q[ctx] <= 1'b0;
          flush_closed_q[ctx] <= 1'b0;
        end else begin
          if (flush_pending_q[ctx] && !flush_bound_q[ctx] && marker_placed_i[ctx]) begin
            flush_bound_q[ctx] <= 1'b1;
          end
          if (flush_bound_q[ctx] && !flush_closed_q[ctx] && close[ctx]) begin
            flush_closed_q[ctx] <= 1'b1;
          end
          if (flush_retire[ctx]) begin
            flush_pending_q[ctx] <= 1'b0;
            flush_bound_q[ctx] <= 1'b0;
            flush_closed_q[ctx] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      if (flush_bound_q[ctx] && !flush_closed_q[ctx] && close[ctx]) begin
        flush_epoch_q[ctx] <= open_epoch[ctx];
      end
    end
  end

  // Waiting releases per context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unbound_q <= '0;
    end else begin
      unbound_q <= unbound_next;
    end
  end

  // Completion pick
  wave_vec_t complete;
  wave_vec_t done_candidates;
  // verilator lint_off UNUSEDSIGNAL
  // The index output of the arbiter is used instead.
  wave_vec_t done_grant;
  // verilator lint_on UNUSEDSIGNAL
  wave_t done_grant_idx;
  logic done_grant_valid;
  logic out_valid_q;
  wave_t out_wave_q;
  wave_vec_t out_onehot;

  always_comb begin
    for (int unsigned slot = 0; slot < NumWave; slot++) begin
      complete[slot] = busy_q[slot] && !rel_pending_q[slot] && !acq_pending_q[slot] &&
          (reads_q[slot] == '0) && (atomics_q[slot] == '0);
    end
  end

  assign out_onehot = out_valid_q ? (wave_vec_t'(1) << out_wave_q) : '0;
  assign done_candidates = complete & ~out_onehot;

  tg_rr_arb #(
      .N(NumWave)
  ) u_done_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (done_candidates),
      .take_i     (1'b1),
      .grant_o    (done_grant),
      .grant_idx_o(done_grant_idx),
      .valid_o    (done_grant_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_wave_q  <= '0;
    end else begin
      out_valid_q <= done_grant_valid;
      out_wave_q  <= done_grant_idx;
    end
  end

  assign sync_done_valid_o = out_valid_q;
  always_comb begin
    sync_done_o.op   = op_q[out_wave_q];
    sync_done_o.ctx  = ctx_q[out_wave_q];
    sync_done_o.wave = out_wave_q;
    sync_done_o.tag  = tag_q[out_wave_q];
    sync_done_o.last = last_q[out_wave_q];
    sync_done_o.err  = 1'b0;
  end

  // The invalidation counters wrap, and the dequeue side never passes the
  // enqueue side, so the target is reached once the distance is zero or negative.
  wave_vec_t acquire_reached;
  always_comb begin
    for (int unsigned slot = 0; slot < NumWave; slot++) begin
      inv_count_t distance;
      distance = inv_target_q[slot] - inv_deq_count_i;
      acquire_reached[slot] = (distance == '0) || distance[InvCountW-1];
    end
  end

  // Slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_enable_q <= 1'b0;
      busy_q <= '0;
      rel_pending_q <= '0;
      bound_q <= '0;
      closed_q <= '0;
      acq_pending_q <= '0;
      reads_q <= '0;
      atomics_q <= '0;
    end else begin
      ready_enable_q <= 1'b1;
      for (int unsigned slot = 0; slot < NumWave; slot++) begin
        if (accept && (wave == wave_t'(slot))) begin
          busy_q[slot] <= 1'b1;
          rel_pending_q[slot] <= device_scope && sync_req_i.rel;
          bound_q[slot] <= 1'b0;
          closed_q[slot] <= 1'b0;
          acq_pending_q[slot] <= device_scope && sync_req_i.acq &&
              (inv_deq_count_i != inv_enq_count_i);
          for (int unsigned entry = 0; entry < L1MissEntries; entry++) begin
            reads_q[slot][entry] <= device_scope && sync_req_i.drain_reads &&
                miss_busy_i[entry] && (miss_ctx_i[entry] == sync_req_i.ctx) &&
                !miss_free_i[entry];
          end
          atomics_q[slot] <= (device_scope && sync_req_i.drain_reads) ? atomic_drain : '0;
        end else begin
          if (out_valid_q && (out_wave_q == wave_t'(slot))) begin
            busy_q[slot] <= 1'b0;
          end

          // Release steps
          if (rel_pending_q[slot] && !bound_q[slot] && marker_placed_i[ctx_q[slot]]) begin
            bound_q[slot] <= 1'b1;
          end
          if (bound_q[slot] && !closed_q[slot] && close[ctx_q[slot]]) begin
            closed_q[slot] <= 1'b1;
          end
          if (closed_q[slot] && retire[ctx_q[slot]] &&
              (retire_epoch[ctx_q[slot]] == epoch_q[slot])) begin
            rel_pending_q[slot] <= 1'b0;
            bound_q[slot] <= 1'b0;
            closed_q[slot] <= 1'b0;
          end

          // Read drain and acquire
          reads_q[slot] <= reads_q[slot] & ~miss_free_i;
          atomics_q[slot] <= atomics_q[slot] & ~atomic_done;
          if (acquire_reached[slot]) begin
            acq_pending_q[slot] <= 1'b0;
          end
        end
      end
    end
  end

  // Slot payload
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NumWave; slot++) begin
      if (accept && (wave == wave_t'(slot))) begin
        op_q[slot] <= sync_req_i.op;
        ctx_q[slot] <= sync_req_i.ctx;
        tag_q[slot] <= sync_req_i.tag;
        last_q[slot] <= sync_req_i.last;
        inv_target_q[slot] <= inv_enq_count_i;
        counts_release_q[slot] <= device_scope && sync_req_i.rel && sync_req_i.last;
        system_q[slot] <= sync_req_i.scope == SCOPE_SYSTEM;
      end else if (bound_q[slot] && !closed_q[slot] && close[ctx_q[slot]]) begin
        epoch_q[slot] <= open_epoch[ctx_q[slot]];
      end
    end
  end

  // Release latency
  // A store-release sends two requests; its latency runs from the first
  // release request of the wavefront to the completion of the one marked last.
  // The event goes out with the completion, and the pipeline raises it when
  // the response beat reaches the CU.
  always_comb begin
    rel_evt_o = '0;
    rel_evt_o.valid = out_valid_q && counts_release_q[out_wave_q];
    rel_evt_o.ctx = ctx_q[out_wave_q];
    rel_evt_o.system = system_q[out_wave_q];
    rel_evt_o.latency = now_q - start_q[out_wave_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q  <= '0;
      span_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (out_valid_q && counts_release_q[out_wave_q]) begin
        span_q[out_wave_q] <= 1'b0;
      end
      if (accept && device_scope && sync_req_i.rel && !span_q[wave]) begin
        span_q[wave] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && device_scope && sync_req_i.rel && !span_q[wave]) begin
      start_q[wave] <= now_q;
    end
  end

  // Assertions
  `TG_ASSERT(SyncAlwaysAccepted, sync_req_valid_i && ready_enable_q |-> sync_req_ready_o)
  `TG_ASSERT(SyncDoneOnlyBusy, sync_done_valid_o |-> busy_q[out_wave_q])
  `TG_ASSERT(SyncDoneComplete, sync_done_valid_o |-> complete[out_wave_q])
  `TG_ASSERT(SyncBoundIsRelease, (bound_q & ~rel_pending_q) == '0)
  `TG_ASSERT(SyncClosedIsBound, (closed_q & ~bound_q) == '0)
  `TG_ASSERT(SyncPendingIsBusy, ((rel_pending_q | acq_pending_q) & ~busy_q) == '0)
  `TG_ASSERT_KNOWN(SyncDoneValidKnown, sync_done_valid_o)
  `TG_ASSERT_KNOWN(SyncReadyKnown, sync_req_ready_o)
  `TG_ASSERT(SyncRangeFlushIdle, range_flush_valid_i |-> !flush_pending_q[range_flush_ctx_i])
  `TG_ASSERT(SyncRangeFlushOneDone, $onehot0(flush_retire))
  `TG_ASSERT(SyncNoReadyWhileStarting, !ready_enable_q |-> !sync_req_ready_o)
  `TG_ASSERT(SyncAtomicOneOpen, accept && (sync_req_i.op == OP_ATOMIC || sync_req_i.op == OP_SC)
                                && !sync_req_i.last |-> !atomic_open_q[wave])
  `TG_ASSERT(SyncAtomicWaitOpen, accept |-> (atomic_drain & ~atomic_open_q) == '0)

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx_assert
    `TG_ASSERT(SyncMarkerOnlyRequested,
               marker_placed_i[ctx] |-> release_state_q[ctx] == ReleaseMarker)
    `TG_ASSERT(SyncLinesOnlyWalking, lines_done_i[ctx] |-> release_state_q[ctx] == ReleaseLines)
  end

endmodule
