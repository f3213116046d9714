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
    tb_note($sformatf("%0d probes applied, %0d stores held for write-cache lines", probes, parked));
    if (probes == 0) tb_error("no probe was applied to a reloading CU");
    if (parked == 0) tb_error("no store waited for a write-cache line in a holding queue");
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
            "%0d gathers held for miss entries, %0d beats of context %0d served while context %0d was held",
            iso_park_entry[0],
            served_while_held(0, slow, other),
            other,
            slow
            ));
    if (iso_park_entry[0] == 0) tb_error("no gather waited for miss entries in a holding queue");
    if (served_while_held(0, slow, other) == 0)
      tb_error($sformatf("context %0d completed nothing while context %0d was held", other, slow));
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
      gatherer(env, 0, slow, 1, 48'h4_0000_0000, 6);
      storer(env, 0, slow, 2, 48'h4_8000_0000, 12);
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
// several times, so the stores find the line's read unsent and wait in the
// holding queue for as long as the context stays held. Context 7 on the same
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
            "%0d stores of context %0d parked behind an unsent read, held %0d cycles in all and %0d at most, %0d of them at the crossbar",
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

function automatic tb_test create_isolation_test(string name);
  case (name)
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
    default: return null;
  endcase
endfunction
