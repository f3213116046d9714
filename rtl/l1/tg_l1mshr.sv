// Miss entries of one L1: 32 entries of up to 8 subentries, each with its own
// 128-byte line buffer, so every response beat is accepted on arrival. Entries
// are reserved per context before a request enters the pipeline, queued per
// context until their READ or ATOMIC message can go, filled by response beats,
// then drained by the fill engine, which installs the line through a pipeline
// slot, or drops the read-cache copy when it may not install, and delivers one
// subentry per cycle. Probes, write-through starts and
// atomics close entries; the write-status table keeps a read that may pass
// this CU's own write from installing.
module tg_l1mshr
  import tg_pkg::*;
  import tg_l1_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input cu_id_t cu_id_i,

    // Per-context reservation before the pipeline
    input  logic [NumCtx-1:0][MissCountW-1:0] miss_cap_i,
    input  logic [NumCtx-1:0][   WeightW-1:0] weight_i,
    // Contexts whose loads never use the read cache
    input  logic [NumCtx-1:0]                 streaming_i,
    output logic [NumCtx-1:0]                 can_reserve_o,
    // Room for every chunk of an atomic line at once, and a line that waits
    // for it in the coalescer
    output logic [NumCtx-1:0]                 can_reserve_group_o,
    input  logic                              reserve_i,
    input  ctx_t                              reserve_ctx_i,
    input  logic                              reserve_group_i,
    input  logic                              group_want_i,
    input  logic                              unreserve_i,
    input  ctx_t                              unreserve_ctx_i,
    // A non-last atomic chunk waits in the coalescer's output register
    input  logic                              chunk_more_i,
    input  ctx_t                              chunk_ctx_i,
    // Contexts that the CU may issue
    input  logic [NumCtx-1:0]                 ready_i,

    // Line compare for the pipeline
    input  line_addr_t cam_line_i,
    output miss_vec_t  cam_eq_o,
    // Second compare, for the store group leaving the coalescer
    input  line_addr_t store_line_i,
    output miss_vec_t  store_eq_o,

    // Live state for the allocation stage
    output miss_vec_t busy_o,
    output miss_vec_t open_o,
    output miss_vec_t install_o,
    output miss_vec_t full_o,
    output miss_vec_t close_now_o,
    output miss_vec_t unsent_o,
    output miss_vec_t grp_open_o,
    output ctx_t [L1MissEntries-1:0] ctx_o,
    output l1_id_t free_id_o,

    // Allocation and merge
    input logic          alloc_i,
    input ctx_t          alloc_ctx_i,
    input line_addr_t    alloc_line_i,
    input logic          alloc_atomic_i,
    input logic          alloc_acq_i,
    input logic          alloc_install_i,
    input logic          alloc_grp_first_i,
    input logic          alloc_grp_last_i,
    input l1_id_t        alloc_grp_head_i,
    input atom_payload_t alloc_payload_i,
    input logic          merge_i,
    input l1_id_t        merge_id_i,
    input sub_t          sub_i,

    // Closing by atomics, probes and write-through starts
    input miss_vec_t  atomic_close_i,
    input logic       probe_cam_valid_i,
    input line_addr_t probe_cam_line_i,
    input logic       wt_cam_valid_i,
    input logic       close_all_i,
    input line_addr_t wt_cam_line_i,

    // Write-status table
    input  logic       wst_insert_i,
    input  line_addr_t wst_insert_line_i,
    input  logic       wst_ack_i,
    input  line_addr_t wst_ack_line_i,
    input  line_addr_t wst_lookup_line_i,
    output logic       wst_hit_o,

    // Message sending, held while the context writes a line through
    input  ctx_mask_t                    wt_busy_i,
    input  ctx_mask_t                    room_i,
    input  ctx_mask_t                    wt_mid_i,
    input  epoch_t    [      NumCtx-1:0] open_epoch_i,
    output logic                         send_valid_o,
    output ctx_t                         send_ctx_o,
    output logic                         send_two_o,
    output req_flit_t [BeatsPerLine-1:0] send_flit_o,
    input  logic                         send_ready_i,
    output logic                         wr_issue_valid_o,
    output wr_issue_t                    wr_issue_o,

    // Responses
    input  logic                     rsp_valid_i,
    input  rsp_flit_t                rsp_flit_i,
    input  logic                     probe_apply_i,
    input  logic      [AcqWaitW-1:0] inv_pending_i,
    output logic                     atom_ack_valid_o,
    output wr_ack_t                  atom_ack_o,

    // Fill install through the pipeline
    output logic       inst_req_o,
    output l1_id_t     inst_id_o,
    output line_addr_t inst_line_o,
    output logic       inst_ok_o,
    input  logic       inst_take_i,
    input  logic       inst_done_i,
    output line_data_t fill_data_o,

    // Delivery to the response former
    output logic       dlv_valid_o,
    input  logic       dlv_ready_i,
    output beat_info_t dlv_info_o,

    output miss_vec_t                     miss_busy_o,
    output ctx_t      [L1MissEntries-1:0] miss_ctx_o,
    output miss_vec_t                     miss_free_o
);
  `include "tg_assert.svh"

  // Lowest set entry, 0 for none, through the carry of an add rather than a
  // chain of priority muxes
  function automatic l1_id_t lowest_id(miss_vec_t vec);
    miss_vec_t first;
    l1_id_t id;
    first = vec & (~vec + 1'b1);
    id = '0;
    for (int unsigned position = 0; position < L1MissEntries; position++) begin
      if (first[position]) id |= l1_id_t'(position);
    end
    return id;
  endfunction

  function automatic l1_id_t onehot_id(miss_vec_t onehot);
    l1_id_t id;
    id = '0;
    for (int unsigned position = 0; position < L1MissEntries; position++) begin
      if (onehot[position]) id |= l1_id_t'(position);
    end
    return id;
  endfunction

  // Entry state
  miss_vec_t busy_q, open_q, install_q, atomic_q, acq_q, filled_q, err_q, sc_fail_q, unsent_q;
  line_addr_t [L1MissEntries-1:0] line_q;
  ctx_t [L1MissEntries-1:0] ctx_q;
  logic [L1MissEntries-1:0][SubIdxW:0] subs_q;
  logic [L1MissEntries-1:0][AcqWaitW-1:0] acq_wait_q;
  epoch_t [L1MissEntries-1:0] epoch_q;

  // Atomic groups: the chunks of one atomic line leave as messages of their
  // own and share one response beat. The head counts chunks without a result
  // and closes when the last chunk is in. The chunks are sent once the head
  // is closed, and each takes its own result. The group is delivered, head
  // first, once the head is closed and complete.
  localparam int unsigned GrpCountW = 3;
  miss_vec_t grp_open_q, grp_has_next_q;
  l1_id_t [L1MissEntries-1:0] grp_head_q, grp_next_q, grp_tail_q;
  logic [L1MissEntries-1:0][GrpCountW-1:0] grp_pending_q;
  // Sent and not yet answered. A chunk of a delivered head can outlive it, so
  // only chunks still waiting take a result beat.
  miss_vec_t waiting_q;
  miss_vec_t fill_ready;
  logic chain_valid_q;
  l1_id_t chain_id_q;
  miss_vec_t probe_close_q, wt_close_q, close_now;
  miss_vec_t free_now;
  l1_id_t free_id;

  always_comb begin
    for (int unsigned entry = 0; entry < L1MissEntries; entry++) begin
      cam_eq_o[entry] = busy_q[entry] && line_q[entry] == cam_line_i;
      store_eq_o[entry] = busy_q[entry] && line_q[entry] == store_line_i;
      full_o[entry] = subs_q[entry] == (SubIdxW + 1)'(L1SubEntries);
    end
  end

  assign close_now = (probe_close_q | wt_close_q | atomic_close_i) & busy_q;
  assign close_now_o = close_now;
  assign unsent_o = unsent_q;
  assign grp_open_o = grp_open_q;
  assign busy_o = busy_q;
  assign open_o = open_q;
  assign install_o = install_q;
  assign ctx_o = ctx_q;
  assign free_id = lowest_id(~busy_q);
  assign free_id_o = free_id;
  assign miss_busy_o = busy_q;
  assign miss_ctx_o = ctx_q;
  assign miss_free_o = free_now;

  // Reservations
  tg_l1mshr_grant u_grant (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .miss_cap_i         (miss_cap_i),
      .weight_i           (weight_i),
      .can_reserve_o      (can_reserve_o),
      .can_reserve_group_o(can_reserve_group_o),
      .reserve_i          (reserve_i),
      .reserve_ctx_i      (reserve_ctx_i),
      .reserve_group_i    (reserve_group_i),
      .group_want_i       (group_want_i),
      .unreserve_i        (unreserve_i),
      .unreserve_ctx_i    (unreserve_ctx_i),
      .chunk_more_i       (chunk_more_i),
      .chunk_ctx_i        (chunk_ctx_i),
      .ready_i            (ready_i),
      .busy_i             (busy_q),
      .free_i             (free_now),
      .entry_ctx_i        (ctx_q)
  );

  // Write-status table. Every chunk is acknowledged, so every chunk counts.
  logic atomic_alloc;

  assign atomic_alloc = alloc_i && alloc_atomic_i;

  tg_l1mshr_wst u_wst (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .insert_i     (wst_insert_i),
      .insert_line_i(wst_insert_line_i),
      .atomic_i     (atomic_alloc),
      .atomic_line_i(alloc_line_i),
      .ack_i        (wst_ack_i),
      .ack_line_i   (wst_ack_line_i),
      .lookup_line_i(wst_lookup_line_i),
      .hit_o        (wst_hit_o)
  );

  // Message sending
  logic a_take;
  l1_id_t a_id, b_id;

  tg_l1mshr_send u_send (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cu_id_i         (cu_id_i),
      .alloc_i         (alloc_i),
      .alloc_ctx_i     (alloc_ctx_i),
      .alloc_id_i      (free_id),
      .payload_write_i (atomic_alloc),
      .alloc_payload_i (alloc_payload_i),
      .atomic_i        (atomic_q),
      .line_i          (line_q),
      .grp_open_i      (grp_open_q),
      .grp_head_i      (grp_head_q),
      .take_o          (a_take),
      .take_id_o       (a_id),
      .wt_busy_i       (wt_busy_i),
      .room_i          (room_i),
      .wt_mid_i        (wt_mid_i),
      .open_epoch_i    (open_epoch_i),
      .send_valid_o    (send_valid_o),
      .send_ctx_o      (send_ctx_o),
      .send_two_o      (send_two_o),
      .send_flit_o     (send_flit_o),
      .send_ready_i    (send_ready_i),
      .wr_issue_valid_o(wr_issue_valid_o),
      .wr_issue_o      (wr_issue_o),
      .wr_issue_id_o   (b_id)
  );


  // Line buffers, one RAM per beat
  logic f0_take;
  l1_id_t f0_id;
  beat_data_t [BeatsPerLine-1:0] buffer_rdata;
  logic rsp_ours, rsp_last, rsp_atomic, rsp_done;
  l1_id_t rsp_id;
  logic [0:0] rsp_row;

  assign rsp_ours = rsp_valid_i && (rsp_flit_i.hdr.kind == RSP_READ_DATA ||
                                    rsp_flit_i.hdr.kind == RSP_ATOMIC_RESULT);
  assign rsp_last = rsp_ours && rsp_flit_i.hdr.last;

  // A chunk's one result beat is its whole response
  assign rsp_atomic = rsp_ours && rsp_flit_i.hdr.kind == RSP_ATOMIC_RESULT;
  assign rsp_id = rsp_flit_i.hdr.id;
  assign rsp_row = rsp_atomic ? 1'b0 : rsp_flit_i.hdr.beat[0];
  assign rsp_done = rsp_last || rsp_atomic;

  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_buffer
    tg_ram_1r1w #(
        .Depth(L1MissEntries),
        .Width(BeatBits)
    ) u_buffer (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (f0_take),
        .raddr_i(f0_id),
        .rdata_o(buffer_rdata[beat]),
        .we_i   (rsp_ours && rsp_row == 1'(beat)),
        .waddr_i(rsp_id),
        .wdata_i(rsp_flit_i.data),
        .wmask_i('1)
    );
  end

  assign atom_ack_valid_o = rsp_last && rsp_flit_i.hdr.kind == RSP_ATOMIC_RESULT;
  assign atom_ack_o = '{
          ctx: ctx_q[rsp_flit_i.hdr.id],
          epoch: epoch_q[rsp_flit_i.hdr.id],
          line: line_q[rsp_flit_i.hdr.id]
      };

  // Fill engine: load the line, install or drop it, deliver every subentry
  logic fe_valid_q, fe_loaded_q, fe_inst_pending_q, fe_inst_taken_q;
  l1_id_t fe_id_q;
  logic [SubIdxW:0] fe_sub_q;
  logic fe_sub_valid_q;
  sub_t sub_rdata;
  logic sub_read, fe_done;
  line_data_t fill_q;

  always_comb begin
    for (int unsigned entry = 0; entry < L1MissEntries; entry++) begin
      fill_ready[entry] = filled_q[entry] &&
          (!atomic_q[entry] || (grp_head_q[entry] == l1_id_t'(entry) && !grp_open_q[entry] &&
                                grp_pending_q[entry] == '0));
    end
  end

  // Fill pick, round robin from the entry above the last one taken. Allocation
  // reuses the lowest free entry, so a lowest-first pick here let reloads of
  // a few lines keep a high entry filled for tens of thousands of cycles.
  miss_vec_t fill_above_q, fill_above_d;
  miss_vec_t fill_first, inst_want;
  logic fill_pick;

  // The mask of the next turn comes from the same subtraction as the pick,
  // to keep a second carry chain off the path into fill_above_q
  always_comb begin
    miss_vec_t above_ready, above_below, ready_below;
    above_ready = fill_ready & fill_above_q;
    above_below = above_ready - 1'b1;
    ready_below = fill_ready - 1'b1;
    if (above_ready != '0) begin
      fill_first   = above_ready & ~above_below;
      fill_above_d = ~(above_ready ^ above_below);
    end else begin
      fill_first   = fill_ready & ~ready_below;
      fill_above_d = ~(fill_ready ^ ready_below);
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < L1MissEntries; entry++) begin
      inst_want[entry] = !atomic_q[entry] && !err_q[entry] &&
          (install_q[entry] || !streaming_i[ctx_q[entry]]);
    end
  end

  assign fill_pick = !fe_valid_q && !chain_valid_q && fill_ready != '0;
  assign f0_id = chain_valid_q ? chain_id_q : onehot_id(fill_first);
  assign f0_take = !fe_valid_q && (chain_valid_q || fill_ready != '0);

  assign inst_req_o = fe_loaded_q && fe_inst_pending_q && !fe_inst_taken_q;
  assign inst_id_o = fe_id_q;
  assign inst_line_o = line_q[fe_id_q];
  assign inst_ok_o = install_q[fe_id_q] && !close_now[fe_id_q];
  assign fill_data_o = fill_q;

  // Subentry k+1 is read in the cycle subentry k is taken
  assign sub_read = fe_loaded_q && (fe_sub_q < subs_q[fe_id_q]) && (!fe_sub_valid_q || dlv_ready_i);
  assign fe_done = fe_loaded_q && !fe_inst_pending_q && fe_sub_q == subs_q[fe_id_q] &&
                   (!fe_sub_valid_q || dlv_ready_i);

  tg_ram_1r1w #(
      .Depth(SubRows),
      .Width($bits(sub_t))
  ) u_sub (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (sub_read),
      .raddr_i({fe_id_q, fe_sub_q[SubIdxW-1:0]}),
      .rdata_o(sub_rdata),
      .we_i   (alloc_i || merge_i),
      .waddr_i(alloc_i ? {free_id, SubIdxW'(0)} : {merge_id_i, subs_q[merge_id_i][SubIdxW-1:0]}),
      .wdata_i(sub_i),
      .wmask_i('1)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_valid_q <= 1'b0;
      fill_above_q <= '1;
      fe_loaded_q <= 1'b0;
      fe_inst_pending_q <= 1'b0;
      fe_inst_taken_q <= 1'b0;
      fe_sub_valid_q <= 1'b0;
      fe_sub_q <= '0;
      fe_id_q <= '0;
      chain_valid_q <= 1'b0;
      chain_id_q <= '0;
    end else begin
      if (fe_done) begin
        chain_valid_q <= atomic_q[fe_id_q] && grp_has_next_q[fe_id_q];
        chain_id_q <= grp_next_q[fe_id_q];
      end else if (f0_take) begin
        chain_valid_q <= 1'b0;
      end
      if (fill_pick) fill_above_q <= fill_above_d;
      if (f0_take) begin
        fe_valid_q <= 1'b1;
        fe_id_q <= f0_id;
        fe_sub_q <= '0;
        // A fill that may not install drops the line from the read cache, except
        // for a streaming context, whose loads never read it. A chained chunk is
        // an atomic and never installs.
        fe_inst_pending_q <= !chain_valid_q && (fill_first & inst_want) != '0;
        fe_inst_taken_q <= 1'b0;
      end
      fe_loaded_q <= fe_valid_q && !fe_done;
      if (inst_take_i) fe_inst_taken_q <= 1'b1;
      if (inst_done_i) fe_inst_pending_q <= 1'b0;
      if (sub_read) begin
        fe_sub_q <= fe_sub_q + 1'b1;
        fe_sub_valid_q <= 1'b1;
      end else if (dlv_ready_i) begin
        fe_sub_valid_q <= 1'b0;
      end
      if (fe_done) fe_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fe_valid_q && !fe_loaded_q) fill_q <= {buffer_rdata[1], buffer_rdata[0]};
  end

  assign dlv_valid_o = fe_sub_valid_q;
  always_comb begin
    dlv_info_o = '0;
    dlv_info_o.op = sub_rdata.op;
    dlv_info_o.ctx = ctx_q[fe_id_q];
    dlv_info_o.wave = sub_rdata.wave;
    dlv_info_o.tag = sub_rdata.tag;
    dlv_info_o.wide = sub_rdata.wide;
    dlv_info_o.lanes = sub_rdata.lanes;
    dlv_info_o.word = sub_rdata.word;
    dlv_info_o.lane_err = sub_rdata.lane_err;
    dlv_info_o.err = err_q[fe_id_q];
    dlv_info_o.sc_fail = sc_fail_q[fe_id_q];
    dlv_info_o.partial = atomic_q[fe_id_q] && grp_has_next_q[fe_id_q];
    dlv_info_o.acq = acq_q[fe_id_q];
    dlv_info_o.acq_wait = acq_wait_q[fe_id_q];
  end

  always_comb begin
    free_now = '0;
    if (fe_done) free_now[fe_id_q] = 1'b1;
  end

  // Group updates
  miss_vec_t grp_open_d, grp_has_next_d;
  l1_id_t [L1MissEntries-1:0] grp_head_d, grp_next_d, grp_tail_d;
  logic [L1MissEntries-1:0][GrpCountW-1:0] grp_pending_d;

  always_comb begin
    grp_open_d = grp_open_q;
    grp_has_next_d = grp_has_next_q;
    grp_head_d = grp_head_q;
    grp_next_d = grp_next_q;
    grp_tail_d = grp_tail_q;
    grp_pending_d = grp_pending_q;
    if (rsp_atomic) begin
      grp_pending_d[grp_head_q[rsp_id]] -= 1'b1;
    end
    if (alloc_i && alloc_atomic_i) begin
      grp_has_next_d[free_id] = 1'b0;
      if (alloc_grp_first_i) begin
        grp_head_d[free_id] = free_id;
        grp_tail_d[free_id] = free_id;
        grp_open_d[free_id] = !alloc_grp_last_i;
        grp_pending_d[free_id] = GrpCountW'(1);
      end else begin
        grp_head_d[free_id] = alloc_grp_head_i;
        grp_has_next_d[grp_tail_q[alloc_grp_head_i]] = 1'b1;
        grp_next_d[grp_tail_q[alloc_grp_head_i]] = free_id;
        grp_tail_d[alloc_grp_head_i] = free_id;
        grp_pending_d[alloc_grp_head_i] += 1'b1;
        if (alloc_grp_last_i) grp_open_d[alloc_grp_head_i] = 1'b0;
      end
    end else if (alloc_i) begin
      grp_open_d[free_id] = 1'b0;
      grp_head_d[free_id] = free_id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_open_q <= '0;
      grp_has_next_q <= '0;
      grp_head_q <= '0;
      grp_next_q <= '0;
      grp_tail_q <= '0;
      grp_pending_q <= '0;
    end else begin
      grp_open_q <= grp_open_d;
      grp_has_next_q <= grp_has_next_d;
      grp_head_q <= grp_head_d;
      grp_next_q <= grp_next_d;
      grp_tail_q <= grp_tail_d;
      grp_pending_q <= grp_pending_d;
    end
  end

  // Entry updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      open_q <= '0;
      install_q <= '0;
      filled_q <= '0;
      unsent_q <= '0;
      probe_close_q <= '0;
      wt_close_q <= '0;
      subs_q <= '0;
      acq_wait_q <= '0;
      err_q <= '0;
      sc_fail_q <= '0;
      epoch_q <= '0;
      waiting_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < L1MissEntries; entry++) begin
        probe_close_q[entry] <= probe_cam_valid_i && busy_q[entry] &&
                                line_q[entry] == probe_cam_line_i;
        wt_close_q[entry] <= busy_q[entry] &&
            ((wt_cam_valid_i && line_q[entry] == wt_cam_line_i) || close_all_i);
        if (close_now[entry]) begin
          open_q[entry] <= 1'b0;
          install_q[entry] <= 1'b0;
        end
        if (acq_wait_q[entry] != '0 && probe_apply_i) acq_wait_q[entry] <= acq_wait_q[entry] - 1'b1;
      end
      if (merge_i) begin
        subs_q[merge_id_i] <= subs_q[merge_id_i] + 1'b1;
        if (subs_q[merge_id_i] == (SubIdxW + 1)'(L1SubEntries - 1)) open_q[merge_id_i] <= 1'b0;
      end
      if (rsp_done) begin
        filled_q[rsp_id] <= 1'b1;
        open_q[rsp_id] <= 1'b0;
        acq_wait_q[rsp_id] <= inv_pending_i - AcqWaitW'(probe_apply_i);
      end
      if (rsp_ours) begin
        if (rsp_flit_i.hdr.beat == '0 || rsp_atomic) begin
          err_q[rsp_id] <= rsp_flit_i.hdr.err;
          sc_fail_q[rsp_id] <= rsp_flit_i.hdr.sc_fail;
        end else if (rsp_flit_i.hdr.err) begin
          err_q[rsp_id] <= 1'b1;
        end
      end
      if (wr_issue_valid_o) epoch_q[b_id] <= wr_issue_o.epoch;
      if (f0_take) filled_q[f0_id] <= 1'b0;
      if (a_take) unsent_q[a_id] <= 1'b0;
      if (a_take) waiting_q[a_id] <= 1'b1;
      if (rsp_done) waiting_q[rsp_id] <= 1'b0;
      if (fe_done) busy_q[fe_id_q] <= 1'b0;
      if (alloc_i) begin
        busy_q[free_id] <= 1'b1;
        unsent_q[free_id] <= 1'b1;
        open_q[free_id] <= !alloc_atomic_i && !alloc_acq_i;
        install_q[free_id] <= alloc_install_i;
        subs_q[free_id] <= (SubIdxW + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q[free_id] <= alloc_line_i;
      ctx_q[free_id] <= alloc_ctx_i;
      atomic_q[free_id] <= alloc_atomic_i;
      acq_q[free_id] <= alloc_acq_i;
    end
  end

  `TG_ASSERT(
      MshrGroupHeadOpen,
      alloc_i && alloc_atomic_i && !alloc_grp_first_i |-> grp_open_q[alloc_grp_head_i] && busy_q[alloc_grp_head_i])
  `TG_ASSERT_ONEHOT0(MshrFreeOne, free_now)
  `TG_ASSERT(MshrChainBusy, chain_valid_q |-> busy_q[chain_id_q] && filled_q[chain_id_q])
  `TG_ASSERT(MshrUnsentIsBusy, (unsent_q & ~busy_q) == '0)
  `TG_ASSERT(MshrAllocHasEntry, alloc_i |-> !busy_q[free_id])
  `TG_ASSERT(
      MshrMergeIntoOpen,
      merge_i |-> busy_q[merge_id_i] && open_q[merge_id_i] && !close_now[merge_id_i] && subs_q[merge_id_i] < (SubIdxW + 1)'(L1SubEntries))
  `TG_ASSERT(MshrNotAllocAndMerge, !(alloc_i && merge_i))
  `TG_ASSERT(MshrRspToBusy, rsp_ours |-> busy_q[rsp_flit_i.hdr.id])
  `TG_ASSERT(MshrRspKindMatches,
             rsp_ours |-> atomic_q[rsp_flit_i.hdr.id] == (rsp_flit_i.hdr.kind == RSP_ATOMIC_RESULT))
  `TG_ASSERT(MshrRspToWaiting, rsp_done |-> waiting_q[rsp_id])
  `TG_ASSERT(MshrAtomicOneBeat, rsp_atomic |-> rsp_flit_i.hdr.last && rsp_flit_i.hdr.beat == '0)
  // The epoch of an atomic is written a cycle after its pick, long before its result
  `TG_ASSERT(MshrCountBeforeResult, rsp_atomic |-> !(wr_issue_valid_o && b_id == rsp_id))
  // No chunk is sent before its group is complete
  `TG_ASSERT(
      MshrChunkBeforeSend,
      alloc_i && alloc_atomic_i && !alloc_grp_first_i |-> unsent_q[alloc_grp_head_i] && grp_pending_q[alloc_grp_head_i] < GrpCountW'(AtomChunks))
  // A closed entry never installs
  `TG_ASSERT(MshrInstallOnlyOpenLine, inst_take_i && inst_ok_o |-> install_q[inst_id_o])
  `TG_ASSERT_STABLE(MshrDeliverStable, dlv_valid_o, dlv_ready_i, dlv_info_o.lanes)
  `TG_ASSERT_KNOWN(MshrBusyKnown, busy_q)
  `TG_ASSERT_ONEHOT0(MshrFillFirstOne, fill_first)
  `TG_ASSERT(MshrFillPickReady, fill_pick |-> fill_ready[f0_id] && fill_first[f0_id])
  `TG_ASSERT(
      MshrFillInstallSame,
      f0_take |-> (!chain_valid_q && (fill_first & inst_want) != '0) == (!atomic_q[f0_id] && !err_q[f0_id] && (install_q[f0_id] || !streaming_i[ctx_q[f0_id]])))

`ifndef SYNTHESIS
  // A ready entry is passed over by at most 31 picks
  localparam int unsigned PassW = $clog2(L1MissEntries + 1);
  logic [L1MissEntries-1:0][PassW-1:0] fill_passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_passed_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < L1MissEntries; entry++) begin
        if (!fill_ready[entry] || (fill_pick && fill_first[entry])) begin
          fill_passed_q[entry] <= '0;
        end else if (fill_pick && fill_passed_q[entry] < PassW'(L1MissEntries)) begin
          fill_passed_q[entry] <= fill_passed_q[entry] + 1'b1;
        end
      end
    end
  end

  for (genvar entry = 0; entry < L1MissEntries; entry++) begin : g_fill_wait
    `TG_ASSERT(MshrFillWaitBound,
               fill_pick && fill_ready[entry] && !fill_first[entry] |-> fill_passed_q[entry] < PassW'(L1MissEntries - 1))
  end
`endif

endmodule
