// Write-combining cache of one L1: 32 lines tagged by line and context.
// A request is matched against the tag flops in the cycle it is accepted, merged
// or read in the next cycle (a store writes the register file with its byte
// mask, a lookup reads it), and answered in the cycle after that. Lines to be
// written through are marked pending and leave one at a time: the line is read
// into a two-line buffer, sent as two WRITE beats and freed after its last beat.
module tg_l1wr
  import tg_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input cu_id_t cu_id_i,

    // Requests from the pipeline
    input  logic    wc_req_valid_i,
    output logic    wc_req_ready_o,
    input  wc_req_t wc_req_i,
    // A store written through at system scope
    input  logic    wc_system_i,
    // The store written through is a release
    input  logic    wc_rel_i,
    output logic    wc_rsp_valid_o,
    output wc_rsp_t wc_rsp_o,

    // A store line request left the coalescer with a line promised to it.
    // Stores that arrive without a promise check for room themselves.
    input  logic      promise_valid_i,
    input  ctx_t      promise_ctx_i,
    // The context waits for a line: write its oldest one through
    input  ctx_mask_t evict_req_i,
    // The context can be promised one more line
    output ctx_mask_t store_room_o,

    // Write-through path
    output ctx_mask_t  wt_busy_o,
    output logic       wt_start_valid_o,
    output line_addr_t wt_start_line_o,
    output ctx_t       wt_start_ctx_o,
    // Output-queue places for both beats of a line, per context
    input  ctx_mask_t  wt_room_i,
    output logic       wt_flit_valid_o,
    input  logic       wt_flit_ready_i,
    output req_flit_t  wt_flit_o,

    // Epoch stamping and counting
    input  epoch_t [NumCtx-1:0] open_epoch_i,
    output logic                wt_count_valid_o,
    output ctx_t                wt_count_ctx_o,
    output epoch_t              wt_count_epoch_o,

    // Release markers
    input  ctx_mask_t marker_req_i,
    output ctx_mask_t marker_placed_o,
    output ctx_mask_t lines_done_o,

    // The context holds a line
    output ctx_mask_t held_o
);
  `include "tg_assert.svh"

  localparam int unsigned GenW = 2;
  localparam int unsigned FifoCountW = $clog2(WtFifoDepth + 1);
  localparam int unsigned BufCountW = 2;

  typedef logic [WcIdxW-1:0] wc_idx_t;
  typedef logic [GenW-1:0] wc_gen_t;
  typedef logic [WcLines-1:0] wc_vec_t;

  typedef struct packed {
    wc_idx_t    idx;
    ctx_t       ctx;
    line_addr_t line;
    epoch_t     epoch;
    logic       rel;
    logic       system;
  } wt_meta_t;

  typedef struct packed {
    wt_meta_t   meta;
    line_mask_t mask;
    line_data_t data;
  } wt_line_t;

  function automatic line_data_t bit_mask(line_mask_t byte_mask);
    line_data_t result;
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      result[8*byte_index+:8] = {8{byte_mask[byte_index]}};
    end
    return result;
  endfunction

  function automatic wc_idx_t encode(wc_vec_t onehot);
    wc_idx_t result;
    result = '0;
    for (int unsigned entry = 0; entry < WcLines; entry++) begin
      if (onehot[entry]) begin
        result = result | wc_idx_t'(entry);
      end
    end
    return result;
  endfunction

  // Entry state
  wc_vec_t valid_q;
  wc_vec_t pending_q;
  wc_vec_t flushed_q;
  wc_vec_t issued_q;
  wc_vec_t rel_q;
  wc_vec_t system_q;
  ctx_t [WcLines-1:0] ctx_q;
  line_addr_t [WcLines-1:0] line_q;
  wc_gen_t [WcLines-1:0] gen_q;
  line_mask_t [WcLines-1:0] mask_q;
  wc_vec_t open_entries;
  wc_vec_t live_entries;

  assign open_entries = valid_q & ~issued_q;
  assign live_entries = valid_q & ~issued_q & ~pending_q;

  // Occupancy
  logic ready_enable_q;

  // Pipeline registers
  logic s1_valid_q;
  wc_req_t s1_req_q;
  logic s1_system_q;
  logic s1_rel_q;
  wc_vec_t s1_match_q;
  logic s1_same_prev_q;
  wc_vec_t prev_alloc_q;
  logic s2_valid_q;
  logic s2_hit_q;
  line_mask_t s2_mask_q;

  // Write-through issue
  logic pick_valid_q;
  wc_idx_t pick_idx_q;
  ctx_t pick_ctx_q;
  logic reserve_q;
  logic inflight_valid_q;
  wt_meta_t inflight_meta_q;
  logic beat_q;

  // Register file
  logic ram_re;
  wc_idx_t ram_raddr;
  line_data_t ram_rdata;

  // Tracking FIFO interface
  logic [NumCtx-1:0][FifoCountW-1:0] fifo_count;
  logic walk_pend_valid;
  wc_idx_t walk_pend_idx;
  logic walk_pend_rel;
  ctx_mask_t evict;

  // Stage 0: accept and compare
  logic accept;
  wc_vec_t match_d;
  logic same_prev_d;

  always_comb begin
    for (int unsigned entry = 0; entry < WcLines; entry++) begin
      match_d[entry] = (line_q[entry] == wc_req_i.line) && (ctx_q[entry] == wc_req_i.ctx);
    end
  end

  assign same_prev_d = s1_valid_q && (s1_req_q.ctx == wc_req_i.ctx) &&
      (s1_req_q.line == wc_req_i.line);

  // Room per context
  logic s1_store;
  ctx_mask_t inflight_ctx;
  ctx_mask_t room;
  logic req_room;

  assign store_room_o = ready_enable_q ? room : '0;

  always_comb begin
    inflight_ctx = '0;
    for (int unsigned entry = 0; entry < WcLines; entry++) begin
      if (pending_q[entry] || issued_q[entry]) begin
        inflight_ctx[ctx_q[entry]] = 1'b1;
      end
    end
  end

  assign wc_req_ready_o = ready_enable_q && !reserve_q && ((wc_req_i.op != WC_STORE) || req_room);
  assign accept = wc_req_valid_i && wc_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_enable_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      ready_enable_q <= 1'b1;
      s1_valid_q <= accept;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_req_q <= wc_req_i;
      s1_system_q <= wc_system_i;
      s1_rel_q <= wc_rel_i;
      s1_match_q <= match_d;
      s1_same_prev_q <= same_prev_d;
    end
  end

  // Stage 1: resolve, merge and read
  // The compare ran on last cycle's tags, so the entry the previous request
  // allocated is patched in here and stale matches on it are dropped.
  wc_vec_t hit_vec;
  logic hit;
  wc_idx_t hit_idx;
  wc_idx_t free_idx;
  wc_vec_t free_onehot;
  wc_vec_t target_onehot;
  logic free_any;
  logic s1_lookup;
  logic s1_flush;
  logic s1_alloc;
  logic s1_pend;
  wc_idx_t target_idx;

  // A line that an atomic or a partly covered load miss asked to write through
  // is hidden from later lookups at once, not only once it is read out. The
  // atomic will change it at the slice, and the miss reads it back from there,
  // so a later load reads the line behind them.
  assign hit_vec = s1_valid_q ?
      ((s1_match_q & ~prev_alloc_q) | (s1_same_prev_q ? prev_alloc_q : '0)) & open_entries &
      ~(s1_lookup ? flushed_q : '0) : '0;
  assign hit = |hit_vec;
  assign hit_idx = encode(hit_vec);

  assign free_any = !(&valid_q);
  assign free_onehot = ~valid_q & (valid_q + 1'b1);
  assign free_idx = encode(free_onehot);

  assign s1_lookup = s1_valid_q && (s1_req_q.op == WC_LOOKUP);
  assign s1_store = s1_valid_q && (s1_req_q.op == WC_STORE);
  assign s1_flush = s1_valid_q && (s1_req_q.op == WC_WRITE_THROUGH);
  assign s1_alloc = s1_store && !hit;
  assign s1_pend = (s1_store && s1_req_q.through) || (s1_flush && hit);
  assign target_idx = hit ? hit_idx : free_idx;
  assign target_onehot = hit ? hit_vec : free_onehot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_alloc_q <= '0;
    end else begin
      prev_alloc_q <= s1_alloc ? free_onehot : '0;
    end
  end

  line_mask_t hit_mask;
  always_comb begin
    hit_mask = '0;
    for (int unsigned entry = 0; entry < WcLines; entry++) begin
      hit_mask = hit_mask | (hit_vec[entry] ? mask_q[entry] : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_hit_q  <= hit;
      s2_mask_q <= s1_lookup ? hit_mask : '0;
    end
  end

  // Stage 2: answer
  assign wc_rsp_valid_o = s2_valid_q;
  assign wc_rsp_o.hit   = s2_hit_q;
  assign wc_rsp_o.mask  = s2_mask_q;
  assign wc_rsp_o.data  = ram_rdata & bit_mask(s2_mask_q);

  // Write-through pick
  // The rotating pick keeps every pending line moving; one line is picked
  // ahead and waits in pick_idx_q for the read port. Only lines whose context
  // has output places are picked, and a pick whose context lost them is
  // dropped, so a context stalled at the crossbar holds back only its own lines.
  wc_vec_t pick_onehot;
  wc_vec_t pick_candidates;
  wc_vec_t line_has_room;
  logic pick_room;
  // verilator lint_off UNUSEDSIGNAL
  // The index output of the arbiter is used instead.
  wc_vec_t pick_grant;
  // verilator lint_on UNUSEDSIGNAL
  wc_idx_t pick_grant_idx;
  logic pick_grant_valid;
  logic pick_load;
  logic issue;
  logic credit_ok;
  logic [BufCountW-1:0] buf_count;
  logic issue_blocked;

  assign pick_onehot = pick_valid_q ? (wc_vec_t'(1) << pick_idx_q) : '0;
  always_comb begin
    for (int unsigned entry = 0; entry < WcLines; entry++) begin
      line_has_room[entry] = wt_room_i[ctx_q[entry]];
    end
  end

  // The picked line's context is kept beside its index, so the room check
  // of the issue does not wait for the entry mux
  assign pick_room = wt_room_i[pick_ctx_q];
  assign pick_candidates = pending_q & ~pick_onehot & line_has_room;
  assign pick_load = !pick_valid_q || issue || !pick_room;

  tg_rr_arb #(
      .N(WcLines)
  ) u_pick_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (pick_candidates),
      .take_i     (pick_load),
      .grant_o    (pick_grant),
      .grant_idx_o(pick_grant_idx),
      .valid_o    (pick_grant_valid)
  );

  // Read port and write hazard
  // A lookup in stage 1 owns the read port. A store in stage 1 that may merge
  // into the picked line holds the read back one cycle, because the register
  // file returns old data on a same-cycle read and write.
  assign credit_ok = (int'(buf_count) + int'(inflight_valid_q)) < 2;
  assign issue_blocked = s1_lookup || (s1_store && s1_match_q[pick_idx_q]);
  assign issue = pick_valid_q && pick_room && credit_ok && !issue_blocked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_idx_q <= '0;
      pick_ctx_q <= '0;
      reserve_q <= 1'b0;
      inflight_valid_q <= 1'b0;
    end else begin
      if (pick_load) begin
        pick_valid_q <= pick_grant_valid;
        pick_idx_q   <= pick_grant_idx;
        pick_ctx_q   <= ctx_q[pick_grant_idx];
      end
      // Starved write-through gets the next port slot
      reserve_q <= pick_valid_q && pick_room && credit_ok && issue_blocked && !reserve_q;
      inflight_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      inflight_meta_q.idx <= pick_idx_q;
      inflight_meta_q.ctx <= pick_ctx_q;
      inflight_meta_q.line <= line_q[pick_idx_q];
      inflight_meta_q.epoch <= open_epoch_i[pick_ctx_q];
      inflight_meta_q.rel <= rel_q[pick_idx_q];
      inflight_meta_q.system <= system_q[pick_idx_q];
    end
  end

  assign wt_start_valid_o = issue;
  assign wt_start_line_o = line_q[pick_idx_q];
  assign wt_start_ctx_o = pick_ctx_q;
  assign wt_count_valid_o = issue;
  assign wt_count_ctx_o = pick_ctx_q;
  assign wt_count_epoch_o = open_epoch_i[pick_ctx_q];

  // Register file
  assign ram_re = issue || (s1_lookup && hit);
  assign ram_raddr = issue ? pick_idx_q : hit_idx;

  tg_ram_1r1w #(
      .Depth(WcLines),
      .Width(LineBits)
  ) u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata),
      .we_i   (s1_store),
      .waddr_i(target_idx),
      .wdata_i(s1_req_q.data),
      .wmask_i(bit_mask(s1_req_q.mask))
  );

  // Line buffer
  wt_line_t buf_in;
  wt_line_t buf_out;
  logic buf_valid;
  logic buf_in_ready;
  logic flit_fire;
  logic last_fire;
  logic [1:0] buf_count_full;

  assign buf_in.meta = inflight_meta_q;
  assign buf_in.mask = mask_q[inflight_meta_q.idx];
  assign buf_in.data = ram_rdata;
  assign flit_fire   = wt_flit_valid_o && wt_flit_ready_i;
  assign last_fire   = flit_fire && beat_q;

  tg_fifo #(
      .Depth(2),
      .T    (wt_line_t)
  ) u_line_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (inflight_valid_q),
      .in_ready_o (buf_in_ready),
      .in_data_i  (buf_in),
      .out_valid_o(buf_valid),
      .out_ready_i(last_fire),
      .out_data_o (buf_out),
      .count_o    (buf_count_full)
  );

  assign buf_count = buf_count_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= 1'b0;
    end else if (flit_fire) begin
      beat_q <= !beat_q;
    end
  end

  // Outgoing WRITE beats
  always_comb begin
    wt_flit_o = '0;
    wt_flit_o.hdr.kind = REQ_WRITE;
    wt_flit_o.hdr.src = cu_id_i;
    wt_flit_o.hdr.ctx = buf_out.meta.ctx;
    wt_flit_o.hdr.line = buf_out.meta.line;
    wt_flit_o.hdr.scope = buf_out.meta.system ? SCOPE_SYSTEM : SCOPE_DEVICE;
    wt_flit_o.hdr.rel = buf_out.meta.rel;
    wt_flit_o.hdr.epoch = buf_out.meta.epoch;
    wt_flit_o.hdr.id = l1_id_t'(buf_out.meta.idx);
    wt_flit_o.hdr.op = OP_STORE;
    wt_flit_o.hdr.beat = ReqBeatW'(beat_q);
    wt_flit_o.hdr.last = beat_q;
    wt_flit_o.mask = buf_out.mask[BeatBytes*beat_q+:BeatBytes];
    wt_flit_o.data = buf_out.data[BeatBits*beat_q+:BeatBits];
  end

  assign wt_flit_valid_o = buf_valid;

  // Entry updates
  logic free_valid;
  wc_idx_t free_entry;

  assign free_valid = last_fire;
  assign free_entry = buf_out.meta.idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      pending_q <= '0;
      flushed_q <= '0;
      issued_q <= '0;
      rel_q <= '0;
      system_q <= '0;
      gen_q <= '0;
      ctx_q <= '0;
      line_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < WcLines; entry++) begin
        if (s1_alloc && free_onehot[entry]) begin
          valid_q[entry] <= 1'b1;
          ctx_q[entry]   <= s1_req_q.ctx;
          line_q[entry]  <= s1_req_q.line;
          gen_q[entry]   <= gen_q[entry] + 1'b1;
        end
        // A line already pending stays so; its read may be leaving right now
        if (issue && (pick_idx_q == wc_idx_t'(entry))) begin
          pending_q[entry] <= 1'b0;
        end else if ((s1_pend && target_onehot[entry]) ||
                     (walk_pend_valid && (walk_pend_idx == wc_idx_t'(entry)))) begin
          pending_q[entry] <= 1'b1;
        end
        if (issue && (pick_idx_q == wc_idx_t'(entry))) begin
          flushed_q[entry] <= 1'b0;
        end else if (s1_flush && s1_req_q.mask != '0 && hit_vec[entry]) begin
          flushed_q[entry] <= 1'b1;
        end
        if ((s1_store && s1_req_q.through && s1_rel_q && target_onehot[entry]) ||
            (walk_pend_valid && walk_pend_rel && (walk_pend_idx == wc_idx_t'(entry)))) begin
          rel_q[entry] <= 1'b1;
        end else if (free_valid && (free_entry == wc_idx_t'(entry))) begin
          rel_q[entry] <= 1'b0;
        end
        if (s1_store && s1_req_q.through && s1_system_q && target_onehot[entry]) begin
          system_q[entry] <= 1'b1;
        end else if (free_valid && (free_entry == wc_idx_t'(entry))) begin
          system_q[entry] <= 1'b0;
        end
        if (issue && (pick_idx_q == wc_idx_t'(entry))) begin
          issued_q[entry] <= 1'b1;
        end else if (free_valid && (free_entry == wc_idx_t'(entry))) begin
          issued_q[entry] <= 1'b0;
          valid_q[entry]  <= 1'b0;
        end
      end
    end
  end

  // Byte masks are qualified by valid_q
  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < WcLines; entry++) begin
      if (s1_store && target_onehot[entry]) begin
        mask_q[entry] <= (s1_alloc ? '0 : mask_q[entry]) | s1_req_q.mask;
      end
    end
  end

  tg_l1wr_room u_room (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (wc_req_valid_i),
      .req_store_i    (wc_req_i.op == WC_STORE),
      .req_ctx_i      (wc_req_i.ctx),
      .accept_i       (accept),
      .promise_valid_i(promise_valid_i),
      .promise_ctx_i  (promise_ctx_i),
      .s1_store_i     (s1_store),
      .s1_ctx_i       (s1_req_q.ctx),
      .alloc_i        (s1_alloc),
      .free_i         (free_valid),
      .free_ctx_i     (buf_out.meta.ctx),
      .fifo_count_i   (fifo_count),
      .inflight_i     (inflight_ctx),
      .evict_req_i    (evict_req_i),
      .room_o         (room),
      .req_room_o     (req_room),
      .evict_o        (evict),
      .held_o         (held_o)
  );

  // Busy write-through per context
  always_comb begin
    wt_busy_o = inflight_ctx;
    if (s1_valid_q && (s1_flush || (s1_store && s1_req_q.through))) begin
      wt_busy_o[s1_req_q.ctx] = 1'b1;
    end
  end

  // Tracking FIFO
  tg_l1wr_track #(
      .GenW(GenW)
  ) u_track (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_valid_i   (s1_alloc && !s1_req_q.through),
      .push_ctx_i     (s1_req_q.ctx),
      .push_idx_i     (free_idx),
      .push_gen_i     (gen_q[free_idx] + 1'b1),
      .count_o        (fifo_count),
      .live_i         (live_entries),
      .pending_i      (pending_q),
      .entry_ctx_i    (ctx_q),
      .entry_gen_i    (gen_q),
      .evict_i        (evict),
      .pend_valid_o   (walk_pend_valid),
      .pend_idx_o     (walk_pend_idx),
      .pend_rel_o     (walk_pend_rel),
      .marker_req_i   (marker_req_i),
      .marker_placed_o(marker_placed_o),
      .lines_done_o   (lines_done_o)
  );

  // Assertions
  `TG_ASSERT_ONEHOT0(WcHitOneHot, hit_vec)
  `TG_ASSERT(WcAllocHasFreeLine, s1_alloc |-> free_any)
  `TG_ASSERT(WcRspTwoCyclesLater, accept |-> ##2 wc_rsp_valid_o)
  `TG_ASSERT(WcRspOnlyAfterAccept, wc_rsp_valid_o |-> $past(accept, 2))
  `TG_ASSERT(WcNoReadyWhileStarting, !ready_enable_q |-> !wc_req_ready_o)
  `TG_ASSERT(WcPickCtx, pick_valid_q |-> pick_ctx_q == ctx_q[pick_idx_q])
  `TG_ASSERT(WcIssueOnlyPending, issue |-> pending_q[pick_idx_q] && valid_q[pick_idx_q])
  `TG_ASSERT(WcPendOnlyOpen, walk_pend_valid |-> live_entries[walk_pend_idx])
  `TG_ASSERT(WcFreeOnlyIssued, free_valid |-> issued_q[free_entry] && valid_q[free_entry])
  `TG_ASSERT(WcBufferNeverOverflows, inflight_valid_q |-> buf_in_ready)
  `TG_ASSERT(WcPendingIsOpen, (pending_q & ~open_entries) == '0)
  `TG_ASSERT(WcFlushedIsPending, (flushed_q & ~pending_q) == '0)
  `TG_ASSERT(WcIssuedIsValid, (issued_q & ~valid_q) == '0)
  `TG_ASSERT(WcReserveEmptiesStage1, reserve_q |-> !accept)
  `TG_ASSERT_STABLE(WtFlitStable, wt_flit_valid_o, wt_flit_ready_i, wt_flit_o)
  `TG_ASSERT_STABLE(WcReqStable, wc_req_valid_i, wc_req_ready_o, wc_req_i)
  `TG_ASSERT_KNOWN(WcReadyKnown, wc_req_ready_o)
  `TG_ASSERT_KNOWN(WtFlitValidKnown, wt_flit_valid_o)
  `TG_ASSERT(WcPromiseHasRoom, promise_valid_i |-> store_room_o[promise_ctx_i])

endmodule
