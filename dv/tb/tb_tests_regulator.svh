// Per-context token-bucket regulators, measured on the AXI bus

// Line bursts by the context they are charged to. Every context works in
// its own address range, so the address tells the context of a read miss
// and the dirty owner of a write-back.
class tb_burst_counter;
  tb_env  env;
  longint reads [NumCtx][$];
  longint writes[NumCtx][$];
  longint outside;

  function new(tb_env env);
    this.env = env;
  endfunction

  static function baddr_t range_base(int ctx);
    return 48'h20_0000_0000 + baddr_t'(ctx) * 48'h1000_0000;
  endfunction

  static function int owner(baddr_t addr);
    if (addr < range_base(0) || addr >= range_base(NumCtx)) return -1;
    return int'((addr - range_base(0)) >> 28);
  endfunction

  task automatic run();
    forever begin
      env.cycles(1);
      #9;
      if (in_reset) continue;
      foreach (env.axi_vif[port]) begin
        virtual tb_axi_if vif = env.axi_vif[port];
        if (vif.ar_valid === 1'b1 && vif.ar_ready === 1'b1) count(vif.ar.addr, 1'b0);
        if (vif.aw_valid === 1'b1 && vif.aw_ready === 1'b1) count(vif.aw.addr, 1'b1);
      end
    end
  endtask

  function void count(baddr_t addr, bit write);
    int ctx = owner(addr);
    if (ctx < 0) begin
      outside++;
      return;
    end
    if (write) writes[ctx].push_back(cycle);
    else reads[ctx].push_back(cycle);
  endfunction

  // Bytes of the bursts that started in [first, last]
  function longint bytes(int ctx, bit write, longint first, longint last);
    longint total = 0;
    if (write) begin
      foreach (writes[ctx][index]) if (writes[ctx][index] >= first && writes[ctx][index] <= last) total += LineBytes;
    end else begin
      foreach (reads[ctx][index]) if (reads[ctx][index] >= first && reads[ctx][index] <= last) total += LineBytes;
    end
    return total;
  endfunction
endclass

virtual class tb_regulator_test extends tb_directed_test;
  tb_burst_counter counter;
  int              window_cycles = 20000;
  real             tolerance     = 0.05;
  int              memory_latency = 200;
  int              next_line[NumCtx];
  bit              stop[NumCtx];
  int              running;

  // Wavefront numbers are handed out per context, so no two contexts share one
  static function int context_wave(int ctx, int wave);
    return (wave + 4 * ctx) % NumWave;
  endfunction

  function void start_counter(tb_env env);
    counter = new(env);
    fork
      counter.run();
    join_none
  endfunction

  // Fixed memory latency and no backpressure, so that only the regulators
  // and the block's own limits shape the traffic
  function void steady_agents(tb_env env);
    env.axi.latency_min   = memory_latency;
    env.axi.latency_max   = memory_latency;
    env.axi.ready_percent = 100;
    foreach (env.cu[index]) begin
      env.cu[index].rsp_ready_percent = 100;
      env.cu[index].idle_percent      = 0;
    end
    env.host.ready_percent = 100;
  endfunction

  task automatic set_regulator(tb_env env, int ctx, int rate, bit enable, int depth);
    write_register(env, context_register(ctx, 16'h14), depth);
    write_register(env, context_register(ctx, 16'h10), {enable, 19'b0, 12'(rate)});
    env.regulated[ctx] = enable;
  endtask

  // Loads of new lines of the context's range, one lane each, so every
  // load is a read miss charged to the context
  task automatic reader(tb_env env, int cu_index, int ctx, int wave, bit blocking);
    wave = context_wave(ctx, wave);
    running++;
    while (!stop[ctx]) begin
      tb_event event_ = env.make(cu_index, ctx, wave, OP_LOAD);
      env.add_lane(event_, urange(0, NumLane - 1), tb_burst_counter::range_base(ctx) +
                   baddr_t'(next_line[ctx]++) * LineBytes + urange(0, 31) * 4);
      if (blocking) env.cu[cu_index].exec(event_);
      else env.cu[cu_index].issue(event_);
    end
    env.cu[cu_index].wait_thread(env.model.thread(cu_index, ctx, wave));
    running--;
  endtask

  // Full-line stores to new lines of the context's range
  task automatic writer(tb_env env, int cu_index, int ctx, int wave);
    wave = context_wave(ctx, wave);
    running++;
    while (!stop[ctx]) begin
      tb_event event_ = env.make(cu_index, ctx, wave, OP_STORE);
      baddr_t line = tb_burst_counter::range_base(ctx) + baddr_t'(next_line[ctx]++) * LineBytes;
      for (int lane = 0; lane < NumLane; lane++)
      env.add_lane(event_, lane, line + baddr_t'(lane) * 4, {32'b0, $urandom});
      env.cu[cu_index].issue(event_);
    end
    env.cu[cu_index].wait_thread(env.model.thread(cu_index, ctx, wave));
    running--;
  endtask

  // One blocking reader of the context on every CU. A context is promised
  // one miss entry and two output places on each CU, and the regulated
  // context may hold all the others, so a second reader of one context on a
  // CU would measure how that pool is shared rather than the regulator.
  task automatic unregulated_readers(tb_env env, int ctx);
    for (int cu_index = 0; cu_index < env.num_cu; cu_index++) begin
      automatic int cu_copy = cu_index;
      fork
        reader(env, cu_copy, ctx, 0, 1'b1);
      join_none
    end
  endtask

  task automatic wait_until(tb_env env, longint when);
    while (cycle < when) env.cycles(1);
  endtask

  task automatic stop_all(tb_env env);
    foreach (stop[ctx]) stop[ctx] = 1'b1;
    while (running != 0) env.cycles(1);
    env.wait_idle();
  endtask

  // Bytes over a window against the rate, within the tolerance
  function void check_rate(int ctx, bit reads, bit writes, longint first, int rate, string what);
    longint measured = 0;
    real expected = real'(rate) * window_cycles / 64.0;
    real ratio;
    if (reads) measured += counter.bytes(ctx, 1'b0, first, first + window_cycles - 1);
    if (writes) measured += counter.bytes(ctx, 1'b1, first, first + window_cycles - 1);
    ratio = real'(measured) / expected;
    $display("MEASURE %s context %0d: %0d bytes in %0d cycles, %0.2f bytes per cycle, %0.3f of the rate %0.2f",
             what, ctx, measured, window_cycles, real'(measured) / window_cycles, ratio, real'(rate) / 64.0);
    if (ratio < 1.0 - tolerance || ratio > 1.0 + tolerance)
      tb_error($sformatf("%s: context %0d moved %0d bytes from cycle %0d, %0.1f%% of its rate of %0.2f bytes per cycle",
                         what, ctx, measured, first, 100.0 * ratio, real'(rate) / 64.0));
  endfunction

  // The specification's limit on waiting bursts over every window of read
  // starts between two cycles, taking the AR handshake as the start
  function void check_windows(int ctx, longint first, longint last, int rate, int depth, string what);
    longint starts[$];
    int shown = 0;
    foreach (counter.reads[ctx][index])
    if (counter.reads[ctx][index] >= first && counter.reads[ctx][index] <= last) starts.push_back(counter.reads[ctx][index]);
    for (int late = 0; late < starts.size(); late++) begin
      for (int early = 0; early <= late; early++) begin
        longint length = starts[late] - starts[early] + 1;
        longint carried = longint'(late - early + 1) * LineBytes;
        if (real'(carried) <= real'(depth) + 128.0 + real'(rate) * length / 64.0) continue;
        if (shown++ < 4)
          tb_error($sformatf("%s: context %0d started %0d bytes in the %0d cycles from %0d, above the limit %0.0f", what,
                             ctx, carried, length, starts[early], real'(depth) + 128.0 + real'(rate) * length / 64.0));
        else error_count++;
        break;
      end
    end
  endfunction

  // The specification's limit on non-victim bytes started from a cycle on
  function void check_ceiling(int ctx, longint first, int length, int rate, int depth, string what);
    longint started = 0;
    int shown = 0;
    longint starts[$] = counter.reads[ctx];
    foreach (starts[index]) begin
      longint elapsed = starts[index] - first + 1;
      real ceiling;
      if (starts[index] < first || elapsed > length) continue;
      started += LineBytes;
      ceiling = real'(depth) + 128.0 + real'(rate) * elapsed / 64.0;
      if (real'(started) > ceiling && shown++ < 4)
        tb_error($sformatf("%s: context %0d started %0d bytes in the %0d cycles from %0d, above %0.0f", what, ctx,
                           started, elapsed, first, ceiling));
    end
  endfunction
endclass

// A read-only context held to its rate while two unregulated contexts keep
// their throughput. The first window measures the unregulated contexts alone
// and the second beside the other context with its regulator off, which also
// shows that this context asks for more than its rate.
class test_regulator_read extends tb_regulator_test;
  int regulated  = 3;
  int others[2]  = '{5, 9};
  int rate       = 'h200;
  int depth      = 1024;

  task run(tb_env env);
    longint start, baseline[2], unregulated[2], demand, window;
    max_cycles = 250000;
    steady_agents(env);
    start_counter(env);
    env.check_bounds = 1'b0;

    // Unregulated contexts alone, one load at a time per wavefront
    foreach (others[pick]) unregulated_readers(env, others[pick]);
    start = cycle + 2000;
    wait_until(env, start + window_cycles);
    foreach (others[pick]) baseline[pick] = counter.bytes(others[pick], 1'b0, start, start + window_cycles - 1);

    // The regulated context's demand, with its regulator still off
    for (int cu_index = 0; cu_index < env.num_cu; cu_index++) begin
      for (int wave = 0; wave < 2; wave++) begin
        automatic int cu_copy = cu_index;
        automatic int wave_copy = wave;
        fork
          reader(env, cu_copy, regulated, wave_copy, 1'b0);
        join_none
      end
    end
    start = cycle + 1000;
    wait_until(env, start + window_cycles);
    demand = counter.bytes(regulated, 1'b0, start, start + window_cycles - 1);
    $display("MEASURE regulator_read unregulated demand of context %0d: %0.2f bytes per cycle", regulated,
             real'(demand) / window_cycles);
    foreach (others[pick]) unregulated[pick] = counter.bytes(others[pick], 1'b0, start, start + window_cycles - 1);
    if (real'(demand) / window_cycles < 1.5 * rate / 64.0)
      tb_error($sformatf("context %0d asks for only %0.2f bytes per cycle, too little to test a rate of %0.2f",
                         regulated, real'(demand) / window_cycles, rate / 64.0));

    // Regulated, and measured after the bucket has emptied
    set_regulator(env, regulated, rate, 1'b1, depth);
    window = cycle + 2000;
    wait_until(env, window + window_cycles);
    check_rate(regulated, 1'b1, 1'b0, window, rate, "regulator_read");
    check_windows(regulated, window, window + window_cycles - 1, rate, depth, "regulator_read");
    foreach (others[pick]) begin
      longint now = counter.bytes(others[pick], 1'b0, window, window + window_cycles - 1);
      $display("MEASURE regulator_read unregulated context %0d: %0d bytes alone, %0d beside the unregulated one, %0d beside the regulated one",
               others[pick], baseline[pick], unregulated[pick], now);
      if (real'(now) < (1.0 - tolerance) * baseline[pick])
        tb_error($sformatf("unregulated context %0d fell from %0d bytes alone to %0d beside the regulated one",
                           others[pick], baseline[pick], now));
      if (real'(now) < (1.0 - tolerance) * unregulated[pick])
        tb_error($sformatf(
                 "unregulated context %0d moved %0d bytes beside the regulated context, %0d beside it unregulated",
                 others[pick], now, unregulated[pick]));
    end
    stop_all(env);
  endtask
endclass

// A write-only context, whose full-line stores to new lines evict its dirty
// lines from the one L2 way it may use, so its traffic is victim write-backs
class test_regulator_write extends tb_regulator_test;
  int regulated  = 6;
  int others[2]  = '{5, 9};
  int rate       = 'h200;
  int depth      = 1024;

  task run(tb_env env);
    longint start, baseline[2], unregulated[2], demand, window;
    max_cycles = 250000;
    steady_agents(env);
    start_counter(env);
    env.check_bounds = 1'b0;
    write_register(env, context_register(regulated, 16'h04), 32'h0001);

    foreach (others[pick]) unregulated_readers(env, others[pick]);
    start = cycle + 2000;
    wait_until(env, start + window_cycles);
    foreach (others[pick]) baseline[pick] = counter.bytes(others[pick], 1'b0, start, start + window_cycles - 1);

    // Demand once the context's L2 way is full of dirty lines
    for (int cu_index = 0; cu_index < env.num_cu; cu_index++) begin
      for (int wave = 0; wave < 2; wave++) begin
        automatic int cu_copy = cu_index;
        automatic int wave_copy = wave;
        fork
          writer(env, cu_copy, regulated, wave_copy);
        join_none
      end
    end
    while (counter.writes[regulated].size() < 64) env.cycles(100);
    start = cycle + 500;
    wait_until(env, start + window_cycles);
    demand = counter.bytes(regulated, 1'b1, start, start + window_cycles - 1);
    $display("MEASURE regulator_write unregulated demand of context %0d: %0.2f bytes per cycle", regulated,
             real'(demand) / window_cycles);
    foreach (others[pick]) unregulated[pick] = counter.bytes(others[pick], 1'b0, start, start + window_cycles - 1);
    if (real'(demand) / window_cycles < 1.5 * rate / 64.0)
      tb_error($sformatf("context %0d writes back only %0.2f bytes per cycle, too little to test a rate of %0.2f",
                         regulated, real'(demand) / window_cycles, rate / 64.0));
    if (counter.bytes(regulated, 1'b0, start, start + window_cycles - 1) != 0)
      tb_error($sformatf("context %0d read memory with full-line stores only", regulated));

    set_regulator(env, regulated, rate, 1'b1, depth);
    window = cycle + 2000;
    wait_until(env, window + window_cycles);
    check_rate(regulated, 1'b0, 1'b1, window, rate, "regulator_write");
    foreach (others[pick]) begin
      longint now = counter.bytes(others[pick], 1'b0, window, window + window_cycles - 1);
      $display("MEASURE regulator_write unregulated context %0d: %0d bytes alone, %0d beside the unregulated one, %0d beside the regulated one",
               others[pick], baseline[pick], unregulated[pick], now);
      if (real'(now) < (1.0 - tolerance) * baseline[pick])
        tb_error($sformatf("unregulated context %0d fell from %0d bytes alone to %0d beside the regulated one",
                           others[pick], baseline[pick], now));
      if (real'(now) < (1.0 - tolerance) * unregulated[pick])
        tb_error($sformatf(
                 "unregulated context %0d moved %0d bytes beside the regulated context, %0d beside it unregulated",
                 others[pick], now, unregulated[pick]));
    end
    stop_all(env);
  endtask
endclass

// RATE lowered and raised in mid-traffic; each new rate holds from the
// cycle after its register write
class test_regulator_rate_change extends tb_regulator_test;
  int regulated = 3;
  int other     = 5;
  int rates[3]  = '{'h200, 'h80, 'h280};
  int depth     = 1024;

  task run(tb_env env);
    longint changed, window;
    max_cycles = 200000;
    steady_agents(env);
    start_counter(env);
    env.check_bounds = 1'b0;
    set_regulator(env, regulated, rates[0], 1'b1, depth);
    fork
      reader(env, 0, other, 0, 1'b1);
    join_none
    for (int cu_index = 0; cu_index < env.num_cu; cu_index++) begin
      for (int wave = 0; wave < 2; wave++) begin
        automatic int cu_copy = cu_index;
        automatic int wave_copy = wave;
        fork
          reader(env, cu_copy, regulated, wave_copy, 1'b0);
        join_none
      end
    end
    changed = cycle;
    foreach (rates[step]) begin
      string what = $sformatf("regulator_rate_change step %0d", step);
      if (step != 0) begin
        set_regulator(env, regulated, rates[step], 1'b1, depth);
        changed = cycle;
        if (rates[step] < rates[step-1]) begin
          wait_until(env, changed + window_cycles);
          check_ceiling(regulated, changed, window_cycles, rates[step], depth, what);
        end else begin
          longint early;
          real expected = real'(rates[step]) * 2000.0 / 64.0;
          wait_until(env, changed + 2000);
          early = counter.bytes(regulated, 1'b0, changed, changed + 1999);
          $display("MEASURE %s first 2000 cycles after raising the rate: %0d bytes, %0.3f of the new rate", what,
                   early, real'(early) / expected);
          if (real'(early) < 0.9 * expected)
            tb_error($sformatf("%s: %0d bytes in the 2000 cycles after raising the rate to %0.2f bytes per cycle",
                               what, early, rates[step] / 64.0));
        end
      end
      window = changed + 2000;
      wait_until(env, window + window_cycles);
      check_rate(regulated, 1'b1, 1'b0, window, rates[step], what);
      check_windows(regulated, changed + 1, window + window_cycles - 1, rates[step], depth, what);
    end
    stop_all(env);
  endtask
endclass

// Releases of a regulated context while its own loads wait for tokens. The
// completion bound is checked at the end of the run for every instruction of
// this context, as for an unregulated one.
class test_regulator_release extends tb_regulator_test;
  int regulated = 3;
  int other     = 5;
  int rate      = 'h200;
  int depth     = 1024;
  int held_releases;
  int releases;

  function int outstanding_loads(tb_env env);
    int total = 0;
    foreach (env.cu[index])
    for (int wave = 0; wave < 2; wave++) begin
      int key = env.model.thread(index, regulated, context_wave(regulated, wave)).id;
      if (env.cu[index].thread_outstanding.exists(key)) total += env.cu[index].thread_outstanding[key];
    end
    return total;
  endfunction

  task automatic releaser(tb_env env, int cu_index, int ctx, int wave, int rounds);
    wave = context_wave(ctx, wave);
    running++;
    for (int round = 0; round < rounds; round++) begin
      scope_e scope = (round % 2) ? SCOPE_SYSTEM : SCOPE_DEVICE;
      baddr_t block = tb_burst_counter::range_base(ctx) + 48'h0800_0000 + baddr_t'(round) * 48'h1000;
      for (int line = 0; line < 8; line++)
      env.store_word(cu_index, ctx, wave, block + baddr_t'(line) * LineBytes + urange(0, 31) * 4, {32'b0, $urandom});
      if (ctx == regulated) begin
        releases++;
        if (outstanding_loads(env) >= 8) held_releases++;
      end
      env.fence(cu_index, ctx, wave, 1'b1, 1'b0, scope);
      env.cycles(urange(200, 600));
    end
    running--;
  endtask

  task run(tb_env env);
    longint first;
    max_cycles = 300000;
    steady_agents(env);
    start_counter(env);
    set_regulator(env, regulated, rate, 1'b1, depth);
    env.regulated[regulated] = 1'b0;
    for (int cu_index = 0; cu_index < env.num_cu; cu_index++) begin
      for (int wave = 0; wave < 2; wave++) begin
        automatic int cu_copy = cu_index;
        automatic int wave_copy = wave;
        fork
          reader(env, cu_copy, regulated, wave_copy, 1'b0);
        join_none
      end
    end
    fork
      reader(env, env.num_cu - 1, other, 0, 1'b1);
    join_none
    env.cycles(2000);
    first = cycle;
    fork
      releaser(env, env.num_cu - 1, regulated, 7, 16);
      releaser(env, 0, other, 7, 16);
    join
    wait_until(env, first + window_cycles);
    check_rate(regulated, 1'b1, 1'b1, first, rate, "regulator_release reads and write-backs");
    stop_all(env);
    tb_note($sformatf("%0d of %0d releases of the regulated context were issued with 8 or more of its loads held",
                      held_releases, releases));
    if (held_releases != releases)
      tb_error($sformatf("only %0d of %0d releases met held loads of their context", held_releases, releases));
  endtask
endclass

function automatic tb_test create_regulator_test(string name);
  case (name)
    "regulator_read": begin
      test_regulator_read test = new();
      return test;
    end
    "regulator_write": begin
      test_regulator_write test = new();
      return test;
    end
    "regulator_release": begin
      test_regulator_release test = new();
      return test;
    end
    "regulator_rate_change": begin
      test_regulator_rate_change test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
