// L2 slice transaction table, with the park places and the write-back buffer
//
// Transaction entries hold misses, same-line waits, atomics and host
// invalidations; the pipeline allocates and moves them in S2 and they come
// back into the pipeline through the issue port when they are ready. Fills
// land in a per-entry line buffer, so memory responses are always taken. The
// park places (tg_l2_park) and the write-back buffer (tg_l2_wb) sit below it.
module tg_l2mshr
  import tg_pkg::*;
  import tg_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Pipeline issue
    output logic     issue_valid_o,
    output pipe_op_t issue_op_o,
    input  logic     issue_take_i,

    // Park places
    output logic                  park_valid_o,
    output pipe_op_t              park_op_o,
    input  logic                  park_take_i,
    input  logic                  charge_valid_i,
    input  ctx_t                  charge_ctx_i,
    input  logic                  park_put_i,
    input  txn_req_t              park_req_i,
    input  logic                  park_done_i,
    input  logic                  park_retry_i,
    input  logic                  park_way_wait_i,
    input  logic                  park_set_wait_i,
    input  logic                  park_wb_wait_i,
    input  ctx_t                  park_ctx_i,
    input  logic     [NumCtx-1:0] park_hold_i,
    output logic     [NumCtx-1:0] park_busy_o,
    output logic                  park_contended_o,

    // Allocation in S2
    output logic                     gen_avail_o,
    output logic       [ NumCtx-1:0] ctx_room_o,
    output logic       [TxnIdxW-1:0] alloc_idx_o,
    input  logic                     alloc_valid_i,
    input  txn_state_e               alloc_state_i,
    input  txn_req_t                 alloc_req_i,

    // Entry update in S2
    input logic                     upd_valid_i,
    input logic       [TxnIdxW-1:0] upd_idx_i,
    input txn_state_e               upd_state_i,
    input logic                     upd_hinv_wb_i,
    input logic       [ WbIdxW-1:0] upd_hinv_wb_idx_i,

    // Wake-up events: a line unlocked in S2
    input  logic              event_valid_i,
    input  logic [L2SetW-1:0] event_set_i,
    output logic              event_recent_o,

    // Same-line checks for the line in S1
    input  line_addr_t              cam_line_i,
    input  cu_id_t                  cam_src_i,
    input  ctx_t                    cam_ctx_i,
    output logic                    cam_order_hit_o,
    output logic                    cam_wb_hit_o,
    output logic                    cam_wb_full_o,
    output logic       [WbIdxW-1:0] cam_wb_idx_o,
    output logic                    cam_hinv_hit_o,

    // Fill buffer read in S2
    input  logic                     fill_read_i,
    input  logic       [GenIdxW-1:0] fill_idx_i,
    output line_data_t               fill_data_o,

    // Atomic finished, probe-class acknowledgment, response sent
    input  logic                      atom_done_i,
    input  txn_id_t                   atom_done_txn_i,
    input  logic                      excl_done_i,
    input  txn_id_t                   excl_done_txn_i,
    input  logic                      excl_done_err_i,
    output logic     [TxnGeneral-1:0] excl_go_o,
    output logic     [TxnGeneral-1:0] excl_err_o,
    input  logic                      probe_done_i,
    input  txn_id_t                   probe_done_txn_i,
    input  logic                      free_valid_i,
    input  txn_id_t                   free_txn_i,
    output txn_req_t [  TxnSlots-1:0] txn_req_o,

    // Write-back allocation in S2 and data in S3
    output logic                           wb_gen_avail_o,
    output logic                           wb_any_avail_o,
    output logic         [     WbIdxW-1:0] wb_alloc_idx_o,
    input  logic                           wb_alloc_i,
    input  logic                           wb_alloc_reserved_i,
    input  logic                           wb_rel_store_i,
    input  logic                           wb_charged_i,
    input  logic                           wb_counted_i,
    input  line_addr_t                     wb_line_i,
    input  ctx_t                           wb_owner_i,
    input  logic                           wb_multi_i,
    input  sector_mask_t                   wb_dirty_i,
    input  sector_mask_t                   wb_valid_i,
    input  logic                           wb_read_i,
    input  logic         [     WbIdxW-1:0] wb_read_idx_i,
    output line_data_t                     wb_read_data_o,
    input  logic                           wb_data_valid_i,
    input  logic         [     WbIdxW-1:0] wb_data_idx_i,
    input  line_data_t                     wb_data_i,
    output logic         [L2WbEntries-1:0] wb_used_o,
    output ctx_t         [L2WbEntries-1:0] wb_owner_o,
    output logic         [L2WbEntries-1:0] wb_multi_o,
    output logic                           wb_done_valid_o,
    output logic         [     WbIdxW-1:0] wb_done_idx_o,
    output logic                           wb_done_err_o,

    // Write scheduler
    input  logic              wb_wait_i,
    input  logic              wb_s2_input_i,
    input  logic              wb_s2_park_i,
    input  ctx_t              wb_s2_ctx_i,
    input  logic              wb_s2_step_i,
    input  logic              wb_step_wait_i,
    output logic [NumCtx-1:0] wb_store_ok_o,
    output logic [NumCtx-1:0] wb_step_ok_o,
    output logic [NumCtx-1:0] wb_rel_ok_o,
    output logic [NumCtx-1:0] wb_waiting_o,
    output logic [NumCtx-1:0] wb_read_ok_o,
    output logic [NumCtx-1:0] wb_read_kept_o,

    // Memory port
    output logic        mem_rd_valid_o,
    output mem_rd_req_t mem_rd_o,
    input  logic        mem_rd_ready_i,
    output logic        mem_wr_valid_o,
    output mem_wr_req_t mem_wr_o,
    input  logic        mem_wr_ready_i,
    input  logic        mem_rd_rsp_valid_i,
    input  mem_rd_rsp_t mem_rd_rsp_i,
    input  logic        mem_wr_rsp_valid_i,
    input  mem_wr_rsp_t mem_wr_rsp_i,

    // Host invalidation
    input  logic      hinv_valid_i,
    input  hinv_req_t hinv_i,
    output logic      hinv_ready_o,
    output logic      hinv_ack_valid_o,
    output hinv_id_t  hinv_ack_id_o,
    input  logic      hinv_ack_ready_i,

    output err_evt_t err_evt_o
);
  `include "tg_assert.svh"

  localparam int unsigned CtxCountW = $clog2(TxnGeneral + 1);

  // ---------------------------------------------------------------------------
  // Transaction entries

  txn_state_e [TxnSlots-1:0] state_q;
  txn_req_t [TxnSlots-1:0] req_q;
  logic [TxnSlots-1:0] err_q;
  logic [TxnSlots-1:0][1:0] beats_q;
  logic [TxnSlots-1:0] hinv_wb_q;
  logic [TxnSlots-1:0][WbIdxW-1:0] hinv_wb_idx_q;
  logic [TxnSlots-1:0] hinv_probe_q;
  err_evt_t wr_err_now;
  hinv_id_t [TxnSlots-1:0] hinv_id_q;

  logic [NumCtx-1:0][CtxCountW-1:0] used_q;
  logic [NumCtx-1:0][CtxCountW-1:0] used_d;
  logic [TxnGeneral-1:0] gen_free;
  logic [GenIdxW-1:0] free_gen_idx;
  logic gen_free_any;
  logic [TxnSlots-1:0] issue_req;
  // verilator lint_off UNUSEDSIGNAL
  // The arbiters' index outputs are used; their one-hot grants are not
  logic [TxnSlots-1:0] issue_grant;
  logic [TxnIdxW-1:0] issue_idx;
  logic [TxnGeneral-1:0] fetch_req;
  logic [TxnGeneral-1:0] fetch_grant;
  logic [GenIdxW-1:0] fetch_idx;
  logic fetch_valid;
  logic [TxnSlots-1:0] hinv_done_req;
  logic [TxnSlots-1:0] hinv_done_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [TxnIdxW-1:0] hinv_done_idx;
  logic hinv_done_valid;
  logic [TxnSlots-1:0] hinv_free_slot;
  logic [TxnIdxW-1:0] hinv_alloc_idx;
  logic hinv_accept;
  logic rd_last;
  logic [GenIdxW-1:0] rd_idx;
  logic rd_error;

  // Registered wake-up events: the pipeline's, a freed write-back and a finished host invalidation
  logic [2:0] event_valid_q;
  logic [2:0][L2SetW-1:0] event_set_q;
  logic wb_event_valid;
  logic [L2SetW-1:0] wb_event_set;
  logic hinv_event_valid;
  logic [L2SetW-1:0] hinv_event_set;

  assign txn_req_o = req_q;

  // Lowest free general entry
  for (genvar e = 0; e < TxnGeneral; e++) begin : g_gen_free
    assign gen_free[e] = state_q[e] == TXN_FREE;
  end

  assign free_gen_idx = GenIdxW'(lowest_set_index(PickMax'(gen_free)));
  assign gen_free_any = |gen_free;
  assign gen_avail_o  = gen_free_any;
  assign alloc_idx_o  = TxnIdxW'(free_gen_idx);

  // Program order on a line. A new read or atomic notes the earlier reads
  // and atomics of its L1 and context on the line that are still unfinished,
  // and its entry is not issued before every one of them has finished. The
  // issue arbiter alone could pick the later of two entries woken together.
  logic [TxnGeneral-1:0] order_live;
  logic [TxnGeneral-1:0] order_same;
  logic [TxnGeneral-1:0][TxnGeneral-1:0] ahead_q;

  for (genvar e = 0; e < TxnGeneral; e++) begin : g_order
    assign order_live[e] = state_q[e] != TXN_FREE && state_q[e] != TXN_ACK;
    assign order_same[e] = order_live[e]
        && (req_q[e].kind == OPK_READ || req_q[e].kind == OPK_ATOMIC)
        && req_q[e].line == alloc_req_i.line && req_q[e].src == alloc_req_i.src
        && req_q[e].ctx == alloc_req_i.ctx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
    end else begin
      for (int unsigned e = 0; e < TxnGeneral; e++) begin
        if (alloc_valid_i && alloc_idx_o == TxnIdxW'(e)) begin
          ahead_q[e] <= (alloc_req_i.kind == OPK_READ || alloc_req_i.kind == OPK_ATOMIC) ?
              order_same : '0;
        end else begin
          ahead_q[e] <= ahead_q[e] & order_live;
        end
      end
    end
  end

  // Entries that want the pipeline
  for (genvar e = 0; e < TxnSlots; e++) begin : g_issue_req
    if (e < TxnGeneral) begin : g_general
      assign issue_req[e] = (state_q[e] == TXN_READY && ahead_q[e] == '0)
          || state_q[e] == TXN_FILL_READY || state_q[e] == TXN_MERGE;
    end else begin : g_probe
      assign issue_req[e] = state_q[e] == TXN_READY || state_q[e] == TXN_FILL_READY
          || state_q[e] == TXN_MERGE;
    end
    assign hinv_done_req[e] = state_q[e] == TXN_HINV_DONE;
  end

  // System-scope atomics whose line is gone from the slice, and whether their
  // write-back failed
  for (genvar e = 0; e < TxnGeneral; e++) begin : g_excl_go
    assign excl_go_o[e]  = state_q[e] == TXN_EXCL;
    assign excl_err_o[e] = err_q[e];
  end

  for (genvar e = 0; e < TxnGeneral; e++) begin : g_fetch_req
    assign fetch_req[e] = state_q[e] == TXN_FETCH_REQ;
  end

  for (genvar e = 0; e < TxnSlots; e++) begin : g_hinv_free
    if (e >= TxnGeneral) begin : g_probe
      assign hinv_free_slot[e] = state_q[e] == TXN_FREE;
    end else begin : g_general
      assign hinv_free_slot[e] = 1'b0;
    end
  end

  tg_rr_arb #(
      .N(TxnSlots)
  ) u_issue_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (issue_req),
      .take_i     (issue_take_i),
      .grant_o    (issue_grant),
      .grant_idx_o(issue_idx),
      .valid_o    (issue_valid_o)
  );

  always_comb begin
    issue_op_o = '0;
    issue_op_o.src = SRC_TXN;
    issue_op_o.req = req_q[issue_idx];
    issue_op_o.txn = issue_idx;
    issue_op_o.has_txn = 1'b1;
    issue_op_o.err = err_q[issue_idx];
    unique case (state_q[issue_idx])
      TXN_FILL_READY: issue_op_o.kind = OPK_FILL;
      TXN_MERGE:      issue_op_o.kind = OPK_ATOM_MERGE;
      default:        issue_op_o.kind = req_q[issue_idx].kind;
    endcase
  end

  // The read in flight to the port is held in a register, so its payload stays put
  logic rd_hold_q;
  logic [GenIdxW-1:0] rd_hold_idx_q;
  logic fetch_load;

  assign fetch_load = fetch_valid && (!rd_hold_q || mem_rd_ready_i);

  tg_rr_arb #(
      .N(TxnGeneral)
  ) u_fetch_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (fetch_req),
      .take_i     (fetch_load),
      .grant_o    (fetch_grant),
      .grant_idx_o(fetch_idx),
      .valid_o    (fetch_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_hold_q <= 1'b0;
      rd_hold_idx_q <= '0;
    end else begin
      if (fetch_load) begin
        rd_hold_q <= 1'b1;
        rd_hold_idx_q <= fetch_idx;
      end else if (mem_rd_ready_i) begin
        rd_hold_q <= 1'b0;
      end
    end
  end

  assign mem_rd_valid_o = rd_hold_q;
  assign mem_rd_o = '{
          line: req_q[rd_hold_idx_q].line,
          ctx: req_q[rd_hold_idx_q].ctx,
          txn: txn_id_t'(rd_hold_idx_q),
          excl: 1'b0
      };

  // Host invalidations take the lowest free probe-class entry
  assign hinv_alloc_idx = TxnIdxW'(lowest_set_index(PickMax'(hinv_free_slot)));

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign hinv_ready_o = active_q && |hinv_free_slot;
  assign hinv_accept  = hinv_valid_i && hinv_ready_o;

  logic hinv_hold_q;
  logic [TxnIdxW-1:0] hinv_hold_idx_q;
  logic hinv_load;

  assign hinv_load = hinv_done_valid && (!hinv_hold_q || hinv_ack_ready_i);

  tg_rr_arb #(
      .N(TxnSlots)
  ) u_hinv_ack_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (hinv_done_req),
      .take_i     (hinv_load),
      .grant_o    (hinv_done_grant),
      .grant_idx_o(hinv_done_idx),
      .valid_o    (hinv_done_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hinv_hold_q <= 1'b0;
      hinv_hold_idx_q <= '0;
    end else begin
      if (hinv_load) begin
        hinv_hold_q <= 1'b1;
        hinv_hold_idx_q <= hinv_done_idx;
      end else if (hinv_ack_ready_i) begin
        hinv_hold_q <= 1'b0;
      end
    end
  end

  assign hinv_ack_valid_o = hinv_hold_q;
  assign hinv_ack_id_o = hinv_id_q[hinv_hold_idx_q];
  assign hinv_event_valid = hinv_hold_q && hinv_ack_ready_i;
  assign hinv_event_set = l2_set_of(req_q[hinv_hold_idx_q].line);

  // Fill beats
  assign rd_idx = mem_rd_rsp_i.txn[GenIdxW-1:0];
  assign rd_last = mem_rd_rsp_valid_i && mem_rd_rsp_i.last;
  assign rd_error = mem_rd_rsp_i.resp == AXI_SLVERR || mem_rd_rsp_i.resp == AXI_DECERR;

  // A finished write-back
  logic wb_free_valid;
  logic [WbIdxW-1:0] wb_free_idx;
  line_addr_t wb_free_line;

  assign wb_event_valid = wb_free_valid;
  assign wb_event_set   = l2_set_of(wb_free_line);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= '0;
      event_set_q   <= '0;
    end else begin
      event_valid_q <= {hinv_event_valid, wb_event_valid, event_valid_i};
      event_set_q   <= {hinv_event_set, wb_event_set, event_set_i};
    end
  end

  assign event_recent_o = |event_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: TXN_FREE};
      err_q <= '0;
      beats_q <= '0;
      hinv_wb_q <= '0;
      hinv_probe_q <= '0;
      used_q <= '0;
    end else begin
      for (int unsigned e = 0; e < TxnSlots; e++) begin
        // Wake-ups by set
        if (state_q[e] == TXN_WAIT) begin
          for (int unsigned k = 0; k < 3; k++) begin
            if (event_valid_q[k] && event_set_q[k] == l2_set_of(req_q[e].line)) begin
              state_q[e] <= TXN_READY;
            end
          end
        end
        if (issue_take_i && issue_valid_o && issue_idx == TxnIdxW'(e)) begin
          state_q[e] <= TXN_ISSUED;
        end
        if (e < TxnGeneral && fetch_load && fetch_idx == GenIdxW'(e)) begin
          state_q[e] <= TXN_FETCH;
          beats_q[e] <= '0;
          err_q[e]   <= 1'b0;
        end
        if (e < TxnGeneral && mem_rd_rsp_valid_i && rd_idx == GenIdxW'(e)) begin
          beats_q[e] <= beats_q[e] + 1'b1;
          if (rd_error) begin
            err_q[e] <= 1'b1;
          end
          if (mem_rd_rsp_i.last) begin
            state_q[e] <= TXN_FILL_READY;
          end
        end
        if (atom_done_i && atom_done_txn_i == txn_id_t'(e)) begin
          state_q[e] <= TXN_MERGE;
        end
        if (excl_done_i && excl_done_txn_i == txn_id_t'(e)) begin
          state_q[e] <= TXN_MERGE;
          if (excl_done_err_i) begin
            err_q[e] <= 1'b1;
          end
        end
        // Host invalidation waits for its write response and its probes, and
        // so does a system-scope atomic before its exclusive pair
        if (state_q[e] == TXN_HINV_WAIT && !hinv_wb_q[e] && !hinv_probe_q[e]) begin
          state_q[e] <= (req_q[e].kind == OPK_HINV) ? TXN_HINV_DONE : TXN_EXCL;
        end
        if (wb_free_valid && hinv_wb_q[e] && hinv_wb_idx_q[e] == wb_free_idx) begin
          hinv_wb_q[e] <= 1'b0;
          if (wr_err_now.valid) begin
            err_q[e] <= 1'b1;
          end
        end
        if (probe_done_i && probe_done_txn_i == txn_id_t'(e)) begin
          hinv_probe_q[e] <= 1'b0;
        end
        if (hinv_load && hinv_done_idx == TxnIdxW'(e)) begin
          state_q[e] <= TXN_ACK;
        end
        if (hinv_hold_q && hinv_ack_ready_i && hinv_hold_idx_q == TxnIdxW'(e)) begin
          state_q[e] <= TXN_FREE;
        end
        if (hinv_accept && hinv_alloc_idx == TxnIdxW'(e)) begin
          state_q[e] <= TXN_READY;
          err_q[e]   <= 1'b0;
        end
        if (alloc_valid_i && alloc_idx_o == TxnIdxW'(e)) begin
          state_q[e] <= alloc_state_i;
          err_q[e]   <= 1'b0;
          if (alloc_state_i == TXN_HINV_WAIT) begin
            hinv_wb_q[e] <= upd_hinv_wb_i;
            hinv_probe_q[e] <= 1'b1;
          end
        end
        if (upd_valid_i && upd_idx_i == TxnIdxW'(e)) begin
          state_q[e] <= upd_state_i;
          if (upd_state_i == TXN_HINV_WAIT) begin
            hinv_wb_q[e] <= upd_hinv_wb_i;
            hinv_probe_q[e] <= 1'b1;
          end
        end
        if (free_valid_i && free_txn_i == txn_id_t'(e)) begin
          state_q[e] <= TXN_FREE;
        end
      end

      used_q <= used_d;
    end
  end

  // General entries held per context
  logic [NumCtx-1:0] used_up;
  logic [NumCtx-1:0] used_down_pipe;
  logic [NumCtx-1:0] used_down_rsp;

  for (genvar c = 0; c < NumCtx; c++) begin : g_used
    assign used_up[c] = alloc_valid_i && alloc_req_i.ctx == ctx_t'(c);
    assign used_down_pipe[c] = upd_valid_i && upd_state_i == TXN_FREE
        && upd_idx_i < TxnIdxW'(TxnGeneral) && req_q[upd_idx_i].ctx == ctx_t'(c);
    assign used_down_rsp[c] = free_valid_i && free_txn_i < txn_id_t'(TxnGeneral)
        && req_q[free_txn_i[TxnIdxW-1:0]].ctx == ctx_t'(c);
    assign used_d[c] = used_q[c] + CtxCountW'(used_up[c]) - CtxCountW'(used_down_pipe[c])
        - CtxCountW'(used_down_rsp[c]);
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < TxnSlots; e++) begin
      if (alloc_valid_i && alloc_idx_o == TxnIdxW'(e)) begin
        req_q[e] <= alloc_req_i;
      end
      if (hinv_accept && hinv_alloc_idx == TxnIdxW'(e)) begin
        req_q[e] <= '{kind: OPK_HINV, line: hinv_i.line, default: '0};
        hinv_id_q[e] <= hinv_i.id;
      end
      if (((upd_valid_i && upd_idx_i == TxnIdxW'(e)) || (alloc_valid_i && alloc_idx_o == TxnIdxW'(e)))
          && upd_hinv_wb_i) begin
        hinv_wb_idx_q[e] <= upd_hinv_wb_idx_i;
      end
    end
  end

  // Fill beat registers
  // A beat is written a cycle after it arrives to keep the response port off
  // the RAM pins. The fill read of an entry comes at least two cycles after
  // its last beat, when the beat is already in. Each beat has its own RAM,
  // enable and address registers and needs no write mask, because a mask or
  // address decoded for the whole line would drive every macro of the buffer
  // from one gate. The address copies load on different beats, so synthesis
  // cannot merge them.
  logic [AxiBeatsPerLine-1:0] fill_we_q;
  logic [AxiBeatsPerLine-1:0][GenIdxW-1:0] fill_idx_q;
  logic [AxiDataW-1:0] fill_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_we_q  <= '0;
      fill_idx_q <= '0;
    end else begin
      for (int unsigned beat = 0; beat < AxiBeatsPerLine; beat++) begin
        fill_we_q[beat] <= mem_rd_rsp_valid_i && mem_rd_rsp_i.beat == 2'(beat);
        if (mem_rd_rsp_valid_i && mem_rd_rsp_i.beat == 2'(beat)) begin
          fill_idx_q[beat] <= rd_idx;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_rd_rsp_valid_i) begin
      fill_data_q <= mem_rd_rsp_i.data;
    end
  end

  // Fill line buffers, one RAM per beat
  for (genvar beat = 0; beat < AxiBeatsPerLine; beat++) begin : g_fill_ram
    tg_ram_1r1w #(
        .Depth(TxnGeneral),
        .Width(AxiDataW)
    ) u_fill_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (fill_read_i),
        .raddr_i(fill_idx_i),
        .rdata_o(fill_data_o[beat*AxiDataW+:AxiDataW]),
        .we_i   (fill_we_q[beat]),
        .waddr_i(fill_idx_q[beat]),
        .wdata_i(fill_data_q),
        .wmask_i('1)
    );
  end

  // ---------------------------------------------------------------------------
  // Park places

  logic [NumCtx-1:0] wb_read_waiting;

  tg_l2_park u_park (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .used_i          (used_q),
      .gen_avail_i     (gen_free_any),
      .ctx_room_o      (ctx_room_o),
      .park_valid_o    (park_valid_o),
      .park_op_o       (park_op_o),
      .park_take_i     (park_take_i),
      .charge_valid_i  (charge_valid_i),
      .charge_ctx_i    (charge_ctx_i),
      .park_put_i      (park_put_i),
      .park_req_i      (park_req_i),
      .park_done_i     (park_done_i),
      .park_retry_i    (park_retry_i),
      .park_way_wait_i (park_way_wait_i),
      .park_set_wait_i (park_set_wait_i),
      .park_wb_wait_i  (park_wb_wait_i),
      .park_ctx_i      (park_ctx_i),
      .park_hold_i     (park_hold_i),
      .line_event_i    (event_valid_q[0]),
      .line_event_set_i(event_set_q[0]),
      .park_busy_o     (park_busy_o),
      .park_contended_o(park_contended_o),
      .wb_kept_i       (wb_read_kept_o),
      .wb_waiting_o    (wb_read_waiting)
  );

  // A read or atomic of the same L1 and context that has not finished on the
  // line yet was sent before the write in S1, so the write must wait for it
  always_comb begin
    cam_order_hit_o = 1'b0;
    for (int unsigned e = 0; e < TxnGeneral; e++) begin
      if (state_q[e] != TXN_FREE && state_q[e] != TXN_ACK
          && (req_q[e].kind == OPK_READ || req_q[e].kind == OPK_ATOMIC)
          && req_q[e].line == cam_line_i && req_q[e].src == cam_src_i
          && req_q[e].ctx == cam_ctx_i) begin
        cam_order_hit_o = 1'b1;
      end
    end
  end

  // A host invalidation past its wait holds its line until acknowledged
  always_comb begin
    cam_hinv_hit_o = 1'b0;
    for (int unsigned e = TxnGeneral; e < TxnSlots; e++) begin
      if ((state_q[e] == TXN_HINV_WAIT || state_q[e] == TXN_HINV_DONE || state_q[e] == TXN_ACK)
          && req_q[e].line == cam_line_i) begin
        cam_hinv_hit_o = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write-back buffer

  logic wb_send_active;
  line_addr_t wb_send_line;
  logic [NumCtx-1:0][WbQuotaW-1:0] wb_quotas;
  logic [NumCtx-1:0][WeightW-1:0] wb_weights;

  for (genvar c = 0; c < NumCtx; c++) begin : g_wb_cfg
    assign wb_quotas[c]  = cfg_i.ctx[c].wb_quota;
    assign wb_weights[c] = cfg_i.ctx[c].weight;
  end

  tg_l2_wb u_wb (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .quota_i            (wb_quotas),
      .weight_i           (wb_weights),
      .hold_i             (park_hold_i),
      .sched_wait_i       (wb_wait_i),
      .s2_input_i         (wb_s2_input_i),
      .s2_ctx_i           (wb_s2_ctx_i),
      .s2_step_i          (wb_s2_step_i),
      .step_wait_i        (wb_step_wait_i),
      .store_ok_o         (wb_store_ok_o),
      .step_ok_o          (wb_step_ok_o),
      .rel_ok_o           (wb_rel_ok_o),
      .waiting_o          (wb_waiting_o),
      .s2_park_i          (wb_s2_park_i),
      .read_wait_i        (wb_read_waiting),
      .read_ok_o          (wb_read_ok_o),
      .read_kept_o        (wb_read_kept_o),
      .wb_gen_avail_o     (wb_gen_avail_o),
      .wb_any_avail_o     (wb_any_avail_o),
      .wb_alloc_idx_o     (wb_alloc_idx_o),
      .wb_alloc_i         (wb_alloc_i),
      .wb_alloc_reserved_i(wb_alloc_reserved_i),
      .wb_rel_store_i     (wb_rel_store_i),
      .wb_charged_i       (wb_charged_i),
      .wb_counted_i       (wb_counted_i),
      .wb_line_i          (wb_line_i),
      .wb_owner_i         (wb_owner_i),
      .wb_multi_i         (wb_multi_i),
      .wb_dirty_i         (wb_dirty_i),
      .wb_valid_i         (wb_valid_i),
      .wb_data_valid_i    (wb_data_valid_i),
      .wb_data_idx_i      (wb_data_idx_i),
      .wb_data_i          (wb_data_i),
      .wb_read_i          (wb_read_i),
      .wb_read_idx_i      (wb_read_idx_i),
      .wb_read_data_o     (wb_read_data_o),
      .cam_line_i         (cam_line_i),
      .cam_wb_hit_o       (cam_wb_hit_o),
      .cam_wb_full_o      (cam_wb_full_o),
      .cam_wb_idx_o       (cam_wb_idx_o),
      .mem_wr_valid_o     (mem_wr_valid_o),
      .mem_wr_o           (mem_wr_o),
      .mem_wr_ready_i     (mem_wr_ready_i),
      .mem_wr_rsp_valid_i (mem_wr_rsp_valid_i),
      .mem_wr_rsp_i       (mem_wr_rsp_i),
      .free_valid_o       (wb_free_valid),
      .free_idx_o         (wb_free_idx),
      .free_line_o        (wb_free_line),
      .free_err_o         (wr_err_now),
      .used_o             (wb_used_o),
      .owner_o            (wb_owner_o),
      .multi_o            (wb_multi_o),
      .send_active_o      (wb_send_active),
      .send_line_o        (wb_send_line),
      .rd_valid_i         (mem_rd_valid_o),
      .rd_line_i          (mem_rd_o.line)
  );

  assign wb_done_valid_o = wb_free_valid;
  assign wb_done_idx_o   = wb_free_idx;
  assign wb_done_err_o   = wr_err_now.valid;

  // ---------------------------------------------------------------------------
  // Error events: a read error goes first, a write error waits one cycle

  logic wr_err_pending_q;
  err_evt_t wr_err_q;
  logic wr_error;

  assign wr_error = wr_err_now.valid;

  logic rd_err_now;
  assign rd_err_now = rd_last && (rd_error || err_q[TxnIdxW'(rd_idx)]);

  always_comb begin
    err_evt_o = '0;
    if (rd_err_now) begin
      err_evt_o = '{
          valid: 1'b1,
          kind: ERR_AXI_READ,
          ctx: req_q[rd_idx].ctx,
          addr: {req_q[rd_idx].line, LineOffW'(0)}
      };
    end else if (wr_err_pending_q) begin
      err_evt_o = wr_err_q;
    end else if (wr_error) begin
      err_evt_o = wr_err_now;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_err_pending_q <= 1'b0;
      wr_err_q <= '0;
    end else begin
      wr_err_pending_q <= rd_err_now ? (wr_err_pending_q || wr_error) : (wr_err_pending_q && wr_error);
      if (wr_error && (rd_err_now ? !wr_err_pending_q : wr_err_pending_q)) begin
        wr_err_q <= wr_err_now;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks

  logic [GenCountW-1:0] busy_general;
  logic [GenCountW-1:0] used_total;
  logic write_during_read;
  always_comb begin
    busy_general = '0;
    used_total = '0;
    write_during_read = 1'b0;
    for (int unsigned e = 0; e < TxnGeneral; e++) begin
      busy_general = busy_general + GenCountW'(state_q[e] != TXN_FREE);
      if (wb_send_active && state_q[e] == TXN_FETCH && req_q[e].line == wb_send_line) begin
        write_during_read = 1'b1;
      end
    end
    for (int unsigned c = 0; c < NumCtx; c++) begin
      used_total = used_total + GenCountW'(used_q[c]);
    end
  end

  `TG_ASSERT(L2MshrUsedMatchesBusy, busy_general == used_total)
  `TG_ASSERT(L2MshrNoWriteDuringRead, !write_during_read)
  `TG_ASSERT(L2MshrAllocFree, alloc_valid_i |-> gen_free_any)
  `TG_ASSERT(
      L2MshrExclDoneWaits,
      excl_done_i |-> excl_done_txn_i < txn_id_t'(TxnGeneral) && state_q[excl_done_txn_i[TxnIdxW-1:0]] == TXN_EXCL)
  `TG_ASSERT(L2MshrExclIsAtomic,
             alloc_valid_i && alloc_state_i == TXN_HINV_WAIT |-> alloc_req_i.kind == OPK_ATOMIC)
  `TG_ASSERT(
      L2MshrFillForFetch,
      mem_rd_rsp_valid_i |-> mem_rd_rsp_i.txn < txn_id_t'(TxnGeneral) && state_q[rd_idx] == TXN_FETCH)
  for (genvar beat = 0; beat < AxiBeatsPerLine; beat++) begin : g_fill_checks
    `TG_ASSERT(L2MshrFillReadAfterBeat,
               fill_read_i && fill_we_q[beat] |-> fill_idx_i != fill_idx_q[beat])
  end
  `TG_ASSERT_ONEHOT0(L2MshrFillOneBeat, fill_we_q)
  `TG_ASSERT(L2MshrFillBeatOrder, mem_rd_rsp_valid_i |-> mem_rd_rsp_i.beat == beats_q[rd_idx])
  for (genvar e = 0; e < TxnGeneral; e++) begin : g_order_check
    `TG_ASSERT(L2MshrNotBehindItself, !ahead_q[e][e])
  end
  `TG_ASSERT(L2MshrErrNotLost, !(rd_err_now && wr_err_pending_q && wr_error))
  `TG_ASSERT_STABLE(L2MshrRdStable, mem_rd_valid_o, mem_rd_ready_i, mem_rd_o.txn)
  `TG_ASSERT_STABLE(L2MshrHinvAckStable, hinv_ack_valid_o, hinv_ack_ready_i, hinv_ack_id_o)

endmodule
