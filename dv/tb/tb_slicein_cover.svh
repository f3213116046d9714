// Slice input cover points, sampled from inside each slice

for (genvar index = 0; index < NumSlice; index++) begin : g_slicein_cover
  // Cycles since each context last replayed a write at this slice's input
  int unsigned quiet[NumCtx];

  // Cycles each context's oldest message has waited, and an atomic has
  // waited for a staging buffer
  int unsigned head_age[NumCtx];
  logic [tg_l2_pkg::CtxPtrW-1:0] head_ptr[NumCtx];
  int unsigned atom_age[NumCtx];
  logic atom_waiting[NumCtx];
  logic [tg_l2_pkg::CtxPtrW-1:0] atom_head[NumCtx];


  initial foreach (quiet[ctx]) begin
    quiet[ctx] = 1000;
    head_age[ctx] = 0;
    head_ptr[ctx] = '0;
    atom_age[ctx] = 0;
    atom_waiting[ctx] = 1'b0;
    atom_head[ctx] = '0;
  end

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

      // Messages that stay in their own context's places after a failed or
      // parked try, and contexts stalled at the crossbar for want of places
      begin
        int unsigned regulated_places;
        logic regulated_full;
        int unsigned shared_taken;
        regulated_places = 0;
        regulated_full = 1'b0;
        shared_taken = 0;
        for (int ctx = 0; ctx < NumCtx; ctx++) begin
          if (dut.g_l2[index].u_l2.u_in.count_q[ctx] > 1) shared_taken += dut.g_l2[index].u_l2.u_in.count_q[ctx] - 1;
          if (dut.g_l2[index].u_l2.cfg_i.ctx[ctx].reg_enable) begin
            regulated_places += dut.g_l2[index].u_l2.u_in.count_q[ctx];
            if (dut.g_l2[index].u_l2.u_in.count_q[ctx] == tg_l2_pkg::CtxPlaces) regulated_full = 1'b1;
          end
          if (dut.g_l2[index].u_l2.u_in.count_q[ctx] == tg_l2_pkg::CtxPlaces) slicein_ctx_full[ctx]++;
          if (dut.g_l2[index].u_l2.ctx_backlog_o[ctx]) slicein_backlog[ctx]++;
        end
        if (input_op && dut.g_l2[index].u_l2.input_rewind) begin
          slicein_diverts[op.req.ctx]++;
          if (regulated_full && !dut.g_l2[index].u_l2.cfg_i.ctx[op.req.ctx].reg_enable) slicein_diverts_at_mark[op.req.ctx]++;
        end
        if (dut.g_l2[index].u_l2.u_in.shared_q == tg_l2_pkg::SharedPlaces) slicein_side_low++;
        if (regulated_full) slicein_side_reg_full++;
        slicein_shared_taken[index] = shared_taken;
        if (regulated_places > slicein_side_reg_most) slicein_side_reg_most = regulated_places;
      end

      // Longest wait of a context's oldest message at the input that is not
      // of its own making (parked, refused or waiting after a failed try)
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (dut.g_l2[index].u_l2.u_in.head_q[ctx] == dut.g_l2[index].u_l2.u_in.tail_q[ctx]
            || dut.g_l2[index].u_l2.u_in.head_q[ctx] != head_ptr[ctx]) begin
          head_age[ctx] = 0;
        end else if (!dut.g_l2[index].u_l2.ctx_held[ctx] && !dut.g_l2[index].u_l2.u_in.wait_q[ctx]) begin
          head_age[ctx]++;
          if (head_age[ctx] > slicein_head_max[ctx]) slicein_head_max[ctx] = head_age[ctx];
        end
        head_ptr[ctx] = dut.g_l2[index].u_l2.u_in.head_q[ctx];
      end

      // Atomics of a context refused by its regulator that wait for tokens in
      // the park, and staging buffers held meanwhile by such a context
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (dut.g_l2[index].u_l2.reg_hold[ctx] && dut.g_l2[index].u_l2.park_atomic_q[ctx]) begin
          slicein_atom_token_waits++;
          for (int buffer = 0; buffer < tg_l2_pkg::NumAtomBuf; buffer++)
          if (dut.g_l2[index].u_l2.u_atq.state_q[buffer] != 0
              && dut.g_l2[index].u_l2.u_atq.req_q[buffer].ctx == ctx_t'(ctx))
            slicein_atom_reg_held++;
        end
      end

      // Atomics that wait in their context's places for a staging buffer: from
      // a try that found both buffers taken until the head of the context moves
      if (input_op && op.kind == tg_l2_pkg::OPK_ATOMIC && !op.has_txn && !dut.g_l2[index].u_l2.atom_free
          && dut.g_l2[index].u_l2.input_wait && !atom_waiting[op.req.ctx]) begin
        atom_waiting[op.req.ctx] = 1'b1;
        atom_age[op.req.ctx] = 0;
        atom_head[op.req.ctx] = dut.g_l2[index].u_l2.u_in.head_q[op.req.ctx];
      end
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (!atom_waiting[ctx]) continue;
        if (dut.g_l2[index].u_l2.u_in.head_q[ctx] != atom_head[ctx]) begin
          atom_waiting[ctx] = 1'b0;
        end else begin
          atom_age[ctx]++;
          slicein_atom_waits[ctx]++;
          if (atom_age[ctx] > slicein_atom_wait_max[ctx]) slicein_atom_wait_max[ctx] = atom_age[ctx];
        end
      end
    end
  end
end
