// L2 slice S2 decision
//
// Every operation is decided here from the registered compare results of S1:
// it answers, merges, takes or updates a transaction entry, is parked, or is
// replayed. The same cycle updates the tag state and reads the data array,
// and hands the write-back, acknowledgment and atomic bookkeeping to their
// units.
module tg_l2_decide
  import tg_pkg::*;
  import tg_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Operation in S2
    input logic     s2_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The message index and the walk's tag and owner are read elsewhere
    input pipe_op_t s2_op_i,
    // verilator lint_on UNUSEDSIGNAL

    // Tag compare and victim
    input logic                    hit_i,
    input logic       [L2WayW-1:0] hit_way_i,
    input way_state_t              hit_state_i,
    input logic                    hit_locked_i,
    input logic                    victim_found_i,
    input logic       [L2WayW-1:0] victim_way_i,
    input logic                    victim_valid_i,
    input way_state_t              victim_state_i,
    input logic       [L2WayW-1:0] walk_way_i,
    // verilator lint_off UNUSEDSIGNAL
    input way_state_t              walk_state_i,
    // verilator lint_on UNUSEDSIGNAL

    // Same-line checks from S1
    input logic s2_wb_hit_i,
    input logic s2_wb_full_i,
    input logic s2_hinv_hit_i,
    input logic excl_hit_i,
    input logic write_held_i,
    input logic order_hit_i,

    // Atomic buffers
    input logic                          atom_free_i,
    input logic                          atom_stale_i,
    input op_e          [NumAtomBuf-1:0] atom_op_i,
    input logic                          result_sc_fail_i,
    input sector_mask_t                  merge_written_i,

    // Write data of the message
    input line_mask_t msg_mask_i,

    // Transaction table, write-back buffer and credits
    input logic               gen_avail_i,
    input logic [ NumCtx-1:0] ctx_room_i,
    input logic               park_contended_i,
    input logic [TxnIdxW-1:0] alloc_idx_i,
    input logic               event_recent_i,
    input logic               wb_gen_avail_i,
    input logic               wb_any_avail_i,
    input logic [ NumCtx-1:0] wb_store_ok_i,
    input logic [ NumCtx-1:0] wb_rel_ok_i,
    input logic [ NumCtx-1:0] wb_read_kept_i,
    input logic [ NumCtx-1:0] wb_read_ok_i,
    input logic               general_credit_i,
    input logic               release_credit_i,
    input logic               probe_credit_i,
    input logic               sysw_room_i,
    input logic [ NumCtx-1:0] walk_busy_i,

    // Walk and range step
    input logic       step_take_i,
    input way_state_t step_state_i,
    input line_addr_t step_line_i,
    input logic       step_wb_i,
    input ctx_t       step_wb_owner_i,
    input logic       step_invalidate_i,
    input logic       step_probe_i,
    input logic       step_more_i,
    input logic       step_clear_i,
    input logic       step_reg_ask_i,

    // Regulator
    output logic                  reg_req_valid_o,
    output reg_req_t              reg_req_o,
    input  logic                  reg_grant_i,
    input  logic     [NumCtx-1:0] reg_open_i,
    output logic     [NumCtx-1:0] reg_hold_o,

    // Sources
    output logic park_put_o,
    output logic park_retry_o,
    output logic park_done_o,
    output logic input_rewind_o,
    output logic msg_commit_o,
    output logic input_wait_o,
    output logic way_wait_o,
    output logic set_wait_o,
    output logic wb_park_o,
    output logic respond_o,

    // Transaction entry
    output logic       alloc_valid_o,
    output txn_state_e alloc_state_o,
    output logic       upd_valid_o,
    output txn_state_e upd_state_o,
    output logic       upd_hinv_wb_o,
    output logic       unlock_event_o,

    // Tag update
    output logic                    upd_tag_valid_o,
    output logic       [L2WayW-1:0] upd_way_o,
    output logic                    upd_write_state_o,
    output way_state_t              upd_tag_state_o,
    output logic                    upd_write_valid_o,
    output logic                    upd_line_valid_o,
    output logic                    upd_lock_set_o,
    output logic                    upd_lock_clear_o,
    output logic                    upd_touch_o,

    // Data read and merge
    output logic       data_read_o,
    output logic       data_write_o,
    output logic       run_atom_o,
    output line_mask_t merge_mask_o,
    output logic       merge_from_fill_o,
    output logic       merge_from_atom_o,
    output logic       merge_from_wb_o,
    output logic       rsp_err_o,
    output logic       rsp_sc_fail_o,

    // Write-back allocation
    output logic         wb_alloc_o,
    output logic         wb_alloc_reserved_o,
    output logic         wb_rel_store_o,
    output logic         wb_charged_o,
    output logic         wb_counted_o,
    output logic         wb_wait_o,
    output line_addr_t   wb_line_o,
    output ctx_t         wb_owner_o,
    output sector_mask_t wb_dirty_o,
    output sector_mask_t wb_valid_o,
    output logic         wb_multi_o,
    output logic         wb_read_o,

    // Acknowledgments and probes
    output logic     ack_now_o,
    output ack_req_t ack_now_req_o,
    output logic     ack_later_o,
    output ack_req_t ack_later_req_o,
    output logic     sysw_reserve_o,
    output logic     dirty_set_valid_o,
    output logic     snoop_valid_o,

    // Atomic bookkeeping
    output logic atom_clear_o,
    output logic atom_mark_o,
    output logic atom_rerun_o,
    output logic atom_merged_o,
    output logic excl_arm_o,
    output logic excl_release_o,

    // Walks
    output logic walk_start_o,
    output logic walk_step_clear_o,
    output logic range_step_more_o,
    output logic range_probe_o
);
  `include "tg_assert.svh"

txn_req_t req;
  ctx_t ctx;
  sector_mask_t written;
  logic has_entry;
  logic may_alloc;
  logic blocked;
  logic complete;
  logic reinstall;
  logic reg_ask;
  logic reg_refused;
  logic fetch_stuck;
  logic store_evicts_own;
  logic [NumCtx-1:0] reg_open_q;
  logic [NumCtx-1:0] reg_hold_q;
  logic evict;
  logic evict_dirty;
  logic evict_sharers;
  logic evict_ok;
  logic wb_ok;
  logic store_victim;
  logic store_reserved;
  ack_class_e resp_class;
  logic resp_credit;
  logic probe_credit;
  logic use_victim;
  logic use_walk;
  logic take_entry;
  txn_state_e entry_state;
  way_state_t new_state;
  logic upd_tag_valid;
  logic upd_write_state;
  logic upd_write_valid;
  logic upd_line_valid;
  logic upd_lock_set;
  logic upd_lock_clear;
  logic upd_touch;
  logic result_op_snooped;
  logic sys_atom;
  logic sysw_go;
  logic sysw_overwrites_other;
  logic s2_fail;
  logic s2_park;
  logic read_victim;
  logic read_wb_wait;

  assign req = s2_op_i.req;
  assign ctx = req.ctx;
  assign written = sectors_of(msg_mask_i);
  assign has_entry = s2_op_i.has_txn;
  assign complete = hit_i && hit_state_i.sector_valid == '1;
  assign sys_atom = s2_op_i.kind == OPK_ATOMIC && req.sys;

  // A read or atomic must not pass an earlier read or atomic of its L1 and
  // context on the line, which may be waiting in an entry for the line to
  // unlock, so it waits in an entry of its own. One that could neither fetch
  // nor reinstall through the regulator now is replayed instead.
  logic order_hit, order_wait, order_replay;
  assign order_hit = (s2_op_i.kind == OPK_READ || s2_op_i.kind == OPK_ATOMIC) && !has_entry
      && order_hit_i;
  assign order_replay = order_hit && (fetch_stuck || reinstall);
  assign order_wait = order_hit && !order_replay;

  // An atomic takes its staging buffer with its entry. One that would wait
  // behind an earlier access of its line, or finds no buffer free, stays in
  // its context's places and holds neither.
  logic atom_wait;
  assign atom_wait = s2_op_i.kind == OPK_ATOMIC && !has_entry && (order_hit_i || !atom_free_i);

  // A miss that finds every way of its way mask locked takes no entry, so
  // the entries stay with misses that can fetch. It waits in its context's
  // places, or in its park place, for a line of its set to unlock, also when
  // it would otherwise wait behind an earlier access of its line.
  logic way_wait;
  assign way_wait = (s2_op_i.kind == OPK_READ || s2_op_i.kind == OPK_ATOMIC) && !has_entry
      && !sys_atom && !hit_i && !victim_found_i && !s2_wb_hit_i && !s2_hinv_hit_i && !excl_hit_i;

  assign reinstall = s2_op_i.kind == OPK_READ && !hit_i && s2_wb_hit_i && s2_wb_full_i
      && !s2_hinv_hit_i && !excl_hit_i && evict_ok;
  assign may_alloc = gen_avail_i && ctx_room_i[ctx] && (s2_op_i.src == SRC_PARK || !park_contended_i);
  // A release takes a reserved place only when no general one is free, and
  // the release credit is already refused to a context that holds one
  assign resp_class = (req.rel && !general_credit_i) ? ACK_CLASS_RELEASE : ACK_CLASS_GENERAL;
  assign resp_credit = general_credit_i || (req.rel && release_credit_i);
  assign probe_credit = probe_credit_i;

  // Eviction of the victim way. A store's dirty victim takes its entry
  // through the write scheduler, and the store waits in its context's places
  // when none is free to it. A release-flagged store may instead take one
  // reserved entry per context, which is charged without asking.
  assign store_victim = s2_op_i.kind == OPK_WRITE && !req.sys;
  assign store_reserved = store_victim && req.rel && !wb_store_ok_i[ctx];
  assign evict_dirty = victim_valid_i && victim_state_i.sector_dirty != '0;
  assign evict_sharers = victim_valid_i && victim_state_i.sharers != '0;
  // A read's dirty victim takes a general entry at once only while nobody
  // waits for one. Otherwise the read waits in its park place until the
  // write scheduler keeps an entry for it.
  assign read_victim = s2_op_i.kind == OPK_READ && !has_entry && !req.rel;
  always_comb begin
    if (store_victim) begin
      wb_ok = wb_store_ok_i[ctx] || (req.rel && wb_rel_ok_i[ctx]);
    end else if (read_victim) begin
      wb_ok = wb_read_ok_i[ctx];
    end else if (req.rel || s2_op_i.kind == OPK_HINV) begin
      wb_ok = wb_any_avail_i;
    end else begin
      wb_ok = wb_gen_avail_i;
    end
  end
  assign evict_ok = victim_found_i && (!evict_dirty || wb_ok) && (!evict_sharers || probe_credit);

  // Wait for a line event, unless one may have passed since S1
  function automatic txn_state_e wait_state(logic recent);
    return recent ? TXN_READY : TXN_WAIT;
  endfunction

  // A host invalidation and a system-scope atomic both remove a hit_i line:
  // write it back when dirty, invalidate it and probe its sharers. The
  // write-back counts only the dirty words as valid, because the clean ones
  // may be older than memory and must not be installed again from there.
  task automatic remove_line(input logic reserved, input txn_id_t txn);
    ack_now_o = 1'b1;
    ack_now_req_o.line = req.line;
    ack_now_req_o.groups = hit_i ? hit_state_i.sharers : '0;
    ack_now_req_o.txn = txn;
    if (hit_i) begin
      data_read_o = 1'b1;
      upd_tag_valid = 1'b1;
      upd_write_valid = 1'b1;
      upd_line_valid = 1'b0;
      if (hit_state_i.sector_dirty != '0) begin
        wb_alloc_o = 1'b1;
        wb_alloc_reserved_o = reserved && !wb_gen_avail_i;
        upd_hinv_wb_o = 1'b1;
        wb_line_o = req.line;
        wb_owner_o = hit_state_i.owner;
        wb_multi_o = hit_state_i.multi;
        wb_dirty_o = hit_state_i.sector_dirty;
        wb_valid_o = hit_state_i.sector_dirty;
      end
    end
  endtask

  always_comb begin
    s2_fail = 1'b0;
    s2_park = 1'b0;
    take_entry = 1'b0;
    entry_state = TXN_FREE;
    blocked = 1'b0;
    evict = 1'b0;
    use_victim = 1'b0;
    use_walk = 1'b0;
    walk_start_o = 1'b0;
    walk_step_clear_o = 1'b0;
    sysw_reserve_o = 1'b0;
    data_read_o = 1'b0;
    data_write_o = 1'b0;
    respond_o = 1'b0;
    run_atom_o = 1'b0;
    excl_arm_o = 1'b0;
    excl_release_o = 1'b0;
    ack_now_o = 1'b0;
    ack_now_req_o = '0;
    ack_later_o = 1'b0;
    ack_later_req_o = '0;
    unlock_event_o = 1'b0;
    atom_clear_o = 1'b0;
    atom_mark_o = 1'b0;
    atom_rerun_o = 1'b0;
    atom_merged_o = 1'b0;
    upd_tag_valid = 1'b0;
    upd_write_state = 1'b0;
    upd_write_valid = 1'b0;
    upd_line_valid = 1'b1;
    upd_lock_set = 1'b0;
    upd_lock_clear = 1'b0;
    upd_touch = 1'b0;
    new_state = hit_state_i;
    upd_hinv_wb_o = 1'b0;
    wb_alloc_o = 1'b0;
    wb_alloc_reserved_o = 1'b0;
    wb_charged_o = 1'b0;
    wb_line_o = l2_line_of(victim_state_i.tag, l2_set_of(req.line));
    wb_owner_o = victim_state_i.owner;
    wb_dirty_o = victim_state_i.sector_dirty;
    wb_valid_o = victim_state_i.sector_valid;
    wb_multi_o = victim_state_i.multi;
    wb_read_o = 1'b0;
    merge_from_wb_o = 1'b0;
    merge_mask_o = '0;
    merge_from_fill_o = 1'b0;
    merge_from_atom_o = 1'b0;
    rsp_err_o = 1'b0;
    rsp_sc_fail_o = 1'b0;
    dirty_set_valid_o = 1'b0;
    snoop_valid_o = 1'b0;
    range_step_more_o = 1'b0;
    range_probe_o = 1'b0;

    // Back-invalidation of an evicted line with sharers
    ack_now_req_o.ack_class = ACK_CLASS_PROBE;
    ack_now_req_o.line = wb_line_o;
    ack_now_req_o.groups = victim_state_i.sharers;
    ack_now_req_o.txn = NoTxn;

    // The answer sent once tg_l2sync has the probes accepted
    ack_later_req_o.ack_class = resp_class;
    ack_later_req_o.line = req.line;
    ack_later_req_o.groups = hit_state_i.sharers;
    ack_later_req_o.skip_valid = 1'b1;
    ack_later_req_o.skip_cu = req.src;
    ack_later_req_o.respond = 1'b1;
    ack_later_req_o.rsp.kind = RSP_WRITE_ACK;
    ack_later_req_o.rsp.dst = req.src;
    ack_later_req_o.rsp.ctx = ctx;
    ack_later_req_o.rsp.line = req.line;
    ack_later_req_o.rsp.epoch = req.epoch;
    ack_later_req_o.rsp.id = req.id;
    ack_later_req_o.rsp.last = 1'b1;
    ack_later_req_o.txn = txn_id_t'(s2_op_i.txn);

    if (s2_valid_i) begin
      unique case (s2_op_i.kind)
        OPK_READ, OPK_ATOMIC: begin
          blocked = (hit_i && hit_locked_i) || s2_wb_hit_i || s2_hinv_hit_i || excl_hit_i;
          if (order_replay || atom_wait || way_wait) begin
            s2_fail = 1'b1;
          end else if (order_wait && (!may_alloc || reg_refused)) begin
            s2_park = 1'b1;
          end else if (order_wait) begin
            // The transaction table issues the entry after those ahead of it
            take_entry  = 1'b1;
            entry_state = TXN_READY;
          end else if (s2_op_i.kind == OPK_READ && complete) begin
            // Hit on a complete line
            data_read_o = 1'b1;
            respond_o = 1'b1;
            upd_tag_valid = 1'b1;
            upd_write_state = 1'b1;
            upd_touch = 1'b1;
            new_state.sharers = hit_state_i.sharers | group_mask_t'(1 << group_of(req.src));
            if (has_entry) begin
              take_entry  = 1'b1;
              entry_state = TXN_FREE;
            end
          end else if (reinstall) begin
            // Miss on a line still in the write-back buffer: install it again
            // from there, clean, because its write-back carries the dirty data
            data_read_o = evict_dirty;
            data_write_o = 1'b1;
            respond_o = 1'b1;
            evict = 1'b1;
            use_victim = 1'b1;
            wb_read_o = 1'b1;
            merge_from_wb_o = 1'b1;
            merge_mask_o = '1;
            upd_tag_valid = 1'b1;
            upd_write_state = 1'b1;
            upd_write_valid = 1'b1;
            upd_touch = 1'b1;
            new_state = '{
                tag: l2_tag_of(req.line),
                sector_valid: '1,
                owner: ctx,
                sharers: group_mask_t'(1 << group_of(req.src)),
                default: '0
            };
            if (has_entry) begin
              take_entry  = 1'b1;
              entry_state = TXN_FREE;
            end
          end else if (!has_entry && (!may_alloc || reg_refused)) begin
            s2_park = 1'b1;
          end else if (blocked || (!sys_atom && !hit_i && !victim_found_i)) begin
            take_entry  = 1'b1;
            entry_state = wait_state(event_recent_i);
          end else if (sys_atom && (!probe_credit
              || (hit_i && hit_state_i.sector_dirty != '0 && !wb_gen_avail_i))) begin
            take_entry  = 1'b1;
            entry_state = TXN_READY;
          end else if (sys_atom) begin
            // System scope: write back and remove the line as a host
            // invalidation does, then hand over to the exclusive pair
            take_entry  = 1'b1;
            entry_state = TXN_HINV_WAIT;
            excl_arm_o  = 1'b1;
            remove_line(1'b0, has_entry ? txn_id_t'(s2_op_i.txn) : txn_id_t'(alloc_idx_i));
          end else if (complete) begin
            // Atomic on a complete line: take the line and run the operation
            take_entry = 1'b1;
            entry_state = TXN_ATOM;
            data_read_o = 1'b1;
            run_atom_o = 1'b1;
            atom_clear_o = 1'b1;
            upd_tag_valid = 1'b1;
            upd_lock_set = 1'b1;
            upd_touch = 1'b1;
          end else if (hit_i) begin
            // Missing sectors: fetch the line
            take_entry = 1'b1;
            entry_state = TXN_FETCH_REQ;
            upd_tag_valid = 1'b1;
            upd_lock_set = 1'b1;
            upd_touch = 1'b1;
          end else if (evict_ok) begin
            // Miss: install the tag with no valid sector and fetch
            take_entry = 1'b1;
            entry_state = TXN_FETCH_REQ;
            evict = 1'b1;
            use_victim = 1'b1;
            data_read_o = evict_dirty;
            upd_tag_valid = 1'b1;
            upd_write_state = 1'b1;
            upd_write_valid = 1'b1;
            upd_lock_set = 1'b1;
            upd_touch = 1'b1;
            new_state = '{tag: l2_tag_of(req.line), owner: ctx, default: '0};
          end else if (has_entry) begin
            // No write-back place or probe credit for the victim yet
            take_entry  = 1'b1;
            entry_state = TXN_READY;
          end else if (read_wb_wait) begin
            s2_park = 1'b1;
          end else begin
            s2_fail = 1'b1;
          end
        end

        OPK_WRITE: begin
          if (req.sys) begin
            // System scope: merge, and send the written words to memory through
            // a write-back entry of their own, so they stay clean in the line.
            // A missing line is not allocated. A locked line may have a read at
            // memory, so the write is tried again later. When the words were
            // dirty for another context, the entry is marked as holding data of
            // several, because that context's release must wait for it too.
            if (!sysw_go || reg_refused) begin
              s2_fail = 1'b1;
            end else begin
              ack_later_o = 1'b1;
              snoop_valid_o = 1'b1;
              atom_mark_o = 1'b1;
              sysw_reserve_o = 1'b1;
              wb_alloc_o = 1'b1;
              wb_alloc_reserved_o = req.rel && !wb_gen_avail_i;
              wb_charged_o = 1'b1;
              wb_line_o = req.line;
              wb_owner_o = ctx;
              wb_multi_o = sysw_overwrites_other;
              wb_dirty_o = written;
              wb_valid_o = written;
              merge_mask_o = msg_mask_i;
              if (hit_i) begin
                data_read_o = 1'b1;
                data_write_o = 1'b1;
                upd_tag_valid = 1'b1;
                upd_write_state = 1'b1;
                upd_touch = 1'b1;
                new_state.sector_valid = hit_state_i.sector_valid | written;
                new_state.sector_dirty = hit_state_i.sector_dirty & ~written;
                new_state.sharers = '0;
              end else begin
                ack_later_req_o.groups = '0;
              end
            end
          end else if (!resp_credit || (!hit_i && !evict_ok) || write_held_i || excl_hit_i
              || reg_refused) begin
            s2_fail = 1'b1;
          end else begin
            data_read_o = 1'b1;
            data_write_o = 1'b1;
            ack_later_o = 1'b1;
            dirty_set_valid_o = 1'b1;
            snoop_valid_o = 1'b1;
            atom_mark_o = 1'b1;
            upd_tag_valid = 1'b1;
            upd_write_state = 1'b1;
            upd_touch = 1'b1;
            if (hit_i) begin
              new_state.sector_valid = hit_state_i.sector_valid | written;
              new_state.sector_dirty = hit_state_i.sector_dirty | written;
              new_state.multi = hit_state_i.sector_dirty != '0
                  && (hit_state_i.owner != ctx || hit_state_i.multi);
              new_state.owner = ctx;
              new_state.sharers = '0;
            end else begin
              evict = 1'b1;
              use_victim = 1'b1;
              upd_write_valid = 1'b1;
              wb_charged_o = store_evicts_own;
              ack_later_req_o.groups = '0;
              new_state = '{
                  tag: l2_tag_of(req.line),
                  sector_valid: written,
                  sector_dirty: written,
                  owner: ctx,
                  default: '0
              };
            end
            merge_mask_o = msg_mask_i;
          end
        end

        OPK_FILL: begin
          take_entry = 1'b1;
          data_read_o = 1'b1;
          upd_tag_valid = 1'b1;
          merge_from_fill_o = 1'b1;
          if (!s2_op_i.err) begin
            merge_mask_o = bytes_of(~hit_state_i.sector_valid);
            data_write_o = 1'b1;
            upd_write_state = 1'b1;
            new_state.sector_valid = '1;
          end
          if (req.kind == OPK_ATOMIC && !s2_op_i.err) begin
            entry_state  = TXN_ATOM;
            run_atom_o   = 1'b1;
            atom_clear_o = 1'b1;
          end else if (req.kind == OPK_ATOMIC) begin
            entry_state = TXN_MERGE;
          end else begin
            // The fill answers its read
            entry_state = TXN_FREE;
            respond_o = 1'b1;
            rsp_err_o = s2_op_i.err;
            upd_lock_clear = 1'b1;
            unlock_event_o = 1'b1;
            if (!s2_op_i.err) begin
              new_state.sharers = hit_state_i.sharers | group_mask_t'(1 << group_of(req.src));
            end
          end
        end

        OPK_ATOM_MERGE: begin
          ack_later_req_o.rsp.kind = RSP_ATOMIC_RESULT;
          ack_later_req_o.txn = txn_id_t'(s2_op_i.txn);
          if (req.sys) begin
            // The exclusive pair has ended: answer, and wake the line's waiters
            take_entry = 1'b1;
            if (!resp_credit) begin
              entry_state = TXN_MERGE;
            end else begin
              entry_state = TXN_ACK;
              ack_later_o = 1'b1;
              ack_later_req_o.groups = '0;
              atom_merged_o = 1'b1;
              excl_release_o = 1'b1;
              unlock_event_o = 1'b1;
              rsp_err_o = s2_op_i.err;
              rsp_sc_fail_o = result_sc_fail_i;
            end
          end else if (!s2_op_i.err && atom_stale_i) begin
            // A write reached the line while the operation ran: run it again
            take_entry   = 1'b1;
            entry_state  = TXN_ATOM;
            data_read_o  = 1'b1;
            run_atom_o   = 1'b1;
            atom_clear_o = 1'b1;
            atom_rerun_o = 1'b1;
          end else if (!resp_credit) begin
            take_entry  = 1'b1;
            entry_state = TXN_MERGE;
          end else begin
            take_entry = 1'b1;
            entry_state = TXN_ACK;
            ack_later_o = 1'b1;
            atom_merged_o = 1'b1;
            unlock_event_o = 1'b1;
            upd_tag_valid = 1'b1;
            upd_lock_clear = 1'b1;
            rsp_err_o = s2_op_i.err;
            rsp_sc_fail_o = result_sc_fail_i;
            if (s2_op_i.err) begin
              ack_later_req_o.groups = '0;
            end else begin
              data_read_o = 1'b1;
              data_write_o = 1'b1;
              merge_from_atom_o = 1'b1;
              merge_mask_o = bytes_of(merge_written_i);
              upd_write_state = 1'b1;
              upd_touch = 1'b1;
              if (merge_written_i != '0) begin
                new_state.sector_valid = hit_state_i.sector_valid | merge_written_i;
                new_state.sector_dirty = hit_state_i.sector_dirty | merge_written_i;
                new_state.multi = hit_state_i.sector_dirty != '0
                    && (hit_state_i.owner != ctx || hit_state_i.multi);
                new_state.owner = ctx;
                new_state.sharers = '0;
                dirty_set_valid_o = 1'b1;
                snoop_valid_o = result_op_snooped;
              end else begin
                ack_later_req_o.groups = '0;
              end
            end
          end
        end

        OPK_HINV: begin
          blocked = (hit_i && hit_locked_i) || s2_wb_hit_i || s2_hinv_hit_i || excl_hit_i;
          if (blocked) begin
            take_entry  = 1'b1;
            entry_state = wait_state(event_recent_i);
          end else if (!probe_credit || (hit_i && hit_state_i.sector_dirty != '0 && !wb_any_avail_i)) begin
            take_entry  = 1'b1;
            entry_state = TXN_READY;
          end else begin
            // Write back, invalidate, then probe every sharer. The reservations
            // of the line are dropped whether or not the slice holds it.
            take_entry  = 1'b1;
            entry_state = TXN_HINV_WAIT;
            snoop_valid_o = 1'b1;
            remove_line(1'b1, txn_id_t'(s2_op_i.txn));
          end
        end

        OPK_SYSREL: begin
          // A second release of a context that passed the hold while the
          // first one started is replayed
          if (walk_busy_i[ctx]) begin
            s2_fail = 1'b1;
          end else begin
            walk_start_o = 1'b1;
          end
        end

        OPK_WALK: begin
          // Walk and range steps are decided in tg_l2_step
          use_walk = step_take_i;
          upd_tag_valid = step_take_i;
          upd_write_state = step_take_i;
          upd_write_valid = step_invalidate_i;
          upd_line_valid = !step_invalidate_i;
          data_read_o = step_wb_i;
          wb_alloc_o = step_wb_i;
          wb_charged_o = step_wb_i;
          range_probe_o = step_probe_i;
          ack_now_o = step_probe_i;
          range_step_more_o = step_more_i;
          walk_step_clear_o = step_clear_i;
          if (step_take_i) begin
            new_state = step_state_i;
          end
          if (step_wb_i) begin
            wb_line_o  = step_line_i;
            wb_owner_o = step_wb_owner_i;
            wb_multi_o = walk_state_i.multi;
            wb_dirty_o = walk_state_i.sector_dirty;
            wb_valid_o = walk_state_i.sector_valid;
          end
          if (step_probe_i) begin
            ack_now_req_o.line = step_line_i;
            ack_now_req_o.groups = walk_state_i.sharers;
            ack_now_req_o.txn = RangeTxn;
          end
        end

        default: begin
        end
      endcase

      // Victim write-back and back-invalidation
      if (evict && evict_dirty) begin
        wb_alloc_o = 1'b1;
        wb_alloc_reserved_o = store_victim ? store_reserved : (req.rel && !wb_gen_avail_i);
      end
      if (evict && evict_sharers) begin
        ack_now_o = 1'b1;
      end
    end
  end

  // An SC's own write need not clear reservations
  assign result_op_snooped = atom_op_i[req.atom] != OP_SC;

  // Entry and park actions
  assign alloc_valid_o = take_entry && !has_entry && !s2_fail && !s2_park;
  assign alloc_state_o = entry_state;
  assign upd_valid_o = take_entry && has_entry;
  assign upd_state_o = entry_state;
  assign upd_way_o = use_walk ? walk_way_i : (use_victim ? victim_way_i : hit_way_i);
  assign upd_tag_state_o = new_state;

  // Tag update
  assign upd_tag_valid_o = upd_tag_valid;
  assign upd_write_state_o = upd_write_state;
  assign upd_write_valid_o = upd_write_valid;
  assign upd_line_valid_o = upd_line_valid;
  assign upd_lock_set_o = upd_lock_set;
  assign upd_lock_clear_o = upd_lock_clear;
  assign upd_touch_o = upd_touch;

  assign park_put_o = s2_valid_i && s2_park && s2_op_i.src == SRC_INPUT;
  assign park_retry_o = s2_valid_i && (s2_park || s2_fail) && s2_op_i.src == SRC_PARK;
  assign park_done_o = s2_valid_i && !s2_park && !s2_fail && s2_op_i.src == SRC_PARK;
  assign input_rewind_o = s2_valid_i && s2_op_i.src == SRC_INPUT && (s2_fail || s2_park);
  assign msg_commit_o = s2_valid_i && s2_op_i.src == SRC_INPUT && !s2_fail
      && !(s2_park && s2_op_i.kind == OPK_ATOMIC);
  assign input_wait_o = s2_valid_i && s2_op_i.src == SRC_INPUT && s2_fail;
  // A line event since S1 may have unlocked a way already, so such a try
  // waits for any event instead
  assign way_wait_o = s2_valid_i && way_wait && !atom_wait;
  assign set_wait_o = way_wait_o && !event_recent_i;
  assign read_wb_wait = read_victim && fetch_stuck && evict_dirty && !wb_ok
      && (!evict_sharers || probe_credit);
  assign wb_park_o = s2_valid_i && s2_park && read_wb_wait;
  assign wb_wait_o = s2_valid_i && store_victim && s2_fail && !hit_i && victim_found_i && evict_dirty
      && !wb_ok;
  assign wb_counted_o = wb_alloc_o && ((store_victim && !store_reserved) || s2_op_i.kind == OPK_WALK);
  assign wb_rel_store_o = store_reserved;

  // Regulator: a read or atomic that takes an entry to fetch its line, a walk
  // write-back, a system-scope write and a store that evicts a line dirty for
  // its own context into a general entry ask for a line of bytes. The ask
  // never depends on the grant, which comes back in the same cycle, and a
  // granted ask is always used, so nothing is charged for a step that is
  // tried again.
  assign fetch_stuck = !sys_atom && !hit_i && victim_found_i && !evict_ok && !s2_wb_hit_i
      && !s2_hinv_hit_i && !excl_hit_i;
  assign store_evicts_own = resp_credit && !hit_i && evict_ok && evict_dirty
      && victim_state_i.owner == ctx && !write_held_i && !excl_hit_i && !store_reserved;
  assign sysw_overwrites_other = hit_i && (hit_state_i.sector_dirty & written) != '0
      && (hit_state_i.owner != ctx || hit_state_i.multi);
  assign sysw_go = resp_credit && sysw_room_i && wb_ok && !(hit_i && hit_locked_i) && !write_held_i
      && !excl_hit_i;
  assign reg_ask = s2_valid_i && (((s2_op_i.kind == OPK_READ || s2_op_i.kind == OPK_ATOMIC)
      && !has_entry && may_alloc && (!complete || sys_atom) && !reinstall && !fetch_stuck
      && !atom_wait && !way_wait)
      || (s2_op_i.kind == OPK_WALK && step_reg_ask_i)
      || (s2_op_i.kind == OPK_WRITE && req.sys && sysw_go)
      || (s2_op_i.kind == OPK_WRITE && !req.sys && store_evicts_own));
  assign reg_refused = reg_ask && !reg_grant_i;
  assign reg_req_valid_o = reg_ask;
  assign reg_req_o = '{ctx: ctx, bytes: 8'(LineBytes)};

  // Token wait. A context that was refused holds its messages, its park place
  // and its walk steps until its level is back at zero or above, so it does
  // not spend pipeline slots on asks that would be refused again. The level
  // flags come from the port and are registered here for timing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_open_q <= '0;
      reg_hold_q <= '0;
    end else begin
      reg_open_q <= reg_open_i;
      for (int index = 0; index < NumCtx; index++) begin
        if (reg_refused && ctx == ctx_t'(index)) begin
          reg_hold_q[index] <= 1'b1;
        end else if (reg_open_q[index]) begin
          reg_hold_q[index] <= 1'b0;
        end
      end
    end
  end

  assign reg_hold_o = reg_hold_q;

  `TG_ASSERT(
      L2FillHitsLocked,
      s2_valid_i && (s2_op_i.kind == OPK_FILL || (s2_op_i.kind == OPK_ATOM_MERGE && !req.sys)) |-> hit_i && hit_locked_i)
  `TG_ASSERT(L2ExclLineAbsent, s2_valid_i && s2_op_i.kind == OPK_ATOM_MERGE && req.sys |-> !hit_i)
  `TG_ASSERT(L2WritesFromInput,
             s2_valid_i && s2_op_i.kind == OPK_WRITE |-> s2_op_i.src == SRC_INPUT)
  `TG_ASSERT(L2EntryOnlyWhenAllowed, alloc_valid_o |-> may_alloc)
  `TG_ASSERT(L2WayWaitHoldsNothing, s2_valid_i && way_wait |-> s2_fail && !alloc_valid_o && !reg_ask)
  `TG_ASSERT(L2SetWaitFails, set_wait_o |-> s2_fail)
  `TG_ASSERT(L2WbParkHoldsNothing, wb_park_o |-> !alloc_valid_o && !reg_ask && !wb_alloc_o)
  `TG_ASSERT(L2KeptReadNeverWaits,
             s2_valid_i && s2_op_i.src == SRC_PARK && wb_read_kept_i[ctx] |-> !wb_park_o)
  `TG_ASSERT(
      L2FetchEntryGranted,
      alloc_valid_o && !complete && s2_op_i.kind inside {OPK_READ, OPK_ATOMIC} |-> reg_ask && reg_grant_i)
  `TG_ASSERT(L2WalkWritebackGranted,
             s2_valid_i && s2_op_i.kind == OPK_WALK && wb_alloc_o |-> reg_ask && reg_grant_i)
  `TG_ASSERT(L2ReservedStoreVictimUnasked,
             s2_valid_i && wb_alloc_o && store_reserved |-> wb_alloc_reserved_o && !wb_charged_o)
  `TG_ASSERT(L2ChargedWritebackGranted,
             s2_valid_i && wb_alloc_o && wb_charged_o |-> reg_ask && reg_grant_i)
  // Dirty words that leave a line go to a write-back entry recorded for their
  // owner or for several contexts
  sector_mask_t old_dirty;
  sector_mask_t left_dirty;
  ctx_t old_owner;
  logic old_multi;
  logic left_checked;
  assign old_dirty = use_walk ? walk_state_i.sector_dirty : hit_state_i.sector_dirty;
  assign old_owner = use_walk ? walk_state_i.owner : hit_state_i.owner;
  assign old_multi = use_walk ? walk_state_i.multi : hit_state_i.multi;
  assign left_dirty = (upd_write_valid && !upd_line_valid) ? old_dirty
      : old_dirty & ~new_state.sector_dirty;
  assign left_checked = s2_valid_i && upd_tag_valid && (use_walk || (hit_i && !use_victim))
      && (upd_write_state || upd_write_valid);
  `TG_ASSERT(L2DirtyWordsKeepOwner, left_checked && left_dirty != '0 |-> wb_alloc_o
             && (wb_multi_o || (!old_multi && wb_owner_o == old_owner)))
  `TG_ASSERT(
      L2RemovedLineWritesBackDirtyWords,
      s2_valid_i && upd_hinv_wb_o |-> wb_alloc_o && wb_valid_o == wb_dirty_o && wb_dirty_o != '0)

endmodule
