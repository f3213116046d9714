// Synchronization requests of one L1. The coalescer's acquires, releases and
// fences share the synchronization engine with the last step of a release
// store from P4, and a coalescer request is held while older accesses of its
// context are still on the way. Completions are queued, take their system
// step in tg_l1_sysrel and then form a beat: a fence's, a reissue beat for a
// release store or atomic, or the last beat of a released store. The lines of
// a released store at system scope also wait in a table for their own write
// acknowledgments, which carry the AXI write error to the lines' lanes.
module tg_l1_syncreq
  import tg_pkg::*;
  import tg_l1_pkg::*;
#(
    parameter int unsigned NumSlice = 8
) (
    input logic   clk_i,
    input logic   rst_ni,
    input cu_id_t cu_id_i,

    // Coalescer
    input  logic                     coal_sync_valid_i,
    output logic                     coal_sync_ready_o,
    input  sync_req_t                coal_sync_i,
    input  ctx_mask_t                coal_busy_i,
    output logic                     sync_clear_valid_o,
    output wave_t                    sync_clear_wave_o,
    input  sys_place_t [NumWave-1:0] wave_place_i,

    // Pipeline
    input  ctx_mask_t reads_busy_i,
    input  ctx_mask_t writes_busy_i,
    // Line requests waiting in the coalescer's output register, entering the
    // pipeline, and leaving P1 and P4 (fill installs not counted)
    input  logic      lreq_valid_i,
    input  logic      lreq_take_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the instruction fields and lane masks of a system-scope line are kept.
    input  lreq_t     lreq_i,
    // verilator lint_on UNUSEDSIGNAL
    // Room for the coalescer's store group, checked and unchecked
    input  ctx_t       store_ctx_i,
    output logic       store_wait_o,
    output ctx_mask_t  store_ok_o,
    // A system-scope store enters the write cache
    input  logic       sys_store_valid_i,
    input  ctx_t       sys_store_ctx_i,
    input  wave_t      sys_store_wave_i,
    input  line_addr_t sys_store_line_i,
    input  logic      p1_leave_i,
    input  logic      p4_leave_i,
    input  logic      sync_want_i,
    // verilator lint_off UNUSEDSIGNAL
    // A release store's last step takes only its instruction fields.
    input  lreq_t     p4_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic      sync_take_o,
    // P4 holds a line whose beat waits here for its write acknowledgment
    output logic      p4_held_o,

    // Synchronization engine
    output logic       sync_req_valid_o,
    input  logic       sync_req_ready_i,
    output sync_req_t  sync_req_o,
    input  logic       sync_done_valid_i,
    input  sync_done_t sync_done_i,
    // verilator lint_off UNUSEDSIGNAL
    // The engine's latency is dropped, because the beat takes the time of the
    // CU transfer instead.
    input  rel_evt_t   sync_rel_evt_i,
    // verilator lint_on UNUSEDSIGNAL

    // Write-throughs starting and leaving, and the id each one carries
    input  logic       wt_start_valid_i,
    input  ctx_t       wt_start_ctx_i,
    input  line_addr_t wt_start_line_i,
    input  logic       wt_valid_i,
    input  logic       wt_ready_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the scope and the last-beat flag are read.
    input  req_hdr_t   wt_hdr_i,
    // verilator lint_on UNUSEDSIGNAL
    output l1_id_t     wt_id_o,

    // SYS_RELEASE messages and their acknowledgments
    output logic      send_valid_o,
    output ctx_t      send_ctx_o,
    output req_flit_t send_flit_o,
    input  logic      send_ready_i,
    input  logic      rsp_valid_i,
    input  rsp_hdr_t  rsp_hdr_i,

    // Completion beats for the response former
    output logic       done_beat_o,
    output beat_info_t done_info_o,
    output logic       done_empty_o,
    input  logic       done_taken_i,

    // Start time of each wavefront's release
    input logic [NumWave-1:0][$bits(done_info_o.rel_evt.latency)-1:0] release_start_i
);
  `include "tg_assert.svh"

  // Synchronization requests: the coalescer's, and a release store's last step
  logic sync_coal_wait_q, coal_owns_sync;
  logic sync_req_ready, coal_sync_ready;
  // Lanes of a released store's last line, kept per wavefront until its
  // last step completes, and a flag that marks that completion
  lane_mask_t [NumWave-1:0] store_lanes_q, store_err_q;
  logic [NumWave-1:0] store_tail_q;

  assign sync_req_ready = sync_req_ready_i;
  assign coal_sync_ready_o = coal_sync_ready;

  // A read drain waits until the context's older loads and atomics have left
  // the coalescer and the pipeline, so the miss-entry snapshot sees them all.
  // Requests without lanes count too, so their beats are not overtaken.
  // A device or system release also waits until the context's older stores
  // and atomics have left P1. One still waiting there for the write cache
  // would otherwise reach it after the release marker and be left out of
  // the epoch the release drains.
  //
  // The request waits here and not at the head of the coalescer's input
  // queue, so the context's younger instructions go on meanwhile. The
  // pipeline keeps its order, so we count line requests: the older ones are
  // those that entered the pipeline or the output register before the first
  // cycle of the wait, and they have all left P4 (or P1) once as many
  // requests have left as had entered by then. Younger ones that join the
  // miss-entry snapshot or the release only make the wait longer.
  localparam int unsigned PipeCountW = 4;
  typedef logic [PipeCountW-1:0] pipe_count_t;

  ctx_mask_t reads_in_flight, writes_in_flight;
  logic wait_valid_q, wait_first_q, reads_seen_q, writes_seen_q;
  sync_req_t wait_q;
  pipe_count_t entered_q, left_p1_q, left_p4_q, target_q, target;
  pipe_count_t reads_ahead, writes_ahead;
  logic reads_clear, writes_clear, wait_release, coal_sync_hold, wait_take;

  assign reads_in_flight = coal_busy_i | reads_busy_i;
  assign writes_in_flight = coal_busy_i | writes_busy_i;

  assign target = wait_first_q ? entered_q + pipe_count_t'(lreq_valid_i) : target_q;
  assign reads_ahead = target - left_p4_q;
  assign writes_ahead = target - left_p1_q;
  assign reads_clear = reads_seen_q || !reads_in_flight[wait_q.ctx] ||
      (!wait_first_q && (reads_ahead == '0 || reads_ahead[PipeCountW-1]));
  assign writes_clear = writes_seen_q || !writes_in_flight[wait_q.ctx] ||
      (!wait_first_q && (writes_ahead == '0 || writes_ahead[PipeCountW-1]));

  assign wait_release = wait_q.rel && (wait_q.scope == SCOPE_DEVICE || wait_q.scope == SCOPE_SYSTEM);
  assign coal_sync_hold = (wait_q.drain_reads && !reads_clear) || (wait_release && !writes_clear);
  assign coal_owns_sync = sync_coal_wait_q || !sync_want_i;
  assign sync_req_valid_o = coal_owns_sync ? wait_valid_q && !coal_sync_hold : sync_want_i;
  assign wait_take = coal_owns_sync && wait_valid_q && !coal_sync_hold && sync_req_ready;
  assign coal_sync_ready = !wait_valid_q;
  assign sync_take_o = !coal_owns_sync && sync_req_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= 1'b0;
      wait_first_q <= 1'b0;
      reads_seen_q <= 1'b0;
      writes_seen_q <= 1'b0;
      entered_q <= '0;
      left_p1_q <= '0;
      left_p4_q <= '0;
      target_q <= '0;
    end else begin
      entered_q <= entered_q + pipe_count_t'(lreq_take_i);
      left_p1_q <= left_p1_q + pipe_count_t'(p1_leave_i);
      left_p4_q <= left_p4_q + pipe_count_t'(p4_leave_i);
      wait_first_q <= 1'b0;
      if (wait_valid_q) begin
        target_q <= target;
        reads_seen_q <= reads_clear;
        writes_seen_q <= writes_clear;
      end
      if (wait_take) wait_valid_q <= 1'b0;
      if (coal_sync_valid_i && coal_sync_ready) begin
        wait_valid_q  <= 1'b1;
        wait_first_q  <= 1'b1;
        reads_seen_q  <= 1'b0;
        writes_seen_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (coal_sync_valid_i && coal_sync_ready) wait_q <= coal_sync_i;
  end

  always_comb begin
    if (coal_owns_sync) begin
      sync_req_o = wait_q;
    end else begin
      sync_req_o = '0;
      sync_req_o.op = p4_req_i.op;
      sync_req_o.ctx = p4_req_i.ctx;
      sync_req_o.wave = p4_req_i.wave;
      sync_req_o.tag = p4_req_i.tag;
      sync_req_o.scope = p4_req_i.scope;
      sync_req_o.rel = 1'b1;
      sync_req_o.last = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_coal_wait_q <= 1'b0;
    end else begin
      sync_coal_wait_q <= coal_owns_sync && wait_valid_q && !coal_sync_hold && !sync_req_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sync_take_o) begin
      store_lanes_q[p4_req_i.wave] <= p4_req_i.lanes;
      store_err_q[p4_req_i.wave]   <= p4_req_i.lane_err;
    end
  end

  // Completed synchronizations, each a response beat
  logic done_valid, done_pop, done_fifo_ready;
  // verilator lint_off UNUSEDSIGNAL
  // Occupancy is bounded by one synchronization per wavefront.
  logic [$clog2(SyncDoneDepth+1)-1:0] done_count;
  // verilator lint_on UNUSEDSIGNAL
  typedef struct packed {
    sync_done_t done;
    logic       release_valid;
    logic       release_system;
  } done_entry_t;
  done_entry_t fifo_entry;
  sync_done_t  done_head;
  rel_evt_t done_rel_evt, fifo_rel_evt;
  logic fifo_valid, fifo_pop;

  tg_fifo #(
      .Depth(SyncDoneDepth),
      .T    (done_entry_t)
  ) u_done_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(sync_done_valid_i),
      .in_ready_o(done_fifo_ready),
      .in_data_i(done_entry_t
'{done: sync_done_i, release_valid: sync_rel_evt_i.valid, release_system: sync_rel_evt_i.system}
      ),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o(fifo_entry),
      .count_o(done_count)
  );

  always_comb begin
    fifo_rel_evt = '0;
    fifo_rel_evt.valid = fifo_entry.release_valid;
    fifo_rel_evt.ctx = fifo_entry.done.ctx;
    fifo_rel_evt.system = fifo_entry.release_system;
  end

  // System-scope releases: one flag per wavefront, set when the coalescer's
  // release step is accepted and cleared when its completion is parked
  logic [NumWave-1:0] system_wave_q;
  logic coal_sync_take;
  logic [NumWave-1:0] sys_err_q;

  assign coal_sync_take = coal_sync_valid_i && coal_sync_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      system_wave_q <= '0;
    end else begin
      if (fifo_pop) system_wave_q[fifo_entry.done.wave] <= 1'b0;
      if (coal_sync_take && coal_sync_i.rel && coal_sync_i.scope == SCOPE_SYSTEM) begin
        system_wave_q[coal_sync_i.wave] <= 1'b1;
      end
    end
  end

  tg_l1_sysrel #(
      .NumSlice(NumSlice)
  ) u_sysrel (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cu_id_i       (cu_id_i),
      .head_valid_i  (fifo_valid),
      .head_system_i (system_wave_q[fifo_entry.done.wave]),
      .head_place_i  (wave_place_i[fifo_entry.done.wave]),
      .head_i        (fifo_entry.done),
      .head_rel_evt_i(fifo_rel_evt),
      .head_pop_o    (fifo_pop),
      .out_valid_o   (done_valid),
      .out_o         (done_head),
      .out_rel_evt_o (done_rel_evt),
      .out_pop_i     (done_pop),
      .send_valid_o  (send_valid_o),
      .send_ctx_o    (send_ctx_o),
      .send_flit_o   (send_flit_o),
      .send_ready_i  (send_ready_i),
      .rsp_valid_i   (rsp_valid_i),
      .rsp_hdr_i     (rsp_hdr_i)
  );

  // A release step with lanes ends in a reissue beat, and a failed walk of a
  // store-release shows in the last beat of the store's issue after it
  logic done_reissue, done_tail;

  assign done_reissue = done_head.op != OP_FENCE && !done_head.last;
  assign done_tail = store_tail_q[done_head.wave];
  assign sync_clear_valid_o = done_pop;
  assign sync_clear_wave_o = done_head.wave;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_tail_q <= '0;
    end else begin
      if (done_pop && done_tail) store_tail_q[done_head.wave] <= 1'b0;
      if (sync_take_o) store_tail_q[p4_req_i.wave] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_pop && done_reissue) sys_err_q[done_head.wave] <= done_head.err;
  end

  // System-scope store lines. A place is taken as the line request enters
  // the pipeline, because the line's write can be acknowledged before the
  // request reaches P4. Place c is kept for context c and the others are
  // shared. The write of a place carries the lowest place it answers as its
  // id, and every other write carries DeviceWriteId, which no place uses.
  localparam int unsigned SharedLines = 15;
  localparam int unsigned SysLines = NumCtx + SharedLines;
  localparam int unsigned SysLineW = $bits(l1_id_t);
  localparam l1_id_t DeviceWriteId = l1_id_t'(SysLines);
  typedef logic [SysLines-1:0] sys_line_vec_t;
  typedef logic [SysLineW-1:0] sys_line_idx_t;
  localparam sys_line_vec_t SharedPlaces = ~sys_line_vec_t'(ctx_mask_t'('1));

  // verilator lint_off UNUSEDSIGNAL
  // A line request is classified by its kind and flags alone.
  function automatic logic system_line(lreq_t req);
    return req.kind == LREQ_STORE && req.through && !req.retry && req.scope == SCOPE_SYSTEM;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic sys_line_idx_t lowest_line(sys_line_vec_t vec);
    sys_line_idx_t idx;
    idx = '0;
    for (int entry = SysLines - 1; entry >= 0; entry--) begin
      if (vec[entry]) idx = sys_line_idx_t'(entry);
    end
    return idx;
  endfunction

  function automatic logic two_set(sys_line_vec_t vec);
    return (vec & (vec - 1'b1)) != '0;
  endfunction

  sys_line_vec_t line_valid_q, line_stored_q, line_bound_q, line_answered_q, line_err_q;
  sys_line_vec_t line_last_q, line_ready;
  ctx_t [SysLines-1:0] line_ctx_q;
  wave_t [SysLines-1:0] line_wave_q;
  instr_tag_t [SysLines-1:0] line_tag_q;
  line_addr_t [SysLines-1:0] line_addr_q;
  lane_mask_t [SysLines-1:0] line_lanes_q, line_lane_err_q;
  sys_line_idx_t [SysLines-1:0] line_write_q;
  sys_line_idx_t [NumWave-1:0] tail_line_q;
  logic [NumWave-1:0] tail_line_valid_q;
  sys_line_idx_t line_free_idx, line_out_idx, tail_idx;
  logic line_take, line_out_valid, line_pop, tail_free, tail_err;

  // Free places
  ctx_mask_t own_free;
  sys_line_vec_t shared_free;
  logic pend_line, pend_shared;

  assign own_free = ~line_valid_q[NumCtx-1:0];
  assign shared_free = ~line_valid_q & SharedPlaces;
  assign line_free_idx = own_free[lreq_i.ctx] ? sys_line_idx_t'(lreq_i.ctx) : lowest_line(shared_free);

  assign line_ready = line_valid_q & line_answered_q & ~line_last_q;
  assign line_out_idx = lowest_line(line_ready);
  assign line_out_valid = line_ready != '0;
  assign line_take = lreq_take_i && system_line(lreq_i);
  assign p4_held_o = system_line(p4_req_i) && !p4_req_i.last;

  // Room for the coalescer's store group. The pipeline registers the answer
  // and the coalescer uses it a cycle later, so the line in the output
  // register may take a place first. A context whose store group goes
  // without that check may have two lines ahead of it, so it needs its own
  // place with none of its lines in the coalescer, or three shared ones.
  assign pend_line = lreq_valid_i && system_line(lreq_i);
  assign pend_shared = pend_line && !own_free[lreq_i.ctx];
  assign store_wait_o = !((own_free[store_ctx_i] && !(pend_line && lreq_i.ctx == store_ctx_i)) ||
                          (pend_shared ? two_set(shared_free) : shared_free != '0));

  always_comb begin
    logic shared_three;
    shared_three = two_set(shared_free & (shared_free - 1'b1));
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      store_ok_o[ctx] = (own_free[ctx] && !coal_busy_i[ctx]) || shared_three;
    end
  end

  // Writes of the places. A line's store marks its place once the write
  // cache has it. A write-through that starts later carries every marked
  // place of its context and line, because the write cache merges a store
  // into that line until the cycle before it starts.
  sys_line_vec_t store_match, bind_match;
  logic bind_any, bind_pop, bind_ready;
  sys_line_idx_t bind_idx;
  // verilator lint_off UNUSEDSIGNAL
  // At most three writes are between their start and their last beat.
  logic [$clog2(4+1)-1:0] bind_count;
  // verilator lint_on UNUSEDSIGNAL
  typedef struct packed {
    logic   system;
    l1_id_t id;
  } bind_t;
  bind_t bind_head;
  logic bind_valid;

  always_comb begin
    for (int unsigned entry = 0; entry < SysLines; entry++) begin
      store_match[entry] = line_valid_q[entry] && !line_stored_q[entry] &&
          line_ctx_q[entry] == sys_store_ctx_i && line_wave_q[entry] == sys_store_wave_i &&
          line_addr_q[entry] == sys_store_line_i;
      bind_match[entry] = line_valid_q[entry] && line_stored_q[entry] && !line_bound_q[entry] &&
          line_ctx_q[entry] == wt_start_ctx_i && line_addr_q[entry] == wt_start_line_i;
    end
  end

  assign bind_any = bind_match != '0;
  assign bind_idx = lowest_line(bind_match);
  assign bind_pop = wt_valid_i && wt_ready_i && wt_hdr_i.last;
  assign wt_id_o = bind_head.system ? bind_head.id : DeviceWriteId;

  tg_fifo #(
      .Depth(4),
      .T    (bind_t)
  ) u_bind_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wt_start_valid_i),
      .in_ready_o (bind_ready),
      .in_data_i  (bind_t'{system: bind_any, id: l1_id_t'(bind_idx)}),
      .out_valid_o(bind_valid),
      .out_ready_i(bind_pop),
      .out_data_o (bind_head),
      .count_o    (bind_count)
  );

  // Write acknowledgments are registered before the compare
  logic ack_q, ack_err_q;
  ctx_t ack_ctx_q;
  line_addr_t ack_line_q;
  l1_id_t ack_id_q;
  sys_line_vec_t ack_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= 1'b0;
    end else begin
      ack_q <= rsp_valid_i && rsp_hdr_i.kind == RSP_WRITE_ACK;
    end
  end

  always_ff @(posedge clk_i) begin
    ack_err_q  <= rsp_hdr_i.err;
    ack_ctx_q  <= rsp_hdr_i.ctx;
    ack_line_q <= rsp_hdr_i.line;
    ack_id_q   <= rsp_hdr_i.id;
  end

  always_comb begin
    for (int unsigned entry = 0; entry < SysLines; entry++) begin
      ack_match[entry] = ack_q && line_valid_q[entry] && line_bound_q[entry] &&
          !line_answered_q[entry] && line_write_q[entry] == sys_line_idx_t'(ack_id_q) &&
          line_ctx_q[entry] == ack_ctx_q && line_addr_q[entry] == ack_line_q;
    end
  end

  // Beats: completions first, then answered lines
  assign done_beat_o = done_valid || line_out_valid;
  assign done_pop = done_valid && done_taken_i;
  assign line_pop = !done_valid && line_out_valid && done_taken_i;
  assign done_empty_o = done_valid && !done_reissue && !done_tail;

  assign tail_idx = tail_line_q[done_head.wave];
  assign tail_free = done_pop && done_tail && tail_line_valid_q[done_head.wave];
  assign tail_err = tail_line_valid_q[done_head.wave] && line_err_q[tail_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= '0;
      line_stored_q <= '0;
      line_bound_q <= '0;
      line_answered_q <= '0;
      line_err_q <= '0;
      line_last_q <= '0;
      tail_line_valid_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < SysLines; entry++) begin
        if (ack_match[entry]) begin
          line_answered_q[entry] <= 1'b1;
          line_err_q[entry] <= ack_err_q;
        end
        if (sys_store_valid_i && store_match[entry]) line_stored_q[entry] <= 1'b1;
        if (wt_start_valid_i && bind_match[entry]) line_bound_q[entry] <= 1'b1;
      end
      if (line_pop) line_valid_q[line_out_idx] <= 1'b0;
      if (tail_free) begin
        line_valid_q[tail_idx] <= 1'b0;
        tail_line_valid_q[done_head.wave] <= 1'b0;
      end
      if (line_take) begin
        line_valid_q[line_free_idx] <= 1'b1;
        line_stored_q[line_free_idx] <= 1'b0;
        line_bound_q[line_free_idx] <= 1'b0;
        line_answered_q[line_free_idx] <= 1'b0;
        line_err_q[line_free_idx] <= 1'b0;
        line_last_q[line_free_idx] <= lreq_i.last;
        if (lreq_i.last) tail_line_valid_q[lreq_i.wave] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < SysLines; entry++) begin
      if (wt_start_valid_i && bind_match[entry]) line_write_q[entry] <= bind_idx;
    end
    if (line_take) begin
      line_ctx_q[line_free_idx] <= lreq_i.ctx;
      line_wave_q[line_free_idx] <= lreq_i.wave;
      line_tag_q[line_free_idx] <= lreq_i.tag;
      line_addr_q[line_free_idx] <= lreq_i.line;
      line_lanes_q[line_free_idx] <= lreq_i.lanes;
      line_lane_err_q[line_free_idx] <= lreq_i.lane_err;
      if (lreq_i.last) tail_line_q[lreq_i.wave] <= line_free_idx;
    end
  end

  // Release event of a released store. It goes on the instruction's last
  // beat, which is a line's beat when lines of the wavefront are still in the
  // table as the last step completes.
  logic [NumWave-1:0] event_owed_q, event_system_q;
  logic head_lines_left, out_lines_left, out_event;
  wave_t out_wave;

  assign out_wave = line_wave_q[line_out_idx];

  always_comb begin
    head_lines_left = 1'b0;
    out_lines_left = 1'b0;
    for (int unsigned entry = 0; entry < SysLines; entry++) begin
      if (line_valid_q[entry] && !line_last_q[entry] && line_wave_q[entry] == done_head.wave)
        head_lines_left = 1'b1;
      if (line_valid_q[entry] && !line_last_q[entry] && line_wave_q[entry] == out_wave &&
          sys_line_idx_t'(entry) != line_out_idx)
        out_lines_left = 1'b1;
    end
  end

  assign out_event = event_owed_q[out_wave] && !out_lines_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_owed_q <= '0;
    end else begin
      if (line_pop && out_event) event_owed_q[out_wave] <= 1'b0;
      if (done_pop && done_tail && head_lines_left) begin
        event_owed_q[done_head.wave] <= done_rel_evt.valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_pop && done_tail && head_lines_left) begin
      event_system_q[done_head.wave] <= done_rel_evt.system;
    end
  end

  always_comb begin
    done_info_o = '0;
    if (done_valid) begin
      done_info_o.op = done_head.op;
      done_info_o.ctx = done_head.ctx;
      done_info_o.wave = done_head.wave;
      done_info_o.tag = done_head.tag;
      done_info_o.reissue = done_reissue;
      done_info_o.err = !done_reissue &&
          (done_head.err || (done_tail && (sys_err_q[done_head.wave] || tail_err)));
      // The beat carries the release's start time, and the latency is taken
      // when the CU accepts it
      done_info_o.rel_evt = done_rel_evt;
      done_info_o.rel_evt.latency = release_start_i[done_head.wave];
      if (done_tail) begin
        done_info_o.lanes = store_lanes_q[done_head.wave];
        done_info_o.lane_err = store_err_q[done_head.wave];
        if (head_lines_left) done_info_o.rel_evt.valid = 1'b0;
      end
    end else begin
      done_info_o.op = OP_STORE;
      done_info_o.ctx = line_ctx_q[line_out_idx];
      done_info_o.wave = out_wave;
      done_info_o.tag = line_tag_q[line_out_idx];
      done_info_o.lanes = line_lanes_q[line_out_idx];
      done_info_o.lane_err = line_lane_err_q[line_out_idx];
      done_info_o.err = line_err_q[line_out_idx];
      done_info_o.rel_evt.valid = out_event;
      done_info_o.rel_evt.ctx = line_ctx_q[line_out_idx];
      done_info_o.rel_evt.system = event_system_q[out_wave];
      done_info_o.rel_evt.latency = release_start_i[out_wave];
    end
  end

  `TG_ASSERT_STABLE(L1SyncReqStable, sync_req_valid_o, sync_req_ready, sync_req_o)
  // The skid and P1 to P4 hold at most five line requests, the skid and P1 two
  `TG_ASSERT(
      L1SyncPipeCount,
      pipe_count_t'(entered_q - left_p4_q) <= pipe_count_t'(5) && pipe_count_t'(entered_q - left_p1_q) <= pipe_count_t'(2))
  `TG_ASSERT(L1DoneFifoNoOverflow, sync_done_valid_i |-> done_fifo_ready)
  `TG_ASSERT(L1SyncReqAccepted, sync_req_valid_o |-> sync_req_ready || $past(sync_req_valid_o))
  // A released store has one last step at a time, and a reissue beat is
  // never that step's completion and carries no release event
  `TG_ASSERT(L1SyncTailOnce, sync_take_o |-> !store_tail_q[p4_req_i.wave])
  `TG_ASSERT(L1SyncTailLast, done_valid && done_tail |-> done_head.last && !done_reissue)
  `TG_ASSERT(L1SyncReissueNoEvent, done_valid && done_reissue |-> !done_rel_evt.valid)
  // A context takes its own place first, and the room check left a place
  `TG_ASSERT(L1SysLineTakeFree, line_take |-> !line_valid_q[line_free_idx])
  `TG_ASSERT(L1SysLineOwnFirst,
             line_take && own_free[lreq_i.ctx] |-> line_free_idx == sys_line_idx_t'(lreq_i.ctx))
  // Every system-scope store reaches the write cache from its own place, and
  // every system-scope write carries a place that is answered by its id alone
  `TG_ASSERT(L1SysLineStoreOnce, sys_store_valid_i |-> $onehot(store_match))
  `TG_ASSERT(L1SysWriteBindRoom, wt_start_valid_i |-> bind_ready)
  `TG_ASSERT(L1SysWriteBound,
             wt_valid_i |-> bind_valid && bind_head.system == (wt_hdr_i.scope == SCOPE_SYSTEM))
  `TG_ASSERT(L1SysLineAckFound, ack_q && ack_id_q != DeviceWriteId |-> ack_match != '0)
  `TG_ASSERT(L1SysLineAnsweredBound, (line_answered_q & line_valid_q & ~line_bound_q) == '0)
  // A release event is owed only to a wavefront with lines left in the table
  `TG_ASSERT(L1SysEventOwedLines,
             done_pop && done_tail |-> !event_owed_q[done_head.wave])
  `TG_ASSERT(L1SysLineTailOnce, line_take && lreq_i.last |-> !tail_line_valid_q[lreq_i.wave])
  // The last step drains every older write of the context, its line's included
  `TG_ASSERT(L1SysLineTailAnswered,
             done_valid && done_tail && tail_line_valid_q[done_head.wave] |-> line_answered_q[tail_idx])

endmodule
