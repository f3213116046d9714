// Context isolation inside one L1, and its factory

// Isolation cover points, counted by tb_top from inside each L1
int unsigned iso_park_entry [16];
int unsigned iso_park_line  [16];
int unsigned iso_probes     [16];
int unsigned iso_served_held[16] [NumCtx] [NumCtx];
int unsigned iso_wt_passed  [16] [NumCtx] [NumCtx];
int unsigned iso_wt_blocked [16] [NumCtx];
int unsigned iso_unsent_stall [16] [NumCtx];
int unsigned iso_served_unsent[16] [NumCtx];
int unsigned iso_unsent_parks [16] [NumCtx];
int unsigned iso_unsent_run   [16] [NumCtx];
int unsigned iso_unsent_longest[16] [NumCtx];
int unsigned iso_unsent_at_xbar[16] [NumCtx];
int unsigned iso_gave_way     [16] [NumCtx];

// Shared places of each slice input held in the current cycle, set by tb_slicein_cover.svh
int unsigned slicein_shared_taken[8];

virtual class tb_isolation_test extends tb_model_test;
  bit stop;
  int running;

  task automatic set_quota(tb_env env, int ctx, int txn, int wb);
    write_register(env, context_register(ctx, 'h08), (wb << 16) | txn);
    env.quota_txn[ctx] = txn;
    env.quota_wb[ctx]  = wb;
  endtask

  task automatic set_mode(tb_env env, int ctx, int mode);
    write_register(env, context_register(ctx, 'h00), 32'(mode));
  endtask

  // A slow token bucket; the bound does not apply to a regulated context
  task automatic regulate(tb_env env, int ctx, int rate, int depth);
    write_register(env, context_register(ctx, 'h14), depth);
    write_register(env, context_register(ctx, 'h10), 32'h8000_0000 | rate);
    env.regulated[ctx] = 1'b1;
  endtask

  // Gathers of 32 lines that each miss, one lane per line
  task automatic gatherer(tb_env env, int cu_index, int ctx, int wave, baddr_t base, int count);
    for (int pass = 0; pass < count && !stop; pass++) begin
      tb_event event_ = env.make(cu_index, ctx, wave, OP_LOAD);
      for (int lane = 0; lane < NumLane; lane++)
      env.add_lane(event_, lane, base + baddr_t'(pass * NumLane + lane) * 48'h80 + 4 * urange(0, 31));
      env.cu[cu_index].issue(event_);
    end
    running--;
  endtask

  // Stores, device releases and loads of a few private lines, for a number
  // of rounds or until the test stops
  task automatic releaser(tb_env env, int cu_index, int ctx, int wave, baddr_t base, int rounds,
                          bit until_stop = 1'b0);
    for (int round = 0; until_stop ? !stop : round < rounds; round++) begin
      logic [63:0] seen;
      for (int line = 0; line < 4; line++)
      env.store_word(cu_index, ctx, wave, base + line * 48'h80 + 4 * urange(0, 31), next_value(8'hB0));
      env.fence(cu_index, ctx, wave, 1'b1, 1'b0, SCOPE_DEVICE);
      env.load(cu_index, ctx, wave, base + urange(0, 3) * 48'h80 + 4 * urange(0, 31), seen);
      env.cycles(urange(0, 40));
    end
    running--;
  endtask

  function int unsigned served_while_held(int cu_index, int held_ctx, int served_ctx);
    return iso_served_held[cu_index][held_ctx][served_ctx];
  endfunction
endclass

// Sixteen CUs write and reload a small shared set of lines, so every write
// probes the other CUs, while each CU also stores through more lines than its
// contexts may hold in the write cache. Every instruction is checked against
// the completion bound.
class test_iso_probe_bound extends tb_isolation_test;
  task automatic writer(tb_env env, int cu_index, int ctx, baddr_t crowd[$], int passes);
    int word = (2 * cu_index + ctx) % 32;
    for (int pass = 0; pass < passes; pass++) begin
      tb_event event_ = env.make(cu_index, ctx, ctx, OP_STORE);
      int lanes = chance(50) ? crowd.size() : urange(4, crowd.size());
      for (int lane = 0; lane < lanes; lane++)
      env.add_lane(event_, lane, crowd[(lane + pass) % crowd.size()] + 4 * word, next_value(cu_index));
      env.cu[cu_index].issue(event_);
      if (chance(70)) env.fence(cu_index, ctx, ctx, 1'b1, 1'b0, SCOPE_DEVICE);
      else
        env.cu[cu_index].exec(one_lane(env, cu_index, ctx, ctx, OP_STORE, crowd[urange(0, crowd.size() - 1)] + 4 * word,
                                       next_value(cu_index), SIZE_4B, 1'b0, 1'b1, SCOPE_DEVICE));
    end
    running--;
  endtask

  task automatic reloader(tb_env env, int cu_index, int ctx, int wave, baddr_t crowd[$]);
    while (!stop) begin
      tb_event event_ = env.make(cu_index, ctx, wave, OP_LOAD);
      if (chance(20)) begin
        event_.acq   = 1'b1;
        event_.scope = SCOPE_DEVICE;
      end
      foreach (crowd[index]) env.add_lane(event_, index % NumLane, crowd[index] + 4 * (wave % 32));
      env.cu[cu_index].exec(event_);
    end
    running--;
  endtask

  task run(tb_env env);
    baddr_t crowd[$];
    int probes = 0, parked = 0;
    int passes = (env.num_cu > 4) ? 6 : 16;
    max_cycles = 3000000;
    start_watch(env);
    random_backpressure(env, 20, 200);

    // Twenty-four lines in a few L2 sets of one slice
    for (int index = 0; index < 24; index++)
    crowd.push_back(place(urange(0, env.num_slice - 1), urange(0, 3), 'h7000 + index));

    stop = 1'b0;
    running = 0;
    for (int cu_index = 0; cu_index < env.num_cu; cu_index++) begin
      automatic int index = cu_index;
      automatic int first = 1 + (index % 5), second = 6 + (index % 4), reader = 10 + (index % 3);
      running += 3;
      fork
        writer(env, index, first, crowd, passes);
        writer(env, index, second, crowd, passes);
        reloader(env, index, reader, 20 + index % 8, crowd);
      join_none
    end
    while (running > env.num_cu) env.cycles(1);
    stop = 1'b1;
    while (running != 0) env.cycles(1);
    finish_read_back(env);

    foreach (iso_probes[index]) probes += iso_probes[index];
    foreach (iso_park_line[index]) parked += iso_park_line[index];
    tb_note($sformatf("%0d probes applied, %0d stores handed back for write-cache lines", probes, parked));
    if (probes == 0) tb_error("no probe was applied to a reloading CU");
    if (parked == 0) tb_error("no store was handed back for want of a write-cache line");
  endtask

  task automatic finish_read_back(tb_env env);
    device_read_back(env);
  endtask
endclass

// Review case SR-5: context 2 on CU 0 issues 32-line gathers that miss, with a
// transaction quota of 1 and a slow regulator, so it runs out of miss entries.
// Context 3 on the same CU stores, releases and loads, and must keep its bound.
class test_iso_divergent_hold extends tb_isolation_test;
  task run(tb_env env);
    int slow = 2, other = 3;
    max_cycles = 3000000;
    start_watch(env);
    random_backpressure(env, 20, 150);
    set_quota(env, slow, 1, 1);
    regulate(env, slow, 'h40, 256);
    stop = 1'b0;
    running = 3;
    fork
      gatherer(env, 0, slow, 1, 48'h3_0000_0000, 8);
      gatherer(env, 0, slow, 2, 48'h3_1000_0000, 8);
      releaser(env, 0, other, 4, 48'h3_8000_0000, 24);
    join_none
    while (running > 2) env.cycles(1);
    stop = 1'b1;
    while (running != 0) env.cycles(1);
    device_read_back(env);

    tb_note($sformatf(
            "%0d gathers handed back for miss entries, %0d beats of context %0d served while context %0d waited",
            iso_park_entry[0],
            served_while_held(0, slow, other),
            other,
            slow
            ));
    if (iso_park_entry[0] == 0) tb_error("no gather was handed back for want of miss entries");
    if (served_while_held(0, slow, other) == 0)
      tb_error($sformatf("context %0d completed nothing while context %0d waited", other, slow));
  endtask
endclass

// Context 4 on CU 0 is held at the crossbar by a quota of 1 and a slow
// regulator while it writes lines through. Context 5 on the same CU writes
// through as well, and its write-throughs and releases must keep their bound.
// Context 4's lines run out of output places only late in the run, after a
// fixed number of rounds of context 5 would have ended, so context 5 keeps
// releasing until context 4 has finished.
class test_iso_writethrough_pass extends tb_isolation_test;
  task automatic storer(tb_env env, int cu_index, int ctx, int wave, baddr_t base, int count);
    for (int pass = 0; pass < count; pass++) begin
      tb_event event_ = env.make(cu_index, ctx, wave, OP_STORE);
      for (int lane = 0; lane < NumLane; lane++)
      env.add_lane(event_, lane, base + baddr_t'((pass % 4) * NumLane + lane) * 48'h80 + 4 * wave, next_value(ctx));
      env.cu[cu_index].issue(event_);
      if (chance(30)) env.fence(cu_index, ctx, wave, 1'b1, 1'b0, SCOPE_DEVICE);
    end
    env.fence(cu_index, ctx, wave, 1'b1, 1'b0, SCOPE_DEVICE);
    running--;
  endtask

  task run(tb_env env);
    int slow = 4, other = 5;
    int blocked = 0;
    max_cycles = 3000000;
    start_watch(env);
    random_backpressure(env, 20, 150);
    set_quota(env, slow, 1, 1);
    regulate(env, slow, 'h40, 256);
    stop = 1'b0;
    running = 3;
    fork
      gatherer(env, 0, slow, 1, 48'h4_0000_0000, 18);
      storer(env, 0, slow, 2, 48'h4_8000_0000, 36);
      releaser(env, 0, other, 4, 48'h4_C000_0000, 0, 1'b1);
    join_none
    while (running > 1) env.cycles(1);
    stop = 1'b1;
    while (running != 0) env.cycles(1);
    device_read_back(env);

    foreach (iso_wt_blocked[index]) blocked += iso_wt_blocked[index][slow];
    tb_note($sformatf(
            "%0d cycles with a line of context %0d short of output places, %0d write-through beats of context %0d passed them",
            blocked,
            slow,
            iso_wt_passed[0][slow][other],
            other
            ));
    if (blocked == 0) tb_error($sformatf("no line of context %0d waited for output places", slow));
    if (iso_wt_passed[0][slow][other] == 0)
      tb_error($sformatf("no write-through of context %0d passed a stalled line of context %0d", other, slow));
  endtask
endclass

// Context 6 on CU 0 writes through and is held at the crossbar by a quota of
// 1 and a slow regulator. One of its waves keeps storing to 32 lines, so its
// write-throughs fill its places at the crossbar and in the output queue.
// Another wave loads lines that miss and at once stores to the last of them
// several times, so the stores find the line's read unsent and are handed
// back until the read is sent, for as long as the context stays held. Context 7 on the same
// CU stores, releases and loads until context 6 has finished, and must keep
// its bound, which it can only do if the output register lets a first beat of
// context 6 give way to it.
class test_iso_unsent_store extends tb_isolation_test;
  int mix_passes = 24;
  int mix_lines = 4;
  int mix_stores = 4;
  int min_hold = 200;
  bit mixing;

  task automatic flusher(tb_env env, int cu_index, int ctx, int wave, baddr_t base);
    while (mixing) begin
      tb_event event_ = env.make(cu_index, ctx, wave, OP_STORE);
      for (int lane = 0; lane < NumLane; lane++)
      env.add_lane(event_, lane, base + baddr_t'(lane) * 48'h80 + 4 * urange(0, 31), next_value(ctx));
      env.cu[cu_index].issue(event_);
    end
    env.fence(cu_index, ctx, wave, 1'b1, 1'b0, SCOPE_DEVICE);
    running--;
  endtask

  task automatic mixer(tb_env env, int cu_index, int ctx, int wave, baddr_t base, int count);
    for (int pass = 0; pass < count; pass++) begin
      tb_event event_ = env.make(cu_index, ctx, wave, OP_LOAD);
      baddr_t last;
      for (int lane = 0; lane < mix_lines; lane++) begin
        last = base + baddr_t'(pass * mix_lines + lane) * 48'h80;
        env.add_lane(event_, lane, last + 4 * urange(0, 15));
      end
      env.cu[cu_index].issue(event_);
      for (int store = 0; store < mix_stores; store++)
      env.store_word(cu_index, ctx, wave, last + 64 + 4 * store, next_value(ctx));
      env.cycles(urange(0, 40));
    end
    env.cu[cu_index].wait_thread(env.model.thread(cu_index, ctx, wave));
    mixing = 1'b0;
    running--;
  endtask

  task run(tb_env env);
    int slow = 6, other = 7;
    max_cycles = 3000000;
    start_watch(env);
    random_backpressure(env, 20, 150);
    set_quota(env, slow, 1, 1);
    set_mode(env, slow, MODE_WRITE_THROUGH);
    regulate(env, slow, 'h08, 256);
    stop = 1'b0;
    mixing = 1'b1;
    running = 3;
    fork
      flusher(env, 0, slow, 1, 48'h5_4000_0000);
      mixer(env, 0, slow, 2, 48'h5_0000_0000, mix_passes);
      releaser(env, 0, other, 4, 48'h5_8000_0000, 0, 1'b1);
    join_none
    while (running > 1) env.cycles(1);
    stop = 1'b1;
    while (running != 0) env.cycles(1);
    device_read_back(env);

    tb_note($sformatf(
            "%0d stores of context %0d handed back behind an unsent read, waiting %0d cycles in all and %0d at most, %0d of them at the crossbar",
            iso_unsent_parks[0][slow],
            slow,
            iso_unsent_stall[0][slow],
            iso_unsent_longest[0][slow],
            iso_unsent_at_xbar[0][slow]
            ));
    tb_note($sformatf("%0d beats of context %0d served meanwhile, %0d first beats of context %0d gave way",
                      iso_served_unsent[0][other], other, iso_gave_way[0][slow], slow));
    if (iso_unsent_parks[0][slow] == 0)
      tb_error($sformatf("no store of context %0d waited behind an unsent read", slow));
    if (iso_unsent_longest[0][slow] < min_hold)
      tb_error($sformatf("stores of context %0d waited behind an unsent read for %0d cycles at most, %0d needed",
                         slow, iso_unsent_longest[0][slow], min_hold));
    if (iso_unsent_at_xbar[0][slow] == 0)
      tb_error($sformatf("context %0d was never held at the crossbar while its store waited", slow));
    if (iso_served_unsent[0][other] == 0)
      tb_error($sformatf("context %0d completed nothing while the store of context %0d waited", other, slow));
    if (iso_gave_way[0][slow] == 0)
      tb_error($sformatf("no first beat of context %0d gave way in the output register", slow));
  endtask
endclass

// Context 15 gathers lines that miss from every CU with one transaction and
// one write-back entry per slice, and releases stores at system scope from
// other waves, so it is held at its quota in every slice and its
// store-releases meet its full entries. The other fifteen contexts load,
// store and release all along. Their AXI bytes while context 15 is held must
// stay within 5% of those of an equal span before it started.
class test_iso_quota_held_mixed extends tb_isolation_test;
  int     held           = 15;
  // Context 15 moves one line per slice at a time, about 220 cycles each with
  // 200-cycle memory, so its gathers in flight per CU are bounded to what it
  // can finish before the test's cycle limit. Sixteen gathers of 32 lines on
  // each CU took about 225,000 cycles to drain after the second span.
  int     held_depth     = 4;
  int     memory_latency = 200;
  int     ramp_cycles    = 3000;
  int     span_cycles    = 30000;
  real    tolerance      = 0.05;
  real    min_held       = 0.8;
  int     phase          = -1;
  longint bytes          [2] [NumCtx];
  longint held_cycles;
  longint release_meets;
  int     held_most;
  int     releases_out   [$];

  static function baddr_t region(int ctx);
    return 48'h20_0000_0000 + baddr_t'(ctx) * 48'h1000_0000;
  endfunction

  static function int owner(baddr_t addr);
    if (addr < region(0) || addr >= region(NumCtx)) return -1;
    return int'((addr - region(0)) >> 28);
  endfunction

  // Four new lines, two stores to a ring of lines, a device-scope release of
  // a flag, and a system-scope release fence every eighth round
  task automatic worker(tb_env env, int cu_index, int ctx, int wave);
    int line = 0;
    for (int round = 0; !stop; round++) begin
      tb_event gather = env.make(cu_index, ctx, wave, OP_LOAD);
      baddr_t flag = region(ctx) + 48'h900_0000 + 4 * wave;
      for (int lane = 0; lane < 4; lane++)
      env.add_lane(gather, lane, region(ctx) + baddr_t'(line++) * LineBytes + 4 * urange(0, 31));
      env.cu[cu_index].exec(gather);
      for (int store = 0; store < 2; store++)
      env.store_word(cu_index, ctx, wave, region(ctx) + 48'h800_0000 + baddr_t'((2 * round + store) % 256) * LineBytes +
                     4 * urange(0, 31), next_value(ctx));
      env.cu[cu_index].exec(one_lane(env, cu_index, ctx, wave, OP_STORE, flag, next_value(ctx), SIZE_4B, 1'b0, 1'b1,
                                     SCOPE_DEVICE));
      if (round % 8 == 7) env.fence(cu_index, ctx, wave, 1'b1, 1'b0, SCOPE_SYSTEM);
    end
    running--;
  endtask

  // System-scope store-releases to every slice in turn
  task automatic store_releaser(tb_env env, int cu_index, int wave);
    for (int round = 0; !stop; round++) begin
      int slice = (round + wave) % env.num_slice;
      releases_out[slice]++;
      env.cu[cu_index].exec(one_lane(env, cu_index, held, wave, OP_STORE, place(slice, 'h30 + cu_index, 'hC00 + wave) +
                                     4 * urange(0, 31), next_value(held), SIZE_4B, 1'b0, 1'b1, SCOPE_SYSTEM));
      releases_out[slice]--;
    end
    running--;
  endtask

  // AXI beats by the context of their address, and the reads of context 15
  // in flight at each slice
  task automatic monitor(tb_env env);
    int read_owner[int][int];
    int read_slice[int][int];
    int write_owner[int][$];
    int held_reads[$];
    repeat (env.num_slice) held_reads.push_back(0);
    forever begin
      bit every_slice = 1'b1;
      bit meets = 1'b0;
      env.cycles(1);
      #9;
      foreach (env.axi_vif[port]) begin
        if (env.axi_vif[port].aw_valid === 1'b1 && env.axi_vif[port].aw_ready === 1'b1)
          write_owner[port].push_back(owner(env.axi_vif[port].aw.addr));
        if (env.axi_vif[port].w_valid === 1'b1 && env.axi_vif[port].w_ready === 1'b1 && write_owner[port].size() != 0) begin
          if (phase >= 0 && write_owner[port][0] >= 0) bytes[phase][write_owner[port][0]] += 32;
          if (env.axi_vif[port].w.last === 1'b1) void'(write_owner[port].pop_front());
        end
        if (env.axi_vif[port].ar_valid === 1'b1 && env.axi_vif[port].ar_ready === 1'b1) begin
          int ctx = owner(env.axi_vif[port].ar.addr);
          read_owner[port][env.axi_vif[port].ar.id] = ctx;
          read_slice[port][env.axi_vif[port].ar.id] = slice_of(env.axi_vif[port].ar.addr);
          if (ctx == held) begin
            int slice = slice_of(env.axi_vif[port].ar.addr);
            held_reads[slice]++;
            if (held_reads[slice] > held_most) held_most = held_reads[slice];
          end
        end
        if (env.axi_vif[port].r_valid === 1'b1 && env.axi_vif[port].r_ready === 1'b1 &&
            read_owner[port].exists(env.axi_vif[port].r.id)) begin
          int ctx = read_owner[port][env.axi_vif[port].r.id];
          if (phase >= 0 && ctx >= 0) bytes[phase][ctx] += 32;
          if (ctx == held && env.axi_vif[port].r.last === 1'b1) held_reads[read_slice[port][env.axi_vif[port].r.id]]--;
        end
      end
      if (phase != 1) continue;
      foreach (held_reads[slice]) begin
        if (held_reads[slice] == 0) every_slice = 1'b0;
        else if (releases_out[slice] >= 2) meets = 1'b1;
      end
      if (every_slice) held_cycles++;
      if (meets) release_meets++;
    end
  endtask

  task run(tb_env env);
    max_cycles = 2 * (ramp_cycles + span_cycles) + 200000;
    start_watch(env);
    env.axi.latency_min   = memory_latency;
    env.axi.latency_max   = memory_latency;
    env.axi.ready_percent = 100;
    // The other contexts never have more than three instructions of a thread
    // in flight, so the bound holds back only the gathers
    foreach (env.cu[index]) begin
      env.cu[index].rsp_ready_percent = 100;
      env.cu[index].idle_percent      = 0;
      env.cu[index].max_per_thread    = held_depth;
    end
    repeat (env.num_slice) releases_out.push_back(0);
    set_quota(env, held, 1, 1);
    stop = 1'b0;
    running = 0;
    fork
      monitor(env);
    join_none

    // The fifteen alone, then beside the held context
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      automatic int ctx_index = ctx;
      if (ctx == held) continue;
      running++;
      fork
        worker(env, ctx_index % env.num_cu, ctx_index, 16 + ctx_index);
      join_none
    end
    env.cycles(ramp_cycles);
    phase = 0;
    env.cycles(span_cycles);
    phase = -1;
    for (int cu_index = 0; cu_index < env.num_cu; cu_index++) begin
      automatic int index = cu_index;
      running += 3;
      fork
        gatherer(env, index, held, 2, region(held) + baddr_t'(index) * 48'h100_0000, 1000000);
        store_releaser(env, index, 3);
        store_releaser(env, index, 4);
      join_none
    end
    env.cycles(ramp_cycles);
    phase = 1;
    env.cycles(span_cycles);
    phase = -1;
    stop = 1'b1;
    while (running != 0) env.cycles(1);
    device_read_back(env);

    tb_note($sformatf("context %0d had a read in flight at every slice in %0.1f%% of the second span, at most %0d at one slice, and two or more store-releases at a slice while holding its entry there in %0d cycles",
                      held, 100.0 * held_cycles / span_cycles, held_most, release_meets));
    if (real'(held_cycles) < min_held * span_cycles)
      tb_error($sformatf("context %0d was held at its quota in every slice for only %0d of %0d cycles", held,
                         held_cycles, span_cycles));
    if (held_most > 1) tb_error($sformatf("context %0d had %0d reads in flight at one slice with a quota of 1", held, held_most));
    if (release_meets == 0) tb_error($sformatf("no two store-releases of context %0d met at a slice where it held its entry", held));

    // The held context's queue at its quota capped its miss entries
    tb_note($sformatf("context %0d had a backlog at its quota in %0d slice cycles", held, slicein_backlog[held]));
    if (slicein_backlog[held] == 0) tb_error($sformatf("context %0d never had a backlog at its quota", held));
    for (int ctx = 0; ctx < NumCtx; ctx++)
    if (ctx != held && slicein_backlog[ctx] != 0)
      tb_error($sformatf("context %0d, with a quota of 32, had a backlog in %0d slice cycles", ctx, slicein_backlog[ctx]));
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      real ratio;
      if (ctx == held) continue;
      ratio = (bytes[0][ctx] == 0) ? 0.0 : real'(bytes[1][ctx]) / real'(bytes[0][ctx]);
      tb_note($sformatf("context %0d: %0.2f bytes per cycle alone, %0.2f beside the held context (%0.1f%%)", ctx,
                        real'(bytes[0][ctx]) / span_cycles, real'(bytes[1][ctx]) / span_cycles, 100.0 * ratio));
      if (bytes[0][ctx] == 0) tb_error($sformatf("context %0d moved no bytes in the first span", ctx));
      else if (ratio < 1.0 - tolerance || ratio > 1.0 + tolerance)
        tb_error($sformatf("context %0d moved %0.1f%% of its bytes beside the held context", ctx, 100.0 * ratio));
    end
  endtask
endclass

// Context 15 on CU 0 runs compare-and-swaps over all 32 words of a line with
// release, eight beats of lane data, while contexts 0 to 14 on the same CU
// keep the shared miss entries, output places and slice input places full
// with gathers that miss and scattered write-throughs. Each compare-and-swap
// must complete within the synchronization bound, which the end of the test
// checks with every other instruction.
class test_iso_wide_cas_release_pools extends tb_isolation_test;
  int      wide           = 15;
  int      gatherers      = 8;
  int      rounds         = 12;
  int      memory_latency = 1000;
  int      ramp_cycles    = 4000;
  int      depth          = 4;
  int      min_refused    = 12;
  int      min_swaps      = 6;
  // Two wavefronts per gathering context, so that a freed shared entry is
  // taken again at once although handed-back lanes come back through the CU
  int      gather_waves   = 2;

  // Miss entries of an L1 and places of a slice input that no context holds
  // in reserve, one of each being kept for every context
  int      shared_entries = 32 - NumCtx;
  int      shared_places  = 32 - NumCtx;

  // Miss entries a wide atomic line holds beside its context's reserved one
  int      swap_entries   = 3;

  baddr_t  gather_base    = 48'h6_0000_0000;
  baddr_t  gather_span    = 48'h1000_0000;
  tb_event current;
  baddr_t  current_line;
  bit      fetched;
  longint  flight;
  longint  refused_cycles;
  longint  entry_cycles;
  longint  place_cycles;
  longint  full_cycles;
  longint  entry_sum;
  int      most_entries;
  int      most_places;

  // Write-throughs to more lines than the context's one L2 way holds, so that
  // every write at the slice evicts one of the context's own dirty lines
  task automatic scatterer(tb_env env, int cu_index, int ctx, int wave, baddr_t base);
    for (int pass = 0; !stop; pass++) begin
      tb_event event_ = env.make(cu_index, ctx, wave, OP_STORE);
      for (int lane = 0; lane < NumLane; lane++)
      env.add_lane(event_, lane, base + baddr_t'((pass % 8) * NumLane + lane) * LineBytes + 4 * wave, next_value(ctx));
      env.cu[cu_index].issue(event_);
    end
    running--;
  endtask

  // Shared miss entries of CU 0 taken, counted from the gathers' reads at
  // memory, each of which holds a miss entry until its data returns, beyond
  // the one entry each gathering context keeps in reserve
  function int entries_taken(tb_env env);
    int reads[NumCtx];
    int taken = fetched ? swap_entries : 0;
    foreach (env.axi.read_lines[line]) begin
      baddr_t addr = line << LineOffW;
      if (addr >= gather_base && addr < gather_base + baddr_t'(gatherers) * gather_span)
        reads[int'((addr - gather_base) / gather_span)]++;
    end
    foreach (reads[ctx]) if (reads[ctx] > 1) taken += reads[ctx] - 1;
    return taken;
  endfunction

  task automatic monitor(tb_env env);
    forever begin
      int entries, places;
      bit refused;
      env.cycles(1);
      #9;
      if (current == null || current.done || current.issue_cycle < 0) continue;
      if (env.axi.read_lines.exists(current_line >> LineOffW)) fetched = 1'b1;
      entries = entries_taken(env);
      places = int'(slicein_shared_taken[slice_of(current_line)]);
      refused = $countones(~env.cu_vif[0].req_ready & ~(16'(1) << wide)) >= min_refused;
      if (entries > most_entries) most_entries = entries;
      entry_sum += entries;
      if (places > most_places) most_places = places;
      flight++;
      if (refused) refused_cycles++;
      if (entries >= shared_entries) entry_cycles++;
      if (places >= shared_places) place_cycles++;
      if (refused && entries >= shared_entries && places >= shared_places) full_cycles++;
    end
  endtask

  task run(tb_env env);
    int crowded = 0;
    longint longest = 0;
    max_cycles = 3000000;
    start_watch(env);

    // Four instructions in flight per wavefront keep every pool full and
    // leave less to drain at the end
    env.cu[0].max_per_thread = depth;
    env.axi.latency_min   = memory_latency;
    env.axi.latency_max   = memory_latency;
    env.axi.ready_percent = 100;
    stop = 1'b0;
    running = 0;

    // Gatherers in ways 0 to 7, each writer in a way of its own with one
    // general write-back entry per slice
    for (int ctx = 0; ctx < gatherers; ctx++) set_ways(env, ctx, 16'h00FF);
    for (int ctx = gatherers; ctx < wide; ctx++) begin
      set_mode(env, ctx, MODE_WRITE_THROUGH);
      set_ways(env, ctx, 16'(1) << ctx);
      set_quota(env, ctx, 32, 1);
    end
    set_ways(env, wide, 16'(1) << wide);
    fork
      monitor(env);
    join_none
    for (int ctx = 0; ctx < wide; ctx++) begin
      automatic int ctx_index = ctx;
      running++;
      if (ctx < gatherers) begin
        fork
          gatherer(env, 0, ctx_index, 16 + ctx_index, gather_base + baddr_t'(ctx_index) * gather_span, 1000000);
        join_none
        for (int extra = 1; extra < gather_waves; extra++) begin
          automatic int extra_index = extra;
          running++;
          fork
            gatherer(env, 0, ctx_index, 16 + ctx_index + 16 * extra_index,
                     gather_base + baddr_t'(ctx_index) * gather_span + baddr_t'(extra_index) * (gather_span / 4),
                     1000000);
          join_none
        end
      end else begin
        fork
          scatterer(env, 0, ctx_index, 16 + ctx_index, gather_base + baddr_t'(ctx_index) * gather_span);
        join_none
      end
    end
    env.cycles(ramp_cycles);

    // Each swap finds its line's words at their initial values and replaces them
    for (int round = 0; round < rounds; round++) begin
      baddr_t line = place(round % env.num_slice, 'h20 + round, 'hA00 + round);
      tb_event swap = env.make(0, wide, 1, OP_ATOMIC);
      swap.amo   = AMO_CAS;
      swap.rel   = 1'b1;
      swap.scope = SCOPE_DEVICE;
      for (int lane = 0; lane < NumLane; lane++) begin
        logic [63:0] initial_word = '0;
        for (int offset = 0; offset < 4; offset++)
        initial_word[8*offset+:8] = tb_store::init_byte(line + 4 * lane + offset);
        env.add_lane(swap, lane, line + 4 * lane, {32'b0, next_value(wide)}, initial_word);
      end
      flight = 0;
      refused_cycles = 0;
      entry_cycles = 0;
      place_cycles = 0;
      full_cycles = 0;
      entry_sum = 0;
      most_entries = 0;
      most_places = 0;
      fetched = 1'b0;
      current_line = line;
      current = swap;
      env.cu[0].exec(swap);
      current = null;
      if (latency_of(swap) > longest) longest = latency_of(swap);
      if (2 * full_cycles >= flight) crowded++;
      tb_note($sformatf({"compare-and-swap %0d took %0d cycles: %0d with %0d or more other contexts refused, ",
                         "%0d with the %0d shared miss entries of CU 0 taken (at most %0d, %0.1f on average), ",
                         "%0d with the %0d shared places of slice %0d taken (at most %0d), %0d with all three"},
                        round, latency_of(swap), refused_cycles, min_refused, entry_cycles, shared_entries,
                        most_entries, real'(entry_sum) / flight, place_cycles, shared_places, slice_of(line), most_places, full_cycles));
      env.cycles(urange(100, 300));
    end
    // The writers drain at the write-back quota of the reset
    stop = 1'b1;
    for (int ctx = gatherers; ctx < wide; ctx++) set_quota(env, ctx, 32, 12);
    while (running != 0) env.cycles(1);
    device_read_back(env);

    tb_note($sformatf("%0d of %0d compare-and-swaps of context %0d spent half their time or more with the pools full, %0d cycles at most",
                      crowded, rounds, wide, longest));
    if (crowded < min_swaps)
      tb_error($sformatf("only %0d compare-and-swaps ran with the pools full, %0d needed", crowded, min_swaps));
  endtask

  static function longint latency_of(tb_event event_);
    return event_.done_cycle - event_.issue_cycle + 1;
  endfunction
endclass

// Context 2 on CU 0 has a miss cap of 4, one transaction entry per slice and
// slow memory, and writes through. Its waves gather 32 lines at a time, store
// over 32 lines, store right behind a load of the same line, and release, so
// it runs out of miss entries, output places and write-cache lines and gets
// lanes handed back. Context 3 streams beside it on the same CU, and its issue
// rate is reported against a run of its own before.
class test_iso_handback extends tb_isolation_test;
  int     short_ctx          = 2;
  int     other_ctx          = 3;
  int     min_retry_beats    = 40;
  int     min_load_retries   = 10;
  int     min_store_retries  = 10;
  int     min_whole          = 10;
  int     min_lanes_again    = 200;
  longint solo_cycles        = 4000;
  longint other_transfers;
  longint load_retries;
  longint store_retries;
  bit     streaming;
  bit     streamed;

  // Transfers of the streaming context and retry beats of the short one
  task automatic count_port(tb_env env);
    forever begin
      env.cycles(1);
      #9;
      if (env.cu_vif[0].req_valid === 1'b1 && env.cu_vif[0].req.ctx == ctx_t'(other_ctx) &&
          env.cu_vif[0].req_ready[other_ctx] === 1'b1)
        other_transfers++;
      if (env.cu_vif[0].rsp_valid === 1'b1 && env.cu_vif[0].rsp_ready === 1'b1 && env.cu_vif[0].rsp.retry === 1'b1 &&
          env.cu_vif[0].rsp.ctx == ctx_t'(short_ctx)) begin
        if (env.cu_vif[0].rsp.op == OP_LOAD) load_retries++;
        if (env.cu_vif[0].rsp.op == OP_STORE) store_retries++;
      end
    end
  endtask

  task automatic streamer(tb_env env, int wave, baddr_t base);
    while (streaming) begin
      bit      loading = chance(70);
      tb_event event_ = env.make(0, other_ctx, wave, loading ? OP_LOAD : OP_STORE);
      int      count = urange(1, 4);
      for (int lane = 0; lane < count; lane++)
      env.add_lane(event_, lane * 8 + urange(0, 7), base + baddr_t'(urange(0, 7)) * 48'h80 + 4 * (8 * lane + urange(0, 7)),
                   next_value(other_ctx));
      env.cu[0].issue(event_);
    end
    env.fence(0, other_ctx, wave, 1'b1, 1'b0, SCOPE_DEVICE);
    streamed = 1'b1;
  endtask

  task automatic wide_storer(tb_env env, int wave, baddr_t base, int count);
    for (int pass = 0; pass < count; pass++) begin
      tb_event event_ = env.make(0, short_ctx, wave, OP_STORE);
      for (int lane = 0; lane < NumLane; lane++)
      env.add_lane(event_, lane, base + baddr_t'((pass % 6) * NumLane + lane) * 48'h80 + 4 * urange(0, 31),
                   next_value(short_ctx));
      env.cu[0].issue(event_);
    end
    env.fence(0, short_ctx, wave, 1'b1, 1'b0, SCOPE_DEVICE);
    running--;
  endtask

  // A load of four lines, then stores to the last of them at once
  task automatic load_then_store(tb_env env, int wave, baddr_t base, int count);
    for (int pass = 0; pass < count; pass++) begin
      tb_event event_ = env.make(0, short_ctx, wave, OP_LOAD);
      baddr_t last;
      for (int lane = 0; lane < 4; lane++) begin
        last = base + baddr_t'(pass * 4 + lane) * 48'h80;
        env.add_lane(event_, lane, last + 4 * urange(0, 15));
      end
      env.cu[0].issue(event_);
      for (int store = 0; store < 3; store++) env.store_word(0, short_ctx, wave, last + 64 + 4 * store, next_value(short_ctx));
      env.cycles(urange(0, 30));
    end
    env.cu[0].wait_thread(env.model.thread(0, short_ctx, wave));
    running--;
  endtask

  task run(tb_env env);
    longint solo, solo_start, busy_start, busy;
    real solo_rate, busy_rate;
    max_cycles = 3000000;
    start_watch(env);
    random_backpressure(env, 20, 150);
    long_memory(env, 300);
    set_quota(env, short_ctx, 1, 1);
    set_mode(env, short_ctx, MODE_WRITE_THROUGH);
    write_register(env, context_register(short_ctx, 'h50), 4);
    fork
      count_port(env);
    join_none

    // The streaming context on its own
    streaming = 1'b1;
    fork
      streamer(env, 5, 48'h6_8000_0000);
    join_none
    env.cycles(500);
    solo_start = cycle;
    other_transfers = 0;
    env.cycles(int'(solo_cycles));
    solo = other_transfers;

    // Beside the hand-backs of the short context
    stop = 1'b0;
    running = 4;
    busy_start = cycle;
    other_transfers = 0;
    fork
      gatherer(env, 0, short_ctx, 1, 48'h6_0000_0000, 10);
      wide_storer(env, 2, 48'h6_2000_0000, 16);
      load_then_store(env, 3, 48'h6_4000_0000, 24);
      releaser(env, 0, short_ctx, 4, 48'h6_6000_0000, 0, 1'b1);
    join_none
    while (running > 1) env.cycles(1);
    busy = other_transfers;
    busy_rate = 1000.0 * busy / (cycle - busy_start);
    stop = 1'b1;
    streaming = 1'b0;
    while (running != 0 || !streamed) env.cycles(1);
    device_read_back(env);
    solo_rate = 1000.0 * solo / solo_cycles;

    tb_note($sformatf(
            "context %0d on cu0: %0d retry beats (%0d of loads, %0d of stores), %0d instructions handed back whole, %0d lanes issued again",
            short_ctx,
            env.cu[0].ctx_retry_beats[short_ctx],
            load_retries,
            store_retries,
            env.cu[0].ctx_whole_handbacks[short_ctx],
            env.cu[0].ctx_lanes_reissued[short_ctx]
            ));
    tb_note($sformatf("context %0d issued %.1f instructions per 1000 cycles on its own and %.1f beside the hand-backs",
                      other_ctx, solo_rate, busy_rate));
    if (env.cu[0].ctx_retry_beats[short_ctx] < min_retry_beats)
      tb_error($sformatf("%0d retry beats for context %0d, %0d needed", env.cu[0].ctx_retry_beats[short_ctx], short_ctx,
                         min_retry_beats));
    if (load_retries < min_load_retries)
      tb_error($sformatf("%0d loads of context %0d handed back, %0d needed", load_retries, short_ctx, min_load_retries));
    if (store_retries < min_store_retries)
      tb_error($sformatf("%0d stores of context %0d handed back, %0d needed", store_retries, short_ctx,
                         min_store_retries));
    if (env.cu[0].ctx_whole_handbacks[short_ctx] < min_whole)
      tb_error($sformatf("%0d instructions of context %0d handed back whole, %0d needed",
                         env.cu[0].ctx_whole_handbacks[short_ctx], short_ctx, min_whole));
    if (env.cu[0].ctx_lanes_reissued[short_ctx] < min_lanes_again)
      tb_error($sformatf("%0d lanes of context %0d issued again, %0d needed", env.cu[0].ctx_lanes_reissued[short_ctx],
                         short_ctx, min_lanes_again));
  endtask
endclass

function automatic tb_test create_isolation_test(string name);
  case (name)
    "iso_handback": begin
      test_iso_handback test = new();
      return test;
    end
    "iso_probe_bound": begin
      test_iso_probe_bound test = new();
      return test;
    end
    "iso_divergent_hold": begin
      test_iso_divergent_hold test = new();
      return test;
    end
    "iso_unsent_store": begin
      test_iso_unsent_store test = new();
      return test;
    end
    "iso_writethrough_pass": begin
      test_iso_writethrough_pass test = new();
      return test;
    end
    "iso_quota_held_mixed": begin
      test_iso_quota_held_mixed test = new();
      return test;
    end
    "iso_wide_cas_release_pools": begin
      test_iso_wide_cas_release_pools test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
