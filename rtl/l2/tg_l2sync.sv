// Acknowledgment gating and dirty-set tracking of an L2 slice
//
// Every write, atomic and probe-class job that the pipeline merges comes here
// before it is acknowledged. We park it in a place of the pending table, send
// one probe for it (probe id = place), and hand it back once its own probe and
// every probe that was outstanding on its line when it arrived have been
// accepted. The same-line check is a CAM compare in a stage of its own, and the
// wait list of each place is a row of a dependency matrix whose column clears
// when that place's probe is done. A job with no probe and nothing to wait for
// skips the table.
module tg_l2sync
  import tg_pkg::*;
#(
    parameter int unsigned NumCu = 16
) (
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The slice number only names the instance, the table is the same in every slice
    input slice_id_t slice_id_i,
    // verilator lint_on UNUSEDSIGNAL

    // every write and atomic after its merge, every back-invalidation and host-invalidation probe
    input  logic     ack_req_valid_i,
    output logic     ack_req_ready_o,
    input  ack_req_t ack_req_i,
    output logic     ack_done_valid_o,
    input  logic     ack_done_ready_i,
    output ack_req_t ack_done_o,

    // probe channel to the crossbar
    output logic       probe_valid_o,
    output probe_req_t probe_o,
    input  logic       probe_ready_i,
    input  logic       probe_done_i,
    input  probe_id_t  probe_done_id_i,

    // per-context per-set dirty bits
    input  logic                          dirty_set_valid_i,
    input  ctx_t                          dirty_set_ctx_i,
    input  logic [L2SetW-1:0]             dirty_set_set_i,
    input  logic                          dirty_clear_valid_i,
    input  ctx_t                          dirty_clear_ctx_i,
    input  logic [L2SetW-1:0]             dirty_clear_set_i,
    output logic [NumCtx-1:0][L2Sets-1:0] dirty_sets_o
);
  `include "tg_assert.svh"

  localparam int unsigned NumPlace = L2TxnGeneral + L2TxnReserved;
  localparam int unsigned ClassReserved = L2TxnReserved / 2;
  localparam int unsigned PlaceW = $clog2(NumPlace);
  localparam int unsigned GeneralCountW = $clog2(L2TxnGeneral + 1);
  localparam int unsigned ReservedCountW = $clog2(ClassReserved + 1);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned ProbeCountW = $clog2(NumPlace + 1);
  localparam int unsigned AckW = $bits(ack_req_t);

  // Which count a job is charged to
  typedef enum logic [1:0] {
    POOL_GENERAL = 2'd0,
    POOL_RELEASE = 2'd1,
    POOL_PROBE   = 2'd2
  } pool_e;

  typedef logic [NumPlace-1:0] place_mask_t;

  function automatic place_mask_t place_onehot(logic [PlaceW-1:0] place);
    return place_mask_t'(1) << place;
  endfunction

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Admission
  // A release- or probe-class job takes its reserved count first and falls
  // back on the general count, so the reserved places are only ever extra.
  logic [GeneralCountW-1:0] general_count_q;
  logic [ReservedCountW-1:0] release_count_q, probe_count_q;
  logic room_general, room_release, room_probe, room;
  pool_e in_pool;
  logic  in_fire;

  assign room_general = general_count_q < GeneralCountW'(L2TxnGeneral);
  assign room_release = release_count_q < ReservedCountW'(ClassReserved);
  assign room_probe   = probe_count_q < ReservedCountW'(ClassReserved);

  always_comb begin
    in_pool = POOL_GENERAL;
    room = room_general;
    if (ack_req_i.ack_class == ACK_CLASS_RELEASE && room_release) begin
      in_pool = POOL_RELEASE;
      room = 1'b1;
    end
    if (ack_req_i.ack_class == ACK_CLASS_PROBE && room_probe) begin
      in_pool = POOL_PROBE;
      room = 1'b1;
    end
  end

  assign ack_req_ready_o = active_q && room;
  assign in_fire = ack_req_valid_i && ack_req_ready_o;

  // Pending table
  place_mask_t valid_q, pending_q, sent_q;
  line_addr_t [NumPlace-1:0] line_q;
  pool_e [NumPlace-1:0] pool_q;
  // depend_q[p][q]: place p waits for the probe of place q
  place_mask_t [NumPlace-1:0] depend_q;

  place_mask_t done_clear;
  assign done_clear = probe_done_i ? place_onehot(PlaceW'(probe_done_id_i)) : '0;

  // Stage 1, same-line CAM
  logic s1_valid_q;
  ack_req_t s1_req_q;
  pool_e s1_pool_q;

  logic s2_valid_q;
  ack_req_t s2_req_q;
  pool_e s2_pool_q;
  place_mask_t s2_match_q;
  logic [PlaceW-1:0] s2_place;

  place_mask_t cam_match, s1_match, s1_waits;
  logic s1_after_s2, s1_fast, s1_to_table;

  always_comb begin
    for (int unsigned place = 0; place < NumPlace; place++) begin
      cam_match[place] = valid_q[place] && (line_q[place] == s1_req_q.line);
    end
  end

  // The job in stage 2 is written into the table this cycle, so its line is
  // compared here separately.
  assign s1_after_s2 = s2_valid_q && (s2_req_q.line == s1_req_q.line);
  assign s1_match = cam_match | (s1_after_s2 ? place_onehot(s2_place) : '0);
  assign s1_waits = (cam_match & pending_q & ~done_clear)
      | ((s1_after_s2 && s2_req_q.groups != '0) ? place_onehot(
      s2_place
  ) : '0);

  // Output queue and read-out of finished places
  logic d_valid_q;
  logic [OutCountW-1:0] out_count;
  logic out_push, out_ready;
  ack_req_t out_data;
  logic [AckW-1:0] ram_rdata;

  assign s1_fast = s1_valid_q && (s1_req_q.groups == '0) && (s1_waits == '0) && !d_valid_q
      && (out_count < OutCountW'(OutDepth));
  assign s1_to_table = s1_valid_q && !s1_fast;

  place_mask_t finished;
  place_mask_t finish_grant;
  logic [PlaceW-1:0] finish_place;
  logic finish_any, finish_take;

  always_comb begin
    for (int unsigned place = 0; place < NumPlace; place++) begin
      finished[place] = valid_q[place] && !pending_q[place] && (depend_q[place] == '0);
    end
  end

  // A read-out must find room in the output queue when its data arrives.
  assign finish_take = finish_any
      && ((int'(out_count) + int'(d_valid_q) + int'(s1_fast)) < OutDepth);

  tg_rr_arb #(
      .N(NumPlace)
  ) u_finish_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (finished),
      .take_i     (finish_take),
      .grant_o    (finish_grant),
      .grant_idx_o(finish_place),
      .valid_o    (finish_any)
  );

  assign out_push = d_valid_q || s1_fast;
  assign out_data = d_valid_q ? ack_req_t'(ram_rdata) : s1_req_q;

  tg_fifo #(
      .Depth(OutDepth),
      .T    (ack_req_t)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_data),
      .out_valid_o(ack_done_valid_o),
      .out_ready_i(ack_done_ready_i),
      .out_data_o (ack_done_o),
      .count_o    (out_count)
  );

  // Stage 2, place allocation
  place_mask_t free_first;
  logic s2_probe;

  assign free_first = ~valid_q & ~(~valid_q - 1'b1);
  assign s2_probe   = s2_valid_q && (s2_req_q.groups != '0);

  always_comb begin
    s2_place = '0;
    for (int unsigned place = 0; place < NumPlace; place++) begin
      if (free_first[place]) begin
        s2_place = PlaceW'(place);
      end
    end
  end

  tg_ram_1r1w #(
      .Depth(NumPlace),
      .Width(AckW)
  ) u_payload (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (finish_take),
      .raddr_i(finish_place),
      .rdata_o(ram_rdata),
      .we_i   (s2_valid_q),
      .waddr_i(s2_place),
      .wdata_i(s2_req_q),
      .wmask_i('1)
  );

  // Probes, in the order their jobs arrived
  probe_req_t probe_in;
  logic probe_in_ready;
  logic [ProbeCountW-1:0] probe_count;

  assign probe_in.line = s2_req_q.line;
  assign probe_in.groups = s2_req_q.groups;
  assign probe_in.skip_valid = s2_req_q.skip_valid;
  assign probe_in.skip_cu = s2_req_q.skip_cu;
  assign probe_in.id = probe_id_t'(s2_place);

  tg_fifo #(
      .Depth(NumPlace),
      .T    (probe_req_t)
  ) u_probe_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (s2_probe),
      .in_ready_o (probe_in_ready),
      .in_data_i  (probe_in),
      .out_valid_o(probe_valid_o),
      .out_ready_i(probe_ready_i),
      .out_data_o (probe_o),
      .count_o    (probe_count)
  );

  // Pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      d_valid_q  <= 1'b0;
    end else begin
      s1_valid_q <= in_fire;
      s2_valid_q <= s1_to_table;
      d_valid_q  <= finish_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      s1_req_q  <= ack_req_i;
      s1_pool_q <= in_pool;
    end
    if (s1_to_table) begin
      s2_req_q   <= s1_req_q;
      s2_pool_q  <= s1_pool_q;
      s2_match_q <= s1_match;
    end
  end

  // Table state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      pending_q <= '0;
      sent_q <= '0;
      depend_q <= '0;
    end else begin
      for (int unsigned place = 0; place < NumPlace; place++) begin
        depend_q[place] <= depend_q[place] & ~done_clear;
      end
      pending_q <= pending_q & ~done_clear;
      if (probe_valid_o && probe_ready_i) begin
        sent_q[probe_o.id] <= 1'b1;
      end
      valid_q <= valid_q & ~(finish_take ? finish_grant : '0);
      if (s2_valid_q) begin
        valid_q[s2_place] <= 1'b1;
        pending_q[s2_place] <= s2_probe;
        sent_q[s2_place] <= 1'b0;
        depend_q[s2_place] <= s2_match_q & pending_q & ~done_clear;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      line_q[s2_place] <= s2_req_q.line;
      pool_q[s2_place] <= s2_pool_q;
    end
  end

  // Counts
  function automatic int unsigned pool_hits(logic valid, pool_e pool, pool_e which);
    return (valid && pool == which) ? 1 : 0;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      general_count_q <= '0;
      release_count_q <= '0;
      probe_count_q   <= '0;
    end else begin
      general_count_q <= GeneralCountW'(int'(general_count_q) + pool_hits(
          in_fire, in_pool, POOL_GENERAL
      ) - pool_hits(
          s1_fast, s1_pool_q, POOL_GENERAL
      ) - pool_hits(
          finish_take, pool_q[finish_place], POOL_GENERAL
      ));
      release_count_q <= ReservedCountW'(int'(release_count_q) + pool_hits(
          in_fire, in_pool, POOL_RELEASE
      ) - pool_hits(
          s1_fast, s1_pool_q, POOL_RELEASE
      ) - pool_hits(
          finish_take, pool_q[finish_place], POOL_RELEASE
      ));
      probe_count_q <= ReservedCountW'(int'(probe_count_q) + pool_hits(
          in_fire, in_pool, POOL_PROBE
      ) - pool_hits(
          s1_fast, s1_pool_q, POOL_PROBE
      ) - pool_hits(
          finish_take, pool_q[finish_place], POOL_PROBE
      ));
    end
  end

  // Dirty sets
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_sets_o <= '0;
    end else begin
      // A walk clears a set once it has no line dirty for the context left
      if (dirty_clear_valid_i) begin
        dirty_sets_o[dirty_clear_ctx_i][dirty_clear_set_i] <= 1'b0;
      end
      if (dirty_set_valid_i) begin
        dirty_sets_o[dirty_set_ctx_i][dirty_set_set_i] <= 1'b1;
      end
    end
  end

  // Checks
  function automatic place_mask_t self_waits(place_mask_t [NumPlace-1:0] depend);
    place_mask_t diagonal;
    for (int unsigned place = 0; place < NumPlace; place++) begin
      diagonal[place] = depend[place][place];
    end
    return diagonal;
  endfunction

  `TG_ASSERT_KNOWN(SyncAckValidKnown, ack_req_valid_i)
  `TG_ASSERT_KNOWN(SyncDoneReadyKnown, ack_done_ready_i)
  `TG_ASSERT_KNOWN(SyncProbeReadyKnown, probe_ready_i)
  `TG_ASSERT_KNOWN(SyncProbeDoneKnown, probe_done_i)
  `TG_ASSERT_KNOWN(SyncDirtyValidKnown, dirty_set_valid_i)
  `TG_ASSERT_KNOWN(SyncDirtyClearKnown, dirty_clear_valid_i)
  `TG_ASSERT_STABLE(SyncAckReqStable, ack_req_valid_i, ack_req_ready_o, ack_req_i)
  `TG_ASSERT_STABLE(SyncAckDoneStable, ack_done_valid_o, ack_done_ready_i, ack_done_o)
  `TG_ASSERT_STABLE(SyncProbeStable, probe_valid_o, probe_ready_i, probe_o)
  `TG_ASSERT(SyncNoReadyInReset, !active_q |-> !ack_req_ready_o)
  `TG_ASSERT(SyncDoneIdInRange, probe_done_i |-> int'(probe_done_id_i) < NumPlace)
  `TG_ASSERT(
      SyncDoneForSentProbe,
      probe_done_i |-> pending_q[probe_done_id_i] && sent_q[probe_done_id_i] && valid_q[probe_done_id_i])
  `TG_ASSERT(SyncPlaceFree, s2_valid_q |-> valid_q != '1)
  `TG_ASSERT(SyncProbeQueueRoom, s2_probe |-> probe_in_ready)
  `TG_ASSERT(SyncOutQueueRoom, out_push |-> out_ready)
  `TG_ASSERT(SyncOneOutPush, !(d_valid_q && s1_fast))
  `TG_ASSERT(SyncProbesOnlyForPending,
             probe_valid_o |-> pending_q[probe_o.id] && !sent_q[probe_o.id])
  `TG_ASSERT(SyncProbeGroupsNonZero, probe_valid_o |-> probe_o.groups != '0)
  `TG_ASSERT(SyncNoSelfWait, self_waits(depend_q) == '0)
  `TG_ASSERT(
      SyncCountsInRange,
      general_count_q <= GeneralCountW'(L2TxnGeneral) && release_count_q <= ReservedCountW'(ClassReserved) && probe_count_q <= ReservedCountW'(ClassReserved))
  `TG_ASSERT(
      SyncPlacesCounted, $countones(valid_q)
      + int'(s1_valid_q) + int'(s2_valid_q) <= int'(general_count_q) + int'(release_count_q) + int'(probe_count_q))
  `TG_ASSERT(SyncProbeCount, int'(probe_count) == $countones(pending_q & ~sent_q))
  `TG_ASSERT(SyncSkipCuInRange,
             ack_req_valid_i && ack_req_i.skip_valid |-> int'(ack_req_i.skip_cu) < NumCu)
  `TG_ASSERT(SyncKnownClass, ack_req_valid_i |-> ack_req_i.ack_class != 2'd3)
  `TG_ASSERT_INIT(SyncPlacesFitProbeId, NumPlace <= (1 << ProbeIdW))

endmodule
