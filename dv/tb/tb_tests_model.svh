// Tests from the protocol-model counterexamples, and their factory

// Base of the tests below: line placement, AXI and host watching, and host
// releases checked at their acknowledgment
virtual class tb_model_test extends tb_directed_test;
  int unsigned        serial;
  int                 slice_bits;
  int                 filler_tag                                 = 'h5000;

  // Bursts of watched lines seen at the ports
  int                 aw_count              [baddr_t];
  int                 ar_count              [baddr_t];
  longint             last_aw               [baddr_t];

  // Invalidations checked at their acknowledgment, and the words the GPU
  // released to each line, which memory must hold by then
  baddr_t             checked_line[int];
  logic        [31:0] released              [baddr_t] [baddr_t];
  longint             sent_at[int];
  longint             longest_wait;
  int                 acks_checked;
  int                 sent_during_writeback;

  // Scrambled, so that a stale byte cannot pass for a new one
  function logic [31:0] next_value(int tag);
    logic [31:0] mixed;
    serial++;
    mixed = serial * 32'h9E37_79B1;
    return {8'(tag) ^ mixed[31:24], mixed[23:0]};
  endfunction

  function int slice_of(baddr_t addr);
    baddr_t line = addr >> LineOffW;
    int slice = 0;
    if (slice_bits == 0) return 0;
    for (int position = 0; position < 41; position += slice_bits)
    slice ^= int'((line >> position) & ((48'd1 << slice_bits) - 1));
    return slice;
  endfunction

  // A line of the given slice and L2 set; the low line bits fix the fold
  function baddr_t place(int slice, int set, int tag);
    baddr_t addr = (baddr_t'(tag) << 17) | (baddr_t'(set & 'h7F) << 10);
    int fold = slice_of(addr);
    return addr | (baddr_t'((fold ^ slice) & ((1 << slice_bits) - 1)) << LineOffW);
  endfunction

  function baddr_t next_filler(baddr_t target);
    filler_tag++;
    return place(slice_of(target), int'(target[16:10]), filler_tag);
  endfunction

  task automatic start_watch(tb_env env);
    slice_bits = $clog2(env.num_slice);
    fork
      watch(env);
    join_none
  endtask

  // Sampled after the agents have taken the transfers of the cycle
  task automatic watch(tb_env env);
    forever begin
      @(posedge env.host_vif.clk);
      #9;
      foreach (env.axi_vif[port]) begin
        if (env.axi_vif[port].aw_valid === 1'b1 && env.axi_vif[port].aw_ready === 1'b1) begin
          baddr_t line = env.axi_vif[port].aw.addr >> LineOffW;
          aw_count[line] = aw_count.exists(line) ? aw_count[line] + 1 : 1;
          last_aw[line]  = cycle;
        end
        if (env.axi_vif[port].ar_valid === 1'b1 && env.axi_vif[port].ar_ready === 1'b1) begin
          baddr_t line = env.axi_vif[port].ar.addr >> LineOffW;
          ar_count[line] = ar_count.exists(line) ? ar_count[line] + 1 : 1;
        end
      end
      if (env.host_vif.req_valid === 1'b1 && env.host_vif.req_ready === 1'b1) begin
        int id = env.host_vif.req.id;
        sent_at[id] = cycle;
        if (checked_line.exists(id) && env.axi.write_lines.exists(checked_line[id]))
          sent_during_writeback++;
      end
      if (env.host_vif.ack_valid === 1'b1 && env.host_vif.ack_ready === 1'b1)
        check_ack(env, env.host_vif.ack_id);
    end
  endtask

  function int writes_of(baddr_t addr);
    baddr_t line = addr >> LineOffW;
    return aw_count.exists(line) ? aw_count[line] : 0;
  endfunction

  function int reads_of(baddr_t addr);
    baddr_t line = addr >> LineOffW;
    return ar_count.exists(line) ? ar_count[line] : 0;
  endfunction

  // A B transfer in the cycle of the acknowledgment counts as in time
  function void check_ack(tb_env env, int id);
    baddr_t line;
    if (!checked_line.exists(id)) return;
    line = checked_line[id];
    checked_line.delete(id);
    acks_checked++;
    if (sent_at.exists(id) && cycle - sent_at[id] > longest_wait)
      longest_wait = cycle - sent_at[id];
    if (env.axi.write_lines.exists(line))
      tb_error($sformatf(
               "host invalidation %0d of line %h acknowledged while its write (AW at cycle %0d) waits for B",
               id,
               line << LineOffW,
               last_aw.exists(
                   line
               ) ? last_aw[line] : -1
               ));
    if (!released.exists(line)) return;
    foreach (released[line][word]) begin
      logic [31:0] actual;
      for (int offset = 0; offset < 4; offset++)
      actual[8*offset+:8] = env.store.read(word + offset);
      if (actual != released[line][word])
        tb_error($sformatf(
                 "host invalidation %0d acknowledged with memory word %h holding %h, not the GPU's released %h",
                 id,
                 word,
                 actual,
                 released[line][word]
                 ));
    end
  endfunction

  // Host release of one 8-byte word, its invalidation checked at the acknowledgment
  task automatic host_release(tb_env env, baddr_t addr, logic [63:0] value);
    tb_event written;
    int id;
    longint acked;
    written = env.model.host_write(addr, value, cycle);
    env.axi.clear_monitors(addr >> LineOffW);
    env.host.invalidate(addr >> LineOffW, id);
    checked_line[id] = addr >> LineOffW;
    env.host.wait_ack(id, acked);
    env.model.host_visible(written, acked);
  endtask

  // System-scope acquire of a host flag, 8 bytes wide like the host write
  task automatic acquire_host_flag(tb_env env, int cu_index, int ctx, int wave, baddr_t flag,
                                   logic [63:0] value);
    tb_event event_;
    do begin
      event_ =
          one_lane(env, cu_index, ctx, wave, OP_LOAD, flag, '0, SIZE_8B, 1'b1, 1'b0, SCOPE_SYSTEM);
      env.cu[cu_index].exec(event_);
      if (lane_value(event_) != value) env.cycles(urange(0, 20));
    end while (lane_value(
        event_
    ) != value);
  endtask

  task automatic release_flag(tb_env env, int cu_index, int ctx, int wave, baddr_t flag,
                              logic [31:0] value);
    env.cu[cu_index].exec(
        one_lane(env, cu_index, ctx, wave, OP_STORE, flag, value, SIZE_4B, 1'b0, 1'b1, SCOPE_DEVICE
        ));
  endtask

  task automatic set_ways(tb_env env, int ctx, logic [15:0] mask);
    write_register(env, context_register(ctx, 'h04), 32'(mask));
  endtask

  // New lines of the target's slice and L2 set, a batch per store, each
  // batch performed at the L2 by a device-scope release fence
  task automatic fill_set(tb_env env, int cu_index, int ctx, baddr_t target, int count,
                          int batch = 8);
    while (count > 0) begin
      tb_event event_ = env.make(cu_index, ctx, ctx, OP_STORE);
      for (int lane = 0; lane < batch && count > 0; lane++, count--)
      env.add_lane(event_, lane, next_filler(target) + 4 * urange(0, 31), next_value(8'hF1));
      env.cu[cu_index].issue(event_);
      env.fence(cu_index, ctx, ctx, 1'b1, 1'b0, SCOPE_DEVICE);
    end
  endtask

  // Fills the set until a write-back of the target shows at AXI
  task automatic evict(tb_env env, int cu_index, int ctx, baddr_t target, int batch, int limit,
                       output bit evicted);
    int earlier = writes_of(target);
    evicted = 1'b0;
    for (int written = 0; written < limit && !evicted; written += batch) begin
      fill_set(env, cu_index, ctx, target, batch, batch);
      for (int waited = 0; waited < 200 && writes_of(target) == earlier; waited++) env.cycles(1);
      evicted = writes_of(target) != earlier;
    end
  endtask

  function void long_memory(tb_env env, int latency);
    env.axi.latency_min = latency;
    env.axi.latency_max = latency + latency / 4;
  endfunction
endclass

// A host invalidation of a line whose dirty data is being written back after
// an L2 eviction: memory must hold the data and its B by the acknowledgment
class test_model_hinv_writeback extends tb_model_test;
  int ways;

  function new(int ways);
    this.ways = ways;
  endfunction

  task run(tb_env env);
    int writer = 0, reader = 1 % env.num_cu;
    int latency_min, latency_max;
    baddr_t flag;
    max_cycles = 4000000;
    start_watch(env);
    random_backpressure(env, 20, 80);
    latency_min = env.axi.latency_min;
    latency_max = env.axi.latency_max;
    flag = place(0, 5, 'h4F00);
    if (ways == 1) set_ways(env, 1, 16'h0001 << urange(0, 15));
    for (int round = 1; round <= 10; round++) begin
      baddr_t x = place(urange(0, env.num_slice - 1), urange(0, 127), 'h4000 + round);
      logic [31:0] first = next_value(8'h11), second = next_value(8'h12);
      logic [63:0] host_value = {next_value(8'h13), next_value(8'h14)};
      bit evicted;

      // Dirty in the L2 at device scope
      env.store_word(writer, 1, 1, x, first);
      env.store_word(writer, 1, 1, x + 48'h44, second);
      env.fence(writer, 1, 1, 1'b1, 1'b0, SCOPE_DEVICE);
      released[x>>LineOffW][x] = first;
      released[x>>LineOffW][x+48'h44] = second;

      // Slow write responses while the set is filled
      long_memory(env, 1500);
      if (ways == 1 && round % 2 == 0) begin
        fill_set(env, writer, 1, x, 1);
        evicted = 1'b1;
      end else begin
        evict(env, writer, 1, x, ways == 1 ? 1 : 8, 80, evicted);
        if (!evicted) tb_error($sformatf("round %0d: line %h never written back", round, x));
        env.cycles(round % 3 == 0 ? urange(0, 300) : 0);
      end

      host_release(env, x + 48'h8, host_value);
      if (writes_of(x) == 0)
        tb_error($sformatf("round %0d: acknowledged with no write of the dirty line %h", round, x));
      env.axi.latency_min = latency_min;
      env.axi.latency_max = latency_max;

      host_release(env, flag, round);
      acquire_host_flag(env, reader, 2, 2, flag, round);
      expect_load(env, reader, 2, 2, x + 48'h8, host_value, $sformatf("round %0d host data", round),
                  SIZE_8B);
    end
    if (sent_during_writeback == 0)
      tb_error("no host invalidation arrived while the write-back of its line was outstanding");
    tb_note($sformatf(
            "%0d acknowledgments checked, %0d invalidations sent during the write-back, longest wait %0d cycles",
            acks_checked,
            sent_during_writeback,
            longest_wait
            ));
    device_read_back(env);
  endtask
endclass

// A host invalidation of a line whose back-invalidation probe still waits
// at a busy invalidation queue: a later system-scope acquire of the host's
// flag must not leave the stale copy readable
class test_model_hinv_backinval extends tb_model_test;
  bit stop;
  int active;

  // The holder keeps reloading the crowd so that every write probes it
  task automatic reloader(tb_env env, int cu_index, int wave, baddr_t crowd[$]);
    for (int pass = 0; pass < 40 && !stop; pass++) begin
      tb_event event_ = env.make(cu_index, 4, wave, OP_LOAD);
      foreach (crowd[index]) env.add_lane(event_, index, crowd[index] + 4 * (wave % 32));
      env.cu[cu_index].exec(event_);
    end
    active--;
  endtask

  task automatic writer(tb_env env, int cu_index, int ctx, baddr_t crowd[$]);
    int word = (2 * cu_index + ctx) % 32;
    for (int pass = 0; pass < 12 && !stop; pass++) begin
      tb_event event_ = env.make(cu_index, ctx, ctx, OP_STORE);
      foreach (crowd[index])
      env.add_lane(event_, index, crowd[index] + 4 * word, next_value(cu_index));
      env.cu[cu_index].issue(event_);
      env.fence(cu_index, ctx, ctx, 1'b1, 1'b0, SCOPE_DEVICE);
    end
    active--;
  endtask

  task run(tb_env env);
    int holder = 1 % env.num_cu, filler = 0;
    logic [15:0] way = 16'h0001 << urange(0, 15);
    baddr_t flag;
    max_cycles = 4000000;
    start_watch(env);
    random_backpressure(env, 20, 60);
    flag = place(0, 6, 'h4F01);

    // The holder's fill and the filler's writes share one way, so one
    // filler write evicts the line
    set_ways(env, 3, way);
    set_ways(env, 1, way);

    // Fewer rounds at full size, where every round has fifteen writer CUs
    for (int round = 1; round <= (env.num_cu > 4 ? 4 : 12); round++) begin
      int slice = urange(0, env.num_slice - 1);
      int set = urange(0, 127);
      baddr_t y = place(slice, set, 'h4100 + round);
      baddr_t crowd[$];
      logic [63:0] old_value, host_value = {next_value(8'h21), next_value(8'h22)};

      // Crowd lines of the same slice in other L1 and L2 sets
      for (int index = 0; index < NumLane; index++)
      crowd.push_back(
          place(slice, (set & 'h78) | ((set + 1 + index % 7) & 7), 'h6000 + round * 32 + index));

      env.load(holder, 3, 3, y + 48'h8, old_value, SIZE_8B);
      stop   = 1'b0;
      active = 2;
      fork
        reloader(env, holder, 40, crowd);
        reloader(env, holder, 41, crowd);
      join_none
      for (int cu_index = 0; cu_index < env.num_cu; cu_index++) begin
        automatic int index = cu_index;
        if (index == holder) continue;
        active += 2;
        fork
          writer(env, index, 5, crowd);
          writer(env, index, 6, crowd);
        join_none
      end
      env.cycles(urange(40, 200));

      fill_set(env, filler, 1, y, 1);
      env.cycles(urange(0, 6));
      host_release(env, y + 48'h8, host_value);
      host_release(env, flag, round);
      acquire_host_flag(env, holder, 3, 3, flag, round);
      expect_load(env, holder, 3, 3, y + 48'h8, host_value, $sformatf(
                  "round %0d line evicted with a pending back-invalidation", round), SIZE_8B);
      stop = 1'b1;
      while (active != 0) env.cycles(1);
    end
    tb_note($sformatf("%0d acknowledgments checked", acks_checked));
    device_read_back(env);
  endtask
endclass

// Writes of two CUs to one line that reach the slice in consecutive cycles,
// on disjoint words and on one shared word, in all three modes
class test_model_back_to_back extends tb_model_test;
  task automatic delayed_issue(tb_env env, int cu_index, tb_event event_, int delay);
    env.cycles(delay);
    env.cu[cu_index].issue(event_);
  endtask

  // Both instructions start in one cycle, the second one delayed
  task automatic aligned(tb_env env, int first, int second, tb_event events[2], int delay);
    @(posedge env.host_vif.clk);
    fork
      delayed_issue(env, first, events[0], 0);
      delayed_issue(env, second, events[1], delay);
    join
    env.cu[first].wait_done(events[0]);
    env.cu[second].wait_done(events[1]);
  endtask

  task run(tb_env env);
    int first = 0, second = 1 % env.num_cu;
    int readers[2];
    max_cycles = 4000000;
    start_watch(env);
    random_backpressure(env, 20, 120);
    readers[0] = 2 % env.num_cu;
    readers[1] = 3 % env.num_cu;
    for (int mode = 0; mode < 3; mode++) begin
      write_register(env, context_register(1 + 2 * mode, 'h00), mode);
      write_register(env, context_register(2 + 2 * mode, 'h00), mode);
    end
    env.cu[first].idle_percent  = 0;
    env.cu[second].idle_percent = 0;
    for (int round = 1; round <= 36; round++) begin
      int mode = round % 3;
      int delay = (round / 3) % 4;
      baddr_t x = place(urange(0, env.num_slice - 1), urange(0, 127), 'h4200 + round);
      baddr_t flags[2];
      int words[3];
      logic [31:0] values[4];
      logic [63:0] seen[2][3];
      tb_event stores[2], releases[2];
      words[0] = urange(0, 31);
      words[1] = (words[0] + urange(1, 15)) % 32;
      words[2] = (words[1] + urange(1, 15)) % 32;
      if (words[2] == words[0]) words[2] = (words[2] + 1) % 32;
      foreach (values[index]) values[index] = next_value(8'h30 + index);
      flags[0] = place(0, 7, 'h4F10) + 4 * (1 + 2 * mode);
      flags[1] = place(0, 7, 'h4F10) + 4 * (2 + 2 * mode);
      for (int index = 0; index < 2; index++) begin
        int cu_index = index == 0 ? first : second;
        int ctx = 1 + 2 * mode + index;
        stores[index] = env.make(cu_index, ctx, ctx, OP_STORE);
        env.add_lane(stores[index], urange(0, 15), x + 4 * words[index], values[index]);
        env.add_lane(stores[index], urange(16, 31), x + 4 * words[2], values[2+index]);
        releases[index] = one_lane(
            env,
            cu_index,
            ctx,
            ctx,
            OP_STORE,
            flags[index],
            round,
            SIZE_4B,
            1'b0,
            1'b1,
            SCOPE_DEVICE
        );
      end

      // A release-tracked store reaches the slice with its release
      if (mode == 0) begin
        env.cu[first].issue(stores[0]);
        env.cu[second].issue(stores[1]);
        env.cu[first].wait_done(stores[0]);
        env.cu[second].wait_done(stores[1]);
      end else aligned(env, first, second, stores, delay);
      aligned(env, first, second, releases, mode == 0 ? delay : 0);

      foreach (readers[reader]) begin
        tb_event event_ = env.make(readers[reader], 7 + reader, 7 + reader, OP_LOAD);
        wait_flag(env, readers[reader], 7 + reader, 7 + reader, flags[0], round);
        wait_flag(env, readers[reader], 7 + reader, 7 + reader, flags[1], round);
        foreach (words[index]) env.add_lane(event_, index, x + 4 * words[index]);
        env.cu[readers[reader]].exec(event_);
        foreach (words[index]) seen[reader][index] = event_.rdata[index];
        if (seen[reader][0] != values[0] || seen[reader][1] != values[1])
          tb_error($sformatf(
                   "round %0d mode %0d delay %0d: disjoint words of %h read %h %h, written %h %h",
                   round,
                   mode,
                   delay,
                   x,
                   seen[reader][0],
                   seen[reader][1],
                   values[0],
                   values[1]
                   ));
        if (seen[reader][2] != values[2] && seen[reader][2] != values[3])
          tb_error($sformatf(
                   "round %0d mode %0d delay %0d: shared word %h read %h, written %h and %h",
                   round,
                   mode,
                   delay,
                   x + 4 * words[2],
                   seen[reader][2],
                   values[2],
                   values[3]
                   ));
      end
      if (seen[0][2] != seen[1][2])
        tb_error($sformatf(
                 "round %0d: readers after both releases disagree on word %h: %h and %h",
                 round,
                 x + 4 * words[2],
                 seen[0][2],
                 seen[1][2]
                 ));
    end
    device_read_back(env);
  endtask
endclass

// Victims wanted in the set of a line whose fill is in flight and which a
// write has made dirty: no write of the line may meet its read at AXI
class test_model_evict_during_fill extends tb_model_test;
  int ways;
  int filled_under_read;

  function new(int ways);
    this.ways = ways;
  endfunction

  task run(tb_env env);
    int filler = 0, reader = 1 % env.num_cu, writer = 2 % env.num_cu, observer = 3 % env.num_cu;
    int latency_min, latency_max;
    logic [15:0] way = 16'h0001 << urange(0, 15);
    max_cycles = 4000000;
    start_watch(env);
    random_backpressure(env, 20, 80);
    latency_min = env.axi.latency_min;
    latency_max = env.axi.latency_max;
    if (ways == 1) begin
      set_ways(env, 3, way);
      set_ways(env, 1, way);
    end
    for (int round = 1; round <= 10; round++) begin
      baddr_t x = place(urange(0, env.num_slice - 1), urange(0, 127), 'h4300 + round);
      baddr_t flag = place(0, 8, 'h4F20) + 4 * round;
      logic [31:0] value = next_value(8'h41);
      int reads_before = reads_of(x);
      tb_event miss = one_lane(env, reader, 3, 3, OP_LOAD, x + 4 * urange(0, 31));
      long_memory(env, 1000);
      env.cu[reader].issue(miss);
      for (int waited = 0; waited < 400 && reads_of(x) == reads_before; waited++) env.cycles(1);
      if (reads_of(x) == reads_before)
        tb_error($sformatf("round %0d: the miss on %h sent no AXI read", round, x));

      // Dirty under the fill, then the set is filled
      env.store_word(writer, 2, 2, x + 48'h40, value);
      release_flag(env, writer, 2, 2, flag, round);
      if (env.axi.read_lines.exists(x >> LineOffW)) filled_under_read++;
      fill_set(env, filler, 1, x, ways == 1 ? 2 : 24);
      env.cu[reader].wait_done(miss);
      env.axi.latency_min = latency_min;
      env.axi.latency_max = latency_max;

      wait_flag(env, observer, 4, 4, flag, round);
      expect_load(env, observer, 4, 4, x + 48'h40, value, $sformatf(
                  "round %0d line evicted under its fill", round));
    end
    if (filled_under_read == 0)
      tb_error("no set was filled while the fill of its line was in flight");
    tb_note($sformatf("%0d rounds filled the set under the fill", filled_under_read));
    device_read_back(env);
  endtask
endclass

// A line written back, written again and evicted again while the first
// write-back waits for its response: two writes of it never overlap at AXI,
// and a read of it meanwhile does not overlap the write either
class test_model_second_writeback extends tb_model_test;
  int ways;
  int second_under_first;

  function new(int ways);
    this.ways = ways;
  endfunction

  task run(tb_env env);
    int filler = 0, reader = 1 % env.num_cu, rewriter = 2 % env.num_cu, observer = 3 % env.num_cu;
    int latency_min, latency_max;
    logic [15:0] way = 16'h0001 << urange(0, 15);
    max_cycles = 4000000;
    start_watch(env);
    random_backpressure(env, 20, 80);
    latency_min = env.axi.latency_min;
    latency_max = env.axi.latency_max;
    if (ways == 1) begin
      set_ways(env, 1, way);
      set_ways(env, 2, way);
    end
    for (int round = 1; round <= 8; round++) begin
      baddr_t x = place(urange(0, env.num_slice - 1), urange(0, 127), 'h4400 + round);
      baddr_t flags[2];
      logic [31:0] first = next_value(8'h51), second = next_value(8'h52);
      bit evicted;
      int writes_before;
      flags[0] = place(0, 9, 'h4F30) + 4 * round;
      flags[1] = place(0, 9, 'h4F31) + 4 * round;

      // First write-back, held at B
      env.store_word(filler, 1, 1, x + 48'h10, first);
      release_flag(env, filler, 1, 1, flags[0], round);
      long_memory(env, 1500);
      writes_before = writes_of(x);
      evict(env, filler, 1, x, ways == 1 ? 1 : 8, 80, evicted);
      if (!evicted) tb_error($sformatf("round %0d: line %h never written back", round, x));

      // Written and read again while that write-back is outstanding
      env.store_word(rewriter, 2, 2, x + 48'h50, second);
      release_flag(env, rewriter, 2, 2, flags[1], round);
      env.cu[reader].issue(one_lane(env, reader, 3, 3, OP_LOAD, x + 48'h10));
      if (env.axi.write_lines.exists(x >> LineOffW)) second_under_first++;
      evict(env, filler, 1, x, ways == 1 ? 1 : 8, 80, evicted);
      for (int waited = 0; waited < 4000 && writes_of(x) < writes_before + 2; waited++)
      env.cycles(1);
      if (writes_of(x) < writes_before + 2)
        tb_error($sformatf("round %0d: line %h not written back a second time", round, x));
      env.axi.latency_min = latency_min;
      env.axi.latency_max = latency_max;

      wait_flag(env, observer, 4, 4, flags[0], round);
      wait_flag(env, observer, 4, 4, flags[1], round);
      expect_load(env, observer, 4, 4, x + 48'h10, first, $sformatf("round %0d first write", round
                  ));
      expect_load(env, observer, 4, 4, x + 48'h50, second, $sformatf("round %0d second write", round
                  ));
      env.wait_idle();
    end
    if (second_under_first == 0)
      tb_error("no line was written again while its first write-back was outstanding");
    tb_note($sformatf("%0d rounds wrote the line again under its write-back", second_under_first));
    device_read_back(env);
  endtask
endclass

// Reset at full size while a host invalidation waits for a write-back held
// at B, with traffic on every CU; every ready output must rise together and
// take an access in its first cycle, and the flow must work again afterwards
class test_model_reset_writeback extends tb_model_test;
  test_reset_mid_traffic steps = new();
  int abandoned;

  task automatic held_writeback(tb_env env, baddr_t x, logic [31:0] value, int wave);
    set_ways(env, 1, 16'h0001 << urange(0, 15));
    env.store_word(0, 1, wave, x, value);
    env.fence(0, 1, wave, 1'b1, 1'b0, SCOPE_DEVICE);
    released[x>>LineOffW][x] = value;
    long_memory(env, 1500);
    fill_set(env, 0, 1, x, 1);
  endtask

  task run(tb_env env);
    int reader = 1 % env.num_cu;
    int latency_min, latency_max;
    baddr_t flag;
    max_cycles = 3000000;
    start_watch(env);
    random_backpressure(env, 20, 80);
    latency_min = env.axi.latency_min;
    latency_max = env.axi.latency_max;
    flag = place(0, 10, 'h4F40);
    steps.check_first_cycle(env, cycle - 1);
    for (int round = 1; round <= 3; round++) begin
      baddr_t x = place(urange(0, env.num_slice - 1), urange(0, 127), 'h4500 + round);
      baddr_t y = place(urange(0, env.num_slice - 1), urange(0, 127), 'h4580 + round);
      logic [31:0] value = next_value(8'h61), actual;
      logic [63:0] host_value = {next_value(8'h62), next_value(8'h63)};
      int id;

      held_writeback(env, x, value, 10 + round);
      env.host.invalidate(x >> LineOffW, id);
      checked_line[id] = x >> LineOffW;
      fork
        begin
          for (int cu_index = 0; cu_index < env.num_cu; cu_index++) begin
            automatic int cu_copy = cu_index;
            automatic int wave_copy = 30 + round;
            fork
              steps.traffic(env, cu_copy, wave_copy, 48'hC000_0000 + baddr_t'(round) * 48'h1_0000);
            join_none
          end
          env.cycles(urange(20, 600));
          disable fork;
        end
      join

      // Reset with the block and its AXI slaves; the held write-back and the
      // invalidation are abandoned
      tb_top.rst_n = 1'b0;
      in_reset = 1'b1;
      #1;
      steps.check_quiet(env, "right after reset assertion");
      steps.abandon(env);
      abandoned += checked_line.size();
      checked_line.delete();
      released.delete();
      repeat (urange(
          3, 30
      )) begin
        env.cycles(1);
        #8;
        steps.check_quiet(env, "during reset");
      end
      for (int offset = 0; offset < 4; offset++) actual[8*offset+:8] = env.store.read(x + offset);
      if (actual != value && actual != env.model.init_word(x))
        tb_error($sformatf(
                 "round %0d: word %h holds %h after reset, neither old %h nor new %h",
                 round,
                 x,
                 actual,
                 env.model.init_word(
                     x
                 ),
                 value
                 ));
      env.axi.latency_min = latency_min;
      env.axi.latency_max = latency_max;
      @(posedge env.host_vif.clk);
      #2;
      tb_top.rst_n = 1'b1;
      in_reset = 1'b0;
      @(posedge env.host_vif.clk);
      steps.check_first_cycle(env, cycle - 1);

      // The same flow after reset, on fresh lines and wavefronts
      held_writeback(env, y, value, 20 + round);
      host_release(env, y + 48'h8, host_value);
      env.axi.latency_min = latency_min;
      env.axi.latency_max = latency_max;
      host_release(env, flag, round);
      acquire_host_flag(env, reader, 2, 20 + round, flag, round);
      expect_load(env, reader, 2, 20 + round, y + 48'h8, host_value, $sformatf(
                  "round %0d host data after reset", round), SIZE_8B);
    end
    if (abandoned == 0) tb_error("no host invalidation was outstanding at a reset");
    tb_note($sformatf(
            "%0d acknowledgments checked, %0d invalidations abandoned", acks_checked, abandoned));
    env.wait_idle();
  endtask
endclass

function automatic tb_test create_model_test(string name);
  case (name)
    "model_hinv_writeback": begin
      test_model_hinv_writeback test = new(1);
      return test;
    end
    "model_hinv_writeback_full_set": begin
      test_model_hinv_writeback test = new(16);
      return test;
    end
    "model_hinv_backinval": begin
      test_model_hinv_backinval test = new();
      return test;
    end
    "model_back_to_back": begin
      test_model_back_to_back test = new();
      return test;
    end
    "model_evict_during_fill": begin
      test_model_evict_during_fill test = new(1);
      return test;
    end
    "model_evict_during_fill_full_set": begin
      test_model_evict_during_fill test = new(16);
      return test;
    end
    "model_second_writeback": begin
      test_model_second_writeback test = new(1);
      return test;
    end
    "model_reset_writeback": begin
      test_model_reset_writeback test = new();
      return test;
    end
    "model_second_writeback_full_set": begin
      test_model_second_writeback test = new(16);
      return test;
    end
    default: return null;
  endcase
endfunction
