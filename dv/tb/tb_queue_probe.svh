// Queue probe of the share tests, read from inside the block

// Release step of the probe CU in this cycle, -1 outside a release
int queue_phase = -1;

always @(posedge clk) probe_cycle_count();

function automatic void probe_cycle_count();
  if (!rst_n || !tb_pkg::queue_span) return;
  tb_pkg::queue_cycles++;
endfunction

// L1: miss entries, unsent messages, output queue, write cache and tracking FIFO
for (genvar cu = 0; cu < NumCu; cu++) begin : g_probe_l1
  always @(posedge clk) begin
    int unsent[NumCtx];
    if (rst_n && tb_pkg::queue_span) begin
      foreach (unsent[ctx]) unsent[ctx] = 0;
      for (int entry = 0; entry < tg_pkg::L1MissEntries; entry++)
        if (dut.g_l1[cu].u_l1.u_mshr.busy_q[entry] && dut.g_l1[cu].u_l1.u_mshr.unsent_q[entry])
          unsent[dut.g_l1[cu].u_l1.u_mshr.ctx_q[entry]]++;

      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        tb_pkg::queue_held[ctx][tb_pkg::STAGE_L1_ENTRY] += dut.g_l1[cu].u_l1.u_mshr.u_grant.held_q[ctx];
        tb_pkg::queue_held[ctx][tb_pkg::STAGE_L1_UNSENT] += unsent[ctx];
        tb_pkg::queue_held[ctx][tb_pkg::STAGE_L1_OQ] += dut.g_l1[cu].u_l1.u_oq.count_q[ctx];
        tb_pkg::queue_held[ctx][tb_pkg::STAGE_L1_WC] += dut.g_l1[cu].u_l1.u_write.u_l1wr.u_room.used_q[ctx];
        tb_pkg::queue_held[ctx][tb_pkg::STAGE_L1_TRACK] += dut.g_l1[cu].u_l1.u_write.u_l1wr.u_track.count_o[ctx];
        tb_pkg::queue_held[ctx][tb_pkg::STAGE_XBAR] += dut.u_xbar.u_req.list_count[cu][ctx];
        if (!dut.g_l1[cu].u_l1.u_mshr.u_grant.can_reserve_o[ctx])
          tb_pkg::queue_refused[ctx][tb_pkg::STAGE_L1_ENTRY]++;
        if (unsent[ctx] != 0 && !dut.g_l1[cu].u_l1.u_oq.room_o[ctx])
          tb_pkg::queue_refused[ctx][tb_pkg::STAGE_L1_UNSENT]++;
        if (dut.g_l1[cu].u_l1.u_oq.count_q[ctx] != 0 && !dut.u_xbar.u_req.l1_ctx_ready_o[cu][ctx])
          tb_pkg::queue_refused[ctx][tb_pkg::STAGE_L1_OQ]++;
      end
      if (&dut.g_l1[cu].u_l1.u_mshr.busy_q) tb_pkg::queue_pool[tb_pkg::POOL_L1_ENTRIES]++;
      if (dut.g_l1[cu].u_l1.u_oq.shared_q == tg_l1_pkg::OqShared) tb_pkg::queue_pool[tb_pkg::POOL_L1_OQ_SHARED]++;
    end
  end

  // Steps of the probe context's device release, and where its lines are
  // meanwhile. The fence waits for its older stores in the synchronization
  // request stage, then the engine places a marker, writes the lines ahead of
  // it through, closes the epoch and drains it.
  always @(posedge clk) begin
    int ctx, wave, phase;
    ctx = tb_pkg::queue_release_ctx;
    wave = tb_pkg::queue_release_wave;
    if (rst_n && tb_pkg::queue_span && cu == tb_pkg::queue_release_cu && ctx >= 0) begin
      phase = -1;
      if (dut.g_l1[cu].u_l1.u_write.u_sync.busy_q[wave])
        case (int'(dut.g_l1[cu].u_l1.u_write.u_sync.release_state_q[ctx]))
          1: phase = tb_pkg::PHASE_MARKER;
          2: phase = tb_pkg::PHASE_LINES;
          3: phase = tb_pkg::PHASE_CLOSE;
          default: phase = tb_pkg::PHASE_DRAIN;
        endcase
      else if (dut.g_l1[cu].u_l1.u_syncreq.wait_valid_q && dut.g_l1[cu].u_l1.u_syncreq.wait_q.ctx == ctx_t'(ctx)
               && dut.g_l1[cu].u_l1.u_syncreq.wait_q.wave == wave_t'(wave))
        phase = tb_pkg::PHASE_HOLD;
      else if (tb_pkg::queue_release_open) phase = tb_pkg::PHASE_COALESCER;
      queue_phase = phase;
      if (phase >= 0) begin
        tb_pkg::queue_phase_cycles[phase]++;
        tb_pkg::queue_phase_held[phase][tb_pkg::STAGE_L1_WC] += dut.g_l1[cu].u_l1.u_write.u_l1wr.u_room.used_q[ctx];
        tb_pkg::queue_phase_held[phase][tb_pkg::STAGE_L1_TRACK] +=
            dut.g_l1[cu].u_l1.u_write.u_l1wr.u_track.count_o[ctx];
        tb_pkg::queue_phase_held[phase][tb_pkg::STAGE_L1_OQ] += dut.g_l1[cu].u_l1.u_oq.count_q[ctx];
        tb_pkg::queue_phase_held[phase][tb_pkg::STAGE_XBAR] += dut.u_xbar.u_req.list_count[cu][ctx];
      end
    end else begin
      queue_phase = -1;
    end
  end
end

// Crossbar outputs towards the slices
for (genvar slice = 0; slice < NumSlice; slice++) begin : g_probe_xbar
  always @(posedge clk)
    if (rst_n && tb_pkg::queue_span && !dut.u_xbar.u_req.out_in_ready[slice])
      tb_pkg::queue_pool[tb_pkg::POOL_XBAR_OUT]++;
end

// Slices: input places, transaction entries and write-back buffer
for (genvar slice = 0; slice < NumSlice; slice++) begin : g_probe_l2
  always @(posedge clk) begin
    int write_backs[NumCtx];
    if (rst_n && tb_pkg::queue_span) begin
      foreach (write_backs[ctx]) write_backs[ctx] = 0;
      for (int entry = 0; entry < tg_pkg::L2WbEntries; entry++)
        if (dut.g_l2[slice].u_l2.wb_used[entry]) write_backs[dut.g_l2[slice].u_l2.wb_used_owner[entry]]++;

      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        tb_pkg::queue_held[ctx][tb_pkg::STAGE_SLICE_IN] += dut.g_l2[slice].u_l2.u_in.count_q[ctx];
        tb_pkg::queue_held[ctx][tb_pkg::STAGE_SLICE_TXN] += dut.g_l2[slice].u_l2.u_mshr.used_q[ctx];
        tb_pkg::queue_held[ctx][tb_pkg::STAGE_SLICE_WB] += write_backs[ctx];
        if (dut.g_l2[slice].u_l2.u_in.count_q[ctx] == tg_l2_pkg::CtxPlaces)
          tb_pkg::queue_refused[ctx][tb_pkg::STAGE_SLICE_IN]++;
        if (dut.g_l2[slice].u_l2.wb_waiting[ctx]) tb_pkg::queue_refused[ctx][tb_pkg::STAGE_SLICE_WB]++;
      end
      if (dut.g_l2[slice].u_l2.u_in.shared_q == tg_l2_pkg::SharedPlaces)
        tb_pkg::queue_pool[tb_pkg::POOL_SLICE_IN_SHARED]++;
      if (!dut.g_l2[slice].u_l2.u_mshr.gen_free_any) tb_pkg::queue_pool[tb_pkg::POOL_SLICE_TXN]++;
      if (&dut.g_l2[slice].u_l2.wb_used) tb_pkg::queue_pool[tb_pkg::POOL_SLICE_WB]++;

      if (queue_phase >= 0) begin
        int ctx = tb_pkg::queue_release_ctx;
        tb_pkg::queue_phase_held[queue_phase][tb_pkg::STAGE_SLICE_IN] += dut.g_l2[slice].u_l2.u_in.count_q[ctx];
        tb_pkg::queue_phase_held[queue_phase][tb_pkg::STAGE_SLICE_TXN] += dut.g_l2[slice].u_l2.u_mshr.used_q[ctx];
        tb_pkg::queue_phase_held[queue_phase][tb_pkg::STAGE_SLICE_WB] += write_backs[ctx];
      end
    end
  end
end

// Memory ports: queues per slice and context, AXI IDs and token buckets
for (genvar port = 0; port < NumPort; port++) begin : g_probe_mem
  always @(posedge clk) begin
    if (rst_n && tb_pkg::queue_span) begin
      for (int id = 0; id < tg_pkg::MemOutstanding; id++) begin
        if (dut.g_mem[port].u_mem.u_rd.u_ids.u_ids.busy_q[id])
          tb_pkg::queue_held[dut.g_mem[port].u_mem.u_rd.u_ids.table_q[id].ctx][tb_pkg::STAGE_AXI_RD]++;
        if (dut.g_mem[port].u_mem.u_wr.u_ids.u_ids.busy_q[id])
          tb_pkg::queue_held[dut.g_mem[port].u_mem.u_wr.u_ids.table_q[id].ctx][tb_pkg::STAGE_AXI_WR]++;
      end
      if (&dut.g_mem[port].u_mem.u_rd.u_ids.u_ids.busy_q) tb_pkg::queue_pool[tb_pkg::POOL_AXI_RD_IDS]++;
      if (&dut.g_mem[port].u_mem.u_wr.u_ids.u_ids.busy_q) tb_pkg::queue_pool[tb_pkg::POOL_AXI_WR_IDS]++;
      for (int side = 0; side < tg_mem_pkg::MemSlices; side++)
        if (dut.g_mem[port].u_mem.reg_req_valid_i[side] && !dut.g_mem[port].u_mem.reg_grant_o[side])
          tb_pkg::queue_pool[tb_pkg::POOL_REG_REFUSED]++;
    end
  end

  for (genvar side = 0; side < tg_mem_pkg::MemSlices; side++) begin : g_side
    for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx
      always @(posedge clk) begin
        if (rst_n && tb_pkg::queue_span) begin
          tb_pkg::queue_held[ctx][tb_pkg::STAGE_MEM_RD] +=
              dut.g_mem[port].u_mem.u_rd.u_sched.g_slice[side].g_ctx[ctx].u_queue.count_q;
          tb_pkg::queue_held[ctx][tb_pkg::STAGE_MEM_WR] +=
              dut.g_mem[port].u_mem.u_wr.u_sched.g_slice[side].g_ctx[ctx].u_queue.count_q;
          if (!dut.g_mem[port].u_mem.u_rd.u_sched.room_o[side][ctx])
            tb_pkg::queue_refused[ctx][tb_pkg::STAGE_MEM_RD]++;
          if (!dut.g_mem[port].u_mem.u_wr.u_sched.room_o[side][ctx])
            tb_pkg::queue_refused[ctx][tb_pkg::STAGE_MEM_WR]++;
        end
      end
    end
  end
end
