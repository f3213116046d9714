// System places of one CU held by long system-scope releases

// Context 3 of cu0 holds its own system place with a system fence over dirty
// lines, and contexts 4 to 7 hold the sixteen shared places with fences of
// their own, all against slow memory. Context 3 then offers only loads, which
// must go on with its ready bit high. With retry_case set, context 3 also
// issues one more system-scope store-release while no place is free, which
// must come back in a retry beat and complete once issued again.
class test_sysplace_loads extends tb_review_test;
  int     cu_index       = 0;
  int     loader_ctx     = 3;
  int     first_holder   = 4;
  int     holder_ctxs    = 4;
  int     holds_per_ctx  = 5;
  int     shared_places  = 16;
  int     loader_waves   = 4;
  int     warm_lines     = 16;
  int     slow_latency   = 3000;
  int     load_span      = 1200;
  int     rounds         = 2;
  int     settle         = 300;
  int     own_queue_time = 16;
  bit     retry_case;
  baddr_t base           = 48'hD100_0000;

  tb_env   env;
  tb_event holds[$];
  tb_event extra_release;
  bit      stop_loads;
  bit      monitoring;
  int      round;

  // Port-side counts
  longint  window_cycles;
  longint  offer_cycles;
  longint  low_cycles;
  longint  handback_cycles;
  longint  excused_cycles;
  longint  last_own_transfer = -1;
  longint  round_window;
  int      loads_in_window;
  int      retries_in_window;
  int      retries_seen;
  int      loads_open;
  longint  load_cycles;
  int      deepest_shared;

  function baddr_t line_of(int ctx, int index);
    return base + baddr_t'(round) * 48'h10_0000 + baddr_t'(ctx * 256 + index) * 48'h80;
  endfunction

  function baddr_t warm_line(int index);
    return base + 48'h80_0000 + baddr_t'(index) * 48'h80;
  endfunction

  // A fence holds its place from its transfer until its beat, as seen at the
  // port, which can only overstate the busy time by the beat's own delay
  static function bit holding(tb_event event_);
    return event_.issue_cycle >= 0 && !event_.done && !event_.replay;
  endfunction

  function void count_places(output bit loader_own, output int shared_used);
    int per_ctx[int];
    foreach (holds[index])
      if (holding(holds[index])) begin
        int ctx = holds[index].thread.ctx;
        per_ctx[ctx] = per_ctx.exists(ctx) ? per_ctx[ctx] + 1 : 1;
      end
    loader_own  = per_ctx.exists(loader_ctx);
    shared_used = 0;
    foreach (per_ctx[ctx]) if (per_ctx[ctx] > 1) shared_used += per_ctx[ctx] - 1;
  endfunction

  // 1 when the loader context waits with loads only, 2 when one of its
  // instructions is handed back, 0 otherwise
  function int loader_offer();
    bit any = 1'b0;
    foreach (env.cu[cu_index].pending[index]) begin
      tb_event event_ = env.cu[cu_index].pending[index];
      if (event_.thread.ctx != loader_ctx) continue;
      if (event_.replay) return 2;
      if (event_.op != OP_LOAD || event_.acq) return 0;
      any = 1'b1;
    end
    return any ? 1 : 0;
  endfunction

  function bit window_open();
    bit loader_own;
    int shared_used;
    count_places(loader_own, shared_used);
    if (shared_used > deepest_shared) deepest_shared = shared_used;
    return loader_own && shared_used >= shared_places;
  endfunction

  task automatic monitor();
    forever begin
      @(posedge env.cu_vif[cu_index].clk);
      #2;
      if (!monitoring) continue;
      if (window_open()) begin
        int offer = loader_offer();
        window_cycles++;
        round_window++;
        if (offer == 2) handback_cycles++;
        if (loads_open != 0) load_cycles++;
        if (offer == 1) begin
          offer_cycles++;
          if (env.cu_vif[cu_index].req_ready[loader_ctx] !== 1'b1) begin
            if (last_own_transfer >= 0 && cycle - last_own_transfer <= own_queue_time) excused_cycles++;
            else low_cycles++;
          end
        end
        if (extra_release != null && extra_release.retry_beats > retries_seen) retries_in_window++;
      end
      if (extra_release != null) retries_seen = extra_release.retry_beats;

      // Every transfer of context 3 counts, an issue again after a hand-back
      // included, because each one can sit in the input queue.
      if (env.cu_vif[cu_index].req_valid === 1'b1 && env.cu_vif[cu_index].req.ctx == loader_ctx &&
          env.cu_vif[cu_index].req_ready[loader_ctx] === 1'b1)
        last_own_transfer = cycle + 1;
    end
  endtask

  function tb_event system_fence(int ctx, int wave);
    tb_event event_ = env.make(cu_index, ctx, wave, OP_FENCE);
    event_.pred.r = 1'b1;
    event_.pred.w = 1'b1;
    event_.succ.w = 1'b1;
    event_.scope  = SCOPE_SYSTEM;
    return event_;
  endfunction

  // Dirty lines of the wavefront, then its system fence
  task automatic hold_place(int ctx, int wave, int first_line, int lines);
    tb_event fence_event = system_fence(ctx, wave);
    for (int line = 0; line < lines; line++)
      env.store_word(cu_index, ctx, wave, line_of(ctx, first_line + line) + urange(0, 31) * 4, next_value(ctx));
    holds.push_back(fence_event);
    fork
      env.cu[cu_index].exec(fence_event);
    join_none
  endtask

  task automatic loader(int wave);
    while (!stop_loads) begin
      tb_event event_ = env.make(cu_index, loader_ctx, wave, OP_LOAD);
      int first = urange(0, warm_lines - 1);
      for (int lane = 0; lane < 8; lane++)
        env.add_lane(event_, lane * 4 + urange(0, 3), warm_line((first + lane / 4) % warm_lines) + urange(0, 31) * 4);
      if (chance(10)) env.add_lane(event_, 1, line_of(loader_ctx, 200 + urange(0, 31)) + urange(0, 31) * 4);
      loads_open++;
      env.cu[cu_index].issue(event_);
      while (event_.issue_cycle < 0) env.cycles(1);
      if (window_open()) loads_in_window++;
      env.cu[cu_index].wait_done(event_);
      loads_open--;
    end
  endtask

  task automatic one_round();
    int remaining = loader_waves;
    longint since;
    holds.delete();
    extra_release = null;
    stop_loads = 1'b0;
    round_window = 0;

    // Warm lines for the loads, while memory is quick
    env.axi.latency_min = 20;
    env.axi.latency_max = 60;
    for (int index = 0; index < warm_lines; index++) begin
      logic [63:0] value;
      env.load(cu_index, loader_ctx, 1, warm_line(index), value);
    end
    env.wait_idle();
    env.axi.latency_min = slow_latency;
    env.axi.latency_max = slow_latency + 200;

    // Context 3 takes its own place first, then the holders fill the rest
    set_phase($sformatf("round %0d places", round), 60000);
    monitoring = 1'b1;
    hold_place(loader_ctx, 0, 0, 8);
    while (holds[0].issue_cycle < 0) env.cycles(1);
    for (int ctx = first_holder; ctx < first_holder + holder_ctxs; ctx++)
      for (int slot = 0; slot < holds_per_ctx; slot++) hold_place(ctx, 8 + (ctx - first_holder) * holds_per_ctx + slot, slot * 2, 2);
    since = cycle;
    while (cycle - since < 2000) begin
      int transferred = 0;
      foreach (holds[index]) if (holds[index].issue_cycle >= 0) transferred++;
      if (transferred == holds.size()) break;
      env.cycles(1);
    end
    begin
      int transferred = 0;
      foreach (holds[index]) if (holds[index].issue_cycle >= 0) transferred++;
      tb_note($sformatf("round %0d: %0d of %0d system fences transferred on cu%0d", round, transferred,
                        holds.size(), cu_index));
      if (transferred != holds.size())
        tb_error($sformatf("round %0d: only %0d of the %0d system fences transferred", round, transferred,
                           holds.size()));
    end

    // The holders' fences leave the input queue before the loads start,
    // because two of them there would lower the ready bit of context 3
    env.cycles(settle);
    round_window = 0;

    // Loads of context 3 while no place is free
    for (int wave = 1; wave <= loader_waves; wave++) begin
      automatic int wave_copy = wave;
      fork
        begin
          loader(wave_copy);
          remaining--;
        end
      join_none
    end
    since = cycle;
    while (round_window < load_span && cycle - since < 4 * slow_latency) begin
      if (round_window > 0 && !window_open()) break;
      env.cycles(1);
    end
    stop_loads = 1'b1;

    // One more system-scope release of context 3. It goes at once, because
    // a load waiting for a cold line can keep the loaders busy until the
    // holders' fences are done and a place is free again.
    if (retry_case) begin
      if (!window_open()) tb_note($sformatf("round %0d: a place was free again before the extra release", round));
      extra_release = one_lane(env, cu_index, loader_ctx, 5, OP_STORE, line_of(loader_ctx, 240), next_value(3),
                               SIZE_4B, 1'b0, 1'b1, SCOPE_SYSTEM);
      env.cu[cu_index].exec(extra_release);
      tb_note($sformatf("round %0d: extra release came back in %0d retry beats and %0d reissue beats",
                        round, extra_release.retry_beats, extra_release.reissue_beats));
      if (extra_release.reissue_beats != 1)
        tb_error($sformatf("round %0d: extra release got %0d reissue beats, expected one: %s", round,
                           extra_release.reissue_beats, extra_release.describe()));
    end
    while (remaining != 0) env.cycles(1);

    set_phase($sformatf("round %0d drain", round));
    env.wait_idle();
    monitoring = 1'b0;
    tb_note($sformatf("round %0d: %0d cycles with every usable place busy", round, round_window));
  endtask

  task run(tb_env env);
    this.env = env;
    max_cycles = 2000000;
    env.cu[cu_index].rsp_ready_percent = 100;
    fork
      monitor();
    join_none
    for (round = 0; round < rounds; round++) one_round();
    env.axi.latency_min = 20;
    env.axi.latency_max = 200;

    tb_note($sformatf("most shared places busy at once %0d, cycles with context %0d's place and all shared ones busy %0d",
                      deepest_shared, loader_ctx, window_cycles));
    tb_note($sformatf("in those cycles context %0d had loads under way in %0d, offered only loads in %0d, with ready low in %0d and low within %0d cycles of its own transfer in %0d more, and had lanes handed back in %0d",
                      loader_ctx, load_cycles, offer_cycles, low_cycles, own_queue_time, excused_cycles,
                      handback_cycles));
    tb_note($sformatf("%0d loads of context %0d completed after transferring while no place was free", loads_in_window,
                      loader_ctx));
    count_evidence("cycle with every system place of context 3 busy and its loads under way", int'(load_cycles));
    require_evidence("cycle with every system place of context 3 busy and its loads under way", 250 * rounds);
    if (retry_case) begin
      count_evidence("extra system-scope release handed back while no place was free", retries_in_window);
      require_evidence("extra system-scope release handed back while no place was free", rounds);
    end else begin
      count_evidence("load of context 3 transferred while no place was free", loads_in_window);
      require_evidence("load of context 3 transferred while no place was free", 20 * rounds);
      if (low_cycles != 0)
        tb_error($sformatf("ready bit of context %0d low in %0d of %0d cycles while it offered only loads with no system place free",
                           loader_ctx, low_cycles, offer_cycles));
    end
    finish(env);
  endtask
endclass

// Contexts 5 and 6 of cu0 stream loads whose 32 lanes touch 32 lines, and
// context 3 offers nothing. Its ready bit may go low only while the input
// queue holds an instruction of each of them, so a low cycle without one of
// each transferred and not yet answered or handed back is an error.
class test_ready_idle_streams extends tb_review_test;
  int     cu_index      = 0;
  int     idle_ctx      = 3;
  int     stream_ctxs[] = '{5, 6};
  int     stream_waves  = 2;
  int     duration      = 20000;
  baddr_t base          = 48'hD800_0000;

  tb_env  env;
  bit     stop;
  int     open_loads[int];
  longint stream_cycles;
  longint low_cycles;
  longint stream_low[int];
  longint first_low = -1;
  longint unexplained;
  longint low_run;
  longint longest_run;
  bit     ready_seen;
  longint initializing;

  task automatic streamer(int ctx, int wave);
    int serial = 0;
    while (!stop) begin
      tb_event event_ = env.make(cu_index, ctx, wave, OP_LOAD);
      baddr_t start = base + baddr_t'(ctx) * 48'h40_0000 + baddr_t'(urange(0, 1023)) * 48'h80;
      for (int lane = 0; lane < NumLane; lane++)
        env.add_lane(event_, lane, start + baddr_t'(lane) * 48'h1080 + urange(0, 31) * 4);
      open_loads[ctx]++;
      env.cu[cu_index].exec(event_);
      open_loads[ctx]--;
      serial++;
    end
  endtask

  // Other contexts with an instruction that may still be in the input queue
  function int queued_contexts();
    bit seen[int];
    foreach (env.cu[cu_index].outstanding[key]) begin
      tb_event event_ = env.cu[cu_index].outstanding[key];
      if (event_.thread.ctx != idle_ctx && !event_.replay) seen[event_.thread.ctx] = 1'b1;
    end
    return seen.size();
  endfunction

  // The ready outputs all rise together when the block has cleared its
  // caches after reset, and until then every bit is low whatever the queue
  // holds, so those cycles are counted apart.
  task automatic monitor();
    forever begin
      bit both = 1'b1;
      @(posedge env.cu_vif[cu_index].clk);
      #2;
      if (env.cu_vif[cu_index].req_ready !== '0) ready_seen = 1'b1;
      if (stop) continue;
      if (!ready_seen) begin
        initializing++;
        continue;
      end
      foreach (stream_ctxs[index]) if (open_loads[stream_ctxs[index]] == 0) both = 1'b0;
      if (!both) continue;
      stream_cycles++;
      foreach (stream_ctxs[index])
        if (env.cu_vif[cu_index].req_ready[stream_ctxs[index]] !== 1'b1) stream_low[stream_ctxs[index]]++;
      if (env.cu_vif[cu_index].req_ready[idle_ctx] !== 1'b1) begin
        low_cycles++;
        low_run++;
        if (low_run > longest_run) longest_run = low_run;
        if (first_low < 0) first_low = cycle;
        if (queued_contexts() < 2) unexplained++;
      end else low_run = 0;
    end
  endtask

  task run(tb_env env);
    int remaining = 0;
    longint start;
    int retries = 0;
    this.env = env;
    max_cycles = 1000000;
    foreach (stream_ctxs[index]) begin
      open_loads[stream_ctxs[index]] = 0;
      stream_low[stream_ctxs[index]] = 0;
    end
    fork
      monitor();
    join_none
    foreach (stream_ctxs[index])
      for (int wave = 0; wave < stream_waves; wave++) begin
        automatic int ctx_copy = stream_ctxs[index];
        automatic int wave_copy = index * stream_waves + wave;
        remaining++;
        fork
          begin
            streamer(ctx_copy, wave_copy);
            remaining--;
          end
        join_none
      end
    start = cycle;
    while (cycle - start < duration) env.cycles(1);
    stop = 1'b1;
    while (remaining != 0) env.cycles(1);
    env.wait_idle();

    foreach (stream_ctxs[index]) retries += env.cu[cu_index].ctx_retry_beats[stream_ctxs[index]];
    tb_note($sformatf("%0d cycles with loads of both streaming contexts under way, %0d retry beats to them",
                      stream_cycles, retries));
    foreach (stream_ctxs[index])
      tb_note($sformatf("ready bit of streaming context %0d low in %0d of those cycles (%.3f)", stream_ctxs[index],
                        stream_low[stream_ctxs[index]],
                        real'(stream_low[stream_ctxs[index]]) / real'(stream_cycles > 0 ? stream_cycles : 1)));
    tb_note($sformatf("ready bit of idle context %0d low in %0d of those cycles (%.4f), first at cycle %0d, longest run %0d cycles, %0d without instructions of two other contexts in flight",
                      idle_ctx, low_cycles, real'(low_cycles) / real'(stream_cycles > 0 ? stream_cycles : 1),
                      first_low, longest_run, unexplained));
    tb_note($sformatf("%0d cycles after reset before the ready outputs rose left out", initializing));
    count_evidence("cycle with loads of both streaming contexts under way", int'(stream_cycles));
    require_evidence("cycle with loads of both streaming contexts under way", duration / 2);
    if (unexplained != 0)
      tb_error($sformatf("ready bit of context %0d, which offered nothing, low in %0d cycles without instructions of two other contexts in flight",
                         idle_ctx, unexplained));
    finish(env);
  endtask
endclass

// Contexts 5 and 6 of cu0 keep loading 32 lines at a time, all of them lines
// they loaded before, so a load at the head of a full input queue waits while
// the grouping stage works through the lines of the one ahead of it. Context 3
// offers nothing, so each low run of its ready bit is one such wait, and no
// run may exceed 64 cycles. The CU takes every response beat at once.
class test_queue_full_bound extends tb_review_test;
  int     cu_index      = 0;
  int     idle_ctx      = 3;
  int     stream_ctxs[] = '{5, 6};
  int     stream_waves  = 2;
  int     stream_weight = 15;
  int     duration      = 20000;
  int     full_bound    = 64;
  int     long_run      = 24;
  baddr_t base          = 48'hDA00_0000;

  tb_env  env;
  bit     stop;
  bit     ready_seen;
  longint low_run;
  longint runs;
  longint long_runs;
  longint longest_run;
  longint longest_at;
  longint over_bound;
  longint unexplained;
  longint low_total;

  // Each context has its own 32 sets, so its lines stay in the read cache
  function baddr_t line_addr(int ctx, int line);
    return base + baddr_t'(ctx) * 48'h1000 + baddr_t'(line) * 48'h80;
  endfunction

  function tb_event wide_load(int ctx, int wave);
    tb_event event_ = env.make(cu_index, ctx, wave, OP_LOAD);
    int first = urange(0, NumLane - 1);
    for (int lane = 0; lane < NumLane; lane++)
      env.add_lane(event_, lane, line_addr(ctx, (first + lane) % NumLane) + urange(0, 31) * 4);
    return event_;
  endfunction

  task automatic streamer(int ctx, int wave);
    while (!stop) begin
      tb_event event_ = wide_load(ctx, wave);
      env.cu[cu_index].exec(event_);
    end
  endtask

  function int contexts_in_flight();
    bit seen[int];
    foreach (env.cu[cu_index].outstanding[key]) begin
      tb_event event_ = env.cu[cu_index].outstanding[key];
      if (event_.thread.ctx != idle_ctx && !event_.replay) seen[event_.thread.ctx] = 1'b1;
    end
    return seen.size();
  endfunction

  function void close_run();
    if (low_run == 0) return;
    runs++;
    if (low_run >= long_run) long_runs++;
    if (low_run > full_bound) over_bound++;
    if (low_run > longest_run) begin
      longest_run = low_run;
      longest_at  = cycle - low_run;
    end
    low_run = 0;
  endfunction

  task automatic monitor();
    forever begin
      @(posedge env.cu_vif[cu_index].clk);
      #2;
      if (env.cu_vif[cu_index].req_ready !== '0) ready_seen = 1'b1;
      if (!ready_seen || stop) continue;
      if (env.cu_vif[cu_index].req_ready[idle_ctx] !== 1'b1) begin
        low_total++;
        low_run++;
        if (contexts_in_flight() < 2) unexplained++;
      end else close_run();
    end
  endtask

  task run(tb_env env);
    int remaining = 0;
    longint start;
    longint reads_before;
    int retries = 0;
    string long_case;
    this.env = env;
    max_cycles = 1000000;
    env.cu[cu_index].rsp_ready_percent = 100;

    // Every line group of a load reserves a miss entry, hit or not, and moves
    // its context's time by 4096 / WEIGHT. At weight 1 the window of 8192
    // lets a context run only two lines ahead of the other, so most lines of
    // each load would come back in retry beats. At weight 15 a line costs
    // 273, so about 30 lines fit.
    foreach (stream_ctxs[index])
      write_register(env, context_register(stream_ctxs[index], 16'h0C), stream_weight);
    env.cycles(4);

    // Warm every line of both contexts
    foreach (stream_ctxs[index]) begin
      tb_event event_ = wide_load(stream_ctxs[index], index);
      env.cu[cu_index].exec(event_);
    end
    env.wait_idle();
    reads_before = env.axi.read_bursts;
    foreach (stream_ctxs[index]) retries -= env.cu[cu_index].ctx_retry_beats[stream_ctxs[index]];

    fork
      monitor();
    join_none
    foreach (stream_ctxs[index])
      for (int wave = 0; wave < stream_waves; wave++) begin
        automatic int ctx_copy = stream_ctxs[index];
        automatic int wave_copy = index * stream_waves + wave;
        remaining++;
        fork
          begin
            streamer(ctx_copy, wave_copy);
            remaining--;
          end
        join_none
      end
    start = cycle;
    while (cycle - start < duration) env.cycles(1);
    stop = 1'b1;
    close_run();
    while (remaining != 0) env.cycles(1);
    env.wait_idle();

    foreach (stream_ctxs[index]) retries += env.cu[cu_index].ctx_retry_beats[stream_ctxs[index]];
    tb_note($sformatf("%0d AXI reads and %0d retry beats while the two contexts streamed", env.axi.read_bursts - reads_before,
                      retries));
    tb_note($sformatf("ready bit of idle context %0d low in %0d cycles, in %0d runs, %0d of them %0d cycles or longer, longest %0d cycles from cycle %0d",
                      idle_ctx, low_total, runs, long_runs, long_run, longest_run, longest_at));
    long_case = $sformatf("full input queue with a load at its head holding an idle context low for %0d cycles or more",
                          long_run);
    count_evidence("full input queue with a load at its head", int'(runs));
    require_evidence("full input queue with a load at its head", 20);
    count_evidence(long_case, int'(long_runs));
    require_evidence(long_case, 10);
    if (unexplained != 0)
      tb_error($sformatf("ready bit of context %0d, which offered nothing, low in %0d cycles without instructions of two other contexts in flight",
                         idle_ctx, unexplained));
    if (over_bound != 0)
      tb_error($sformatf("ready bit of context %0d low for more than %0d cycles behind a full input queue in %0d runs, longest %0d cycles",
                         idle_ctx, full_bound, over_bound, longest_run));
    finish(env);
  endtask
endclass

function automatic tb_test create_places_test(string name);
  case (name)
    "sysplace_loads_ready": begin
      test_sysplace_loads test = new();
      return test;
    end
    "sysplace_release_retry": begin
      test_sysplace_loads test = new();
      test.retry_case = 1'b1;
      test.load_span  = 300;
      return test;
    end
    "ready_idle_streams": begin
      test_ready_idle_streams test = new();
      return test;
    end
    "queue_full_bound": begin
      test_queue_full_bound test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
