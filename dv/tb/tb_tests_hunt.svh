// Random traffic against register changes, host invalidations, range operations and a crowded CU

// Reads and atomics that waited at a slice behind an earlier one of their L1
// and context on the line
int unsigned slice_order_waits;

// Mixed random traffic of several contexts over a few lines. Each line holds
// words the CUs store to, two 8-byte words only the host writes and four
// words only atomics add to, so that the model follows every value. Each
// atomic word belongs to one context, and the tests give a context that
// runs atomics one wavefront. The model learns an atomic's written value
// only from its response, so a word that another wavefront's atomic has
// changed in memory before responding would fail its release check.
virtual class tb_hunt_test extends tb_range_test;
  int     modes            [NumCtx];
  baddr_t base                      = 48'h7100_0000;
  int     lines                     = 10;
  int     length                    = 300;
  int     system_percent            = 15;
  bit     serial_atomics;
  int     running;
  bit     traffic_done;
  int     contexts;
  int     changes;
  bit     miss_caps;
  bit     range_busy;
  int     range_ctx                 = -1;
  int     host_rounds;
  int     range_rounds;
  int     mode_percent;
  bit     fixed_mode       [NumCtx];
  bit     switching        [NumCtx];
  int     mode_changes;
  int     drain_lag;

  localparam int StoreWords = 24;
  localparam int HostOffset = 96;
  localparam int AtomicOffset = 112;

  function baddr_t line_addr(int line);
    return base + baddr_t'(line) * 48'h1080;
  endfunction

  function baddr_t pick_store_word(size_e size);
    int word = (size == SIZE_8B) ? urange(0, StoreWords / 2 - 1) * 2 : urange(0, StoreWords - 1);
    return line_addr(urange(0, lines - 1)) + baddr_t'(word) * 4;
  endfunction

  function baddr_t pick_any_word(size_e size);
    int word = (size == SIZE_8B) ? urange(0, 15) * 2 : urange(0, 31);
    return line_addr(urange(0, lines - 1)) + baddr_t'(word) * 4;
  endfunction

  function scope_e sync_scope();
    int pick = urange(0, 99);
    if (pick < system_percent) return SCOPE_SYSTEM;
    if (pick < 70) return SCOPE_DEVICE;
    if (pick < 90) return SCOPE_WORKGROUP;
    return SCOPE_WAVEFRONT;
  endfunction

  // Every value differs, so a stale byte cannot pass for a new one
  function logic [63:0] wide_value(int cu_index);
    return {next_value(cu_index), next_value(8'h5A)};
  endfunction

  // Lines whose atomic words a context uses, and the word
  function baddr_t atomic_word(int ctx);
    int first = (ctx / 4) % 4;
    return line_addr(first + 4 * urange(0, (lines - 1 - first) / 4)) + AtomicOffset + baddr_t'(ctx % 4) * 4;
  endfunction

  task automatic thread(tb_env env, int cu_index, int ctx, int wave, bit atomics = 1'b1);
    for (int step = 0; step < length; step++) begin
      int kind = urange(0, 99);
      size_e size = chance(25) ? SIZE_8B : SIZE_4B;
      if (kind < 40) begin
        tb_event event_ = env.make(cu_index, ctx, wave, OP_LOAD, size);
        bit used[baddr_t];
        repeat (urange(1, 4)) begin
          baddr_t addr = pick_any_word(size);
          if (used.exists(addr & ~48'h7)) continue;
          used[addr&~48'h7] = 1'b1;
          env.add_lane(event_, urange(0, NumLane - 1), addr);
        end
        env.cu[cu_index].issue(event_);
      end else if (kind < 65) begin
        tb_event event_ = env.make(cu_index, ctx, wave, OP_STORE, size);
        bit used[baddr_t];
        repeat (urange(1, 4)) begin
          baddr_t addr = pick_store_word(size);
          if (used.exists(addr & ~48'h7)) continue;
          used[addr&~48'h7] = 1'b1;
          env.add_lane(event_, urange(0, NumLane - 1), addr, wide_value(cu_index));
        end
        env.cu[cu_index].issue(event_);
      end else if (kind < 71) begin
        env.cu[cu_index].issue(one_lane(env, cu_index, ctx, wave, OP_STORE, pick_store_word(size), wide_value(cu_index),
                                        size, 1'b0, 1'b1, sync_scope()));
      end else if (kind < 77) begin
        env.cu[cu_index].issue(one_lane(env, cu_index, ctx, wave, OP_LOAD, pick_any_word(size), '0, size, 1'b1, 1'b0,
                                        sync_scope()));
      end else if (kind < 85) begin
        env.fence(cu_index, ctx, wave, chance(70), chance(70), sync_scope());
      end else if (kind < 95 && atomics) begin
        // Adds only, so that the model can follow each chain
        tb_event event_ = env.make(cu_index, ctx, wave, OP_ATOMIC);
        event_.amo   = AMO_ADD;
        event_.scope = chance(system_percent) ? SCOPE_SYSTEM : SCOPE_DEVICE;
        event_.acq   = chance(20);
        event_.rel   = chance(20);
        env.add_lane(event_, urange(0, NumLane - 1), atomic_word(ctx), urange(1, 9));
        if (serial_atomics) env.cu[cu_index].exec(event_);
        else env.cu[cu_index].issue(event_);
      end else begin
        env.cycles(urange(1, 60));
      end
      // Nested, because the build evaluated chance() inside the && even with
      // mode_percent at 0, which shifted the random stream of the other tests
      if (mode_percent != 0 && !fixed_mode[ctx]) begin
        if (chance(mode_percent)) switch_mode(env, cu_index, ctx, wave);
      end
    end
  endtask

  // The wavefront is the context's only one, so once it has nothing in flight
  // and its system-scope release has responded the context must read as
  // drained and take a new mode. A range operation of the context is let
  // finish first, and none starts meanwhile.
  task automatic switch_mode(tb_env env, int cu_index, int ctx, int wave);
    logic [31:0] status;
    longint released;
    int mode = (modes[ctx] + urange(1, 2)) % 3;
    switching[ctx] = 1'b1;
    while (range_ctx == ctx) env.cycles(1);
    env.cu[cu_index].wait_thread(env.model.thread(cu_index, ctx, wave));
    env.fence(cu_index, ctx, wave, 1'b1, 1'b1, SCOPE_SYSTEM);
    released = cycle;

    // DRAINED rises a few cycles after the release has responded, so it is
    // polled, and a context still not drained after 1,000 cycles fails
    do read_register(env, context_register(ctx, 16'h18), status); while (!status[0] && cycle - released < 1000);
    if (!status[0]) begin
      tb_error($sformatf("STATUS of context %0d reads %h %0d cycles after its system-scope release with nothing else in flight",
                         ctx, status, cycle - released));
    end else begin
      if (cycle - released > drain_lag) drain_lag = int'(cycle - released);
      write_register(env, context_register(ctx, 16'h00), mode);
      modes[ctx] = mode;
      mode_changes++;
      if (running > 1) count_evidence("mode change while other contexts ran traffic");
    end
    switching[ctx] = 1'b0;
  endtask

  task automatic start_thread(tb_env env, int cu_index, int ctx, int wave, bit atomics = 1'b1);
    running++;
    fork
      begin
        thread(env, cu_index, ctx, wave, atomics);
        running--;
      end
    join_none
  endtask

  task automatic wait_traffic(tb_env env);
    while (running != 0) env.cycles(1);
    traffic_done = 1'b1;
  endtask

  // Host words start from a known value, so that the host's writes are
  // ordered after something the model knows
  task automatic setup_lines(tb_env env);
    for (int line = 0; line < lines; line++)
      for (int word = 0; word < 2; word++)
        env.model.host_visible(env.model.host_write(line_addr(line) + HostOffset + word * 8, '0, cycle), cycle);
  endtask

  function bit context_busy(tb_env env, int ctx);
    foreach (env.cu[index])
      foreach (env.cu[index].outstanding[key])
        if (env.cu[index].outstanding[key].thread.ctx == ctx) return 1'b1;
    return 1'b0;
  endfunction

  // Evidence that a read or atomic met an unfinished earlier one of its L1 and
  // context at a slice, which is where program order on a word was lost
  function void require_order_waits(int minimum);
    count_evidence("read or atomic held at a slice behind an earlier one of its L1 and context", int'(slice_order_waits));
    require_evidence("read or atomic held at a slice behind an earlier one of its L1 and context", minimum);
  endfunction

  function bit line_stored(tb_env env, baddr_t line);
    foreach (env.cu[index])
      foreach (env.cu[index].outstanding[key]) begin
        tb_event event_ = env.cu[index].outstanding[key];
        if (!event_.may_write()) continue;
        foreach (event_.lanes[lane])
          if (event_.lanes[lane] && (event_.addr[lane] >> LineOffW) == (line >> LineOffW)) return 1'b1;
      end
    return 1'b0;
  endfunction

  task automatic churn(tb_env env);
    while (!traffic_done) begin
      int ctx = urange(0, contexts - 1);
      int kind = urange(0, miss_caps ? 4 : 3);
      bit busy = context_busy(env, ctx);
      case (kind)
        0: begin
          int txn = chance(50) ? urange(1, 4) : urange(1, 32);
          int wb = chance(50) ? urange(1, 2) : urange(1, 12);
          write_register(env, context_register(ctx, 16'h08), (32'(wb) << 16) | 32'(txn));
          if (txn < env.quota_txn[ctx]) env.quota_txn[ctx] = txn;
          if (wb < env.quota_wb[ctx]) env.quota_wb[ctx] = wb;
        end
        1: write_register(env, context_register(ctx, 16'h04), 32'(urange(1, 16'hFFFF)));
        4: write_register(env, context_register(ctx, 16'h50), 32'(chance(50) ? urange(4, 6) : urange(4, 32)));
        default: begin
          // Regulators and weights only on odd contexts
          if (ctx % 2 == 0) ctx++;
          busy = context_busy(env, ctx);
          if (kind == 2) begin
            int weight = urange(1, 4);
            write_register(env, context_register(ctx, 16'h0C), weight);
            if (weight > env.weight[ctx]) env.weight[ctx] = weight;
            env.regulated[ctx] = 1'b1;
          end else begin
            write_register(env, context_register(ctx, 16'h14), 32'(urange(128, 1024)));
            write_register(env, context_register(ctx, 16'h10), {chance(70), 19'b0, 12'(urange(64, 2048))});
            env.regulated[ctx] = 1'b1;
          end
        end
      endcase
      if (busy) count_evidence("register change while the context had instructions in flight");
      changes++;
      env.cycles(urange(50, 600));
    end
  endtask

  task automatic host_writer(tb_env env);
    while (!traffic_done) begin
      baddr_t addr[$];
      logic [63:0] value[$];
      longint released;
      bit stored = 1'b0;
      repeat (urange(1, 3)) begin
        int line = urange(0, lines - 1);
        addr.push_back(line_addr(line) + HostOffset + baddr_t'(urange(0, 1)) * 8);
        value.push_back(wide_value(8'h70));
        if (line_stored(env, line_addr(line))) stored = 1'b1;
      end
      if (stored) count_evidence("host invalidation sent while a CU store to its line was in flight");
      if (range_busy) count_evidence("host invalidation sent while a range operation ran");
      env.host.write_and_invalidate(addr, value, released);
      host_rounds++;
      env.cycles(urange(0, 300));
    end
  endtask

  task automatic range_runner(tb_env env);
    while (!traffic_done) begin
      int first = urange(0, lines - 1);
      int last = urange(first, lines - 1);
      int ctx = urange(0, contexts - 1);
      logic [31:0] status;
      longint start_cycle;
      bit stored = 1'b0;
      if (switching[ctx]) begin
        env.cycles(1);
        continue;
      end
      range_ctx = ctx;
      program_range(env, line_addr(first), line_addr(last) + 48'h7F);
      start_range(env, ctx, urange(1, 3));
      start_cycle = cycle;
      range_busy = 1'b1;
      do begin
        for (int line = first; line <= last; line++) if (line_stored(env, line_addr(line))) stored = 1'b1;
        read_register(env, 16'h0034, status);
        if (cycle - start_cycle > 200000) begin
          tb_error($sformatf("range operation of context %0d still busy after 200000 cycles", ctx));
          break;
        end
      end while (status[0]);
      range_busy = 1'b0;
      range_ctx = -1;
      if (status[1]) tb_error($sformatf("range operation of context %0d set ERROR without a write error", ctx));
      if (stored) count_evidence("range operation ran while a CU store to its lines was in flight");
      range_rounds++;
      env.cycles(urange(0, 500));
    end
  endtask
endclass

// Weights, quotas, way masks and regulators of the traffic's contexts change
// while their instructions are in flight. Only regulated contexts change
// weight, and the bound check takes each context's largest weight and
// smallest quotas.
class test_hunt_config_churn extends tb_hunt_test;
  task run(tb_env env);
    max_cycles = 3000000;
    contexts = (2 * env.num_cu < NumCtx) ? 2 * env.num_cu : NumCtx;
    foreach (modes[ctx]) modes[ctx] = urange(0, 2);
    set_modes(env, modes);
    random_backpressure(env, 20, 300);
    setup_lines(env);
    foreach (env.cu[index])
      for (int wave = 0; wave < 2; wave++) if (2 * index + wave < NumCtx) start_thread(env, index, 2 * index + wave, wave);
    fork
      churn(env);
    join_none
    wait_traffic(env);
    for (int ctx = 1; ctx < contexts; ctx += 2) write_register(env, context_register(ctx, 16'h10), 32'h0800);
    tb_note($sformatf("%0d register changes", changes));
    require_evidence("register change while the context had instructions in flight", 20);
    require_order_waits(1);
    env.drain_and_read_back(0, SCOPE_SYSTEM);
  endtask
endclass

// The host writes its own words of the traffic's lines and invalidates them,
// and range flushes and invalidations of the lines run at random, while the
// CUs load, store and synchronize on the same lines
class test_hunt_host_range extends tb_hunt_test;
  task run(tb_env env);
    max_cycles = 3000000;
    contexts = (2 * env.num_cu < NumCtx) ? 2 * env.num_cu : NumCtx;
    foreach (modes[ctx]) modes[ctx] = urange(0, 2);
    set_modes(env, modes);
    random_backpressure(env, 20, 300);
    setup_lines(env);
    foreach (env.cu[index])
      for (int wave = 0; wave < 2; wave++) if (2 * index + wave < NumCtx) start_thread(env, index, 2 * index + wave, wave);
    fork
      host_writer(env);
      range_runner(env);
    join_none
    wait_traffic(env);
    env.wait_idle();
    while (range_busy) env.cycles(1);
    tb_note($sformatf("%0d host rounds, %0d range operations", host_rounds, range_rounds));
    require_evidence("host invalidation sent while a CU store to its line was in flight", 10);
    require_evidence("host invalidation sent while a range operation ran", 10);
    require_evidence("range operation ran while a CU store to its lines was in flight", 10);
    require_order_waits(1);
    env.drain_and_read_back(0, SCOPE_SYSTEM);
  endtask
endclass

// All sixteen contexts on CU 0, each in its own wave and mode, with two
// threads on every other CU that share the lines but run no atomics
class test_hunt_ctx16_one_cu extends tb_hunt_test;
  int most_busy;

  task automatic watch_crowding(tb_env env);
    while (!traffic_done) begin
      bit busy[int];
      env.cycles(1);
      foreach (env.cu[0].outstanding[key]) busy[env.cu[0].outstanding[key].thread.ctx] = 1'b1;
      if (busy.size() > most_busy) most_busy = busy.size();
      if (busy.size() >= 12) count_evidence("cycles with 12 or more contexts in flight on CU 0");
    end
  endtask

  task run(tb_env env);
    max_cycles = 3000000;
    length = (env.num_cu > 4) ? 60 : 120;
    system_percent = 8;
    foreach (modes[ctx]) modes[ctx] = ctx % 3;
    set_modes(env, modes);
    random_backpressure(env, 20, 300);
    setup_lines(env);
    for (int ctx = 0; ctx < NumCtx; ctx++) start_thread(env, 0, ctx, 16 + ctx);
    for (int index = 1; index < env.num_cu; index++)
      for (int wave = 0; wave < 2; wave++) start_thread(env, index, (5 * index + 7 * wave) % NumCtx, wave, 1'b0);
    fork
      watch_crowding(env);
    join_none
    wait_traffic(env);
    tb_note($sformatf("at most %0d contexts in flight on CU 0 at once", most_busy));
    require_evidence("cycles with 12 or more contexts in flight on CU 0", 100);
    require_order_waits(1);
    env.drain_and_read_back(0, SCOPE_SYSTEM);
  endtask
endclass

// Each CU's wavefront sends two to four adds to its own word, of device and
// system scope mixed, without waiting between them, and in most rounds
// stores to another word of the line first, so that the line is dirty in its
// write cache. The model requires the adds to be performed in program order.
// In the release variant two wavefronts of the CU's context do this on their
// own words, and the last add of every burst carries rel, so the wavefront
// waits for it and the two wavefronts' releases overlap.
class test_hunt_atomic_order extends tb_hunt_test;
  bit with_release;
  tb_event releases[int][$];

  function new(bit with_release = 1'b0);
    this.with_release = with_release;
  endfunction

  task automatic adder(tb_env env, int cu_index, int wave);
    baddr_t word = line_addr(cu_index) + AtomicOffset + baddr_t'(wave) * 8;
    for (int round = 0; round < 20; round++) begin
      tb_event burst[$];
      int count = urange(2, 4);
      if (chance(70))
        env.cu[cu_index].issue(one_lane(env, cu_index, cu_index, wave, OP_STORE,
                                        line_addr(cu_index) + baddr_t'(urange(0, StoreWords - 1)) * 4,
                                        next_value(8'h3C)));
      for (int index = 0; index < count; index++) begin
        tb_event event_ = env.make(cu_index, cu_index, wave, OP_ATOMIC);
        event_.amo   = AMO_ADD;
        event_.scope = chance(50) ? SCOPE_SYSTEM : SCOPE_DEVICE;
        event_.rel   = with_release && index == count - 1;
        env.add_lane(event_, urange(0, NumLane - 1), word, urange(1, 9));
        if (event_.rel) releases[cu_index].push_back(event_);
        env.cu[cu_index].issue(event_);
        burst.push_back(event_);
      end
      foreach (burst[index]) env.cu[cu_index].wait_done(burst[index]);
      for (int index = 1; index < burst.size(); index++)
        if (burst[index].issue_cycle <= burst[index-1].done_cycle)
          count_evidence("add sent while an earlier add of its wavefront to the word was in flight");
      env.cycles(urange(0, 50));
    end
  endtask

  task run(tb_env env);
    int remaining = 0;
    logic [31:0] count_before[NumCtx], count_after;
    int issued[NumCtx];
    max_cycles = 2000000;
    random_backpressure(env, 20, 300);
    foreach (env.cu[index]) begin
      read_register(env, context_register(index, 16'h30), count_before[index]);
      issued[index] = 0;
    end
    foreach (env.cu[index]) begin
      for (int wave = 0; wave < (with_release ? 2 : 1); wave++) begin
        automatic int cu_index = index;
        automatic int wave_copy = wave;
        remaining++;
        fork
          begin
            adder(env, cu_index, wave_copy);
            remaining--;
          end
        join_none
      end
    end
    while (remaining != 0) env.cycles(1);
    require_evidence("add sent while an earlier add of its wavefront to the word was in flight", 20);
    if (with_release) begin
      // Releases of the two wavefronts of a CU in flight together, and each
      // one counted once in RELEASES
      foreach (releases[cu_index]) begin
        issued[cu_index] = releases[cu_index].size();
        foreach (releases[cu_index][index])
          foreach (releases[cu_index][other])
            if (releases[cu_index][other].thread.wave != releases[cu_index][index].thread.wave &&
                releases[cu_index][other].issue_cycle >= releases[cu_index][index].issue_cycle &&
                releases[cu_index][other].issue_cycle <= releases[cu_index][index].done_cycle) begin
              count_evidence("add with rel sent while one of another wavefront of its context was in flight");
              break;
            end
      end
      env.cycles(20);
      foreach (env.cu[index]) begin
        read_register(env, context_register(index, 16'h30), count_after);
        if (count_after - count_before[index] != 32'(issued[index]))
          tb_error($sformatf("RELEASES of context %0d went from %0d to %0d after %0d adds with rel", index,
                             count_before[index], count_after, issued[index]));
      end
      require_evidence("add with rel sent while one of another wavefront of its context was in flight", 10);
    end
    env.drain_and_read_back(0, SCOPE_SYSTEM);
  endtask
endclass

// Every knob of the tests above at once: random modes and memory timing,
// register churn with miss caps, host invalidations, range operations, mode
// changes of drained contexts while the others run, and loads whose fills
// get a bus error
class test_hunt_mix extends tb_hunt_test;
  baddr_t fault_base = 48'h7300_0000;
  int     faults;

  // Each faulted load has a line of its own that nothing else touches, and
  // a second lane on a traffic line that must not share the error. The line
  // is loaded again once the fault is lifted, which must then read memory.
  task automatic fault_loads(tb_env env, int cu_index, int ctx, int wave);
    for (int round = 0; !traffic_done; round++) begin
      baddr_t addr = fault_base + baddr_t'(round) * 48'h1080 + baddr_t'(urange(0, 31)) * 4;
      baddr_t line = addr >> LineOffW;
      int bad = urange(0, NumLane - 1);
      int good = (bad + urange(1, NumLane - 1)) % NumLane;
      lane_mask_t expected = '0;
      tb_event event_ = env.make(cu_index, ctx, wave, OP_LOAD);
      env.axi.fault[line] = chance(50) ? AXI_SLVERR : AXI_DECERR;
      env.add_lane(event_, bad, addr);
      env.add_lane(event_, good, pick_any_word(SIZE_4B));
      expected[bad] = 1'b1;
      event_.expect_err = 1'b1;
      env.cu[cu_index].exec(event_);
      if (event_.err != expected)
        tb_error($sformatf("cu%0d lane_err %h for a load whose fill of line %h got %s, expected %h", cu_index,
                           event_.err, line, env.axi.fault[line].name(), expected));
      else if (running > 0) count_evidence("fill read error while the traffic ran");
      env.axi.fault.delete(line);
      faults++;

      event_ = one_lane(env, cu_index, ctx, wave, OP_LOAD, addr);
      env.cu[cu_index].exec(event_);
      if (event_.err != '0) tb_error($sformatf("cu%0d lane_err %h on line %h once its fault was lifted", cu_index,
                                               event_.err, line));
      env.cycles(urange(0, 400));
    end
  endtask

  task run(tb_env env);
    int fault_ctx;
    logic [31:0] count;
    max_cycles = 3000000;
    env.apb.shared = 1'b1;
    contexts = (2 * env.num_cu < NumCtx) ? 2 * env.num_cu : NumCtx;
    miss_caps = 1'b1;
    mode_percent = 2;
    foreach (modes[ctx]) modes[ctx] = urange(0, 2);
    set_modes(env, modes);
    random_backpressure(env, 20, 300);
    write_register(env, 16'h001C, 32'h0);
    setup_lines(env);

    // The faulted loads take a context of their own where one is free
    fault_ctx = (contexts < NumCtx) ? contexts : NumCtx - 1;
    fixed_mode[fault_ctx] = 1'b1;
    foreach (env.cu[index])
      for (int wave = 0; wave < 2; wave++) if (2 * index + wave < NumCtx) start_thread(env, index, 2 * index + wave, wave);
    fork
      churn(env);
      host_writer(env);
      range_runner(env);
      fault_loads(env, env.num_cu - 1, fault_ctx, 30);
    join_none
    wait_traffic(env);
    env.wait_idle();
    while (range_busy) env.cycles(1);
    for (int ctx = 1; ctx < contexts; ctx += 2) write_register(env, context_register(ctx, 16'h10), 32'h0800);

    // Every faulted fill is logged once and nothing else fails
    read_register(env, 16'h001C, count);
    if (count != 32'(faults)) tb_error($sformatf("ERR_COUNT reads %0d after %0d faulted fills", count, faults));
    tb_note($sformatf("%0d register changes, %0d host rounds, %0d range operations, %0d mode changes, %0d faulted fills",
                      changes, host_rounds, range_rounds, mode_changes, faults));
    tb_note($sformatf("STATUS.DRAINED read as set at most %0d cycles after a release responded", drain_lag));
    require_evidence("register change while the context had instructions in flight", 20);
    require_evidence("host invalidation sent while a CU store to its line was in flight", 5);
    require_evidence("host invalidation sent while a range operation ran", 5);
    require_evidence("range operation ran while a CU store to its lines was in flight", 5);
    require_evidence("mode change while other contexts ran traffic", 4);
    require_evidence("fill read error while the traffic ran", 10);
    require_order_waits(1);
    env.drain_and_read_back(0, SCOPE_SYSTEM);
  endtask
endclass

// A name ending in _serial runs the test with every atomic waited for
// before the wavefront goes on
function automatic tb_test create_hunt_test(string name);
  if (name.len() > 7 && name.substr(name.len() - 7, name.len() - 1) == "_serial") begin
    tb_test test = create_hunt_test(name.substr(0, name.len() - 8));
    tb_hunt_test hunt;
    if (test == null || !$cast(hunt, test)) return null;
    hunt.serial_atomics = 1'b1;
    return hunt;
  end
  case (name)
    "hunt_atomic_order": begin
      test_hunt_atomic_order test = new();
      return test;
    end
    "hunt_atomic_order_release": begin
      test_hunt_atomic_order test = new(1'b1);
      return test;
    end
    "hunt_config_churn": begin
      test_hunt_config_churn test = new();
      return test;
    end
    "hunt_host_range": begin
      test_hunt_host_range test = new();
      return test;
    end
    "hunt_mix": begin
      test_hunt_mix test = new();
      return test;
    end
    "hunt_ctx16_one_cu": begin
      test_hunt_ctx16_one_cu test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
