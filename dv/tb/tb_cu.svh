// Compute-unit model: issues wavefront instructions and collects their responses

class tb_cu_agent;
  virtual tb_cu_if vif;
  int              cu;
  tb_model         model;

  tb_event         pending                 [$];
  tb_event         presented;
  tb_event         outstanding[int];
  int              wave_outstanding[int];
  int              wave_ctx[int];
  int              thread_outstanding[int];
  bit              thread_sync[int];
  int              next_tag[int];
  int              rsp_ready_percent            = 70;
  int              idle_percent                 = 10;
  int              blocked_offer_percent        = 20;
  int              max_per_thread               = 16;

  // Response pauses: each cycle outside a pause starts one with this chance,
  // and rsp_ready then stays low for rsp_pause_cycles
  int              rsp_pause_percent;
  int              rsp_pause_cycles             = 30;
  int              rsp_pause_left;
  longint          issued;
  longint          completed;
  longint          low_cycles;

  // Hand-backs seen on the response port
  longint          step;
  longint          reissued;
  longint          retry_beats;
  longint          whole_handbacks;
  longint          lanes_reissued;
  longint          ctx_retry_beats        [NumCtx];
  longint          ctx_whole_handbacks    [NumCtx];
  longint          ctx_lanes_reissued     [NumCtx];
  longint          last_retry_transfer    [int];
  tb_event         recent_done            [int]      [$];
  bit              retry_held;
  int              retry_held_ctx;

  // Releases handed back for their release step. A test can hold each one
  // for a while after its reissue beat before offering it again.
  longint          reissue_beats;
  longint          released_issues;
  longint          ctx_reissue_beats      [NumCtx];
  int              reissue_hold_min;
  int              reissue_hold_max;

  function new(virtual tb_cu_if vif, int cu, tb_model model);
    this.vif = vif;
    this.cu = cu;
    this.model = model;
  endfunction

  static function int key_of(int wave, int tag);
    return wave * 256 + tag;
  endfunction

  // Blocks while the thread is at its limit or behind a synchronization
  task automatic issue(tb_event event_);
    int thread_key = event_.thread.id;
    if (event_.op inside {OP_LR, OP_SC} && $countones(event_.lanes) != 1 && !event_.expect_refusal)
      tb_error($sformatf(
               "cu%0d test issues %s with %0d lanes", cu, event_.op.name(), $countones(event_.lanes)
               ));
    if (!thread_outstanding.exists(thread_key)) thread_outstanding[thread_key] = 0;
    while (thread_outstanding[thread_key] >= max_per_thread || thread_sync.exists(
        thread_key
    ))
      @(posedge vif.clk);
    thread_outstanding[thread_key]++;
    if (event_.is_sync()) thread_sync[thread_key] = 1'b1;
    pending.push_back(event_);
    if (event_.is_sync()) wait_done(event_);
  endtask

  task automatic exec(tb_event event_);
    issue(event_);
    wait_done(event_);
  endtask

  task automatic wait_done(tb_event event_);
    while (!event_.done) @(posedge vif.clk);
  endtask

  task automatic wait_thread(tb_thread thread);
    while (thread_outstanding.exists(
        thread.id
    ) && thread_outstanding[thread.id] != 0)
      @(posedge vif.clk);
  endtask

  function bit idle();
    return pending.size() == 0 && outstanding.size() == 0;
  endfunction

  function void drive_idle();
    vif.req_valid = 1'b0;
    vif.req = '0;
    vif.rsp_ready = 1'b0;
  endfunction

  function cu_req_t request_of(tb_event event_);
    cu_req_t request = '0;
    request.op = event_.op;
    request.amo = event_.amo;
    request.size = event_.size;
    request.acq = event_.acq;
    request.rel = event_.rel;
    request.fence_pred = event_.pred;
    request.fence_succ = event_.succ;
    request.scope = event_.scope;
    request.ctx = ctx_t'(event_.thread.ctx);
    request.wave = wave_t'(event_.thread.wave);
    request.tag = instr_tag_t'(event_.tag);
    request.lane_mask = event_.send_lanes;
    request.released = event_.released;
    for (int lane = 0; lane < NumLane; lane++) begin
      if (!event_.lanes[lane]) continue;
      request.lane[lane].addr = event_.addr[lane];
      request.lane[lane].data = event_.wdata[lane];
      request.lane[lane].cmp  = event_.cmp[lane];
    end
    return request;
  endfunction

  // Picks a tag no instruction of the wavefront holds
  function int take_tag(tb_event event_);
    int wave_key = event_.thread.wave;
    if (!next_tag.exists(wave_key)) next_tag[wave_key] = 0;
    for (int attempt = 0; attempt < 256; attempt++) begin
      int tag = (next_tag[wave_key] + attempt) % 256;
      if (!outstanding.exists(key_of(event_.thread.wave, tag))) begin
        next_tag[wave_key] = (tag + 1) % 256;
        return tag;
      end
    end
    tb_error($sformatf("cu%0d no free tag", cu));
    return 0;
  endfunction

  function void finish_event(tb_event event_);
    int thread_key = event_.thread.id;
    int ctx = event_.thread.ctx;
    if (event_.retry_beats == 0 && event_.op == OP_ATOMIC && !event_.expect_refusal && event_.lanes != 0 &&
        event_.beats != line_lanes_count(event_, event_.lanes))
      tb_error($sformatf("cu%0d %0d beats for the %0d lines of %s", cu, event_.beats,
                         line_lanes_count(event_, event_.lanes), event_.describe()));
    recent_done[ctx].push_back(event_);
    if (recent_done[ctx].size() > 64) void'(recent_done[ctx].pop_front());
    outstanding.delete(key_of(event_.thread.wave, event_.tag));
    wave_outstanding[event_.thread.wave]--;
    thread_outstanding[thread_key]--;
    if (event_.is_sync()) thread_sync.delete(thread_key);
    completed++;
    event_.low_at_done = low_cycles;
    model.complete(event_, cycle);
    if (trace)
      $display(
          "TRACE cycle %0d cu%0d done %s beats %0d%s",
          cycle,
          cu,
          event_.describe(),
          event_.beats,
          event_.reads() ? event_.lanes_text(
              1'b1
          ) : ""
      );
  endfunction

  // Lanes of the mask that share a line with the lane
  function lane_mask_t line_lanes(tb_event event_, lane_mask_t mask, int lane);
    lane_mask_t result = '0;
    for (int other = 0; other < NumLane; other++)
    if (mask[other] && (event_.addr[other] >> LineOffW) == (event_.addr[lane] >> LineOffW))
      result[other] = 1'b1;
    return result;
  endfunction

  function int line_lanes_count(tb_event event_, lane_mask_t mask);
    bit lines[baddr_t];
    for (int lane = 0; lane < NumLane; lane++) if (mask[lane]) lines[event_.addr[lane] >> LineOffW] = 1'b1;
    return lines.size();
  endfunction

  function void take_response(cu_rsp_t response);
    int key = key_of(response.wave, response.tag);
    tb_event event_;
    lane_mask_t new_lanes;
    if ($isunknown(
            response.op
        ) || $isunknown(
            response.ctx
        ) || $isunknown(
            response.wave
        ) || $isunknown(
            response.tag
        ) || $isunknown(
            response.lane_done
        ) || $isunknown(
            response.retry
        ) || $isunknown(
            response.lane_retry
        ) || $isunknown(
            response.reissue
        )) begin
      tb_error($sformatf("cu%0d response with unknown control bits", cu));
      return;
    end
    if (!response.retry && response.lane_retry != 0)
      tb_error($sformatf("cu%0d lane_retry %h on a beat without retry", cu, response.lane_retry));
    if (!outstanding.exists(key)) begin
      tb_error($sformatf(
               "cu%0d response for no outstanding instruction: ctx %0d wave %0d tag %0d op %s%s",
               cu,
               response.ctx,
               response.wave,
               response.tag,
               response.op.name(),
               response.retry ? " (retry)" : ""
               ));
      return;
    end
    event_ = outstanding[key];
    if (response.ctx != event_.thread.ctx)
      tb_error($sformatf("cu%0d response context %0d for %s", cu, response.ctx, event_.describe()));
    if (response.op != event_.op)
      tb_error($sformatf("cu%0d response op %s for %s", cu, response.op.name(), event_.describe()));
    if (response.reissue) begin
      take_reissue(event_, response);
      return;
    end
    event_.beats++;
    if (response.retry) begin
      take_retry(event_, response);
      return;
    end
    // A beat of an earlier issue's lanes may still come after the latest
    // issue transferred behind a hand-back
    if (event_.whole_due && (response.lane_done & event_.issue_lanes) != 0)
      tb_error($sformatf(
               "cu%0d beat with lanes %h for an instruction that transferred behind a hand-back of its context and must be handed back whole: %s",
               cu,
               response.lane_done,
               event_.describe()
               ));
    if (event_.lanes == 0) begin
      if (response.lane_done != 0 || response.lane_err != 0 || response.sc_fail != 0)
        tb_error($sformatf(
                 "cu%0d lanes %h done for an instruction without lanes: %s",
                 cu,
                 response.lane_done,
                 event_.describe()
                 ));
      if (event_.replay)
        tb_error($sformatf("cu%0d beat for a handed-back instruction before its issue again: %s", cu,
                           event_.describe()));
      finish_event(event_);
      return;
    end
    new_lanes = response.lane_done;
    if (releases_reissued && event_.needs_reissue() && !event_.released && !event_.expect_refusal && new_lanes != 0)
      tb_error($sformatf("cu%0d lanes %h of a release done before its reissue beat: %s", cu, new_lanes,
                         event_.describe()));
    if (event_.expect_refusal) begin
      if (new_lanes != event_.issue_lanes || response.lane_err != event_.issue_lanes)
        tb_error($sformatf(
                 "cu%0d refused instruction answered with done %h err %h: %s",
                 cu,
                 new_lanes,
                 response.lane_err,
                 event_.describe()
                 ));
    end else if (new_lanes == 0) begin
      tb_error($sformatf("cu%0d empty beat for %s", cu, event_.describe()));
    end else begin
      // One beat per line of the issue that took the lanes. An atomic line of
      // several chunks can be split by a hand-back, so its beat may hold part
      // of the line.
      int first = 0;
      lane_mask_t issue_mask = event_.lanes;
      lane_mask_t expected;
      while (!new_lanes[first]) first++;
      foreach (event_.issue_masks[index]) if (event_.issue_masks[index][first]) issue_mask = event_.issue_masks[index];
      expected = line_lanes(event_, issue_mask, first);
      if (event_.op == OP_ATOMIC ? (new_lanes & ~expected) != 0 : new_lanes != expected)
        tb_error($sformatf(
                 "cu%0d beat lanes %h are not the lanes %h of one line: %s",
                 cu,
                 new_lanes,
                 expected,
                 event_.describe()
                 ));
    end
    if ((new_lanes & ~event_.open_lanes) != 0)
      tb_error($sformatf(
               "cu%0d beat lanes %h repeat or lie outside the issued lanes %h (done %h, handed back %h): %s",
               cu,
               new_lanes,
               event_.open_lanes,
               event_.done_mask,
               event_.retried,
               event_.describe()
               ));
    if ((response.lane_err & ~new_lanes) != 0 || (response.sc_fail & ~new_lanes) != 0)
      tb_error($sformatf(
               "cu%0d error lanes %h or sc_fail %h outside the beat lanes %h",
               cu,
               response.lane_err,
               response.sc_fail,
               new_lanes
               ));
    if (!event_.expect_err && !event_.expect_refusal && (response.lane_err & new_lanes) != 0)
      tb_error($sformatf(
               "cu%0d unexpected lane error %h: %s", cu, response.lane_err, event_.describe()));
    if (event_.op != OP_SC && response.sc_fail != 0)
      tb_error($sformatf("cu%0d sc_fail on a %s", cu, event_.op.name()));
    for (int lane = 0; lane < NumLane; lane++) begin
      bit returns_data = new_lanes[lane] && !response.lane_err[lane] && event_.reads();
      if ($isunknown(response.data[lane])) begin
        tb_error($sformatf("cu%0d unknown data on lane %0d: %s", cu, lane, event_.describe()));
        continue;
      end
      if (!returns_data && response.data[lane] != 0)
        tb_error($sformatf(
                 "cu%0d lane %0d data %h should be zero: %s",
                 cu,
                 lane,
                 response.data[lane],
                 event_.describe()
                 ));
      else if (event_.size == SIZE_4B && response.data[lane][63:32] != 0)
        tb_error($sformatf(
                 "cu%0d lane %0d 4-byte value %h not zero-extended: %s",
                 cu,
                 lane,
                 response.data[lane],
                 event_.describe()
                 ));
    end
    new_lanes &= event_.open_lanes;
    for (int lane = 0; lane < NumLane; lane++) begin
      if (!new_lanes[lane]) continue;
      event_.rdata[lane] = response.data[lane];
      event_.lane_cycle[lane] = cycle;
      event_.err[lane] = response.lane_err[lane];
      event_.sc_fail[lane] = response.sc_fail[lane];
    end
    event_.done_mask |= new_lanes;
    event_.open_lanes &= ~new_lanes;
    event_.issue_done |= new_lanes & event_.issue_lanes;
    if (event_.done_mask == event_.lanes) finish_event(event_);
  endfunction

  // A retry beat: the lanes go back into the wavefront's queue ahead of its
  // later instructions, and every later instruction of the context that had
  // transferred by now must come back whole
  function void take_retry(tb_event event_, cu_rsp_t response);
    int ctx = event_.thread.ctx;
    lane_mask_t handed = response.lane_retry;
    bit whole = handed == event_.issue_lanes && event_.issue_done == 0;
    int place;

    // Retry beat fields
    if (response.lane_done != 0 || response.lane_err != 0 || response.sc_fail != 0)
      tb_error($sformatf("cu%0d retry beat with done %h err %h sc_fail %h: %s", cu, response.lane_done,
                         response.lane_err, response.sc_fail, event_.describe()));
    for (int lane = 0; lane < NumLane; lane++)
    if (response.data[lane] !== '0) begin
      tb_error($sformatf("cu%0d retry beat with data %h on lane %0d: %s", cu, response.data[lane], lane,
                         event_.describe()));
      break;
    end

    // Lanes of the latest issue, each answered once
    if (event_.replay)
      tb_error($sformatf("cu%0d second retry beat before the issue again of %s", cu, event_.describe()));
    if ((handed & ~(event_.open_lanes & event_.issue_lanes)) != 0)
      tb_error($sformatf(
               "cu%0d retry lanes %h repeat or lie outside the open lanes %h of the issue %h: %s",
               cu,
               handed,
               event_.open_lanes & event_.issue_lanes,
               event_.issue_lanes,
               event_.describe()
               ));
    if (event_.issue_lanes != 0 && handed == 0)
      tb_error($sformatf("cu%0d retry beat without lanes for %s", cu, event_.describe()));
    if (event_.op != OP_ATOMIC)
      for (int lane = 0; lane < NumLane; lane++)
      if (handed[lane] && (line_lanes(event_, event_.issue_lanes, lane) & ~handed) != 0)
        tb_error($sformatf("cu%0d retry lanes %h split the line of lane %0d: %s", cu, handed, lane,
                           event_.describe()));

    // A release is handed back only before its release step, and no lane of
    // it is performed before that step, so the whole issue comes back. An
    // issue marked released goes back like any other.
    if (event_.rel && event_.may_write() && !event_.released &&
        (event_.done_mask != 0 || handed != event_.issue_lanes))
      tb_error($sformatf(
               "cu%0d release handed back after its release step: lanes %h back, %h done, issue %h: %s",
               cu,
               handed,
               event_.done_mask,
               event_.issue_lanes,
               event_.describe()
               ));

    // Transfer order of the context
    if (last_retry_transfer.exists(ctx) && event_.transfer_step <= last_retry_transfer[ctx])
      tb_error($sformatf(
               "cu%0d retry beats of context %0d out of transfer order: this issue transferred at step %0d, an earlier retry beat's at %0d: %s",
               cu,
               ctx,
               event_.transfer_step,
               last_retry_transfer[ctx],
               event_.describe()
               ));
    last_retry_transfer[ctx] = event_.transfer_step;
    if (event_.whole_due && !whole)
      tb_error($sformatf(
               "cu%0d instruction behind a hand-back of its context came back in part: lanes %h of issue %h, %h done: %s",
               cu,
               handed,
               event_.issue_lanes,
               event_.issue_done,
               event_.describe()
               ));
    event_.whole_due = 1'b0;

    // Later instructions of the context, outstanding or already finished
    foreach (outstanding[key]) begin
      tb_event later = outstanding[key];
      if (later == event_ || later.thread.ctx != ctx || later.replay || later.expect_refusal ||
          later.transfer_step <= event_.transfer_step)
        continue;
      if (later.issue_done != 0)
        tb_error($sformatf(
                 "cu%0d lanes %h done for an instruction that transferred behind a handed-back one (%s): %s",
                 cu,
                 later.issue_done,
                 event_.describe(),
                 later.describe()
                 ));
      later.whole_due = 1'b1;
    end
    foreach (recent_done[ctx][index])
    if (recent_done[ctx][index].transfer_step > event_.transfer_step && !recent_done[ctx][index].expect_refusal)
      tb_error($sformatf(
               "cu%0d %s completed although it transferred behind the handed-back %s",
               cu,
               recent_done[ctx][index].describe(),
               event_.describe()
               ));

    // Counts and the queue
    retry_beats++;
    ctx_retry_beats[ctx]++;
    if (whole) begin
      whole_handbacks++;
      ctx_whole_handbacks[ctx]++;
    end
    event_.retry_cycles.push_back(cycle);
    event_.retry_masks.push_back(handed);
    event_.retry_issues.push_back(event_.issue_lanes);
    event_.retry_beats++;
    event_.retried |= handed;
    event_.open_lanes &= ~handed;
    event_.send_lanes = handed;
    put_back(event_);
    if (trace)
      $display("TRACE cycle %0d cu%0d retry %s lanes %h", cycle, cu, event_.describe(), handed);
  endfunction

  // Into the wavefront's queue, ahead of its later instructions and behind
  // its older hand-backs
  function void put_back(tb_event event_);
    int place = pending.size();
    event_.replay = 1'b1;
    event_.back_step = step;
    foreach (pending[index]) begin
      if (pending[index].thread == event_.thread && (!pending[index].replay || pending[index].seq > event_.seq)) begin
        place = index;
        break;
      end
    end
    pending.insert(place, event_);
  endfunction

  // A reissue beat: the release step is done, and the instruction goes
  // again whole, marked released
  function void take_reissue(tb_event event_, cu_rsp_t response);
    int ctx = event_.thread.ctx;
    if (response.retry || response.lane_retry != 0 || response.lane_done != 0 || response.lane_err != 0 ||
        response.sc_fail != 0)
      tb_error($sformatf("cu%0d reissue beat with retry %b lanes %h done %h err %h sc_fail %h: %s", cu,
                         response.retry, response.lane_retry, response.lane_done, response.lane_err,
                         response.sc_fail, event_.describe()));
    for (int lane = 0; lane < NumLane; lane++)
    if (response.data[lane] !== '0) begin
      tb_error($sformatf("cu%0d reissue beat with data %h on lane %0d: %s", cu, response.data[lane], lane,
                         event_.describe()));
      break;
    end
    if (!event_.needs_reissue() || event_.expect_refusal) begin
      tb_error($sformatf("cu%0d reissue beat for an instruction that is not a release store or atomic with lanes: %s",
                         cu, event_.describe()));
      return;
    end
    if (event_.released) begin
      tb_error($sformatf("cu%0d second reissue beat, after the release step was done: %s", cu, event_.describe()));
      return;
    end
    if (event_.replay) begin
      tb_error($sformatf("cu%0d reissue beat for an issue already handed back: %s", cu, event_.describe()));
      return;
    end
    if (event_.done_mask != 0 || event_.issue_lanes != event_.lanes)
      tb_error($sformatf("cu%0d reissue beat with lanes %h done and %h in the issue: %s", cu, event_.done_mask,
                         event_.issue_lanes, event_.describe()));
    if (event_.whole_due)
      tb_error($sformatf(
               "cu%0d release started its step although it transferred behind a hand-back of its context: %s",
               cu,
               event_.describe()
               ));
    event_.whole_due = 1'b0;

    reissue_beats++;
    ctx_reissue_beats[ctx]++;
    event_.reissue_beats++;
    event_.reissue_cycle = cycle;
    event_.released = 1'b1;
    event_.open_lanes &= ~event_.issue_lanes;
    event_.send_lanes = event_.lanes;
    event_.hold_step = step + urange(reissue_hold_min, reissue_hold_max);
    put_back(event_);
    if (trace) $display("TRACE cycle %0d cu%0d reissue %s", cycle, cu, event_.describe());
  endfunction

  // Reissue beats taken whose instruction has not been issued again
  function int pending_reissues();
    int count = 0;
    foreach (pending[index]) if (pending[index].released && pending[index].released_cycle < 0) count++;
    return count;
  endfunction

  // Oldest waiting instruction of a random thread whose context is ready
  function int pick_pending(logic [NumCtx-1:0] ready);
    int choices[$];
    bit seen[int];
    foreach (pending[index]) begin
      int thread_key = pending[index].thread.id;
      if (seen.exists(thread_key)) continue;
      seen[thread_key] = 1'b1;
      if (pending[index].hold_step > step) continue;
      if (ready[pending[index].thread.ctx] === 1'b1) choices.push_back(index);
    end
    if (choices.size() == 0) begin
      // Offer a blocked context now and then; the port lets it be withdrawn.
      // An instruction held after its reissue beat is never offered.
      if (pending.size() != 0 && chance(blocked_offer_percent))
        foreach (pending[index]) if (pending[index].hold_step <= step) return index;
      return -1;
    end
    return oldest_back(choices[$urandom%choices.size()]);
  endfunction

  // A context's handed-back instructions go again in the order they came
  // back, whichever wavefront the pick chose, so none of them starves
  function int oldest_back(int choice);
    int oldest = choice;
    bit seen[int];
    foreach (pending[index]) begin
      int thread_key = pending[index].thread.id;
      if (seen.exists(thread_key)) continue;
      seen[thread_key] = 1'b1;
      if (pending[index].hold_step > step) continue;
      if (pending[index].replay && pending[index].thread.ctx == pending[choice].thread.ctx &&
          (!pending[oldest].replay || pending[index].back_step < pending[oldest].back_step))
        oldest = index;
    end
    return oldest;
  endfunction

  task automatic run();
    int choice;
    logic [NumCtx-1:0] ready_early;
    drive_idle();
    forever begin
      @(posedge vif.clk);
      #1;
      if (in_reset) begin
        drive_idle();
        presented = null;
        continue;
      end
      if (!vif.rsp_ready) low_cycles++;
      step++;
      ready_early = vif.req_ready;
      presented = null;
      choice = chance(idle_percent) ? -1 : pick_pending(ready_early);
      if (choice >= 0) begin
        presented = pending[choice];
        if (presented.issues == 0) begin
          presented.tag = take_tag(presented);
          presented.send_lanes = presented.lanes;
        end
        vif.req = request_of(presented);
      end else if (chance(50)) vif.req = random_request();
      vif.req_valid = presented != null;
      if (rsp_pause_left == 0 && rsp_pause_percent > 0 && chance(rsp_pause_percent))
        rsp_pause_left = rsp_pause_cycles;
      if (rsp_pause_left > 0) begin
        vif.rsp_ready = 1'b0;
        rsp_pause_left--;
      end else vif.rsp_ready = chance(rsp_ready_percent);
      #7;
      if ($isunknown(vif.rsp_valid) || $isunknown(vif.req_ready))
        tb_error($sformatf("cu%0d response valid or request ready unknown", cu));
      else if (vif.req_ready !== ready_early)
        tb_error($sformatf(
                 "cu%0d request ready changed with the request presented: %h then %h",
                 cu,
                 ready_early,
                 vif.req_ready
                 ));

      // A context stays blocked while its retry beat waits to be taken
      if (retry_held && ready_early[retry_held_ctx] === 1'b1)
        tb_error($sformatf("cu%0d context %0d ready while its retry beat waits on the response port", cu,
                           retry_held_ctx));
      retry_held = vif.rsp_valid === 1'b1 && vif.rsp.retry === 1'b1 && !vif.rsp_ready;
      retry_held_ctx = vif.rsp.ctx;

      // Cycles a handed-back instruction could have gone again, which the bound leaves out
      if (vif.rsp_ready)
        foreach (pending[index])
        if (pending[index].replay && pending[index] != presented && ready_early[pending[index].thread.ctx] === 1'b1)
          pending[index].replay_wait++;

      if (vif.rsp_valid === 1'b1 && vif.rsp_ready) take_response(vif.rsp);
      if (presented != null && vif.req_ready[presented.thread.ctx] === 1'b1) begin
        foreach (pending[index]) begin
          if (pending[index] == presented) begin
            pending.delete(index);
            break;
          end
        end
        presented.issues++;
        presented.issue_lanes = presented.send_lanes;
        presented.issue_masks.push_back(presented.send_lanes);
        presented.open_lanes |= presented.send_lanes;
        presented.issue_done = '0;
        presented.transfer_step = step;
      end
      if (presented != null && presented.issues > 1 && presented.transfer_step == step &&
          presented.released && presented.released_cycle < 0) begin
        presented.replay = 1'b0;
        presented.released_cycle = cycle + 1;
        reissued++;
        released_issues++;
        if (trace)
          $display("TRACE cycle %0d cu%0d issue released %s tag %0d", cycle + 1, cu, presented.describe(),
                   presented.tag);
      end else if (presented != null && presented.issues > 1 && presented.transfer_step == step) begin
        int ctx = presented.thread.ctx;
        presented.replay = 1'b0;
        reissued++;
        lanes_reissued += $countones(presented.send_lanes);
        ctx_lanes_reissued[ctx] += $countones(presented.send_lanes);
        if (trace)
          $display("TRACE cycle %0d cu%0d issue again %s tag %0d lanes %h", cycle + 1, cu, presented.describe(),
                   presented.tag, presented.send_lanes);
      end else if (presented != null && presented.transfer_step == step) begin
        if (!wave_outstanding.exists(presented.thread.wave)) wave_outstanding[presented.thread.wave] = 0;
        if (wave_outstanding[presented.thread.wave] > 0 && wave_ctx[presented.thread.wave] != presented.thread.ctx)
          tb_error($sformatf("cu%0d wave %0d issued for ctx %0d while ctx %0d has it outstanding", cu,
                             presented.thread.wave, presented.thread.ctx, wave_ctx[presented.thread.wave]));
        wave_ctx[presented.thread.wave] = presented.thread.ctx;
        wave_outstanding[presented.thread.wave]++;
        outstanding[key_of(presented.thread.wave, presented.tag)] = presented;
        presented.low_at_issue = low_cycles;
        model.issue(presented, cycle + 1);
        issued++;
        if (trace)
          $display(
              "TRACE cycle %0d cu%0d issue %s tag %0d%s",
              cycle + 1,
              cu,
              presented.describe(),
              presented.tag,
              presented.may_write() ? presented.lanes_text(
                  1'b0
              ) : ""
          );
      end
    end
  endtask

  // Hand-back order state, dropped with abandoned instructions
  function void forget_handbacks();
    last_retry_transfer.delete();
    recent_done.delete();
    retry_held = 1'b0;
  endfunction

  // Payload of a cycle without a valid request
  function cu_req_t random_request();
    logic [$bits(cu_req_t)+31:0] noise;
    for (int word = 0; word <= $bits(cu_req_t) / 32; word++) noise[32*word+:32] = $urandom;
    return cu_req_t'(noise[$bits(cu_req_t)-1:0]);
  endfunction

  function void report_outstanding();
    foreach (outstanding[key])
    $display(
        "  cu%0d outstanding %s done lanes %h",
        cu,
        outstanding[key].describe(),
        outstanding[key].done_mask
    );
    foreach (pending[index])
    if (pending[index].replay)
      $display("  cu%0d handed back %s lanes %h, issued %0d times%s", cu, pending[index].describe(),
               pending[index].send_lanes, pending[index].issues,
               pending[index].released ? ", reissue beat taken" : "");
    if (pending.size() != 0)
      $display("  cu%0d %0d instructions waiting to issue", cu, pending.size());
  endfunction
endclass
