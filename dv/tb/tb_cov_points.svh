// Test plan cover points, on the events the cover counters sample

for (genvar index = 0; index < NumCu; index++) begin : g_cover_l1
  logic      store_behind_read;
  ctx_mask_t unsent_waiting;
  ctx_mask_t blocked;
  logic      wt_passed_blocked;

  // A store handed back while a read of its context and line is unsent
  assign store_behind_read = dut.g_l1[index].u_l1.u_coal.s1_ran_out &&
      !dut.g_l1[index].u_l1.u_coal.s1_want_entry &&
      dut.g_l1[index].u_l1.u_coal.line_ok_i[dut.g_l1[index].u_l1.u_coal.s1_ctx];

  // Contexts that ran out at the coalescer and wait for a read to be sent
  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++)
      unsent_waiting[ctx] = dut.g_l1[index].u_l1.u_coal.need_q[ctx] == tg_l1_pkg::NEED_SEND;
  end

  // Write-cache lines waiting for output places
  always_comb begin
    blocked = '0;
    for (int entry = 0; entry < WcLines; entry++)
      if (dut.g_l1[index].u_l1.u_write.u_l1wr.pending_q[entry] &&
          !dut.g_l1[index].u_l1.u_write.u_l1wr.line_has_room[entry])
        blocked[dut.g_l1[index].u_l1.u_write.u_l1wr.ctx_q[entry]] = 1'b1;
  end
  assign wt_passed_blocked = dut.g_l1[index].u_l1.u_write.u_l1wr.flit_fire &&
      |(blocked & ~(ctx_mask_t'(1) << dut.g_l1[index].u_l1.u_write.u_l1wr.wt_flit_o.hdr.ctx));

  // Lookups of hidden lines, and loads that dropped their write-cache answer
  always @(posedge clk)
    if (rst_n) begin
      if (dut.g_l1[index].u_l1.u_write.u_l1wr.s1_lookup &&
          |(dut.g_l1[index].u_l1.u_write.u_l1wr.s1_match_q & dut.g_l1[index].u_l1.u_write.u_l1wr.open_entries &
            dut.g_l1[index].u_l1.u_write.u_l1wr.flushed_q))
        hidden_lookups[index]++;
      if (dut.g_l1[index].u_l1.u_pipe.p4_load && dut.g_l1[index].u_l1.u_pipe.p4_q.wc_stale &&
          dut.g_l1[index].u_l1.u_pipe.p4_adv)
        stale_wc_loads[index]++;
    end

  // Fill drops that found their line
  always @(posedge clk)
    if (rst_n && dut.g_l1[index].u_l1.u_pipe.rc_clear_o && dut.g_l1[index].u_l1.u_pipe.p3_q.drop)
      fill_drop_cycle[(longint'(index) << 48) | longint'(dut.g_l1[index].u_l1.u_pipe.p3_q.req.line)].push_back(cycle);

  cover_gather_handed_back: cover property (@(posedge clk) disable iff (!rst_n)
      dut.g_l1[index].u_l1.u_coal.s1_ran_out && dut.g_l1[index].u_l1.u_coal.s1_want_entry);
  cover_store_handed_back: cover property (@(posedge clk) disable iff (!rst_n)
      dut.g_l1[index].u_l1.u_coal.s1_ran_out && !dut.g_l1[index].u_l1.u_coal.s1_want_entry);
  cover_whole_handed_back: cover property (@(posedge clk) disable iff (!rst_n)
      dut.g_l1[index].u_l1.u_coal.s1_back && dut.g_l1[index].u_l1.u_coal.s1_whole_q);
  cover_released_ran_out: cover property (@(posedge clk) disable iff (!rst_n)
      dut.g_l1[index].u_l1.u_coal.s1_ran_out && dut.g_l1[index].u_l1.u_coal.s1_req_q.released);
  cover_reissue_beat: cover property (@(posedge clk) disable iff (!rst_n)
      dut.g_l1[index].u_l1.cu_rsp_valid_o && dut.g_l1[index].u_l1.cu_rsp_ready_i &&
      dut.g_l1[index].u_l1.cu_rsp_o.reissue);
  cover_probe_applied: cover property (@(posedge clk) disable iff (!rst_n)
      dut.g_l1[index].u_l1.probe_apply);
  cover_store_behind_unsent_read: cover property (@(posedge clk) disable iff (!rst_n)
      store_behind_read);
  cover_unsent_read_waiting: cover property (@(posedge clk) disable iff (!rst_n)
      |unsent_waiting);
  cover_wt_line_blocked: cover property (@(posedge clk) disable iff (!rst_n)
      |blocked);
  cover_wt_passed_blocked_line: cover property (@(posedge clk) disable iff (!rst_n)
      wt_passed_blocked);
end

for (genvar index = 0; index < NumSlice; index++) begin : g_cover_l2
  logic input_op;
  logic input_write;
  logic write_replay;

  assign input_op = dut.g_l2[index].u_l2.s2_valid &&
      dut.g_l2[index].u_l2.s2_op.src == tg_l2_pkg::SRC_INPUT;
  assign input_write = input_op && dut.g_l2[index].u_l2.s2_op.kind == tg_l2_pkg::OPK_WRITE;
  assign write_replay = input_write && dut.g_l2[index].u_l2.input_rewind;

  cover_write_replayed: cover property (@(posedge clk) disable iff (!rst_n)
      write_replay);
  cover_write_replayed_locked_set: cover property (@(posedge clk) disable iff (!rst_n)
      write_replay && !dut.g_l2[index].u_l2.hit && !dut.g_l2[index].u_l2.victim_found);
  cover_write_replayed_exclusive: cover property (@(posedge clk) disable iff (!rst_n)
      write_replay && dut.g_l2[index].u_l2.excl_hit);
  cover_write_replayed_refused: cover property (@(posedge clk) disable iff (!rst_n)
      write_replay && dut.g_l2[index].u_l2.reg_req_valid_o && !dut.g_l2[index].u_l2.reg_grant_i);
  cover_system_write_input: cover property (@(posedge clk) disable iff (!rst_n)
      input_write && dut.g_l2[index].u_l2.s2_op.req.sys);
  cover_held_context_places: cover property (@(posedge clk) disable iff (!rst_n)
      |(dut.g_l2[index].u_l2.ctx_held & dut.g_l2[index].u_l2.ctx_stall_o));
  cover_shared_places_full: cover property (@(posedge clk) disable iff (!rst_n)
      dut.g_l2[index].u_l2.u_in.shared_q == tg_l2_pkg::SharedPlaces);
end
