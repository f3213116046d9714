// L1 write path: the write-combining cache and the synchronization engine
module tg_l1_write
  import tg_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Part of the unit's parameter set; the write path does not depend on it.
    parameter int unsigned NumSlice = 8
    // verilator lint_on UNUSEDPARAM
) (
    input logic   clk_i,
    input logic   rst_ni,
    input cu_id_t cu_id_i,
    // verilator lint_off UNUSEDSIGNAL
    // Modes are read once write-through and streaming modes are built.
    input cfg_t   cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    // Write-cache requests from the pipeline, served in order
    input  logic    wc_req_valid_i,
    output logic    wc_req_ready_o,
    input  wc_req_t wc_req_i,
    input  logic    wc_system_i,
    input  logic    wc_rel_i,
    output logic    wc_rsp_valid_o,
    output wc_rsp_t wc_rsp_o,

    // Write-cache lines promised to stores leaving the coalescer
    input  logic      promise_valid_i,
    input  ctx_t      promise_ctx_i,
    input  ctx_mask_t evict_req_i,
    output ctx_mask_t store_room_o,

    // Write-through
    output ctx_mask_t  wt_busy_o,
    output logic       wt_start_valid_o,
    output line_addr_t wt_start_line_o,
    output ctx_t       wt_start_ctx_o,
    input  ctx_mask_t  wt_room_i,
    output logic       wt_flit_valid_o,
    input  logic       wt_flit_ready_i,
    output req_flit_t  wt_flit_o,

    // Synchronization
    input  logic       sync_req_valid_i,
    output logic       sync_req_ready_o,
    input  sync_req_t  sync_req_i,
    output logic       sync_done_valid_o,
    output sync_done_t sync_done_o,

    // Writes the pipeline issues itself
    input  logic                   wr_issue_valid_i,
    input  wr_issue_t              wr_issue_i,
    output epoch_t    [NumCtx-1:0] open_epoch_o,

    // Write and atomic acknowledgments
    input logic    wr_ack_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The line of an acknowledgment is not needed for counting.
    input wr_ack_t wr_ack_i,
    // verilator lint_on UNUSEDSIGNAL

    // Miss entries, for read drains
    input logic [L1MissEntries-1:0] miss_busy_i,
    input ctx_t [L1MissEntries-1:0] miss_ctx_i,
    input logic [L1MissEntries-1:0] miss_free_i,
    input logic                     atomic_done_valid_i,
    input wave_t                    atomic_done_wave_i,

    // Invalidation queue, for acquires
    input logic [InvCountW-1:0] inv_enq_count_i,
    input logic [InvCountW-1:0] inv_deq_count_i,

    // Range flush
    input  logic range_flush_valid_i,
    input  ctx_t range_flush_ctx_i,
    output logic range_flush_done_o,

    output rel_evt_t rel_evt_o,

    // The context holds a line or waits for a write acknowledgment
    output ctx_mask_t ctx_busy_o
);

  epoch_t [NumCtx-1:0] open_epoch;
  logic wt_count_valid;
  ctx_t wt_count_ctx;
  epoch_t wt_count_epoch;
  ctx_mask_t marker_req;
  ctx_mask_t marker_placed;
  ctx_mask_t lines_done;
  ctx_mask_t lines_held;
  ctx_mask_t writes_pending;

  tg_l1wr u_l1wr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cu_id_i         (cu_id_i),
      .wc_req_valid_i  (wc_req_valid_i),
      .wc_req_ready_o  (wc_req_ready_o),
      .wc_req_i        (wc_req_i),
      .wc_system_i     (wc_system_i),
      .wc_rel_i        (wc_rel_i),
      .wc_rsp_valid_o  (wc_rsp_valid_o),
      .wc_rsp_o        (wc_rsp_o),
      .promise_valid_i (promise_valid_i),
      .promise_ctx_i   (promise_ctx_i),
      .evict_req_i     (evict_req_i),
      .store_room_o    (store_room_o),
      .wt_busy_o       (wt_busy_o),
      .wt_start_valid_o(wt_start_valid_o),
      .wt_start_line_o (wt_start_line_o),
      .wt_start_ctx_o  (wt_start_ctx_o),
      .wt_room_i       (wt_room_i),
      .wt_flit_valid_o (wt_flit_valid_o),
      .wt_flit_ready_i (wt_flit_ready_i),
      .wt_flit_o       (wt_flit_o),
      .open_epoch_i    (open_epoch),
      .wt_count_valid_o(wt_count_valid),
      .wt_count_ctx_o  (wt_count_ctx),
      .wt_count_epoch_o(wt_count_epoch),
      .marker_req_i    (marker_req),
      .marker_placed_o (marker_placed),
      .lines_done_o    (lines_done),
      .held_o          (lines_held)
  );

  tg_sync u_sync (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sync_req_valid_i (sync_req_valid_i),
      .sync_req_ready_o (sync_req_ready_o),
      .sync_req_i       (sync_req_i),
      .sync_done_valid_o(sync_done_valid_o),
      .sync_done_o      (sync_done_o),
      .wr_issue_valid_i (wr_issue_valid_i),
      .wr_issue_i       (wr_issue_i),
      .wt_count_valid_i (wt_count_valid),
      .wt_count_ctx_i   (wt_count_ctx),
      .wt_count_epoch_i (wt_count_epoch),
      .open_epoch_o     (open_epoch),
      .wr_ack_valid_i   (wr_ack_valid_i),
      .wr_ack_ctx_i     (wr_ack_i.ctx),
      .wr_ack_epoch_i   (wr_ack_i.epoch),
      .miss_busy_i      (miss_busy_i),
      .miss_ctx_i       (miss_ctx_i),
      .miss_free_i      (miss_free_i),
      .atomic_done_valid_i(atomic_done_valid_i),
      .atomic_done_wave_i (atomic_done_wave_i),
      .inv_enq_count_i  (inv_enq_count_i),
      .inv_deq_count_i  (inv_deq_count_i),
      .marker_req_o     (marker_req),
      .marker_placed_i  (marker_placed),
      .lines_done_i     (lines_done),
      .range_flush_valid_i(range_flush_valid_i),
      .range_flush_ctx_i  (range_flush_ctx_i),
      .range_flush_done_o (range_flush_done_o),
      .rel_evt_o        (rel_evt_o),
      .wr_pending_o     (writes_pending)
  );

  assign ctx_busy_o   = lines_held | writes_pending;

  assign open_epoch_o = open_epoch;

endmodule
