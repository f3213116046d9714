// Releases handed back for their release step, and later accesses of a
// wavefront behind its handed-back lanes

// WR-5: a store-release at system scope, followed at once by MODE writes of
// its context until one is accepted. Every write before the reissued store's
// last beat must be refused.
class test_review_wr5 extends tb_review_test;
  int     ctx    = 9;
  int     wave   = 3;
  int     rounds = 6;
  baddr_t base   = 48'hC800_0000;

  // 0 release step, 1 back at the CU, 2 issued again, 3 complete
  static function int release_state(tb_event event_);
    if (event_.done) return 3;
    if (event_.released_cycle >= 0) return 2;
    if (event_.reissue_beats != 0) return 1;
    return 0;
  endfunction

  task run(tb_env env);
    int mode = 0;
    string what[3] = '{
        "MODE write refused during the release step",
        "MODE write refused with the store back at the CU",
        "MODE write refused with the reissued store in flight"
    };
    max_cycles = 1000000;
    random_backpressure(env, 40, 200);

    // The CU holds each reissue for a while, so that MODE writes meet it
    env.cu[0].reissue_hold_min = 30;
    env.cu[0].reissue_hold_max = 80;

    for (int round = 0; round < rounds; round++) begin
      int next = (mode + 1) % 3;
      bit accepted = 1'b0;
      tb_event release_event;
      logic [31:0] value;

      // Dirty lines, so that the release step has lines to write
      for (int line = 0; line < 6; line++)
        env.store_word(0, ctx, wave, base + baddr_t'(round * 8 + line) * 48'h80 + urange(0, 31) * 4,
                       next_value(ctx));
      release_event = one_lane(env, 0, ctx, wave, OP_STORE, base + 48'h4_0000 + baddr_t'(round) * 48'h80,
                               next_value(ctx), SIZE_4B, 1'b0, 1'b1, SCOPE_SYSTEM);
      send(env, 0, release_event);

      while (!accepted) begin
        bit slverr;
        int state_before = release_state(release_event);
        int state_after;
        env.apb.write(context_register(ctx, 0), next, slverr);
        state_after = release_state(release_event);
        if (!slverr) begin
          accepted = 1'b1;
          if (!release_event.done)
            tb_error($sformatf("MODE write of context %0d accepted before the response of %s", ctx,
                               release_event.describe()));
          else count_evidence("MODE write accepted after the reissued store's response");
        end else if (state_before == state_after && state_before < 3) begin
          count_evidence(what[state_before]);
        end else if (state_before == 3 && cycle > release_event.done_cycle + 2000) begin
          tb_error($sformatf("MODE write of context %0d still refused %0d cycles after %s completed", ctx,
                             cycle - release_event.done_cycle, release_event.describe()));
          break;
        end
      end
      read_register(env, context_register(ctx, 0), value);
      if (accepted && value != next) tb_error($sformatf("MODE of context %0d reads %0d after writing %0d", ctx, value, next));
      if (accepted) mode = next;
      if (release_event.reissue_beats != 0) count_evidence("store-release reissued");
    end

    require_evidence("store-release reissued", rounds);
    require_evidence(what[0], rounds);
    require_evidence(what[1], 2 * rounds);
    require_evidence("MODE write accepted after the reissued store's response", rounds);
    finish(env);
  endtask
endclass

