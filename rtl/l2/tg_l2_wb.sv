// L2 slice write-back buffer
//
// Each entry holds an evicted line's dirty sectors, its dirty owner and its
// valid sectors. A new entry links itself behind an earlier write-back of the
// same line and goes to memory only after that one's response, so a line
// never has two writes at AXI. Entries are sent in order as four 32-byte beats
// with strobes from the dirty mask, and a read miss may take a whole line back
// from here. The general entries of store victims, walks and range flushes
// count against the holder's QUOTA.WB, and a store that finds none free to
// it waits in its context's places until the write scheduler (tg_wfq) grants
// its context an entry, which stays kept for that context until its next
// message reaches S2. A walk or range step that finds none marks its context
// in the same way, and the entry granted for it is kept until the context's
// next step reaches S2. A read whose dirty victim found no entry waits in its
// park place instead and takes part in the same scheduler, which keeps an
// entry for it until its next try reaches S2. Every entry allocated charges
// its dirty owner's virtual time, reserved ones included.
module tg_l2_wb
  import tg_pkg::*;
  import tg_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Quotas, weights and regulator holds per context
    input logic [NumCtx-1:0][WbQuotaW-1:0] quota_i,
    input logic [NumCtx-1:0][ WeightW-1:0] weight_i,
    input logic [NumCtx-1:0]               hold_i,

    // Write scheduler: a store or step whose victim found no entry, the
    // context of the message or step in S2, and which contexts may take an
    // entry for a store or a step
    input  logic              sched_wait_i,
    input  logic              s2_input_i,
    input  ctx_t              s2_ctx_i,
    input  logic              s2_step_i,
    input  logic              step_wait_i,
    output logic [NumCtx-1:0] store_ok_o,
    output logic [NumCtx-1:0] step_ok_o,
    output logic [NumCtx-1:0] rel_ok_o,
    output logic [NumCtx-1:0] waiting_o,

    // Parked reads that wait for an entry for their dirty victims
    input  logic              s2_park_i,
    input  logic [NumCtx-1:0] read_wait_i,
    output logic [NumCtx-1:0] read_ok_o,
    output logic [NumCtx-1:0] read_kept_o,

    // Allocation in S2 and data in S3
    output logic                      wb_gen_avail_o,
    output logic                      wb_any_avail_o,
    output logic         [WbIdxW-1:0] wb_alloc_idx_o,
    input  logic                      wb_alloc_i,
    input  logic                      wb_alloc_reserved_i,
    input  logic                      wb_rel_store_i,
    input  logic                      wb_charged_i,
    input  logic                      wb_counted_i,
    input  line_addr_t                wb_line_i,
    input  ctx_t                      wb_owner_i,
    input  logic                      wb_multi_i,
    input  sector_mask_t              wb_dirty_i,
    input  sector_mask_t              wb_valid_i,
    input  logic                      wb_data_valid_i,
    input  logic         [WbIdxW-1:0] wb_data_idx_i,
    input  line_data_t                wb_data_i,

    // Reinstall read in S2
    input  logic                    wb_read_i,
    input  logic       [WbIdxW-1:0] wb_read_idx_i,
    output line_data_t              wb_read_data_o,

    // Same-line check for the line in S1
    input  line_addr_t              cam_line_i,
    output logic                    cam_wb_hit_o,
    output logic                    cam_wb_full_o,
    output logic       [WbIdxW-1:0] cam_wb_idx_o,

    // Memory writes
    output logic        mem_wr_valid_o,
    output mem_wr_req_t mem_wr_o,
    input  logic        mem_wr_ready_i,
    input  logic        mem_wr_rsp_valid_i,
    input  mem_wr_rsp_t mem_wr_rsp_i,

    // A write-back finished
    output logic                    free_valid_o,
    output logic       [WbIdxW-1:0] free_idx_o,
    output line_addr_t              free_line_o,
    output err_evt_t                free_err_o,

    // Entries in use and whose data they hold, for release snapshots
    output logic [L2WbEntries-1:0] used_o,
    output ctx_t [L2WbEntries-1:0] owner_o,
    output logic [L2WbEntries-1:0] multi_o,

    // Line being sent, and the read going out, for the same-line checks
    output logic       send_active_o,
    output line_addr_t send_line_o,
    input  logic       rd_valid_i,
    input  line_addr_t rd_line_i
);
  `include "tg_assert.svh"

  localparam int unsigned WbGeneral = L2WbEntries - L2WbReserved;

  wb_state_e [L2WbEntries-1:0] wb_state_q;
  line_addr_t [L2WbEntries-1:0] wb_line_q;
  logic wb_free_valid;
  logic [WbIdxW-1:0] wb_free_idx;

  assign wb_free_valid = mem_wr_rsp_valid_i;
  assign wb_free_idx = mem_wr_rsp_i.tag[WbIdxW-1:0];
  assign free_valid_o = wb_free_valid;
  assign free_idx_o = wb_free_idx;
  assign free_line_o = wb_line_q[wb_free_idx];

  ctx_t [L2WbEntries-1:0] wb_owner_q;
  logic [L2WbEntries-1:0] wb_multi_q;
  logic [L2WbEntries-1:0] wb_charged_q;
  sector_mask_t [L2WbEntries-1:0] wb_dirty_q;
  sector_mask_t [L2WbEntries-1:0] wb_valid_q;
  logic [L2WbEntries-1:0] wb_reserved_q;
  logic [L2WbEntries-1:0] wb_succ_q;
  logic [L2WbEntries-1:0][WbIdxW-1:0] wb_prev_q;
  logic [WbCountW-1:0] wb_general_used_q;
  logic [WbCountW-1:0] wb_reserved_used_q;
  logic wb_free_any;
  logic [L2WbEntries-1:0] wb_free;
  logic [L2WbEntries-1:0] wb_ready;
  logic use_reserved;
  logic [L2WbEntries-1:0] wb_check;
  logic wb_check_any;
  logic [WbIdxW-1:0] wb_check_idx;
  logic [L2WbEntries-1:0] wb_pred_match;
  logic wb_pred_any;
  logic [WbIdxW-1:0] wb_pred_idx;
  logic [L2WbEntries-1:0] wb_cam;
  logic send_push;
  logic send_fifo_ready;
  logic send_valid;
  logic send_pop;
  logic [WbIdxW-1:0] send_idx;
  logic [$clog2(L2WbEntries+1)-1:0] send_count;

  for (genvar w = 0; w < L2WbEntries; w++) begin : g_state
    assign wb_free[w]  = wb_state_q[w] == WB_FREE;
    assign wb_check[w] = wb_state_q[w] == WB_CHECK;
    assign wb_ready[w] = wb_state_q[w] == WB_READY;
  end

  assign wb_alloc_idx_o = WbIdxW'(lowest_set_index(PickMax'(wb_free)));
  assign wb_free_any = |wb_free;

  // A new entry links itself behind the last write-back of its line in the
  // cycle after allocation; allocations are two cycles apart, so only one
  // entry is ever being checked and every older one is already linked.
  assign wb_check_any = |wb_check;
  assign wb_check_idx = WbIdxW'(lowest_set_index(PickMax'(wb_check)));

  always_comb begin
    wb_pred_any = 1'b0;
    wb_pred_idx = '0;
    for (int entry = 0; entry < L2WbEntries; entry++) begin
      wb_pred_match[entry] = (wb_state_q[entry] == WB_PREV || wb_state_q[entry] == WB_READY
                              || wb_state_q[entry] == WB_BUSY)
          && !wb_succ_q[entry] && wb_line_q[entry] == wb_line_q[wb_check_idx]
          && !(wb_free_valid && wb_free_idx == WbIdxW'(entry));
      if (wb_pred_match[entry]) begin
        wb_pred_any = 1'b1;
        wb_pred_idx = WbIdxW'(entry);
      end
    end
  end

  // An entry whose predecessor has finished is queued when no check pushes
  logic wb_ready_any;
  logic [WbIdxW-1:0] wb_ready_idx;

  assign wb_ready_any = |wb_ready;
  assign wb_ready_idx = WbIdxW'(lowest_set_index(PickMax'(wb_ready)));

  logic wb_ready_push;
  assign wb_ready_push = wb_ready_any && !(wb_check_any && !wb_pred_any);
  assign send_push = (wb_check_any && !wb_pred_any) || wb_ready_push;

  tg_fifo #(
      .Depth(L2WbEntries),
      .T    (logic [WbIdxW-1:0])
  ) u_send_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (send_push),
      .in_ready_o (send_fifo_ready),
      .in_data_i  (wb_ready_push ? wb_ready_idx : wb_check_idx),
      .out_valid_o(send_valid),
      .out_ready_i(send_pop),
      .out_data_o (send_idx),
      .count_o    (send_count)
  );

  // Same-line checks for the pipeline
  for (genvar w = 0; w < L2WbEntries; w++) begin : g_wb_cam
    assign wb_cam[w] = wb_state_q[w] != WB_FREE && wb_line_q[w] == cam_line_i;
  end

  assign cam_wb_hit_o = |wb_cam;

  // A line with one write-back that holds every sector can be read back from
  // it; with two, the newer one may not be linked to the older yet, so we wait.
  logic wb_cam_single;
  assign wb_cam_single = (wb_cam != '0) && ((wb_cam & (wb_cam - 1'b1)) == '0);

  always_comb begin
    cam_wb_full_o = 1'b0;
    cam_wb_idx_o  = '0;
    for (int unsigned w = 0; w < L2WbEntries; w++) begin
      if (wb_cam[w] && wb_valid_q[w] == '1) begin
        cam_wb_full_o = wb_cam_single;
        cam_wb_idx_o  = WbIdxW'(w);
      end
    end
  end

  // S2 decides between a general and a reserved entry
  assign use_reserved = wb_alloc_reserved_i;

  // ---------------------------------------------------------------------------
  // Write scheduler

  logic [NumCtx-1:0][WbCountW-1:0] held_q;
  logic [NumCtx-1:0] wait_q;
  logic [NumCtx-1:0] kept_q;
  logic [NumCtx-1:0] step_wait_q;
  logic [NumCtx-1:0] step_kept_q;
  logic [NumCtx-1:0] read_kept_q;
  logic [L2WbEntries-1:0] wb_counted_q;
  ctx_t [L2WbEntries-1:0] wb_holder_q;
  logic [WbCountW-1:0] kept_count;
  logic [NumCtx-1:0] room;
  logic [NumCtx-1:0] open_now;
  logic [NumCtx-1:0] sched_eligible;
  // verilator lint_off UNUSEDSIGNAL
  // The scheduler's index output is used; its one-hot grant is not
  logic [NumCtx-1:0] sched_grant;
  // verilator lint_on UNUSEDSIGNAL
  ctx_t sched_ctx;
  logic sched_valid;
  logic sched_accept;
  logic sched_read;
  logic sched_step;
  logic step_done;
  logic alloc_general;
  logic alloc_counted;
  logic kept_release;
  logic step_kept_release;
  logic read_kept_release;
  logic free_counted;
  int open_next;
  logic reserved_open;
  logic [NumCtx-1:0] rel_held_q;
  logic [L2WbEntries-1:0] wb_rel_q;
  logic free_rel;

  always_comb begin
    kept_count = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      kept_count = kept_count + WbCountW'(kept_q[c]) + WbCountW'(step_kept_q[c])
          + WbCountW'(read_kept_q[c]);
    end
  end

  // A general entry kept for a granted context is not free to anyone else
  assign wb_gen_avail_o = wb_free_any && (wb_general_used_q + kept_count) < WbCountW'(WbGeneral);
  assign reserved_open  = wb_free_any && wb_reserved_used_q < WbCountW'(L2WbReserved);
  assign wb_any_avail_o = wb_gen_avail_o || reserved_open;

  // A quota of zero is refused by the registers; treat it as one
  for (genvar c = 0; c < NumCtx; c++) begin : g_room
    assign room[c] = (held_q[c] + WbCountW'(kept_q[c]) + WbCountW'(step_kept_q[c]))
        < WbCountW'(quota_i[c])
        || (quota_i[c] == '0 && held_q[c] == '0 && !kept_q[c] && !step_kept_q[c]);
    assign sched_eligible[c] = (((wait_q[c] || step_wait_q[c]) && room[c])
        || (read_wait_i[c] && !read_kept_q[c])) && !hold_i[c];
    assign open_now[c] = wb_gen_avail_o && room[c] && sched_eligible == '0;
    assign store_ok_o[c] = kept_q[c] || open_now[c];
    assign step_ok_o[c] = step_kept_q[c] || open_now[c];
    assign read_ok_o[c] = read_kept_q[c] || (wb_gen_avail_o && sched_eligible == '0);
    assign rel_ok_o[c] = reserved_open && !rel_held_q[c];
  end

  assign waiting_o = wait_q;
  assign alloc_general = wb_alloc_i && !use_reserved;
  assign alloc_counted = alloc_general && wb_counted_i;
  assign kept_release = s2_input_i && kept_q[s2_ctx_i];
  assign step_kept_release = s2_step_i && step_kept_q[s2_ctx_i];
  assign read_kept_release = s2_park_i && read_kept_q[s2_ctx_i];
  assign read_kept_o = read_kept_q;
  assign free_counted = wb_free_valid && wb_counted_q[wb_free_idx];

  // A grant keeps an entry that no allocation of this cycle can take. A
  // context's waiting store goes before its step, and both before its read.
  // A step grant is not taken while a step of the same context ends its wait
  // in S2 without needing one, because the walk may have no step left.
  assign open_next = int'(WbGeneral) - int'(wb_general_used_q) - int'(alloc_general)
      - int'(kept_count) + int'(kept_release) + int'(step_kept_release)
      + int'(read_kept_release);
  assign step_done = s2_step_i && !step_wait_i && s2_ctx_i == sched_ctx;
  assign sched_accept = sched_valid && open_next > 0 && !(sched_step && step_done);
  assign sched_read = !(wait_q[sched_ctx] && room[sched_ctx]) && !sched_step;
  assign sched_step = step_wait_q[sched_ctx] && room[sched_ctx] && !wait_q[sched_ctx];

  // A store's grant is charged nothing, because its entry is charged one line
  // to its dirty owner, mostly the store's own context, when it is allocated.
  // The dirty owner of a read's victim is another context, so we charge the
  // reader one line on its grant as well, which shares the entries between
  // waiting reads and stores by weight. Both charges land a cycle late,
  // because the allocation and the accept follow the regulator's grant.
  tg_wfq #(
      .N         (NumCtx),
      .WeightW   (WeightW),
      .BytesW    (8),
      .BeatBytes (32),
      .MaxBeats  (4),
      .LateAccept(1'b1),
      .LateCharge(1'b1)
  ) u_write_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .eligible_i    (sched_eligible),
      .waiting_i     ('0),
      .weight_i      (weight_i),
      .grant_valid_o (sched_valid),
      .grant_o       (sched_grant),
      .grant_ctx_o   (sched_ctx),
      .accept_i      (sched_accept),
      .accept_bytes_i(sched_read ? 8'(LineBytes) : 8'd0),
      .charge_valid_i(wb_alloc_i),
      .charge_ctx_i  (wb_owner_i),
      .charge_bytes_i(8'(LineBytes))
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      wait_q <= '0;
      kept_q <= '0;
      step_wait_q <= '0;
      step_kept_q <= '0;
      read_kept_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        held_q[c] <= held_q[c] + WbCountW'(alloc_counted && s2_ctx_i == ctx_t'(c))
            - WbCountW'(free_counted && wb_holder_q[wb_free_idx] == ctx_t'(c));
      end
      if (kept_release) begin
        kept_q[s2_ctx_i] <= 1'b0;
      end
      if (sched_wait_i) begin
        wait_q[s2_ctx_i] <= 1'b1;
      end
      if (sched_accept && !sched_read && !sched_step) begin
        wait_q[sched_ctx] <= 1'b0;
        kept_q[sched_ctx] <= 1'b1;
      end
      if (step_kept_release) begin
        step_kept_q[s2_ctx_i] <= 1'b0;
      end
      if (s2_step_i) begin
        step_wait_q[s2_ctx_i] <= step_wait_i;
      end
      if (sched_accept && sched_step) begin
        step_wait_q[sched_ctx] <= 1'b0;
        step_kept_q[sched_ctx] <= 1'b1;
      end
      if (read_kept_release) begin
        read_kept_q[s2_ctx_i] <= 1'b0;
      end
      if (sched_accept && sched_read) begin
        read_kept_q[sched_ctx] <= 1'b1;
      end
    end
  end

  // One reserved entry per context for release-flagged stores
  assign free_rel = wb_free_valid && wb_rel_q[wb_free_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_held_q <= '0;
      wb_rel_q   <= '0;
    end else begin
      if (free_rel) begin
        rel_held_q[wb_holder_q[wb_free_idx]] <= 1'b0;
        wb_rel_q[wb_free_idx] <= 1'b0;
      end
      if (wb_alloc_i && wb_rel_store_i) begin
        rel_held_q[s2_ctx_i] <= 1'b1;
        wb_rel_q[wb_alloc_idx_o] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_state_q <= '{default: WB_FREE};
      wb_succ_q <= '0;
      wb_reserved_q <= '0;
      wb_prev_q <= '0;
      wb_general_used_q <= '0;
      wb_reserved_used_q <= '0;
    end else begin
      if (wb_alloc_i) begin
        wb_state_q[wb_alloc_idx_o] <= WB_CHECK;
        wb_succ_q[wb_alloc_idx_o] <= 1'b0;
        wb_reserved_q[wb_alloc_idx_o] <= use_reserved;
      end
      if (wb_check_any) begin
        if (wb_pred_any) begin
          wb_state_q[wb_check_idx] <= WB_PREV;
          wb_prev_q[wb_check_idx]  <= wb_pred_idx;
          wb_succ_q[wb_pred_idx]   <= 1'b1;
        end else begin
          wb_state_q[wb_check_idx] <= WB_BUSY;
        end
      end
      if (wb_ready_push) begin
        wb_state_q[wb_ready_idx] <= WB_BUSY;
      end
      if (wb_free_valid) begin
        wb_state_q[wb_free_idx] <= WB_FREE;
        // The successor may go now
        for (int unsigned w = 0; w < L2WbEntries; w++) begin
          if (wb_state_q[w] == WB_PREV && wb_prev_q[w] == wb_free_idx) begin
            wb_state_q[w] <= WB_READY;
          end
        end
      end
      wb_general_used_q <= wb_general_used_q
          + WbCountW'(wb_alloc_i && !use_reserved)
          - WbCountW'(wb_free_valid && !wb_reserved_q[wb_free_idx]);
      wb_reserved_used_q <= wb_reserved_used_q
          + WbCountW'(wb_alloc_i && use_reserved)
          - WbCountW'(wb_free_valid && wb_reserved_q[wb_free_idx]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_alloc_i) begin
      wb_line_q[wb_alloc_idx_o] <= wb_line_i;
      wb_owner_q[wb_alloc_idx_o] <= wb_owner_i;
      wb_multi_q[wb_alloc_idx_o] <= wb_multi_i;
      wb_charged_q[wb_alloc_idx_o] <= wb_charged_i;
      wb_counted_q[wb_alloc_idx_o] <= alloc_counted;
      wb_holder_q[wb_alloc_idx_o] <= s2_ctx_i;
      wb_dirty_q[wb_alloc_idx_o] <= wb_dirty_i;
      wb_valid_q[wb_alloc_idx_o] <= wb_valid_i;
    end
  end

  // Write-back data and the beat sequencer
  logic [LineBits-1:0] wb_rdata;
  logic send_read_q;
  logic sending_q;
  logic [1:0] send_beat_q;
  logic [WbIdxW-1:0] send_entry_q;
  line_data_t send_line_q;
  line_mask_t send_bytes;

  // A reinstall read from the pipeline has the read port first
  assign send_pop = send_valid && !send_read_q && !sending_q && !wb_read_i;

  tg_ram_1r1w #(
      .Depth(L2WbEntries),
      .Width(LineBits)
  ) u_wb_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (send_pop || wb_read_i),
      .raddr_i(wb_read_i ? wb_read_idx_i : send_idx),
      .rdata_o(wb_rdata),
      .we_i   (wb_data_valid_i),
      .waddr_i(wb_data_idx_i),
      .wdata_i(wb_data_i),
      .wmask_i('1)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_read_q <= 1'b0;
      sending_q <= 1'b0;
      send_beat_q <= '0;
      send_entry_q <= '0;
    end else begin
      send_read_q <= send_pop;
      if (send_pop) begin
        send_entry_q <= send_idx;
      end
      if (send_read_q) begin
        sending_q   <= 1'b1;
        send_beat_q <= '0;
      end else if (sending_q && mem_wr_ready_i) begin
        send_beat_q <= send_beat_q + 1'b1;
        if (send_beat_q == 2'(AxiBeatsPerLine - 1)) begin
          sending_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_read_q) begin
      send_line_q <= wb_rdata;
    end
  end

  assign send_bytes = bytes_of(wb_dirty_q[send_entry_q]);
  assign wb_read_data_o = wb_rdata;
  assign mem_wr_valid_o = sending_q;
  assign mem_wr_o = '{
          line: wb_line_q[send_entry_q],
          ctx: wb_owner_q[send_entry_q],
          tag: mem_tag_t'(send_entry_q),
          excl: 1'b0,
          charged: wb_charged_q[send_entry_q],
          beat: send_beat_q,
          last: send_beat_q == 2'(AxiBeatsPerLine - 1),
          data: send_line_q[AxiDataW*send_beat_q+:AxiDataW],
          strb: send_bytes[AxiStrbW*send_beat_q+:AxiStrbW]
      };

  // A write error is reported with the line and its dirty owner
  assign free_err_o = '{
          valid:
          mem_wr_rsp_valid_i
          && (
          mem_wr_rsp_i.resp == AXI_SLVERR || mem_wr_rsp_i.resp == AXI_DECERR
          ),
          kind: ERR_AXI_WRITE,
          ctx: wb_owner_q[wb_free_idx],
          addr: {wb_line_q[wb_free_idx], LineOffW'(0)}
      };

  for (genvar w = 0; w < L2WbEntries; w++) begin : g_used
    assign used_o[w] = wb_state_q[w] != WB_FREE;
  end
  assign owner_o = wb_owner_q;
  assign multi_o = wb_multi_q;

  assign send_active_o = sending_q;
  assign send_line_o = wb_line_q[send_entry_q];

  // Lines with a write on its way to memory, for the same-line invariants
  logic [L2WbEntries-1:0] wb_cam_send;
  logic read_line_in_wb;
  always_comb begin
    read_line_in_wb = 1'b0;
    for (int unsigned w = 0; w < L2WbEntries; w++) begin
      wb_cam_send[w] = wb_state_q[w] == WB_BUSY && wb_line_q[w] == wb_line_q[send_entry_q];
      if (wb_state_q[w] == WB_BUSY && wb_line_q[w] == rd_line_i) begin
        read_line_in_wb = 1'b1;
      end
    end
  end

  `TG_ASSERT(L2WbAllocFree, wb_alloc_i |-> wb_free_any)
  `TG_ASSERT(
      L2WbCounts,
      wb_general_used_q <= WbCountW'(WbGeneral) && wb_reserved_used_q <= WbCountW'(L2WbReserved))
  `TG_ASSERT(
      L2WbRspBusy,
      mem_wr_rsp_valid_i |-> mem_wr_rsp_i.tag < mem_tag_t'(L2WbEntries) && wb_state_q[wb_free_idx] == WB_BUSY)
  `TG_ASSERT(L2WbStrobesDirty,
             mem_wr_valid_o |-> (mem_wr_o.strb & ~send_bytes[AxiStrbW*send_beat_q+:AxiStrbW]) == '0)
  `TG_ASSERT(L2WbOneWritePerLine, sending_q |-> $onehot(wb_cam_send))
  `TG_ASSERT(L2WbNoReadDuringWrite, rd_valid_i |-> !read_line_in_wb)
  `TG_ASSERT_ONEHOT0(L2WbOneCheck, wb_check)
  for (genvar w = 0; w < L2WbEntries; w++) begin : g_wb_chain
    `TG_ASSERT(L2WbChainLive,
               wb_state_q[w] == WB_PREV |-> wb_state_q[wb_prev_q[w]] != WB_FREE
                              && wb_line_q[wb_prev_q[w]] == wb_line_q[w])
  end
  `TG_ASSERT(L2WbSendFifoRoom, send_push |-> send_fifo_ready && int'(send_count) < L2WbEntries)
  `TG_ASSERT_STABLE(L2WbWrStable, mem_wr_valid_o, mem_wr_ready_i, mem_wr_o)

  // Write scheduler
  logic [WbCountW-1:0] held_total;
  logic [WbCountW-1:0] counted_used;
  always_comb begin
    held_total   = '0;
    counted_used = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      held_total = held_total + held_q[c];
    end
    for (int unsigned w = 0; w < L2WbEntries; w++) begin
      counted_used = counted_used + WbCountW'(wb_state_q[w] != WB_FREE && wb_counted_q[w]);
    end
  end

  `TG_ASSERT(L2WbCountedGeneral, wb_alloc_i && wb_counted_i |-> !use_reserved)
  `TG_ASSERT(L2WbReservedOpen, wb_alloc_i && use_reserved |-> reserved_open)
  `TG_ASSERT(L2WbRelStoreReserved,
             wb_alloc_i && wb_rel_store_i |-> use_reserved && !rel_held_q[s2_ctx_i])
  `TG_ASSERT(L2WbRelHeldMatches, $countones(rel_held_q) == $countones(wb_rel_q))
  `TG_ASSERT(L2WbKeptFits, (wb_general_used_q + kept_count) <= WbCountW'(WbGeneral))
  `TG_ASSERT(L2WbHeldMatches, held_total == counted_used)
  `TG_ASSERT(L2WbWaitOrKept, (wait_q & kept_q) == '0)
  `TG_ASSERT(L2WbKeptStoreGoes, sched_wait_i |-> !kept_q[s2_ctx_i])
  `TG_ASSERT(L2WbWaitFromInput, sched_wait_i |-> s2_input_i && !step_wait_i)
  `TG_ASSERT(L2WbStepWaitFromStep, step_wait_i |-> s2_step_i && !step_kept_q[s2_ctx_i])
  `TG_ASSERT(L2WbStepWaitOrKept, (step_wait_q & step_kept_q) == '0)
  `TG_ASSERT(L2WbStepWithLeave, alloc_general && s2_step_i |-> step_ok_o[s2_ctx_i])
  `TG_ASSERT(L2WbCountedWithinQuota,
             alloc_counted |-> room[s2_ctx_i] || kept_q[s2_ctx_i] || step_kept_q[s2_ctx_i])
  `TG_ASSERT(L2WbReadOrStoreWaits, (read_wait_i & wait_q) == '0)
  `TG_ASSERT(L2WbReadKeptWaits, (read_kept_q & ~read_wait_i) == '0)
  `TG_ASSERT(L2WbReadKeepWaiting, sched_accept && sched_read |-> read_wait_i[sched_ctx] && !read_kept_q[sched_ctx])
  `TG_ASSERT(L2WbKeptWithinGeneral, int'(wb_general_used_q) + int'(kept_count) <= int'(WbGeneral))

endmodule
