// Directed and random tests, selected by name

class test_reset_idle extends tb_test;
  task run(tb_env env);
    max_cycles = 20000;
    env.cycles(300);
    if (!reset_ready_seen) tb_error("ready outputs not all high 300 cycles after reset");
    foreach (reset_findings[index]) tb_error(reset_findings[index]);
    repeat ((env.num_cu > 4) ? 300 : 1000) begin
      env.cycles(1);
      #8;
      foreach (env.cu_vif[index])
      if (env.cu_vif[index].rsp_valid !== 1'b0)
        tb_error($sformatf("cu%0d response while idle", index));
      foreach (env.axi_vif[index])
      if ({env.axi_vif[index].ar_valid, env.axi_vif[index].aw_valid, env.axi_vif[index].w_valid} !== 3'b000)
        tb_error($sformatf("port%0d request while idle", index));
      if (env.host_vif.ack_valid !== 1'b0) tb_error("host acknowledgment while idle");
      if (env.apb_vif.irq !== 1'b0) tb_error("interrupt while idle");
    end
  endtask
endclass

class test_single_access extends tb_test;
  task run(tb_env env);
    int remaining = env.num_cu;
    max_cycles = 100000;
    foreach (env.cu[index]) begin
      automatic int cu_index = index;
      fork
        begin
          logic [63:0] value;
          baddr_t base = 48'h1000_0000 + cu_index * 48'h1080;
          env.store_word(cu_index, cu_index % NumCtx, 0, base, {32'b0, 16'hC0DE, 8'(cu_index), 8'h11
                         });
          env.cu[cu_index].wait_thread(env.model.thread(cu_index, cu_index % NumCtx, 0));
          env.load(cu_index, cu_index % NumCtx, 0, base, value);
          env.load(cu_index, cu_index % NumCtx, 0, base + 48'h40, value, SIZE_8B);
          env.store_word(cu_index, cu_index % NumCtx, 0, base + 48'h48, {
                         16'hBEEF, 8'(cu_index), 40'h55}, SIZE_8B);
          env.cu[cu_index].wait_thread(env.model.thread(cu_index, cu_index % NumCtx, 0));
          env.load(cu_index, cu_index % NumCtx, 0, base + 48'h48, value, SIZE_8B);
          remaining--;
        end
      join_none
    end
    while (remaining != 0) env.cycles(1);
    env.drain_and_read_back();
  endtask
endclass

// Ping-pong message passing between a producer and a consumer thread
class test_message_passing extends tb_test;
  scope_e scope;
  int     rounds               = 6;
  int     modes      [NumCtx];
  scope_e drain_scope          = SCOPE_DEVICE;

  function new(scope_e scope, int mode = 0);
    this.scope = scope;
    foreach (modes[ctx]) modes[ctx] = mode;
  endfunction

  task automatic producer(tb_env env, int cu_index, int ctx, int wave, baddr_t data, baddr_t flag,
                          baddr_t ack);
    logic [63:0] value;
    for (int round = 1; round <= rounds; round++) begin
      for (int word = 0; word < 4; word++)
      env.store_word(cu_index, ctx, wave, data + word * 48'h84, {
                     16'hDA7A, 8'(cu_index), 4'(word), 4'(round)});
      env.store_word(cu_index, ctx, wave, flag, round, SIZE_4B, 1'b1, scope);
      do env.load(cu_index, ctx, wave, ack, value, SIZE_4B, 1'b1, scope); while (value != round);
    end
  endtask

  task automatic consumer(tb_env env, int cu_index, int ctx, int wave, baddr_t data, baddr_t flag,
                          baddr_t ack);
    logic [63:0] value;
    for (int word = 0; word < 4; word++) env.load(cu_index, ctx, wave, data + word * 48'h84, value);
    for (int round = 1; round <= rounds; round++) begin
      // Odd rounds poll with plain loads and finish with an acquire fence
      if (round % 2 == 1) begin
        do env.load(cu_index, ctx, wave, flag, value, SIZE_4B, 1'b1, scope); while (value != round);
      end else begin
        do env.load(cu_index, ctx, wave, flag, value); while (value != round);
        env.fence(cu_index, ctx, wave, 1'b0, 1'b1, scope);
      end
      for (int word = 0; word < 4; word++)
      env.load(cu_index, ctx, wave, data + word * 48'h84, value);
      env.store_word(cu_index, ctx, wave, ack, round, SIZE_4B, 1'b1, scope);
    end
  endtask

  task run(tb_env env);
    int remaining = 0;
    max_cycles = 400000;
    set_modes(env, modes);
    // The full build simulates slowly, so it gets fewer rounds
    if (env.num_cu > 4) rounds = 2;

    // Flags start from a known zero
    for (int pair = 0; pair < env.num_cu; pair++) begin
      baddr_t base = 48'h2000_0000 + pair * 48'h2000;
      env.model.host_visible(env.model.host_write(base + 48'h1000, 0, cycle), cycle);
      env.model.host_visible(env.model.host_write(base + 48'h1100, 0, cycle), cycle);
    end
    for (int pair = 0; pair < env.num_cu; pair++) begin
      automatic int producer_cu = pair;
      automatic int consumer_cu = (scope == SCOPE_WORKGROUP) ? pair : (pair + 1) % env.num_cu;
      automatic int ctx = pair % NumCtx;
      automatic baddr_t base = 48'h2000_0000 + pair * 48'h2000;
      remaining += 2;
      fork
        begin
          producer(env, producer_cu, ctx, 0, base, base + 48'h1000, base + 48'h1100);
          remaining--;
        end
        begin
          consumer(env, consumer_cu, ctx, 1, base, base + 48'h1000, base + 48'h1100);
          remaining--;
        end
      join_none
    end
    while (remaining != 0) env.cycles(1);
    env.drain_and_read_back(0, drain_scope);
  endtask
endclass

// Sets the mode of every context through its MODE register
task automatic set_modes(tb_env env, int modes[NumCtx]);
  for (int ctx = 0; ctx < NumCtx; ctx++) begin
    bit slverr;
    logic [31:0] value;
    env.apb.write(16'h1000 + 16'(ctx) * 16'h100, modes[ctx], slverr);
    if (slverr) tb_error($sformatf("MODE write of context %0d refused after reset", ctx));
    env.apb.read(16'h1000 + 16'(ctx) * 16'h100, value, slverr);
    if (slverr || value != modes[ctx])
      tb_error($sformatf(
               "MODE of context %0d reads %h (pslverr %b) after writing %0d",
               ctx,
               value,
               slverr,
               modes[ctx]
               ));
  end
endtask

// Random loads, stores and device-scope synchronization on a few lines
class test_random_device extends tb_test;
  int          modes      [NumCtx];
  scope_e      drain_scope          = SCOPE_DEVICE;
  int          waves                = 2;
  int          length;
  int          lines                = 8;
  int unsigned serial;
  baddr_t      base                 = 48'h3000_0000;

  function baddr_t pick_word(size_e size);
    baddr_t line = base + urange(0, lines - 1) * 48'h1080;
    int word = (size == SIZE_8B) ? urange(0, 3) * 2 : urange(0, 7);
    return line + word * 4;
  endfunction

  function logic [63:0] next_value(int cu_index);
    serial++;
    return {~serial, serial[23:0], 4'(cu_index), 4'hA};
  endfunction

  task automatic thread(tb_env env, int cu_index, int ctx, int wave);
    for (int step = 0; step < length; step++) begin
      int kind = urange(0, 99);
      size_e size = chance(25) ? SIZE_8B : SIZE_4B;
      scope_e scope = chance(80) ? SCOPE_DEVICE : SCOPE_WORKGROUP;
      if (kind < 55 || kind >= 85) begin
        tb_event event_ = env.make(cu_index, ctx, wave, kind < 55 ? OP_LOAD : OP_STORE, size);
        int count = urange(1, 4);
        bit used[baddr_t];
        for (int lane = 0; lane < count; lane++) begin
          baddr_t addr = pick_word(size);
          if (used.exists(addr & ~48'h7)) continue;
          used[addr&~48'h7] = 1'b1;
          env.add_lane(event_, urange(0, NumLane - 1), addr, next_value(cu_index));
        end
        if (event_.lanes == 0) env.add_lane(event_, 0, pick_word(size), next_value(cu_index));
        env.cu[cu_index].issue(event_);
      end else if (kind < 65) begin
        tb_event event_ = env.make(cu_index, ctx, wave, OP_STORE, size);
        event_.rel   = 1'b1;
        event_.scope = scope;
        env.add_lane(event_, urange(0, NumLane - 1), pick_word(size), next_value(cu_index));
        env.cu[cu_index].issue(event_);
      end else if (kind < 75) begin
        tb_event event_ = env.make(cu_index, ctx, wave, OP_LOAD, size);
        event_.acq   = 1'b1;
        event_.scope = scope;
        env.add_lane(event_, urange(0, NumLane - 1), pick_word(size));
        env.cu[cu_index].issue(event_);
      end else begin
        env.fence(cu_index, ctx, wave, chance(50), chance(50), scope);
      end
      if (chance(10)) env.cycles(urange(1, 40));
    end
  endtask

  task run(tb_env env);
    int remaining = 0;
    length = (env.num_cu > 4) ? 40 : 600;
    max_cycles = 1500000;
    set_modes(env, modes);
    foreach (env.cu[index]) begin
      for (int wave = 0; wave < waves; wave++) begin
        automatic int cu_index = index;
        automatic int wave_index = wave;
        remaining++;
        fork
          begin
            thread(env, cu_index, (cu_index + wave_index) % 4, wave_index);
            remaining--;
          end
        join_none
      end
    end
    while (remaining != 0) env.cycles(1);
    env.drain_and_read_back(0, drain_scope);
  endtask
endclass

// The host rewrites lines that GPU readers hold, then releases a flag
class test_host_invalidate extends tb_test;
  int     rounds        = 3;
  int     readers;
  int     done_readers;
  baddr_t data_base     = 48'h4000_0000;
  baddr_t flag          = 48'h4001_0000;
  longint round_cycles  = 50000;

  task automatic reader(tb_env env, int cu_index);
    logic [63:0] value;
    int ctx = cu_index % NumCtx;
    for (int round = 1; round <= rounds; round++) begin
      int polls = 0;
      do begin
        // Keep stale copies warm while the host writes
        env.load(cu_index, ctx, 0, data_base + (polls % 16) * 48'h48, value, SIZE_8B);
        env.load(cu_index, ctx, 0, flag, value, SIZE_8B, 1'b1, SCOPE_SYSTEM);
        polls++;
      end while (value < round);
      for (int word = 0; word < 16; word++)
      env.load(cu_index, ctx, 0, data_base + word * 48'h48, value, SIZE_8B);
      done_readers++;
      while (done_readers < readers * round) env.cycles(1);
    end
  endtask

  task run(tb_env env);
    max_cycles = 600000;
    readers = (env.num_cu > 4) ? 4 : env.num_cu;
    if (env.num_cu > 4) rounds = 1;
    env.model.host_visible(env.model.host_write(flag, 0, cycle), cycle);
    for (int index = 0; index < readers; index++) begin
      automatic int cu_index = (index * env.num_cu) / readers;
      fork
        reader(env, cu_index);
      join_none
    end
    env.cycles(500);
    for (int round = 1; round <= rounds; round++) begin
      baddr_t addr[$];
      logic [63:0] value[$];
      longint released;
      longint started = cycle;
      // The readers poll without a request waiting long, so a flag that is
      // never released is caught by the round's own limit, not the wait limit
      set_phase($sformatf("round %0d", round), round_cycles);
      for (int word = 0; word < 16; word++) begin
        addr.push_back(data_base + word * 48'h48);
        value.push_back({32'h4057_0000 | round, 32'(word)});
      end
      env.host.write_and_invalidate(addr, value, released);
      addr.delete();
      value.delete();
      addr.push_back(flag);
      value.push_back(round);
      env.host.write_and_invalidate(addr, value, released);
      while (done_readers < readers * round) env.cycles(1);
      tb_note($sformatf("round %0d took %0d cycles", round, cycle - started));
    end
    set_phase("run");
    env.wait_idle();
  endtask
endclass

class test_apb_reset extends tb_test;
  task automatic expect_read(tb_env env, logic [15:0] addr, logic [31:0] expected,
                             bit error_expected = 1'b0);
    logic [31:0] value;
    bit slverr;
    env.apb.read(addr, value, slverr);
    if (slverr !== error_expected)
      tb_error($sformatf("APB read %h: pslverr %b, expected %b", addr, slverr, error_expected));
    if (value !== expected)
      tb_error($sformatf("APB read %h: %h, expected %h", addr, value, expected));
  endtask

  task run(tb_env env);
    logic [31:0] context_reset[20] = '{
        32'h0,
        32'h0000_FFFF,
        32'h000C_0020,
        32'h1,
        32'h0000_0800,
        32'h0000_1000,
        32'h1,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0
    };
    max_cycles = 50000;
    expect_read(env, 16'h0000, {8'h01, 8'h10, 8'(env.num_slice), 8'(env.num_cu)});
    expect_read(env, 16'h0004, 32'h3);
    for (logic [15:0] addr = 16'h0008; addr <= 16'h0034; addr += 4) expect_read(env, addr, 32'h0);
    for (int ctx = 0; ctx < NumCtx; ctx++)
      for (int index = 0; index < 20; index++)
        // The full build checks the first and last context only, to save time
        if (env.num_cu <= 4 || ctx == 0 || ctx == NumCtx - 1)
          expect_read(env, 16'h1000 + 16'(ctx) * 16'h100 + 16'(index) * 4, context_reset[index]);
    // Unmapped and misaligned addresses
    expect_read(env, 16'h0038, 32'h0, 1'b1);
    expect_read(env, 16'h0002, 32'h0, 1'b1);
    for (int ctx = 0; ctx < NumCtx; ctx++)
      if (env.num_cu <= 4 || ctx == 0 || ctx == NumCtx - 1)
        expect_read(env, 16'h1050 + 16'(ctx) * 16'h100, 32'h11);
    expect_read(env, 16'h1054, 32'h0, 1'b1);
    expect_read(env, 16'h10FC, 32'h0, 1'b1);
    expect_read(env, 16'h2000, 32'h0, 1'b1);
    expect_read(env, 16'hFFFC, 32'h0, 1'b1);
  endtask
endclass

// A load followed by a store of the same wavefront to the same word, while
// the load misses, must return the old value
class test_load_then_store extends tb_test;
  task run(tb_env env);
    int remaining = env.num_cu;
    max_cycles = 100000;
    foreach (env.cu[index]) begin
      automatic int cu_index = index;
      fork
        begin
          // The store follows the load by 0 to 90 cycles, and the load
          // touches one to three lines
          for (int round = 0; round < 20; round++) begin
            baddr_t  addr = 48'h5000_0000 + cu_index * 48'h40000 + round * 48'h3180;
            tb_event load = env.make(cu_index, cu_index % NumCtx, 0, OP_LOAD);
            tb_event store = env.make(cu_index, cu_index % NumCtx, 0, OP_STORE);
            env.add_lane(load, 4, addr);
            if (round % 3 != 0) env.add_lane(load, 5, addr + 48'h1080);
            if (round % 3 == 2) env.add_lane(load, 6, addr + 48'h2100);
            env.add_lane(store, 9, addr, {32'h0, 16'h57AB, 8'(cu_index), 8'(round)});
            // Odd rounds first start a miss on the line with another load,
            // so that the checked load joins a miss already in flight
            if (round % 2 == 1) begin
              tb_event other = env.make(cu_index, cu_index % NumCtx, 0, OP_LOAD);
              env.add_lane(other, 0, addr + 48'h40);
              env.cu[cu_index].issue(other);
            end
            env.cu[cu_index].issue(load);
            env.cycles((round % 10) * 10);
            env.cu[cu_index].issue(store);
            env.cu[cu_index].wait_done(load);
            env.cu[cu_index].wait_done(store);
          end
          remaining--;
        end
      join_none
    end
    while (remaining != 0) env.cycles(1);
    env.drain_and_read_back(0, SCOPE_DEVICE);
  endtask
endclass

// Store, then a system-scope release as a fence or as a store-release; the
// model checks memory when each release responds
class test_system_release extends tb_test;
  task run(tb_env env);
    int remaining = env.num_cu;
    max_cycles = 200000;
    foreach (env.cu[index]) begin
      automatic int cu_index = index;
      fork
        begin
          int ctx = cu_index % NumCtx;
          baddr_t base = 48'h6000_0000 + cu_index * 48'h4000;
          for (int round = 0; round < 4; round++) begin
            env.store_word(cu_index, ctx, 0, base + round * 48'h100, {
                           32'h0, 16'h5E1A, 8'(cu_index), 8'(round)});
            env.store_word(cu_index, ctx, 0, base + round * 48'h100 + 48'h84, {
                           32'h0, 16'h5E1B, 8'(cu_index), 8'(round)});
            if (round % 2 == 0) env.fence(cu_index, ctx, 0, 1'b1, 1'b0, SCOPE_SYSTEM);
            else
              env.store_word(cu_index, ctx, 0, base + 48'h2000, round, SIZE_4B, 1'b1, SCOPE_SYSTEM);
          end
          remaining--;
        end
      join_none
    end
    while (remaining != 0) env.cycles(1);
    env.wait_idle();
  endtask
endclass
