// Slice input holds of one context, and their factory

// Slice input cover points, counted by tb_slicein_cover.svh from inside each slice
int unsigned slicein_write_replays [NumCtx];
int unsigned slicein_locked_replays[NumCtx];
int unsigned slicein_excl_replays  [NumCtx];
int unsigned slicein_refused_writes[NumCtx];
int unsigned slicein_system_writes [NumCtx];
int unsigned slicein_behind        [NumCtx] [NumCtx];
int unsigned slicein_diverts       [NumCtx];
int unsigned slicein_side_low;
int unsigned slicein_side_reg_full;
int unsigned slicein_side_reg_most;
int unsigned slicein_diverts_at_mark[NumCtx];
int unsigned slicein_head_max     [NumCtx];
int unsigned slicein_atom_waits   [NumCtx];
int unsigned slicein_atom_wait_max[NumCtx];
int unsigned slicein_atom_reg_held;
int unsigned slicein_atom_token_waits;
int unsigned slicein_ctx_full     [NumCtx];
int unsigned slicein_backlog      [NumCtx];

// Context 6 is held in slice 0 while context 7 stores, releases and loads on
// another CU. Every instruction of context 7 is checked against the bound.
virtual class tb_slicein_test extends tb_isolation_test;
  int slow = 6;
  int other = 7;
  int memory_latency = 300;

  // A fixed, long memory latency, so that each hold lasts a round trip
  function void slow_memory(tb_env env);
    env.axi.latency_min   = memory_latency;
    env.axi.latency_max   = memory_latency;
    env.axi.ready_percent = 100;
  endfunction

  task automatic set_mode(tb_env env, int ctx, int mode);
    write_register(env, context_register(ctx, 'h00), 32'(mode));
  endtask

  task automatic run_other(tb_env env, int rounds);
    releaser(env, 1 % env.num_cu, other, 4, place(0, 'h40, 'h7000), rounds);
  endtask

  // The longest wait of a context's oldest message in a slice input while its
  // context was neither held nor waiting after a failed try of its own,
  // against the 2L + 64 of a hold that waits for an unregulated entry
  function void check_head(tb_env env, int ctx);
    longint limit = 2 * env.axi.longest + 64;
    tb_note($sformatf("the oldest message of context %0d waited at most %0d cycles in a slice input for other contexts (limit %0d)",
                      ctx, slicein_head_max[ctx], limit));
    if (slicein_head_max[ctx] > limit)
      tb_error($sformatf("a message of context %0d waited %0d cycles in a slice input for other contexts, above %0d", ctx,
                         slicein_head_max[ctx], limit));
  endfunction

  // The hold took place, and context 7 went through slice 0 right behind it
  function void check_behind(string what, int unsigned seen);
    tb_note($sformatf("%0d %s of context %0d (%0d write replays in all), %0d messages of context %0d right behind them",
                      seen, what, slow, slicein_write_replays[slow], slicein_behind[slow][other], other));
    if (seen == 0) tb_error($sformatf("no %s of context %0d", what, slow));
    if (slicein_behind[slow][other] == 0)
      tb_error($sformatf("no message of context %0d followed a held write of context %0d", other, slow));
  endfunction
endclass

// Context 6 may allocate in one L2 way and holds one entry. It loads a line
// that misses and stores through to another line of the same set and slice,
// so the store finds the only way locked by the fill and replays at the slice
// input until the fill lands.
class test_slicein_locked_write extends tb_slicein_test;
  task automatic locker(tb_env env, int cu_index, int rounds);
    for (int round = 0; round < rounds && !stop; round++) begin
      int set = 'h10 + round % 32;
      baddr_t first = place(0, set, 'h300 + 2 * round);
      baddr_t second = place(0, set, 'h301 + 2 * round);
      // The store leaves the L1 by the write-through path, which is faster
      // than the miss path, so it waits until the fill is at memory
      env.cu[cu_index].issue(one_lane(env, cu_index, slow, 1, OP_LOAD, first + 4 * urange(0, 31)));
      env.cycles(60);
      env.store_word(cu_index, slow, 1, second + 4 * urange(0, 31), next_value(slow));
      env.cycles(urange(0, 20));
    end
    env.cu[cu_index].wait_thread(env.model.thread(cu_index, slow, 1));
    running--;
  endtask

  task run(tb_env env);
    max_cycles = 2000000;
    start_watch(env);
    slow_memory(env);
    set_quota(env, slow, 1, 1);
    write_register(env, context_register(slow, 'h04), 32'h0001);
    set_mode(env, slow, MODE_WRITE_THROUGH);
    stop = 1'b0;
    running = 2;
    fork
      locker(env, 0, 40);
      run_other(env, 60);
    join_none
    while (running > 1) env.cycles(1);
    stop = 1'b1;
    while (running != 0) env.cycles(1);
    device_read_back(env);
    check_behind("store replays on a locked way", slicein_locked_replays[slow]);
  endtask
endclass

// Contexts 6 and 8 hold one entry each and gather lines of slice 0 against
// slow memory from CUs 0 and 1, so their messages wait in their own places
// and each is stalled at the crossbar at its own limit of places, while the
// shared pool keeps room and context 7 goes on. With a regulator (rate set)
// context 6 gathers alone, and its waiting places must not hold the others.
class test_slicein_side_full extends tb_slicein_test;
  int rate = 0;
  int second = 8;

  task automatic crowd(tb_env env, int cu_index, int ctx, int tag, int rounds);
    for (int round = 0; round < rounds && !stop; round++) begin
      tb_event event_ = env.make(cu_index, ctx, 1, OP_LOAD);
      for (int lane = 0; lane < NumLane; lane++)
      env.add_lane(event_, lane, place(0, (round * NumLane + lane) % 128, tag + round) + 4 * urange(0, 31));
      env.cu[cu_index].issue(event_);
    end
    env.cu[cu_index].wait_thread(env.model.thread(cu_index, ctx, 1));
    running--;
  endtask

  task run(tb_env env);
    max_cycles = 3000000;
    start_watch(env);
    slow_memory(env);
    set_quota(env, slow, 1, 1);
    // A regulated gather of 32 lines takes 32 * 128 * 64 / RATE cycles (32,768
    // at RATE 8), and several of them wait in line behind one another
    if (rate != 0) begin
      regulate(env, slow, rate, 256);
      wait_cycles = 1000000;
    end
    stop = 1'b0;
    running = 2;
    fork
      crowd(env, 0, slow, 'h400, 6);
      run_other(env, 60);
    join_none
    // A second quota-held context crowds the shared pool from the other CU
    if (rate == 0) begin
      set_quota(env, second, 1, 1);
      running++;
      fork
        crowd(env, 1 % env.num_cu, second, 'h480, 6);
      join_none
    end
    while (running > 1) env.cycles(1);
    stop = 1'b1;
    while (running != 0) env.cycles(1);
    device_read_back(env);
    tb_note($sformatf("%0d messages of context %0d and %0d of context %0d stayed in their own places, %0d cycles with context %0d at its limit of places, %0d cycles with the shared pool full",
                      slicein_diverts[slow], slow, slicein_diverts[second], second, slicein_ctx_full[slow], slow,
                      slicein_side_low));
    if (slicein_diverts[slow] == 0) tb_error($sformatf("no message of context %0d stayed in its places", slow));
    if (slicein_ctx_full[slow] == 0) tb_error($sformatf("context %0d never reached its limit of places", slow));
    // Each held context takes at most three shared places, so nobody is
    // stalled for want of shared room
    if (slicein_side_low != 0)
      tb_error($sformatf("the held contexts filled the shared places for %0d cycles", slicein_side_low));
    check_head(env, other);
  endtask
endclass

// Context 6 runs system-scope adds on a word of slice 0 while context 5 stores
// through to another word of the same line, so its stores reach the slice
// while the exclusive pair is at memory and replay at the slice input.
class test_slicein_sysatomic_store extends tb_slicein_test;
  int storer_ctx = 5;
  baddr_t line;

  task automatic adder(tb_env env, int cu_index, int rounds);
    for (int round = 0; round < rounds && !stop; round++) begin
      tb_event event_ = env.make(cu_index, slow, 1, OP_ATOMIC, SIZE_8B);
      event_.amo   = AMO_ADD;
      event_.scope = SCOPE_SYSTEM;
      env.add_lane(event_, urange(0, NumLane - 1), line + 48'h10, 64'(urange(1, 1000)));
      env.cu[cu_index].exec(event_);
    end
    running--;
  endtask

  task automatic storer(tb_env env, int cu_index, int rounds);
    for (int round = 0; round < rounds && !stop; round++) begin
      env.store_word(cu_index, storer_ctx, 2, line + 48'h40 + 4 * urange(0, 7), next_value(storer_ctx));
      env.cycles(urange(20, 200));
    end
    env.cu[cu_index].wait_thread(env.model.thread(cu_index, storer_ctx, 2));
    running--;
  endtask

  task run(tb_env env);
    max_cycles = 3000000;
    start_watch(env);
    slow_memory(env);
    line = place(0, 'h22, 'h500);
    set_quota(env, slow, 1, 1);
    set_mode(env, storer_ctx, MODE_WRITE_THROUGH);
    stop = 1'b0;
    running = 3;
    fork
      adder(env, 0, 30);
      storer(env, 0, 60);
      run_other(env, 60);
    join_none
    while (running > 2) env.cycles(1);
    stop = 1'b1;
    while (running != 0) env.cycles(1);
    device_read_back(env);
    tb_note($sformatf("%0d stores of context %0d replayed behind a system-scope atomic at memory, %0d messages of context %0d right behind them",
                      slicein_excl_replays[storer_ctx], storer_ctx, slicein_behind[storer_ctx][other], other));
    if (slicein_excl_replays[storer_ctx] == 0)
      tb_error($sformatf("no store of context %0d met a system-scope atomic at memory", storer_ctx));
    if (slicein_behind[storer_ctx][other] == 0)
      tb_error($sformatf("no message of context %0d followed a held store of context %0d", other, storer_ctx));
  endtask
endclass

// Context 6 has a slow regulator and sends system-scope store-releases to
// lines of slice 0. The store of each one reaches the slice as a system-scope
// write, which asks the regulator in S2 and replays at the slice input while
// it is refused.
class test_slicein_refused_write extends tb_slicein_test;
  task automatic sys_storer(tb_env env, int cu_index, int rounds);
    for (int round = 0; round < rounds && !stop; round++) begin
      env.store_word(cu_index, slow, 1, place(0, 'h30 + round % 16, 'h600 + round) + 4 * urange(0, 31),
                     next_value(slow), SIZE_4B, 1'b1, SCOPE_SYSTEM);
      if (chance(50)) env.cycles(urange(0, 30));
    end
    env.cu[cu_index].wait_thread(env.model.thread(cu_index, slow, 1));
    running--;
  endtask

  task run(tb_env env);
    max_cycles = 3000000;
    start_watch(env);
    slow_memory(env);
    regulate(env, slow, 'h4, 128);
    stop = 1'b0;
    running = 2;
    fork
      sys_storer(env, 0, 10);
      run_other(env, 60);
    join_none
    while (running > 1) env.cycles(1);
    stop = 1'b1;
    while (running != 0) env.cycles(1);
    device_read_back(env);
    tb_note($sformatf("%0d system-scope writes of context %0d decided in slice 0, %0d messages kept in their own places",
                      slicein_system_writes[slow], slow, slicein_diverts[slow]));
    check_behind("system-scope store replays refused by the regulator", slicein_refused_writes[slow]);
    // A refused store waits in its context's places and holds nobody else
    if (slicein_diverts[slow] == 0)
      tb_error($sformatf("no refused store of context %0d waited in its places", slow));
    check_head(env, slow);
    check_head(env, other);
  endtask
endclass

// Contexts 2 to 4 are regulated to one line per 1,024 cycles and gather lines
// of slice 0 from CU 0, so their messages wait in their own places for
// tokens. Context 8 holds one entry and gathers lines of slice 0 from CU 2 as
// well, so its messages wait in its places while the regulated contexts are
// at their limit. Context 7 releases on CU 1 throughout.
class test_slicein_side_regulated extends tb_slicein_test;
  int regulated[3] = '{2, 3, 4};
  int held = 8;

  task run(tb_env env);
    max_cycles = 3000000;
    wait_cycles = 1000000;
    start_watch(env);
    slow_memory(env);
    foreach (regulated[pick]) regulate(env, regulated[pick], 'h8, 128);
    set_quota(env, held, 1, 1);
    stop = 1'b0;
    running = 2 + $size(regulated);
    fork
      run_other(env, 80);
    join_none
    foreach (regulated[pick]) begin
      automatic int ctx = regulated[pick];
      fork
        gatherer(env, 0, ctx, 16 + ctx, place(0, 'h10 * pick, 'h800 + 'h40 * pick), 1);
      join_none
    end
    env.cycles(200);
    fork
      gatherer(env, 2 % env.num_cu, held, 2, place(0, 'h48, 'h900), 4);
    join_none
    while (running != 0) env.cycles(1);
    device_read_back(env);
    tb_note($sformatf("%0d cycles with a regulated context at its limit of places (%0d regulated places at most), %0d messages of context %0d kept in its places then (%0d in all)",
                      slicein_side_reg_full, slicein_side_reg_most, slicein_diverts_at_mark[held], held,
                      slicein_diverts[held]));
    if (slicein_side_reg_full == 0) tb_error("no regulated context reached its limit of places");
    if (slicein_side_reg_most > $size(regulated) * tg_l2_pkg::CtxPlaces)
      tb_error($sformatf("the regulated contexts held %0d places, above their limits", slicein_side_reg_most));
    if (slicein_diverts_at_mark[held] == 0)
      tb_error($sformatf("no message of context %0d waited beside the regulated contexts at their limit", held));
    check_head(env, held);
    check_head(env, other);
    foreach (regulated[pick]) check_head(env, regulated[pick]);
  endtask
endclass

// Context 6 holds two entries and runs system-scope adds on two lines of slice
// 0 from both CUs, so its atomics take both staging buffers of the slice while
// both pairs are at memory. Context 5 runs device-scope adds on slice 0 from
// CU 1, which wait for a buffer in their places, and context 7 releases on CU
// 1. With a regulator (rate set) the adds on CU 1 are of context 4 instead,
// context 6 holds one entry, and contexts 4 and 6 are both regulated, so that
// refused atomics wait for tokens, holding no buffer, while those with tokens
// hold both.
class test_slicein_atom_buffers extends tb_slicein_test;
  int rate = 0;
  int device_ctx = 5;
  int second_slow = 4;

  task automatic system_adder(tb_env env, int cu_index, int ctx, baddr_t line, int rounds);
    for (int round = 0; round < rounds && !stop; round++) begin
      tb_event event_ = env.make(cu_index, ctx, 1, OP_ATOMIC, SIZE_8B);
      event_.amo   = AMO_ADD;
      event_.scope = SCOPE_SYSTEM;
      env.add_lane(event_, urange(0, NumLane - 1), line + 8 * urange(0, 15), 64'(urange(1, 1000)));
      env.cu[cu_index].exec(event_);
    end
    running--;
  endtask

  task automatic device_adder(tb_env env, int cu_index, int rounds);
    for (int round = 0; round < rounds && !stop; round++) begin
      tb_event event_ = env.make(cu_index, device_ctx, 2, OP_ATOMIC);
      event_.amo   = AMO_ADD;
      event_.scope = SCOPE_DEVICE;
      env.add_lane(event_, urange(0, NumLane - 1), place(0, 'h58 + round % 8, 'hA00) + 4 * urange(0, 31),
                   64'(urange(1, 1000)));
      env.cu[cu_index].exec(event_);
      env.cycles(urange(0, 100));
    end
    running--;
  endtask

  task run(tb_env env);
    max_cycles = 3000000;
    start_watch(env);
    slow_memory(env);
    set_quota(env, slow, rate != 0 ? 1 : 2, 1);
    if (rate != 0) begin
      regulate(env, slow, rate, 128);
      regulate(env, second_slow, rate, 128);
      wait_cycles = 1000000;
    end
    stop = 1'b0;
    running = 4;
    fork
      system_adder(env, 0, slow, place(0, 'h50, 'hA10), 20);
      system_adder(env, 1 % env.num_cu, rate != 0 ? second_slow : slow, place(0, 'h51, 'hA20), 20);
      device_adder(env, 1 % env.num_cu, 60);
      run_other(env, 60);
    join_none
    while (running > 2) env.cycles(1);
    stop = 1'b1;
    while (running != 0) env.cycles(1);
    device_read_back(env);
    tb_note($sformatf("atomics of context %0d waited %0d cycles in all for a staging buffer, %0d at most; those of context %0d at most %0d",
                      device_ctx, slicein_atom_waits[device_ctx], slicein_atom_wait_max[device_ctx], slow,
                      slicein_atom_wait_max[slow]));
    if (slicein_atom_waits[device_ctx] == 0)
      tb_error($sformatf("no atomic of context %0d waited for a staging buffer", device_ctx));
    if (rate != 0) begin
      tb_note($sformatf("%0d cycles of refused atomics waiting for tokens, %0d of them with a staging buffer of that context",
                        slicein_atom_token_waits, slicein_atom_reg_held));
      if (slicein_atom_token_waits == 0) tb_error("no atomic waited for tokens");
      if (slicein_atom_reg_held != 0) tb_error("a context waiting for tokens held a staging buffer");
    end
    check_head(env, other);
    check_head(env, device_ctx);
  endtask
endclass

function automatic tb_test create_slicein_test(string name);
  case (name)
    "slicein_locked_write": begin
      test_slicein_locked_write test = new();
      return test;
    end
    "slicein_side_full": begin
      test_slicein_side_full test = new();
      return test;
    end
    "slicein_side_full_slow": begin
      test_slicein_side_full test = new();
      test.rate = 'h8;
      return test;
    end
    "slicein_sysatomic_store": begin
      test_slicein_sysatomic_store test = new();
      return test;
    end
    "slicein_side_regulated": begin
      test_slicein_side_regulated test = new();
      return test;
    end
    "slicein_atom_buffers": begin
      test_slicein_atom_buffers test = new();
      return test;
    end
    "slicein_atom_buffers_slow": begin
      test_slicein_atom_buffers test = new();
      test.rate = 'h1;
      return test;
    end
    "slicein_refused_write": begin
      test_slicein_refused_write test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