// Releases without an active lane on every wavefront of a context, which
// are answered as fences, and then a system-scope store-release with a lane
// on each of those wavefronts. A flag or system place left behind by the
// empty ones would keep the context's ready bit low.
class test_sync_wave_empty_releases extends tb_review_test;
  int      ctx      = 10;
  int      per_wave = 3;
  longint  limit    = 40000;
  baddr_t  base     = 48'hCA00_0000;
  tb_event empty[$];
  tb_event followers[$];

  task automatic empty_releases(tb_env env, int cu_index, int wave);
    for (int index = 0; index < per_wave; index++) begin
      tb_event event_ = env.make(cu_index, ctx, wave, (index == 1) ? OP_ATOMIC : OP_STORE);
      if (chance(50))
        env.store_word(cu_index, ctx, wave, base + baddr_t'(cu_index * NumWave + wave) * 48'h80 + 4 * index,
                       next_value(wave));
      event_.rel = 1'b1;
      event_.scope = (index == 1) ? SCOPE_DEVICE : SCOPE_SYSTEM;
      empty.push_back(event_);
      env.cu[cu_index].exec(event_);
    end
  endtask

  task automatic one_release(tb_env env, int cu_index, int wave);
    tb_event event_ = one_lane(env, cu_index, ctx, wave, OP_STORE,
                               base + 48'h10_0000 + baddr_t'(cu_index * NumWave + wave) * 48'h80,
                               next_value(wave), SIZE_4B, 1'b0, 1'b1, SCOPE_SYSTEM);
    followers.push_back(event_);
    env.cu[cu_index].exec(event_);
  endtask

  task run(tb_env env);
    int remaining = 0;
    longint longest = 0;
    int late = 0;
    max_cycles = 3000000;
    random_backpressure(env, 20, 150);

    // Every late release is printed, up to one per atomic, so that a run
    // listed as known is checked line by line
    error_print_limit = 3 * env.num_cu * NumWave;

    for (int cu_index = 0; cu_index < env.num_cu; cu_index++)
      for (int wave = 0; wave < NumWave; wave++) begin
        automatic int cu_copy = cu_index;
        automatic int wave_copy = wave;
        remaining++;
        fork
          begin
            empty_releases(env, cu_copy, wave_copy);
            remaining--;
          end
        join_none
      end
    while (remaining != 0) env.cycles(1);

    for (int cu_index = 0; cu_index < env.num_cu; cu_index++)
      for (int wave = 0; wave < NumWave; wave++) begin
        automatic int cu_copy = cu_index;
        automatic int wave_copy = wave;
        remaining++;
        fork
          begin
            one_release(env, cu_copy, wave_copy);
            remaining--;
          end
        join_none
      end
    while (remaining != 0) env.cycles(1);

    foreach (empty[index]) begin
      tb_event event_ = empty[index];
      if (event_.reissue_beats != 0 || event_.beats - event_.retry_beats != 1)
        tb_error($sformatf("%s took %0d beats, %0d of them reissue beats", event_.describe(), event_.beats,
                           event_.reissue_beats));
      else count_evidence("release without an active lane answered as a fence");
    end
    foreach (followers[index]) begin
      longint latency = followers[index].done_cycle - followers[index].issue_cycle;
      if (latency > longest) longest = latency;
      if (latency > limit) late++;
      else count_evidence("system-scope store-release after the empty ones complete in time");
    end
    tb_note($sformatf("longest system-scope store-release after the empty ones: %0d cycles (limit %0d), %0d late",
                      longest, limit, late));
    require_evidence("release without an active lane answered as a fence", env.num_cu * NumWave * per_wave);
    require_evidence("system-scope store-release after the empty ones complete in time", env.num_cu * NumWave);
    finish(env);
  endtask
endclass

