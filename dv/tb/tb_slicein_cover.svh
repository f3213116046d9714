// Slice input cover points, sampled from inside each slice

for (genvar index = 0; index < NumSlice; index++) begin : g_slicein_cover
  // Cycles since each context last replayed a write at this slice's input
  int unsigned quiet[NumCtx];

  initial foreach (quiet[ctx]) quiet[ctx] = 1000;

  always @(posedge clk) begin
    tg_l2_pkg::pipe_op_t op;
    logic input_op, write_replay;
    if (rst_n) begin
      op = dut.g_l2[index].u_l2.s2_op;
      input_op = dut.g_l2[index].u_l2.s2_valid && op.src == tg_l2_pkg::SRC_INPUT;
      write_replay = input_op && op.kind == tg_l2_pkg::OPK_WRITE && dut.g_l2[index].u_l2.input_rewind;

      // Writes replayed at the input, and why
      if (write_replay) begin
        slicein_write_replays[op.req.ctx]++;
        if (!dut.g_l2[index].u_l2.hit && !dut.g_l2[index].u_l2.victim_found)
          slicein_locked_replays[op.req.ctx]++;
        if (dut.g_l2[index].u_l2.excl_hit) slicein_excl_replays[op.req.ctx]++;
        if (dut.g_l2[index].u_l2.reg_req_valid_o && !dut.g_l2[index].u_l2.reg_grant_i)
          slicein_refused_writes[op.req.ctx]++;
      end

      if (input_op && op.kind == tg_l2_pkg::OPK_WRITE && op.req.sys) slicein_system_writes[op.req.ctx]++;

      // Messages of other contexts that leave the input just after a replay
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (write_replay && op.req.ctx == ctx_t'(ctx)) quiet[ctx] = 0;
        else if (quiet[ctx] < 1000) quiet[ctx]++;
        if (input_op && !dut.g_l2[index].u_l2.input_rewind && op.req.ctx != ctx_t'(ctx) && quiet[ctx] < 32)
          slicein_behind[ctx][op.req.ctx]++;
      end

      // Messages set aside, and every context held for side-queue room
      if (dut.g_l2[index].u_l2.u_in.divert)
        slicein_diverts[dut.g_l2[index].u_l2.u_in.msg_q[dut.g_l2[index].u_l2.u_in.head_slot].ctx]++;
      if (dut.g_l2[index].u_l2.side_low) slicein_side_low++;
    end
  end
end
