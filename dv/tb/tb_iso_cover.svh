// Isolation cover points, sampled from inside each L1

for (genvar index = 0; index < NumCu; index++) begin : g_iso_cover
  always @(posedge clk) begin
    ctx_mask_t waiting, blocked;
    logic served, passed;
    ctx_t served_ctx, passed_ctx;
    if (rst_n) begin
      waiting = dut.g_l1[index].u_l1.u_coal.back_q;
      served = cu_rsp_valid[index] && cu_rsp_ready[index];
      served_ctx = cu_rsp[index].ctx;

      // Instructions that ran out, handed back or sent back to their park row
      if (dut.g_l1[index].u_l1.u_coal.s1_ran_out) begin
        if (dut.g_l1[index].u_l1.u_coal.s1_want_entry) iso_park_entry[index]++;
        else iso_park_line[index]++;
      end
      if (dut.g_l1[index].u_l1.probe_apply) iso_probes[index]++;

      // Stores handed back behind an unsent read of their context and line
      if (dut.g_l1[index].u_l1.u_coal.s1_ran_out && !dut.g_l1[index].u_l1.u_coal.s1_want_entry &&
          dut.g_l1[index].u_l1.u_coal.line_ok_i[dut.g_l1[index].u_l1.u_coal.s1_ctx])
        iso_unsent_parks[index][dut.g_l1[index].u_l1.u_coal.s1_ctx]++;
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (dut.g_l1[index].u_l1.u_coal.need_q[ctx] == tg_l1_pkg::NEED_SEND) begin
          iso_unsent_stall[index][ctx]++;
          iso_unsent_run[index][ctx]++;
          if (iso_unsent_run[index][ctx] > iso_unsent_longest[index][ctx])
            iso_unsent_longest[index][ctx] = iso_unsent_run[index][ctx];
          for (int slice = 0; slice < NumSlice; slice++)
          if (dut.sl_ctx_stall[slice][ctx]) begin
            iso_unsent_at_xbar[index][ctx]++;
            break;
          end
          if (served && served_ctx != ctx_t'(ctx)) iso_served_unsent[index][served_ctx]++;
        end else begin
          iso_unsent_run[index][ctx] = 0;
        end
      end

      // First beats withdrawn from the output register for another context
      if (dut.g_l1[index].u_l1.u_oq.give_way && dut.g_l1[index].u_l1.u_oq.load)
        iso_gave_way[index][dut.g_l1[index].u_l1.u_oq.out_ctx_q]++;

      // Beats of one context served while another one waits after a hand-back
      for (int ctx = 0; ctx < NumCtx; ctx++)
      if (served && waiting[ctx] && served_ctx != ctx_t'(ctx)) iso_served_held[index][ctx][served_ctx]++;

      // Write-through beats of one context leaving while another context's
      // pending lines have no output places
      blocked = '0;
      for (int entry = 0; entry < WcLines; entry++)
      if (dut.g_l1[index].u_l1.u_write.u_l1wr.pending_q[entry] &&
          !dut.g_l1[index].u_l1.u_write.u_l1wr.line_has_room[entry])
        blocked[dut.g_l1[index].u_l1.u_write.u_l1wr.ctx_q[entry]] = 1'b1;
      passed = dut.g_l1[index].u_l1.u_write.u_l1wr.flit_fire;
      passed_ctx = dut.g_l1[index].u_l1.u_write.u_l1wr.wt_flit_o.hdr.ctx;
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (blocked[ctx]) iso_wt_blocked[index][ctx]++;
        if (passed && blocked[ctx] && passed_ctx != ctx_t'(ctx)) iso_wt_passed[index][ctx][passed_ctx]++;
      end
    end
  end
end