// A block reset while reissues are pending, then a store-release offered in
// the first cycle after the reset on each wavefront that had one pending
class test_reset_reissue_pending extends test_reset_mid_traffic;
  int rounds = 3;

  // Stores, then a store-release of one or two lines, at either scope
  task automatic releaser(tb_env env, int cu_index, int wave, baddr_t base);
    int ctx = (cu_index + wave) % NumCtx;
    forever begin
      tb_event event_ = env.make(cu_index, ctx, wave, OP_STORE);
      int lines = urange(1, 2);
      repeat (urange(1, 3))
        env.store_word(cu_index, ctx, wave, base + urange(0, 15) * 48'h80 + urange(0, 31) * 4, next_value(wave));
      for (int line = 0; line < lines; line++)
        env.add_lane(event_, line * 16 + urange(0, 15), base + urange(0, 15) * 48'h80 + urange(0, 31) * 4,
                     next_value(wave));
      event_.rel = 1'b1;
      event_.scope = chance(50) ? SCOPE_SYSTEM : SCOPE_DEVICE;
      env.cu[cu_index].exec(event_);
    end
  endtask

  function int pending_reissues(tb_env env);
    int count = 0;
    foreach (env.cu[index]) count += env.cu[index].pending_reissues();
    return count;
  endfunction

  task run(tb_env env);
    max_cycles = 3000000;
    random_backpressure(env, 100, 300);
    foreach (env.cu[index]) begin
      env.cu[index].reissue_hold_min = 50;
      env.cu[index].reissue_hold_max = 300;
    end

    for (int round = 0; round < rounds; round++) begin
      tb_event offered[$];
      int waves[int];
      int ctxs[int];
      longint rise[int];
      longint waited = cycle;
      baddr_t base = 48'hCE00_0000 + baddr_t'(round) * 48'h1_0000;
      offered.delete();
      waves.delete();
      ctxs.delete();
      rise.delete();

      // Traffic until reissues are pending at a CU
      fork
        begin
          for (int cu_index = 0; cu_index < env.num_cu; cu_index++)
            for (int wave = 0; wave < 6; wave++) begin
              automatic int cu_copy = cu_index;
              automatic int wave_copy = 20 + round * 8 + wave;
              fork
                if (wave_copy % 4 == 0) traffic(env, cu_copy, wave_copy, base);
                else releaser(env, cu_copy, wave_copy, base + 48'h8000);
              join_none
            end
          env.cycles(urange(200, 600));
          while (pending_reissues(env) < env.num_cu && cycle < waited + 30000) env.cycles(1);
          env.cycles(urange(0, 10));
          disable fork;
        end
      join

      // Wavefronts with a reissue pending when the reset is asserted
      foreach (env.cu[index])
        foreach (env.cu[index].pending[place]) begin
          tb_event event_ = env.cu[index].pending[place];
          if (event_.reissue_beats == 0 || event_.released_cycle >= 0) continue;
          waves[index] = event_.thread.wave;
          ctxs[index] = event_.thread.ctx;
          count_evidence("reissue pending at a reset");
        end
      tb_note($sformatf("round %0d: %0d reissues pending at the reset", round, pending_reissues(env)));

      tb_top.rst_n = 1'b0;
      in_reset = 1'b1;
      #1;
      check_quiet(env, "right after reset assertion");
      abandon(env);
      repeat (urange(3, 30)) begin
        env.cycles(1);
        #8;
        check_quiet(env, "during reset");
      end
      @(posedge env.host_vif.clk);
      #2;
      tb_top.rst_n = 1'b1;
      in_reset = 1'b0;
      @(posedge env.host_vif.clk);

      // A store-release offered from the first cycle on the wavefront that
      // had the reissue pending. It runs another context, because the reset
      // dropped the stores that a system-scope release of the old one would
      // have to write back.
      foreach (env.cu[index]) begin
        int wave = waves.exists(index) ? waves[index] : 60;
        int ctx = ((ctxs.exists(index) ? ctxs[index] : index) + 8) % NumCtx;
        tb_event event_ = one_lane(env, index, ctx, wave, OP_STORE, base + 48'h4000 + baddr_t'(index) * 48'h80,
                                   next_value(index), SIZE_4B, 1'b0, 1'b1, (index % 2 == 0) ? SCOPE_DEVICE :
                                   SCOPE_SYSTEM);
        env.cu[index].idle_percent = 0;
        env.cu[index].blocked_offer_percent = 100;
        offered.push_back(event_);
        fork
          env.cu[index].issue(event_);
        join_none
      end
      #3;
      foreach (env.cu_vif[index])
        if (env.cu_vif[index].req_valid === 1'b1 && env.cu_vif[index].req.op == OP_STORE &&
            env.cu_vif[index].req.rel === 1'b1)
          count_evidence("store-release offered in the first cycle after a reset");

      // Each goes in the first cycle its context's ready bit is high
      while (rise.size() < env.num_cu && cycle < waited + 100000) begin
        @(posedge env.host_vif.clk);
        #8;
        foreach (offered[index])
          if (!rise.exists(index) && env.cu_vif[index].req_ready[offered[index].thread.ctx] === 1'b1)
            rise[index] = cycle;
      end
      foreach (offered[index]) begin
        env.cu[index].wait_done(offered[index]);
        env.cu[index].blocked_offer_percent = 20;
        env.cu[index].idle_percent = 10;
        if (!rise.exists(index) || offered[index].issue_cycle != rise[index] + 1)
          tb_error($sformatf("cu%0d store-release offered from the first cycle transferred at %0d, ready rose at %0d",
                             index, offered[index].issue_cycle - 1, rise.exists(index) ? rise[index] : -1));
        if (waves.exists(index)) count_evidence("store-release after a reset on a wavefront that had a reissue pending");
      end

      // A message passed through a release of one of those wavefronts
      begin
        baddr_t flag = base + 48'h6000;
        logic [31:0] data = next_value(8'hE5);
        int wave = waves.exists(0) ? waves[0] : 60;
        int ctx = ((ctxs.exists(0) ? ctxs[0] : 0) + 8) % NumCtx;
        env.store_word(0, ctx, wave, base + 48'h6080, data);
        release_flag(env, 0, ctx, wave, flag, 1);
        wait_flag(env, 1 % env.num_cu, ctx, 63, flag, 1);
        expect_load(env, 1 % env.num_cu, ctx, 63, base + 48'h6080, data, "message after the reset");
      end
      env.wait_idle();
    end
    require_evidence("reissue pending at a reset", rounds);
    require_evidence("store-release offered in the first cycle after a reset", rounds * env.num_cu);
    require_evidence("store-release after a reset on a wavefront that had a reissue pending", rounds);
  endtask
endclass

// WR-1: a load of four lines and, right behind it, a store of its wavefront
// to a word of the load's last line and a store-release of a flag. The
// context is capped at four miss entries that other wavefronts keep busy, so
// the load's last line is often handed back with the store already in the
// L1. The load must never return the store's value, and another CU that
// acquires the flag must read the store.
//
// A context keeps one instruction in the coalescer's input queue, so the
// flag's release can no longer queue behind a store that waits there. In a
// second phase the holders stop, the cap is back at its reset value and the
// load reads only the store's line. The store follows it into the grouping
// stage, waits for that unsent read and goes back with the release already
// behind it.
class test_review_wr1 extends tb_review_test;
  int     ctx    = 7;
  int     rounds = 80;
  int     rounds_unsent = 20;
  baddr_t base   = 48'hCC00_0000;
  bit     stop;
  int     holding;

  // Two-line loads of new lines, which keep the context's miss entries taken
  task automatic holder(tb_env env, int wave);
    baddr_t region = base + 48'h10_0000 + baddr_t'(wave) * 48'h10_0000;
    for (int pass = 0; !stop; pass++) begin
      tb_event event_ = env.make(0, ctx, wave, OP_LOAD);
      env.add_lane(event_, urange(0, 15), region + baddr_t'(2 * pass) * 48'h80 + urange(0, 31) * 4);
      env.add_lane(event_, urange(16, 31), region + baddr_t'(2 * pass + 1) * 48'h80 + urange(0, 31) * 4);
      env.cu[0].issue(event_);
      env.cycles(urange(0, 8));
    end
    env.cu[0].wait_thread(env.model.thread(0, ctx, wave));
    holding--;
  endtask

  task automatic one_round(tb_env env, int round, bit one_line);
    tb_thread thread = env.model.thread(0, ctx, 0);
    tb_event load = env.make(0, ctx, 0, OP_LOAD);
    tb_event store;
    tb_event flag_release;
    baddr_t lines = base + baddr_t'(round * 4) * 48'h80;
    baddr_t target = lines + 3 * 48'h80 + 7 * 4;
    baddr_t flag = base + 48'h8_0000 + baddr_t'(round) * 48'h80;
    logic [31:0] value = next_value(ctx);
    logic [31:0] flag_value = next_value(ctx);
    for (int lane = 0; lane < NumLane; lane++)
    env.add_lane(load, lane, lines + baddr_t'(one_line ? 3 : lane / 8) * 48'h80 + 4 * (lane % 8));
    store = one_lane(env, 0, ctx, 0, OP_STORE, target, value);
    env.cu[0].issue(load);
    env.cu[0].issue(store);
    flag_release = one_lane(env, 0, ctx, 0, OP_STORE, flag, flag_value, SIZE_4B, 1'b0, 1'b1, SCOPE_DEVICE);
    env.cu[0].issue(flag_release);
    env.cu[0].wait_thread(thread);

    if (load.rdata[31][31:0] == value)
      tb_error($sformatf("round %0d: the load returned %h, the value of the later store: %s", round, value,
                         load.describe()));
    // Retry beats of the load taken after the store had transferred
    begin
      bit met = 1'b0;
      bit partial = 1'b0;
      foreach (load.retry_cycles[index])
        if (load.retry_masks[index][31] && store.retry_beats != 0 && store.issue_cycle <= load.retry_cycles[index]) begin
          met = 1'b1;
          if (load.retry_masks[index] != load.retry_issues[index]) partial = 1'b1;
        end
      if (met) count_evidence("load's last line handed back with the next store in the L1");
      if (partial) count_evidence("load's last line handed back after other lines were taken");
    end
    begin
      bit met = 1'b0;
      foreach (store.retry_cycles[index]) if (flag_release.issue_cycle <= store.retry_cycles[index]) met = 1'b1;
      if (met) count_evidence("store handed back with the store-release of a flag behind it");
    end
    wait_flag(env, 1 % env.num_cu, ctx, 10, flag, flag_value);
    expect_load(env, 1 % env.num_cu, ctx, 10, target, value, $sformatf("round %0d store before the flag", round));
  endtask

  task run(tb_env env);
    max_cycles = 3000000;
    random_backpressure(env, 20, 100);
    env.axi.latency_min = 300;
    env.axi.latency_max = 375;
    write_register(env, context_register(ctx, 'h50), 4);
    env.cu[0].idle_percent = 0;
    for (int wave = 1; wave <= 3; wave++) begin
      automatic int wave_copy = wave;
      holding++;
      fork
        holder(env, wave_copy);
      join_none
    end
    for (int round = 0; round < rounds; round++) one_round(env, round, 1'b0);
    stop = 1'b1;
    while (holding != 0) env.cycles(1);

    write_register(env, context_register(ctx, 'h50), 17);
    for (int round = rounds; round < rounds + rounds_unsent; round++) one_round(env, round, 1'b1);
    tb_note($sformatf("cu0: %0d retry beats, %0d instructions handed back whole", env.cu[0].retry_beats,
                      env.cu[0].whole_handbacks));
    require_evidence("load's last line handed back with the next store in the L1", 10);
    require_evidence("load's last line handed back after other lines were taken", 10);
    require_evidence("store handed back with the store-release of a flag behind it", 3);
    finish(env);
  endtask
endclass

function automatic tb_test create_handback_test(string name);
  case (name)
    "review_wr1_load_behind_store": begin
      test_review_wr1 test = new();
      return test;
    end
    "review_wr5_mode_after_release": begin
      test_review_wr5 test = new();
      return test;
    end
    "sync_wave_empty_releases": begin
      test_sync_wave_empty_releases test = new();
      return test;
    end
    "reset_reissue_pending": begin
      test_reset_reissue_pending test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
