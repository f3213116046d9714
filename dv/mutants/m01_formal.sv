// Formal harness of mutant m01: the sync request unit and the sync engine
module tg_m01_formal
  import tg_pkg::*;
  import tg_l1_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Coalescer and pipeline
    input logic                           coal_sync_valid_i,
    input sync_req_t                      coal_sync_i,
    input ctx_mask_t                      coal_busy_i,
    input sys_place_t [NumWave-1:0]       wave_place_i,
    input ctx_mask_t                      reads_busy_i,
    input ctx_mask_t                      writes_busy_i,
    input logic                           lreq_valid_i,
    input logic                           lreq_take_i,
    input logic                           p1_leave_i,
    input logic                           p4_leave_i,
    input logic                           sync_want_i,
    input lreq_t                          p4_req_i,
    input logic                           send_ready_i,
    input logic                           rsp_valid_i,
    input rsp_hdr_t                       rsp_hdr_i,
    input logic                           done_taken_i,
    input logic       [NumWave-1:0][23:0] release_start_i,

    // Write side of the sync engine
    input logic                          wr_issue_valid_i,
    input wr_issue_t                     wr_issue_i,
    input logic                          wt_count_valid_i,
    input ctx_t                          wt_count_ctx_i,
    input epoch_t                        wt_count_epoch_i,
    input logic                          wr_ack_valid_i,
    input ctx_t                          wr_ack_ctx_i,
    input epoch_t                        wr_ack_epoch_i,
    input logic      [L1MissEntries-1:0] miss_busy_i,
    input ctx_t      [L1MissEntries-1:0] miss_ctx_i,
    input logic      [L1MissEntries-1:0] miss_free_i,
    input logic      [    InvCountW-1:0] inv_enq_count_i,
    input logic      [    InvCountW-1:0] inv_deq_count_i,
    input logic                          atomic_done_valid_i,
    input wave_t                         atomic_done_wave_i,
    input ctx_mask_t                     marker_placed_i,
    input ctx_mask_t                     lines_done_i,
    input logic                          range_flush_valid_i,
    input ctx_t                          range_flush_ctx_i
);
  logic coal_sync_ready, sync_take;
  logic sync_req_valid, sync_req_ready, sync_done_valid;
  sync_req_t  sync_req;
  sync_done_t sync_done;
  rel_evt_t   rel_evt;

  // verilator lint_off PINCONNECTEMPTY
  tg_l1_syncreq u_syncreq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cu_id_i           ('0),
      .coal_sync_valid_i (coal_sync_valid_i),
      .coal_sync_ready_o (coal_sync_ready),
      .coal_sync_i       (coal_sync_i),
      .coal_busy_i       (coal_busy_i),
      .sync_clear_valid_o(),
      .sync_clear_wave_o (),
      .wave_place_i      (wave_place_i),
      .reads_busy_i      (reads_busy_i),
      .writes_busy_i     (writes_busy_i),
      .lreq_valid_i      (lreq_valid_i),
      .lreq_take_i       (lreq_take_i),
      .p1_leave_i        (p1_leave_i),
      .p4_leave_i        (p4_leave_i),
      .sync_want_i       (sync_want_i),
      .p4_req_i          (p4_req_i),
      .sync_take_o       (sync_take),
      .sync_req_valid_o  (sync_req_valid),
      .sync_req_ready_i  (sync_req_ready),
      .sync_req_o        (sync_req),
      .sync_done_valid_i (sync_done_valid),
      .sync_done_i       (sync_done),
      .sync_rel_evt_i    (rel_evt),
      .send_valid_o      (),
      .send_ctx_o        (),
      .send_flit_o       (),
      .send_ready_i      (send_ready_i),
      .rsp_valid_i       (rsp_valid_i),
      .rsp_hdr_i         (rsp_hdr_i),
      .done_beat_o       (),
      .done_info_o       (),
      .done_empty_o      (),
      .done_taken_i      (done_taken_i),
      .release_start_i   (release_start_i)
  );

  tg_sync u_sync (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .sync_req_valid_i   (sync_req_valid),
      .sync_req_ready_o   (sync_req_ready),
      .sync_req_i         (sync_req),
      .sync_done_valid_o  (sync_done_valid),
      .sync_done_o        (sync_done),
      .wr_issue_valid_i   (wr_issue_valid_i),
      .wr_issue_i         (wr_issue_i),
      .wt_count_valid_i   (wt_count_valid_i),
      .wt_count_ctx_i     (wt_count_ctx_i),
      .wt_count_epoch_i   (wt_count_epoch_i),
      .open_epoch_o       (),
      .wr_ack_valid_i     (wr_ack_valid_i),
      .wr_ack_ctx_i       (wr_ack_ctx_i),
      .wr_ack_epoch_i     (wr_ack_epoch_i),
      .miss_busy_i        (miss_busy_i),
      .miss_ctx_i         (miss_ctx_i),
      .miss_free_i        (miss_free_i),
      .inv_enq_count_i    (inv_enq_count_i),
      .inv_deq_count_i    (inv_deq_count_i),
      .atomic_done_valid_i(atomic_done_valid_i),
      .atomic_done_wave_i (atomic_done_wave_i),
      .marker_req_o       (),
      .marker_placed_i    (marker_placed_i),
      .lines_done_i       (lines_done_i),
      .range_flush_valid_i(range_flush_valid_i),
      .range_flush_ctx_i  (range_flush_ctx_i),
      .range_flush_done_o (),
      .rel_evt_o          (rel_evt),
      .wr_pending_o       ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Reset in the first cycle only
  logic started_q;

  tg_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o(started_q)
  );

  // Wavefronts with a synchronization between its take by the request unit
  // and its completion in the engine
  logic [NumWave-1:0] open_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      if (sync_done_valid) open_q[sync_done.wave] <= 1'b0;
      if (coal_sync_valid_i && coal_sync_ready) open_q[coal_sync_i.wave] <= 1'b1;
      if (sync_take) open_q[p4_req_i.wave] <= 1'b1;
    end
  end

  // Wait-count contract: a wavefront offers no synchronization while its
  // previous one is open, and the coalescer and P4 never offer the same one
  always_comb begin
    assume (!coal_sync_valid_i || !open_q[coal_sync_i.wave]);
    assume (!sync_want_i || !open_q[p4_req_i.wave]);
    assume (!sync_want_i || !coal_sync_valid_i || p4_req_i.wave != coal_sync_i.wave);
  end

  // The waiting request finds the engine ready, so the ready term of its take
  // is redundant
  always_comb begin
    if (started_q && rst_ni) begin
      if (u_syncreq.wait_valid_q && u_syncreq.coal_owns_sync && !u_syncreq.coal_sync_hold) begin
        assert (sync_req_ready);
      end

      // Invariants for the induction
      if (u_syncreq.wait_valid_q) begin
        assert (u_sync.ready_enable_q);
        assert (!u_sync.busy_q[u_syncreq.wait_q.wave]);
      end
      if (u_sync.out_valid_q) assert (u_sync.busy_q[u_sync.out_wave_q]);
      for (int unsigned wave = 0; wave < NumWave; wave++) begin
        assert (open_q[wave] == (u_sync.busy_q[wave] ||
            (u_syncreq.wait_valid_q && u_syncreq.wait_q.wave == wave_t'(wave))));
      end
    end
  end

  // Cases reached: the waiting request enters the engine, P4 takes the engine
  // while a request waits, and a wavefront's second request follows its first
  // completion
  logic done_again_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_again_q <= 1'b0;
    end else if (sync_done_valid && sync_done.wave == '0) begin
      done_again_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      cover (u_syncreq.wait_take);
      cover (u_syncreq.wait_valid_q && sync_take);
      cover (u_syncreq.wait_take && done_again_q && u_syncreq.wait_q.wave == '0);
    end
  end

endmodule
