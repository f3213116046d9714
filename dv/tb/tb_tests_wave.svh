// Per-wavefront synchronization and read-read coherence of one wavefront

// Write-cache lookups that found their line hidden for a write-through, and
// loads that dropped a write-cache answer behind a partly covered miss, by
// CU, from tb_cov_points.svh
int unsigned hidden_lookups[16];
int unsigned stale_wc_loads[16];

// Issue rate of the other wavefronts of a context while one of them releases
class test_sync_wave_release_stream extends tb_review_test;
  int     ctx        = 3;
  int     streamers  = 7;
  int     reader_cu  = 1;
  longint window     = 6000;
  baddr_t base       = 48'hB400_0000;
  bit     stop;
  bit     stop_releases;
  bit     releaser_done;
  tb_event streamed[$];
  tb_event releases[$];

  // Every wavefront's own lines fall in sets of their own
  function baddr_t own_line(int wave, int line);
    return base + baddr_t'(wave * 8 + line) * 48'h80;
  endfunction

  function baddr_t shared_line(int line);
    return base + 48'h2000 + baddr_t'(line) * 48'h80;
  endfunction

  function baddr_t flag_word();
    return own_line(0, 7);
  endfunction

  task automatic streamer(tb_env env, int wave);
    while (!stop) begin
      bit      loading = chance(65);
      tb_event event_ = env.make(0, ctx, wave, loading ? OP_LOAD : OP_STORE);
      int      count = loading ? urange(1, 4) : urange(1, 2);
      bit      used[baddr_t];
      for (int lane = 0; lane < count; lane++) begin
        baddr_t addr;
        if (loading) addr = chance(80) ? own_line(wave, urange(0, 5)) : shared_line(urange(0, 3));
        else addr = chance(50) ? own_line(wave, 6) : shared_line(urange(0, 3));
        addr += urange(0, 31) * 4;
        if (used.exists(addr)) continue;
        used[addr] = 1'b1;
        env.add_lane(event_, lane * 8 + urange(0, 7), addr, next_value(wave));
      end
      streamed.push_back(event_);
      env.cu[0].issue(event_);
    end
  endtask

  // Two or three data stores, then a store-release of the flag or a
  // release fence followed by a plain store of the flag
  task automatic releaser(tb_env env);
    int round = 0;
    while (!stop_releases) begin
      tb_event release_event;
      logic [31:0] value;
      repeat (urange(2, 3)) env.store_word(0, ctx, 0, own_line(0, 6) + urange(0, 31) * 4, next_value(8'h51));
      round++;
      value = {8'h5A, 24'(round)};
      if (round % 2 == 1) begin
        release_event = one_lane(env, 0, ctx, 0, OP_STORE, flag_word(), value, SIZE_4B, 1'b0, 1'b1, SCOPE_DEVICE);
        releases.push_back(release_event);
        env.cu[0].issue(release_event);
      end else begin
        release_event = env.make(0, ctx, 0, OP_FENCE);
        release_event.pred.r = 1'b1;
        release_event.pred.w = 1'b1;
        release_event.succ.w = 1'b1;
        release_event.scope  = SCOPE_DEVICE;
        releases.push_back(release_event);
        env.cu[0].issue(release_event);
        env.store_word(0, ctx, 0, flag_word(), value);
      end
    end
    releaser_done = 1'b1;
  endtask

  // Another CU of the context acquires the flag and reads the data line,
  // so that the model checks what each release carried
  task automatic reader(tb_env env);
    logic [31:0] last = '0;
    while (!releaser_done) begin
      tb_event flag_load = one_lane(env, reader_cu, ctx, 9, OP_LOAD, flag_word(), '0, SIZE_4B, 1'b1, 1'b0,
                                    SCOPE_DEVICE);
      env.cu[reader_cu].exec(flag_load);
      if (lane_value(flag_load) != last) begin
        tb_event data_load = env.make(reader_cu, ctx, 9, OP_LOAD);
        last = lane_value(flag_load);
        for (int lane = 0; lane < 8; lane++) env.add_lane(data_load, lane * 4, own_line(0, 6) + urange(0, 31) * 4);
        env.cu[reader_cu].exec(data_load);
      end else env.cycles(urange(0, 20));
    end
  endtask

  function int transfers(longint first, longint last);
    int count = 0;
    foreach (streamed[index])
      if (streamed[index].issue_cycle > first && streamed[index].issue_cycle <= last) count++;
    return count;
  endfunction

  task run(tb_env env);
    longint phase_a_start, phase_a_end, phase_b_start, phase_b_end, phase_c_start, phase_c_end;
    real rate_a, rate_b, rate_c, reference, ratio;
    bit in_release[longint];
    int release_transfers = 0;
    int overlapped = 0;
    max_cycles = 1000000;

    // Short steady memory and no CU stalls, so that the port rate is what we measure
    env.axi.latency_min   = 60;
    env.axi.latency_max   = 120;
    env.axi.ready_percent = 100;
    foreach (env.cu[index]) begin
      env.cu[index].rsp_ready_percent = 100;
      env.cu[index].idle_percent = 0;
    end

    for (int wave = 1; wave <= streamers; wave++) begin
      automatic int wave_copy = wave;
      fork
        streamer(env, wave_copy);
      join_none
    end
    set_phase("warm-up");
    env.cycles(3000);

    set_phase("streaming alone");
    phase_a_start = cycle;
    env.cycles(window);
    phase_a_end = cycle;

    set_phase("streaming beside releases");
    phase_b_start = cycle;
    fork
      releaser(env);
      reader(env);
    join_none
    env.cycles(window);
    stop_releases = 1'b1;
    while (!releaser_done) env.cycles(1);
    phase_b_end = cycle;

    set_phase("streaming alone again");
    phase_c_start = cycle;
    env.cycles(window);
    phase_c_end = cycle;
    stop = 1'b1;
    env.wait_idle();

    // Cycles with a release of wave 0 in flight, and the transfers of the
    // other wavefronts in them. Overlap leaves out the cycle right after the
    // release and its completion cycle, so that a ready bit that follows the
    // release a cycle late does not count.
    foreach (releases[index]) begin
      bit transferred = 1'b0;
      for (longint step = releases[index].issue_cycle + 1; step <= releases[index].done_cycle; step++)
        in_release[step] = 1'b1;
      foreach (streamed[other])
        if (streamed[other].issue_cycle > releases[index].issue_cycle + 1 &&
            streamed[other].issue_cycle < releases[index].done_cycle)
          transferred = 1'b1;
      if (transferred) overlapped++;
    end
    foreach (streamed[index]) if (in_release.exists(streamed[index].issue_cycle)) release_transfers++;

    rate_a = real'(transfers(phase_a_start, phase_a_end)) / real'(phase_a_end - phase_a_start);
    rate_c = real'(transfers(phase_c_start, phase_c_end)) / real'(phase_c_end - phase_c_start);
    rate_b = (in_release.size() == 0) ? 0.0 : real'(release_transfers) / real'(in_release.size());
    reference = (rate_a + rate_c) / 2.0;
    ratio = (reference == 0.0) ? 0.0 : rate_b / reference;
    tb_note($sformatf("%0d releases in %0d cycles, %0d cycles with one in flight, %0d transfers of the other wavefronts in them",
                      releases.size(), phase_b_end - phase_b_start, in_release.size(), release_transfers));
    tb_note($sformatf("other wavefronts' instructions per cycle: %.3f alone before, %.3f alone after, %.3f with a release in flight (%.3f of alone)",
                      rate_a, rate_c, rate_b, ratio));
    tb_note($sformatf("%0d of %0d releases were in flight while another wavefront of the context transferred",
                      overlapped, releases.size()));
    if (releases.size() < 20) tb_error($sformatf("only %0d releases in the release phase, 20 needed", releases.size()));
    if (overlapped == 0) tb_error("no release was in flight while another wavefront of its context transferred");
    if (ratio < 0.9 || ratio > 1.1)
      tb_error($sformatf("instructions per cycle with a release in flight are %.3f of the rate alone, not within 10%%",
                         ratio));
    finish(env);
  endtask
endclass

// Atomics with rel of eight wavefronts of one context on each CU. The wait-count
// contract lets each wavefront have one of them in flight, behind its own
// plain atomics, and any number of wavefronts do this at once.
class test_sync_wave_atomics_rel extends tb_review_test;
  int     ctx    = 5;
  int     waves  = 8;
  int     rounds = 8;
  baddr_t base   = 48'hB800_0000;
  tb_event releases[$];
  tb_event plain[int][$];
  tb_event wave_releases[int][$];
  logic [31:0] data_values[int][$];

  function baddr_t wave_line(int cu_index, int wave, int line);
    return base + baddr_t'((cu_index * waves + wave) * 4 + line) * 48'h80;
  endfunction

  function tb_event add_one(tb_env env, int cu_index, int wave, baddr_t addr);
    tb_event event_ = env.make(cu_index, ctx, wave, OP_ATOMIC);
    event_.amo = AMO_ADD;
    env.add_lane(event_, urange(0, NumLane - 1), addr, 1);
    return event_;
  endfunction

  // Data words, plain atomics on the counter line, then an add with rel on the flag
  task automatic worker(tb_env env, int cu_index, int wave);
    int id = env.model.thread(cu_index, ctx, wave).id;
    for (int round = 0; round < rounds; round++) begin
      tb_event release_event;
      int count = urange(2, 4);
      for (int word = 0; word < 2; word++) begin
        logic [31:0] value = next_value(wave);
        data_values[id].push_back(value);
        env.store_word(cu_index, ctx, wave, wave_line(cu_index, wave, 0) + (round * 2 + word) * 4, value);
      end
      for (int word = 0; word < count; word++) begin
        tb_event atomic = add_one(env, cu_index, wave, wave_line(cu_index, wave, 1) + word * 4);
        plain[id].push_back(atomic);
        env.cu[cu_index].issue(atomic);
      end
      release_event = add_one(env, cu_index, wave, wave_line(cu_index, wave, 2));
      release_event.rel = 1'b1;
      release_event.acq = chance(25);
      release_event.scope = SCOPE_DEVICE;
      releases.push_back(release_event);
      wave_releases[id].push_back(release_event);
      env.cu[cu_index].issue(release_event);
    end
  endtask

  // The other CU acquires each flag value once its add has answered, and
  // must then read that round's data
  task automatic reader(tb_env env, int cu_index, int wave);
    int id = env.model.thread(cu_index, ctx, wave).id;
    int other = (cu_index + 1) % env.num_cu;
    baddr_t flag = wave_line(cu_index, wave, 2);
    logic [31:0] initial_flag = env.model.init_word(flag);
    for (int round = 0; round < rounds; round++) begin
      tb_event flag_load;
      logic [31:0] adds;
      while (!wave_releases.exists(id) || wave_releases[id].size() <= round || !wave_releases[id][round].done)
        env.cycles(1);
      flag_load = one_lane(env, other, ctx, 40 + wave, OP_LOAD, flag, '0, SIZE_4B, 1'b1, 1'b0, SCOPE_DEVICE);
      env.cu[other].exec(flag_load);
      adds = lane_value(flag_load) - initial_flag;
      if (adds < round + 1)
        tb_error($sformatf("flag %h read %h after add %0d with rel answered: %s", flag, lane_value(flag_load),
                           round + 1, flag_load.describe()));
      for (int word = 0; word < 2; word++)
        expect_load(env, other, ctx, 40 + wave, wave_line(cu_index, wave, 0) + (round * 2 + word) * 4,
                    data_values[id][round * 2 + word],
                    $sformatf("data of cu%0d wave %0d round %0d", cu_index, wave, round));
    end
  endtask

  task run(tb_env env);
    int remaining = 0;
    int deepest = 0;
    int deepest_cu = 0;
    int beyond_four = 0;
    int behind_plain = 0;
    logic [31:0] count_before, count_after;
    max_cycles = 2000000;
    random_backpressure(env, 20, 200);

    // Beats wait at the port, so that answered adds stay in flight
    foreach (env.cu[index]) env.cu[index].rsp_ready_percent = 10;
    read_register(env, context_register(ctx, 16'h30), count_before);
    for (int cu_index = 0; cu_index < env.num_cu && cu_index < 2; cu_index++) begin
      for (int wave = 0; wave < waves; wave++) begin
        automatic int worker_cu = cu_index;
        automatic int worker_wave = wave;
        remaining += 2;
        fork
          begin
            worker(env, worker_cu, worker_wave);
            remaining--;
          end
          begin
            reader(env, worker_cu, worker_wave);
            remaining--;
          end
        join_none
      end
    end
    while (remaining != 0) env.cycles(1);
    foreach (env.cu[index]) env.cu[index].rsp_ready_percent = 70;
    env.wait_idle();
    env.cycles(20);
    read_register(env, context_register(ctx, 16'h30), count_after);

    // Adds with rel of the context in flight on one CU when each transferred
    foreach (releases[index]) begin
      tb_event subject = releases[index];
      int together = 0;
      int own_plain = 0;
      foreach (releases[other])
        if (releases[other].thread.cu == subject.thread.cu && releases[other].issue_cycle <= subject.issue_cycle &&
            releases[other].done_cycle >= subject.issue_cycle)
          together++;
      if (together > deepest) begin
        deepest = together;
        deepest_cu = subject.thread.cu;
      end
      if (together > 4) beyond_four++;
      foreach (plain[subject.thread.id][other])
        if (plain[subject.thread.id][other].issue_cycle < subject.issue_cycle &&
            plain[subject.thread.id][other].done_cycle > subject.issue_cycle)
          own_plain++;
      if (own_plain >= 2) behind_plain++;
    end
    tb_note($sformatf("%0d adds with rel, at most %0d of the context in flight at once on a CU (cu%0d)",
                      releases.size(), deepest, deepest_cu));
    tb_note($sformatf("%0d transferred while four or more others of the context were in flight on their CU",
                      beyond_four));
    tb_note($sformatf("%0d transferred while two or more plain atomics of their wavefront were in flight",
                      behind_plain));
    if (deepest < 6)
      tb_error($sformatf("at most %0d adds with rel of one context were in flight together on a CU, 6 needed", deepest));
    if (behind_plain < 20)
      tb_error($sformatf("%0d adds with rel had two plain atomics of their wavefront in flight, 20 needed",
                         behind_plain));
    if (count_after - count_before != 32'(releases.size()))
      tb_error($sformatf("RELEASES of context %0d went from %0d to %0d after %0d adds with rel", ctx, count_before,
                         count_after, releases.size()));
    finish(env);
  endtask
endclass

// Loads of one wavefront to a word that another CU keeps storing, with the
// line held in this CU's read cache by other contexts and by the wavefront's
// own acquires
class test_coh_read_read_wave extends tb_review_test;
  int     targets     = 4;
  int     reader_ctx  = 0;
  int     readers     = 4;
  int     sweep_ctx   = 5;
  int     sweep_lines = 0;
  longint duration    = 75000;
  baddr_t base        = 48'hBC00_0000;
  baddr_t sweep_base  = 48'hBD00_0000;
  bit     stop;
  bit     sweeping;
  tb_event reads[int][$];
  tb_event neighbours[$];
  tb_event stores[$];

  function baddr_t target_line(int index);
    return base + baddr_t'(index) * 48'h1080;
  endfunction

  function baddr_t target_word(int index);
    return target_line(index) + 48'h40;
  endfunction

  // Device-scope store-releases of the target word, so that a store has
  // its probes accepted when it answers
  task automatic writer(tb_env env, int cu_index, int ctx, int first, int last);
    while (!stop) begin
      int index = urange(first, last);
      tb_event event_ = one_lane(env, cu_index, ctx, 0, OP_STORE, target_word(index), next_value(8'hC0 + index),
                                 SIZE_4B, 1'b0, 1'b1, SCOPE_DEVICE);
      stores.push_back(event_);
      env.cu[cu_index].issue(event_);
      env.cycles(urange(0, 40));
    end
  endtask

  // Stores to the other words of the target lines, which add probes
  task automatic prober(tb_env env, int cu_index, int ctx);
    while (!stop) begin
      tb_event event_ = env.make(cu_index, ctx, 1, OP_STORE);
      int index = urange(0, targets - 1);
      for (int lane = 0; lane < 3; lane++)
        env.add_lane(event_, lane * 4, target_line(index) + urange(17, 31) * 4, next_value(8'hB0));
      event_.rel = chance(50);
      event_.scope = SCOPE_DEVICE;
      env.cu[cu_index].issue(event_);
      env.cycles(urange(0, 20));
    end
  endtask

  // Bursts of plain loads of one word, sometimes after a device-scope acquire of it
  task automatic reader(tb_env env, int wave);
    while (!stop) begin
      int index = urange(0, targets - 1);
      int kind = urange(0, 99);
      if (kind < 30) begin
        tb_event acquire = one_lane(env, 0, reader_ctx, wave, OP_LOAD, target_word(index), '0, SIZE_4B, 1'b1, 1'b0,
                                    SCOPE_DEVICE);
        reads[index*NumWave+wave].push_back(acquire);
        env.cu[0].issue(acquire);
      end
      if (kind < 90) begin
        repeat (urange(1, 4)) begin
          tb_event event_ = one_lane(env, 0, reader_ctx, wave, OP_LOAD, target_word(index));
          reads[index*NumWave+wave].push_back(event_);
          env.cu[0].issue(event_);
        end
      end else env.cycles(urange(1, 10));
    end
  endtask

  // Other contexts of the CU keep the target lines in the read cache
  task automatic neighbour(tb_env env, int ctx);
    while (!stop) begin
      tb_event event_ = env.make(0, ctx, 8 + ctx, OP_LOAD);
      int index = urange(0, targets - 1);
      env.add_lane(event_, 0, target_word(index));
      env.add_lane(event_, 1, target_line(index) + urange(0, 15) * 4);
      neighbours.push_back(event_);
      env.cu[0].issue(event_);
      env.cycles(urange(0, 6));
    end
  endtask

  // Context 5 of the CU reads the lines of the range, which a range
  // invalidation then drops from the CU again
  task automatic sweep_load(tb_env env);
    for (int first = 0; first < sweep_lines; first += NumLane) begin
      tb_event event_ = env.make(0, sweep_ctx, 8 + sweep_ctx, OP_LOAD);
      for (int lane = 0; lane < NumLane && first + lane < sweep_lines; lane++)
        env.add_lane(event_, lane, sweep_base + baddr_t'(first + lane) * 48'h80 + 4 * urange(0, 31));
      env.cu[0].exec(event_);
    end
  endtask

  task automatic sweeper(tb_env env);
    sweeping = 1'b1;
    for (int sweep = 0; !stop; sweep++) begin
      if (sweep > 0) sweep_load(env);
      invalidate_range(env, sweep_base, sweep_base + baddr_t'(sweep_lines - 1) * 48'h80);
      wait_range_done(env);
      env.cycles(urange(0, 50));
    end
    sweeping = 1'b0;
  endtask

  function logic [31:0] word_of(tb_event event_, baddr_t addr);
    foreach (event_.lanes[lane]) if (event_.lanes[lane] && event_.addr[lane] == addr) return event_.rdata[lane][31:0];
    return '0;
  endfunction

  task run(tb_env env);
    tb_event store_of[baddr_t][logic [31:0]];
    tb_event near[int][$];
    int early_pairs = 0;
    int acquire_pairs = 0;
    int stale_beside = 0;
    int early_loads = 0;
    max_cycles = 1500000;
    random_backpressure(env, 20, 200);
    env.cu[0].rsp_ready_percent = 60;

    if (sweep_lines > 0) sweep_load(env);
    for (int wave = 0; wave < readers; wave++) begin
      automatic int wave_copy = wave;
      fork
        reader(env, wave_copy);
      join_none
    end
    for (int ctx = 6; ctx < 8; ctx++) begin
      automatic int ctx_copy = ctx;
      fork
        neighbour(env, ctx_copy);
      join_none
    end
    if (sweep_lines > 0) begin
      fork
        sweeper(env);
      join_none
    end
    fork
      writer(env, 1 % env.num_cu, 1, 0, targets / 2 - 1);
      writer(env, 2 % env.num_cu, 2, targets / 2, targets - 1);
      prober(env, 3 % env.num_cu, 3);
    join_none
    set_phase("racing");
    env.cycles(duration);
    stop = 1'b1;
    while (sweeping) env.cycles(1);
    env.wait_idle();

    foreach (stores[index])
      store_of[stores[index].addr[stores[index].first_lane()]][stores[index].wdata[stores[index].first_lane()][31:0]] =
          stores[index];
    foreach (neighbours[index])
      for (int target = 0; target < targets; target++)
        if (neighbours[index].addr[0] == target_word(target)) near[target].push_back(neighbours[index]);

    // A load that returned a store before that store answered, followed in
    // the wavefront by another load of the word while the store's probes
    // may still be unapplied
    foreach (reads[key]) begin
      int target = key / NumWave;
      baddr_t word = target_word(target);
      if (!store_of.exists(word)) continue;
      foreach (reads[key][first]) begin
        tb_event earlier = reads[key][first];
        logic [31:0] value = word_of(earlier, word);
        tb_event source;
        bit counted = 1'b0;
        if (!store_of[word].exists(value)) continue;
        source = store_of[word][value];
        if (earlier.done_cycle >= source.done_cycle) continue;
        early_loads++;
        for (int second = first + 1; second < reads[key].size(); second++) begin
          tb_event later = reads[key][second];
          if (later.issue_cycle > source.done_cycle + 32) break;
          early_pairs++;
          if (earlier.acq) acquire_pairs++;

          // Another context of the CU still read an older value after it
          if (!counted && near.exists(target))
            foreach (near[target][other]) begin
              tb_event neighbour_load = near[target][other];
              logic [31:0] seen = word_of(neighbour_load, word);
              if (neighbour_load.done_cycle < earlier.done_cycle || neighbour_load.issue_cycle > later.issue_cycle)
                continue;
              if (store_of[word].exists(seen) && store_of[word][seen].thread == source.thread &&
                  store_of[word][seen].seq >= source.seq)
                continue;
              stale_beside++;
              counted = 1'b1;
              break;
            end
        end
      end
    end
    tb_note($sformatf("%0d stores of the target words, %0d loads returned one before it answered", stores.size(),
                      early_loads));
    tb_note($sformatf("%0d later loads of the same wavefront followed such a load before its store answered or within 32 cycles, %0d after an acquire",
                      early_pairs, acquire_pairs));
    tb_note($sformatf("%0d such loads had a load of another context on the CU return an older value in between",
                      stale_beside));
    count_evidence("load of the wavefront after one that returned a store before it answered", early_pairs);
    count_evidence("such a load after a device-scope acquire", acquire_pairs);
    count_evidence("older value read by another context of the CU in between", stale_beside);
    require_evidence("load of the wavefront after one that returned a store before it answered", 25);
    require_evidence("such a load after a device-scope acquire", 5);
    require_evidence("older value read by another context of the CU in between", 8);
    finish(env);
  endtask
endclass

// System-scope releases of several wavefronts of one context on one CU, with
// other wavefronts of the context streaming beside them
class test_sync_wave_system_releases extends tb_review_test;
  int     ctx       = 6;
  int     releasers = 5;
  int     streamers = 3;
  int     rounds    = 6;
  baddr_t base      = 48'hC400_0000;
  bit     stop;
  tb_event releases[$];
  tb_event streamed[$];

  function baddr_t wave_line(int wave, int line);
    return base + baddr_t'(wave * 4 + line) * 48'h80;
  endfunction

  // Two data words, then a system-scope release fence or store-release
  task automatic releaser(tb_env env, int wave);
    for (int round = 0; round < rounds; round++) begin
      tb_event release_event;
      for (int word = 0; word < 2; word++)
        env.store_word(0, ctx, wave, wave_line(wave, 0) + (round * 2 + word) * 4, next_value(wave));
      if ((round + wave) % 2 == 0) begin
        release_event = env.make(0, ctx, wave, OP_FENCE);
        release_event.pred.r = 1'b1;
        release_event.pred.w = 1'b1;
        release_event.succ.w = 1'b1;
        release_event.scope  = SCOPE_SYSTEM;
      end else begin
        release_event = one_lane(env, 0, ctx, wave, OP_STORE, wave_line(wave, 1), next_value(wave), SIZE_4B, 1'b0,
                                 1'b1, SCOPE_SYSTEM);
      end
      releases.push_back(release_event);
      env.cu[0].exec(release_event);
    end
  endtask

  task automatic streamer(tb_env env, int wave);
    while (!stop) begin
      bit      loading = chance(60);
      tb_event event_ = env.make(0, ctx, wave, loading ? OP_LOAD : OP_STORE);
      env.add_lane(event_, urange(0, NumLane - 1), wave_line(wave, urange(0, 3)) + urange(0, 31) * 4,
                   next_value(wave));
      streamed.push_back(event_);
      env.cu[0].exec(event_);
    end
  endtask

  task run(tb_env env);
    int remaining = releasers;
    int deepest = 0;
    int overlapped = 0;
    max_cycles = 1000000;
    for (int wave = releasers; wave < releasers + streamers; wave++) begin
      automatic int wave_copy = wave;
      fork
        streamer(env, wave_copy);
      join_none
    end
    for (int wave = 0; wave < releasers; wave++) begin
      automatic int wave_copy = wave;
      fork
        begin
          releaser(env, wave_copy);
          remaining--;
        end
      join_none
    end
    while (remaining != 0) env.cycles(1);
    stop = 1'b1;
    env.wait_idle();

    // System releases of the context in flight when each transferred, and
    // transfers of the streaming wavefronts while one was in flight
    foreach (releases[index]) begin
      int together = 0;
      bit transferred = 1'b0;
      foreach (releases[other])
        if (releases[other].issue_cycle <= releases[index].issue_cycle &&
            releases[other].done_cycle >= releases[index].issue_cycle)
          together++;
      if (together > deepest) deepest = together;
      foreach (streamed[other])
        if (streamed[other].issue_cycle > releases[index].issue_cycle + 1 &&
            streamed[other].issue_cycle < releases[index].done_cycle)
          transferred = 1'b1;
      if (transferred) overlapped++;
    end
    tb_note($sformatf("%0d system-scope releases, at most %0d of the context in flight at once on cu0",
                      releases.size(), deepest));
    tb_note($sformatf("%0d of them had a transfer of a streaming wavefront of the context while in flight",
                      overlapped));
    count_evidence("system-scope releases of the context in flight together", deepest);
    count_evidence("system-scope release with another wavefront's transfer inside", overlapped);
    require_evidence("system-scope releases of the context in flight together", 3);
    require_evidence("system-scope release with another wavefront's transfer inside", 15);
    finish(env);
  endtask
endclass

// The same with range invalidations of other lines this CU holds, which keep
// probes for it queued at the slices, so the probes of the target stores wait
// there after the stores have been performed, and their acknowledgments with
// them
class test_coh_read_read_wave_sweep extends test_coh_read_read_wave;
  function new();
    sweep_lines = 128;
    duration    = 30000;
  endfunction
endclass

// Loads of one wavefront to a word that its own store left dirty in the write
// cache. An 8-byte load that also covers the clean word beside it misses and
// writes the line through, and a 4-byte load of the dirty word follows it at
// once, while another CU keeps storing the dirty words at device scope.
class test_coh_read_read_partial extends tb_review_test;
  int     targets  = 4;
  int     ctx      = 0;
  int     readers  = 4;
  longint duration = 30000;
  baddr_t base     = 48'hBE00_0000;
  bit     stop;

  typedef struct {
    logic [31:0] own_value;
    tb_event     first;
    tb_event     second;
  } round_t;
  round_t rounds[$];

  // Words 6 and 7 of the line, which the 8-byte load covers together
  function baddr_t pair_addr(int index);
    return base + baddr_t'(index) * 48'h2080 + 48'h18;
  endfunction

  task automatic writer(tb_env env, int cu_index, int writer_ctx);
    while (!stop) begin
      int index = urange(0, readers * targets - 1);
      tb_event event_ = one_lane(env, cu_index, writer_ctx, 0, OP_STORE, pair_addr(index) + 4,
                                 next_value(8'hC0 + index), SIZE_4B, 1'b0, 1'b1, SCOPE_DEVICE);
      env.cu[cu_index].issue(event_);
      env.cycles(urange(0, 30));
    end
  endtask

  // Own store of the upper word, then both loads back to back. Each wavefront
  // has lines of its own, so a first load that does not return its own store
  // read the L2.
  task automatic reader(tb_env env, int wave);
    while (!stop) begin
      int index = wave * targets + urange(0, targets - 1);
      round_t round;
      tb_event own;
      round.own_value = next_value(8'hA0 + wave);
      own = one_lane(env, 0, ctx, wave, OP_STORE, pair_addr(index) + 4, round.own_value);
      round.first = one_lane(env, 0, ctx, wave, OP_LOAD, pair_addr(index), '0, SIZE_8B);
      round.second = one_lane(env, 0, ctx, wave, OP_LOAD, pair_addr(index) + 4);
      env.cu[0].issue(own);
      env.cu[0].issue(round.first);
      env.cu[0].issue(round.second);
      rounds.push_back(round);
      env.cycles(urange(0, 40));
    end
  endtask

  task run(tb_env env);
    int newer_first = 0;
    int hidden_before = hidden_lookups[0];
    int stale_before = stale_wc_loads[0];
    max_cycles = 1000000;
    random_backpressure(env, 20, 200);
    env.cu[0].rsp_ready_percent = 60;

    for (int wave = 0; wave < readers; wave++) begin
      automatic int wave_copy = wave;
      fork
        reader(env, wave_copy);
      join_none
    end
    fork
      writer(env, 1 % env.num_cu, 1);
    join_none
    set_phase("racing");
    env.cycles(duration);
    stop = 1'b1;
    env.wait_idle();

    // The first load returned another CU's store over the wavefront's own,
    // which it can only read from the L2 behind the write-through, while
    // the second load was already on its way
    foreach (rounds[index]) begin
      logic [63:0] pair = lane_value(rounds[index].first);
      if (pair[63:32] != rounds[index].own_value && rounds[index].second.issue_cycle <= rounds[index].first.done_cycle)
        newer_first++;
    end
    tb_note($sformatf("%0d rounds, %0d first loads returned a newer store than their own while the second was in flight",
                      rounds.size(), newer_first));
    count_evidence("first load newer than the own store with the second in flight", newer_first);
    count_evidence("lookup of a line hidden for a partly covered miss", hidden_lookups[0] - hidden_before);
    count_evidence("load that dropped its write-cache answer behind such a miss", stale_wc_loads[0] - stale_before);
    require_evidence("first load newer than the own store with the second in flight", 10);
    require_evidence("lookup of a line hidden for a partly covered miss", 20);
    require_evidence("load that dropped its write-cache answer behind such a miss", 5);
    finish(env);
  endtask
endclass

function automatic tb_test create_wave_test(string name);
  case (name)
    "sync_wave_release_stream": begin
      test_sync_wave_release_stream test = new();
      return test;
    end
    "sync_wave_atomics_rel": begin
      test_sync_wave_atomics_rel test = new();
      return test;
    end
    "sync_wave_system_releases": begin
      test_sync_wave_system_releases test = new();
      return test;
    end
    "coh_read_read_wave": begin
      test_coh_read_read_wave test = new();
      return test;
    end
    "coh_read_read_wave_sweep": begin
      test_coh_read_read_wave_sweep test = new();
      return test;
    end
    "coh_read_read_partial": begin
      test_coh_read_read_partial test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
