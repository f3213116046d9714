// Slice input cover points, sampled from inside each slice

for (genvar index = 0; index < NumSlice; index++) begin : g_slicein_cover
  // Cycles since each context last replayed a write at this slice's input
  int unsigned quiet[NumCtx];

  // Cycles the oldest message has been at the head, and an atomic has
  // waited for a staging buffer
  int unsigned head_age;
  int unsigned atom_age;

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
      if (dut.g_l2[index].u_l2.u_in.divert) begin
        ctx_t divert_ctx;
        divert_ctx = dut.g_l2[index].u_l2.u_in.msg_q[dut.g_l2[index].u_l2.u_in.head_slot].ctx;
        slicein_diverts[divert_ctx]++;
        if (dut.g_l2[index].u_l2.side_reg_full && !dut.g_l2[index].u_l2.reg_enabled[divert_ctx])
          slicein_diverts_at_mark[divert_ctx]++;
      end
      if (dut.g_l2[index].u_l2.side_low) slicein_side_low++;
      if (dut.g_l2[index].u_l2.side_reg_full) slicein_side_reg_full++;
      if (dut.g_l2[index].u_l2.u_in.side_reg_count > slicein_side_reg_most)
        slicein_side_reg_most = dut.g_l2[index].u_l2.u_in.side_reg_count;

      // Longest stay of one context's message at the head of the input
      if (dut.g_l2[index].u_l2.u_in.write_ptr_q == dut.g_l2[index].u_l2.u_in.commit_ptr_q
          || dut.g_l2[index].u_l2.msg_commit || dut.g_l2[index].u_l2.u_in.divert) begin
        head_age = 0;
      end else begin
        ctx_t head_ctx;
        head_ctx = dut.g_l2[index].u_l2.u_in.msg_q[dut.g_l2[index].u_l2.u_in.head_slot].ctx;
        head_age++;
        if (head_age > slicein_head_max[head_ctx]) slicein_head_max[head_ctx] = head_age;
      end

      // Every staging buffer held by an atomic of a context waiting for tokens
      begin
        logic all_held;
        all_held = 1'b1;
        for (int buffer = 0; buffer < tg_l2_pkg::NumAtomBuf; buffer++) begin
          if (dut.g_l2[index].u_l2.u_atq.state_q[buffer] == 0
              || !dut.g_l2[index].u_l2.reg_hold[dut.g_l2[index].u_l2.u_atq.req_q[buffer].ctx])
            all_held = 1'b0;
        end
        if (all_held) slicein_atom_reg_held++;
      end

      // Atomics that wait at the head of the flit FIFO for a staging buffer
      if (dut.g_l2[index].u_l2.u_in.flit_valid && !dut.g_l2[index].u_l2.u_in.in_message_q
          && dut.g_l2[index].u_l2.u_in.flit.hdr.kind == REQ_ATOMIC && !dut.g_l2[index].u_l2.u_in.msg_full
          && !dut.g_l2[index].u_l2.u_in.start_ok) begin
        ctx_t atom_ctx;
        atom_ctx = dut.g_l2[index].u_l2.u_in.flit.hdr.ctx;
        atom_age++;
        slicein_atom_waits[atom_ctx]++;
        if (atom_age > slicein_atom_wait_max[atom_ctx]) slicein_atom_wait_max[atom_ctx] = atom_age;
      end else begin
        atom_age = 0;
      end
    end
  end
end
