// Range operations under traffic, and victims of a walking context

// Victim write-backs of a context's data that a slice allocates while that
// context's system-release walk runs, counted by tb_top from the slices
int unsigned walk_victims[NumCtx];
bit walk_victim_lines[baddr_t];

// Cycles in which a device or system release waited at the coalescer while an
// older store of its context was still in P1, counted by tb_top from the L1s
int unsigned release_behind_store;

// Range flush requests that found the context's lines in an L1 write cache,
// counted by tb_top
int unsigned range_l1_dirty;

// Contexts and sizes of the tests below
localparam int RangeOwner = 6;
localparam int RangeOther = 9;
localparam int RangeReader = 3;
localparam int RangeLines = 24;
localparam int RangeQuietLines = 4;
localparam int WalkReleaser = 5;
localparam int WalkEvictor = 8;

virtual class tb_range_test extends tb_review_test;
  task automatic program_range(tb_env env, baddr_t base, baddr_t limit);
    write_register(env, 16'h0020, base[31:0]);
    write_register(env, 16'h0024, 32'(base[47:32]));
    write_register(env, 16'h0028, limit[31:0]);
    write_register(env, 16'h002C, 32'(limit[47:32]));
  endtask

  task automatic start_range(tb_env env, int ctx, int op);
    write_register(env, 16'h0030, 32'h0001_0000 | (op << 8) | ctx);
  endtask

  // Slice hash of the design, folded from the line address
  static function int slice_of_addr(tb_env env, baddr_t addr);
    int bits = $clog2(env.num_slice);
    baddr_t line = addr >> LineOffW;
    int slice = 0;
    for (int position = 0; position < LineAddrW; position += bits)
    slice ^= int'((line >> position) & ((48'd1 << bits) - 1));
    return slice;
  endfunction

  // Lines of the L2 set of base in one slice, with other tags
  static function void set_in_slice(tb_env env, baddr_t base, int slice, int count, ref baddr_t lines[$]);
    lines.delete();
    for (int step = 0; lines.size() < count; step++) begin
      baddr_t candidate = base + (baddr_t'(step) << 17);
      if (slice_of_addr(env, candidate) == slice) lines.push_back(candidate);
    end
  endfunction
endclass

// Flush, invalidate or both while the flushing context and another one keep
// loading and storing in the range. Every load is checked by the model. When
// BUSY clears, memory must hold the flushing context's stores that its
// device-scope release covered before the start (or a store racing them), and
// lines that were only read before the start must be gone from every cache.
class test_range_traffic extends tb_range_test;
  bit stop;
  longint start_cycle;
  longint last_busy_cycle;
  int during_same;
  int during_other;
  int flush_writebacks;
  tb_event traffic[$];

  task automatic traffic_thread(tb_env env, int cu_index, int ctx, int wave, baddr_t base);
    while (!stop) begin
      baddr_t addr = base + urange(RangeQuietLines, RangeLines - 1) * 48'h80 + urange(0, 31) * 4;
      tb_event event_;
      if (chance(50)) begin
        event_ = one_lane(env, cu_index, ctx, wave, OP_STORE, addr, next_value(8'hE0 + ctx));
      end else if (chance(10)) begin
        event_ = one_lane(env, cu_index, ctx, wave, OP_STORE, addr, next_value(8'hE0 + ctx), SIZE_4B, 1'b0, 1'b1,
                          SCOPE_DEVICE);
      end else begin
        event_ = one_lane(env, cu_index, ctx, wave, OP_LOAD, addr);
      end
      env.cu[cu_index].exec(event_);
      traffic.push_back(event_);
      env.cycles(urange(0, 6));
    end
  endtask

  // Memory holds each covered store, or a store that is not older than it
  task automatic check_flushed(tb_env env, tb_event covered[$], int round);
    foreach (covered[index]) begin
      tb_event stored = covered[index];
      baddr_t word = stored.addr[stored.first_lane()];
      logic [31:0] actual;
      bit found = 1'b0;
      for (int offset = 0; offset < 4; offset++) actual[8*offset+:8] = env.store.read(word + offset);
      foreach (env.model.writes[word][entry]) begin
        tb_write write = env.model.writes[word][entry];
        if (!write.event_.writes[write.lane]) continue;
        if (write.event_ != stored && tb_model::write_before(write.event_, stored)) continue;
        if (env.model.word_value(write, word) == actual) found = 1'b1;
      end
      if (!found)
        tb_error($sformatf("range round %0d: memory word %h holds %h after the flush, not %h or a newer store",
                           round, word, actual, stored.wdata[stored.first_lane()][31:0]));
    end
  endtask

  task run(tb_env env);
    int same_cu = 2 % env.num_cu;
    int other_cu = 3 % env.num_cu;
    int reader_cu = 1 % env.num_cu;
    max_cycles = 4000000;
    random_backpressure(env, 50, 300);
    write_register(env, 16'h0008, 32'h2);
    for (int round = 1; round <= 9; round++) begin
      baddr_t base = 48'hB200_0000 + baddr_t'(round) * 48'h10_0000 + baddr_t'(urange(0, 7)) * 48'h80;
      baddr_t limit;
      int op = (round - 1) % 3 + 1;
      tb_event covered[$];
      logic [63:0] quiet_value[RangeQuietLines];
      logic [31:0] status;
      longint writes_before;
      int remaining = 2;
      stop = 1'b0;
      traffic.delete();

      // Rounds 4 and 5 wrap from set 127 to set 0, and from round 7 on the
      // range reaches every set of every slice
      if (round == 4 || round == 5) base += baddr_t'(126) << 10;
      limit = base + (RangeLines - 1) * 48'h80;
      if (round >= 7) limit = base + 48'h3F_FF80;

      // Dirty data of both contexts in the L2, and quiet lines in a read cache
      for (int line = RangeQuietLines; line < RangeLines; line++) begin
        if (chance(70)) begin
          tb_event event_ = one_lane(env, 0, RangeOwner, 0, OP_STORE, base + line * 48'h80 + urange(0, 15) * 4,
                                     next_value(8'hE1));
          env.cu[0].issue(event_);
          covered.push_back(event_);
        end
        if (chance(40)) env.store_word(other_cu, RangeOther, 0, base + line * 48'h80 + urange(16, 31) * 4, next_value(8'hE2));
      end
      env.fence(0, RangeOwner, 0, 1'b1, 1'b0, SCOPE_DEVICE);
      env.fence(other_cu, RangeOther, 0, 1'b1, 1'b0, SCOPE_DEVICE);
      for (int line = 0; line < RangeQuietLines; line++) env.load(reader_cu, RangeReader, 0, base + line * 48'h80, quiet_value[line]);

      // Start, with both contexts working in the range
      program_range(env, base, limit);
      writes_before = env.axi.write_bursts;
      fork
        begin
          traffic_thread(env, same_cu, RangeOwner, 1, base);
          remaining--;
        end
        begin
          traffic_thread(env, other_cu, RangeOther, 1, base);
          remaining--;
        end
      join_none
      env.cycles(urange(0, 20));
      start_range(env, RangeOwner, op);
      start_cycle = cycle;
      do begin
        read_register(env, 16'h0034, status);
        if (status[0]) last_busy_cycle = cycle;
        if (cycle - start_cycle > 100000) begin
          tb_error($sformatf("range round %0d: still busy after 100000 cycles", round));
          break;
        end
      end while (status[0]);
      stop = 1'b1;
      if (status[1]) tb_error($sformatf("range round %0d: ERROR set without a write error", round));
      expect_register(env, 16'h000C, 32'h2, $sformatf("IRQ_STATUS after range round %0d", round));
      write_register(env, 16'h000C, 32'h2);
      if (op[0]) begin
        if (covered.size() != 0 && env.axi.write_bursts == writes_before)
          tb_error($sformatf("range round %0d: the flush wrote nothing back", round));
        flush_writebacks += env.axi.write_bursts - writes_before;
        check_flushed(env, covered, round);
      end
      foreach (traffic[index]) begin
        if (traffic[index].issue_cycle > start_cycle && traffic[index].done_cycle < last_busy_cycle) begin
          if (traffic[index].thread.ctx == RangeOwner) during_same++;
          else during_other++;
        end
      end
      while (remaining != 0) env.cycles(1);

      // Quiet lines were clean, so an invalidation must have dropped them from
      // the L2 and from the reader's read cache: the next load sees memory
      if (op[1]) begin
        env.cycles(33);
        for (int line = 0; line < RangeQuietLines; line++) begin
          logic [63:0] fresh = {next_value(8'hE3), next_value(8'hE4)};
          void'(env.model.host_write(base + line * 48'h80, fresh, cycle));
          expect_load(env, reader_cu, RangeReader, 0, base + line * 48'h80, fresh, $sformatf(
                      "range round %0d quiet line %0d after the invalidation", round, line), SIZE_8B);
        end
      end
    end
    write_register(env, 16'h0008, 32'h0);
    $display("range traffic: %0d requests of the flushing context and %0d of another inside the walk, %0d write-backs",
             during_same, during_other, flush_writebacks);
    if (during_same == 0) tb_error("no request of the flushing context completed while a range operation ran");
    if (during_other == 0) tb_error("no request of another context completed while a range operation ran");
    finish(env);
  endtask
endclass

// SR-1: while context c's system release walks, another context's misses
// evict a line dirty for c into the write-back buffer. The release must wait
// for that write, so the host reads c's data from memory right after it.
class test_review_sr1 extends tb_range_test;
  // AXI writes by port and ID while open, and their cycles once answered
  baddr_t open_line[int];
  longint open_aw[int];
  longint answered_aw[baddr_t][$];
  longint answered_b[baddr_t][$];
  int aw_seen[baddr_t];
  bit armed[baddr_t];
  bit round_over;

  task automatic watch_writes(tb_env env);
    forever begin
      @(posedge env.host_vif.clk);
      #9;
      foreach (env.axi_vif[port]) begin
        if (env.axi_vif[port].b_valid === 1'b1 && env.axi_vif[port].b_ready === 1'b1) begin
          int key = port * 256 + int'(env.axi_vif[port].b.id);
          if (open_line.exists(key)) begin
            answered_aw[open_line[key]].push_back(open_aw[key]);
            answered_b[open_line[key]].push_back(cycle);
            open_line.delete(key);
          end
        end
        if (env.axi_vif[port].aw_valid === 1'b1 && env.axi_vif[port].aw_ready === 1'b1) begin
          int key = port * 256 + int'(env.axi_vif[port].aw.id);
          baddr_t line = env.axi_vif[port].aw.addr >> LineOffW;
          open_line[key] = line;
          open_aw[key] = cycle;
          aw_seen[line] = aw_seen.exists(line) ? aw_seen[line] + 1 : 1;
        end
      end
    end
  endtask

  // Every write of the line sent before the release responded had its
  // response by then
  function void check_answered(baddr_t line, longint done, int round);
    foreach (open_line[key])
    if (open_line[key] == line && open_aw[key] < done)
      tb_error($sformatf("SR-1 round %0d: the release responded at cycle %0d before the write of line %h sent at %0d",
                         round, done, line << LineOffW, open_aw[key]));
    if (answered_aw.exists(line))
      foreach (answered_aw[line][index])
      if (answered_aw[line][index] < done && answered_b[line][index] > done)
        tb_error($sformatf("SR-1 round %0d: the release responded at cycle %0d before the write of line %h got its response at %0d",
                           round, done, line << LineOffW, answered_b[line][index]));
  endfunction

  // Once the first write-back of a victim has left for memory, the line's
  // next write address is held at the port. That write is the eviction or
  // the walk's own write-back, and a release that does not wait for it
  // responds while memory still holds the first write's data.
  task automatic hold_next_write(tb_env env, baddr_t line, int seen);
    while ((aw_seen.exists(line) ? aw_seen[line] : 0) == seen && !round_over) env.cycles(1);
    if (round_over) return;
    env.axi.aw_hold[line] = -1;
    armed[line] = 1'b1;
  endtask

  task run(tb_env env);
    int evict_cu = 1 % env.num_cu;
    int caught = 0;
    int held = 0;
    max_cycles = 6000000;
    random_backpressure(env, 20, 100);
    env.axi.latency_min = 300;
    env.axi.latency_max = 400;
    env.axi.aw_hold_cycles = 1500;
    fork
      watch_writes(env);
    join_none
    for (int round = 1; round <= 8; round++) begin
      // The victim lines sit in the last set, which the walk visits last.
      // The walk first steps through 60 sets of the same slice whose lines
      // a range flush has already cleaned, because their dirty-set bits stay.
      baddr_t victim_base = 48'hC000_0000 + baddr_t'(round) * 48'h100_0000 + (baddr_t'(127) << 10);
      baddr_t set_lines[$];
      baddr_t victims[$];
      logic [31:0] values[baddr_t];
      logic [31:0] status;
      int remaining = 1;
      tb_event system_fence;
      set_in_slice(env, victim_base, slice_of_addr(env, victim_base), 28, set_lines);
      for (int index = 0; index < 4; index++) victims.push_back(set_lines[index]);
      foreach (victims[index]) env.store_word(0, WalkReleaser, 0, victims[index] + 48'h20, next_value(8'hF1));
      for (int set = 0; set < 60; set++) begin
        baddr_t other[$];
        set_in_slice(env, 48'hC080_0000 + baddr_t'(round) * 48'h100_0000 + (baddr_t'(set) << 10),
                     slice_of_addr(env, victim_base), 1, other);
        env.store_word(0, WalkReleaser, 0, other[0], next_value(8'hF2));
      end
      env.fence(0, WalkReleaser, 0, 1'b1, 1'b0, SCOPE_DEVICE);
      program_range(env, 48'hC080_0000 + baddr_t'(round) * 48'h100_0000,
                    48'hC080_0000 + baddr_t'(round) * 48'h100_0000 + 48'h1F_FF80);
      start_range(env, WalkReleaser, 1);
      do read_register(env, 16'h0034, status); while (status[0]);

      // A range flush puts a first write-back of each victim in flight, and
      // the context dirties the victims again, so an eviction of a victim
      // waits in the buffer for that first write's response
      program_range(env, victims[0], victims[3]);
      round_over = 1'b0;
      foreach (victims[index]) begin
        automatic baddr_t line = victims[index] >> LineOffW;
        automatic int seen = aw_seen.exists(line) ? aw_seen[line] : 0;
        fork
          hold_next_write(env, line, seen);
        join_none
      end
      start_range(env, WalkReleaser, 1);
      foreach (victims[index]) begin
        values[victims[index]] = next_value(8'hF3);
        env.store_word(0, WalkReleaser, 0, victims[index] + 48'h20, values[victims[index]]);
      end
      env.fence(0, WalkReleaser, 0, 1'b1, 1'b0, SCOPE_DEVICE);
      walk_victim_lines.delete();

      // Misses of another context to the victims' set while the walk runs
      fork
        begin
          tb_event event_ = env.make(evict_cu, WalkEvictor, 0, OP_LOAD);
          env.cycles(urange(0, 30));
          for (int index = 4; index < 28; index++) env.add_lane(event_, index, set_lines[index]);
          env.cu[evict_cu].exec(event_);
          remaining--;
        end
      join_none
      system_fence = env.make(0, WalkReleaser, 0, OP_FENCE);
      system_fence.pred = '{r: 1'b1, w: 1'b1};
      system_fence.succ = '{r: 1'b0, w: 1'b1};
      system_fence.scope = SCOPE_SYSTEM;
      env.cu[0].exec(system_fence);

      // The host reads memory once the release has responded
      foreach (victims[index]) begin
        logic [31:0] memory;
        baddr_t word = victims[index] + 48'h20;
        for (int offset = 0; offset < 4; offset++) memory[8*offset+:8] = env.store.read(word + offset);
        if (memory !== values[victims[index]])
          tb_error($sformatf("SR-1 round %0d: host reads %h at %h after the system release, expected %h", round,
                             memory, word, values[victims[index]]));
        if (walk_victim_lines.exists(victims[index] >> LineOffW)) begin
          caught++;
          if (armed.exists(victims[index] >> LineOffW)
              && !(env.axi.aw_hold.exists(victims[index] >> LineOffW) && env.axi.aw_hold[victims[index] >> LineOffW] < 0))
            held++;
          check_answered(victims[index] >> LineOffW, system_fence.done_cycle, round);
        end
      end
      while (remaining != 0) env.cycles(1);
      do read_register(env, 16'h0034, status); while (status[0]);
      round_over = 1'b1;
      env.cycles(1);
      foreach (victims[index])
        if (env.axi.aw_hold.exists(victims[index] >> LineOffW) && env.axi.aw_hold[victims[index] >> LineOffW] < 0)
          env.axi.aw_hold.delete(victims[index] >> LineOffW);
    end
    env.axi.latency_min = 20;
    env.axi.latency_max = 100;
    $display("SR-1: %0d victim lines of the releasing context evicted during its walk, %0d of them with the write held at the port, %0d victim write-backs in all",
             caught, held, walk_victims[WalkReleaser]);
    if (caught == 0) tb_error("SR-1: no victim line was evicted into the write-back buffer while the walk ran");
    finish(env);
  endtask
endclass

// A burst of stores, longer than the context's share of the write cache in
// the first 12 rounds and of one to four lines in the last 12, is followed
// one cycle later by a device-scope fence. Once the fence responds,
// a range flush over the stored lines must find every store in the L2, so
// memory holds them all when BUSY clears.
class test_range_store_fence extends tb_range_test;
  task run(tb_env env);
    int caught = 0;
    max_cycles = 2000000;
    write_register(env, 16'h0008, 32'h2);
    for (int round = 1; round <= 24; round++) begin
      baddr_t base = 48'hB400_0000 + baddr_t'(round) * 48'h10_0000 + baddr_t'(urange(0, 7)) * 48'h80;
      int count = (round <= 12) ? urange(WcCtxCap, WcCtxCap + 12) : urange(1, 4);
      int unsigned held_before = release_behind_store;
      tb_event stores[$];
      logic [31:0] status;
      longint start_cycle;

      // Stores back to back, then the fence right behind the last one. The
      // CU queues the whole burst and never idles, so that the fence can
      // transfer in the cycle after the last store.
      env.cu[0].idle_percent = 0;
      env.cu[0].max_per_thread = 64;
      for (int line = 0; line < count; line++) begin
        tb_event event_ = one_lane(env, 0, RangeOwner, 0, OP_STORE, base + line * 48'h80 + urange(0, 31) * 4,
                                   next_value(8'hE5));
        env.cu[0].issue(event_);
        stores.push_back(event_);
      end
      env.fence(0, RangeOwner, 0, 1'b1, 1'b0, SCOPE_DEVICE);
      env.cu[0].idle_percent = 10;
      env.cu[0].max_per_thread = 16;
      if (release_behind_store != held_before) caught++;

      // Flush the stored lines and read memory
      program_range(env, base, base + (count - 1) * 48'h80);
      start_range(env, RangeOwner, 1);
      start_cycle = cycle;
      do begin
        read_register(env, 16'h0034, status);
        if (cycle - start_cycle > 100000) begin
          tb_error($sformatf("store-fence round %0d: still busy after 100000 cycles", round));
          break;
        end
      end while (status[0]);
      if (status[1]) tb_error($sformatf("store-fence round %0d: ERROR set without a write error", round));
      expect_register(env, 16'h000C, 32'h2, $sformatf("IRQ_STATUS after store-fence round %0d", round));
      write_register(env, 16'h000C, 32'h2);
      foreach (stores[index]) begin
        baddr_t word = stores[index].addr[stores[index].first_lane()];
        logic [31:0] expected = stores[index].wdata[stores[index].first_lane()][31:0];
        logic [31:0] actual;
        for (int offset = 0; offset < 4; offset++) actual[8*offset+:8] = env.store.read(word + offset);
        if (actual != expected)
          tb_error($sformatf("store-fence round %0d: memory word %h holds %h after the flush, not %h (store %0d of %0d)",
                             round, word, actual, expected, index + 1, count));
      end
    end
    write_register(env, 16'h0008, 32'h0);
    $display("store-fence: %0d of 24 fences waited behind a store in P1, %0d cycles in all", caught,
             release_behind_store);
    if (caught == 0) tb_error("no device-scope fence waited behind an older store in P1");
    finish(env);
  endtask
endclass

// Stores with no fence after them are still in the L1 write cache when a
// range flush starts. The flush must write them back through the slices, so
// memory holds every one of them when BUSY clears.
class test_range_l1_flush extends tb_range_test;
  task run(tb_env env);
    int caught = 0;
    max_cycles = 2000000;
    write_register(env, 16'h0008, 32'h2);
    for (int round = 1; round <= 10; round++) begin
      baddr_t base = 48'hB600_0000 + baddr_t'(round) * 48'h10_0000 + baddr_t'(urange(0, 7)) * 48'h80;
      int count = urange(1, 12);
      int cu_index = round % env.num_cu;
      int op = chance(50) ? 1 : 3;
      int unsigned dirty_before = range_l1_dirty;
      tb_event stores[$];
      logic [31:0] status;
      longint start_cycle;

      for (int line = 0; line < count; line++) begin
        tb_event event_ = one_lane(env, cu_index, RangeOwner, 0, OP_STORE,
                                   base + line * 48'h80 + urange(0, 31) * 4, next_value(8'hE6));
        env.cu[cu_index].exec(event_);
        stores.push_back(event_);
      end

      program_range(env, base, base + (count - 1) * 48'h80);
      start_range(env, RangeOwner, op);
      start_cycle = cycle;
      do begin
        read_register(env, 16'h0034, status);
        if (cycle - start_cycle > 100000) begin
          tb_error($sformatf("L1 flush round %0d: still busy after 100000 cycles", round));
          break;
        end
      end while (status[0]);
      if (range_l1_dirty != dirty_before) caught++;
      if (status[1]) tb_error($sformatf("L1 flush round %0d: ERROR set without a write error", round));
      expect_register(env, 16'h000C, 32'h2, $sformatf("IRQ_STATUS after L1 flush round %0d", round));
      write_register(env, 16'h000C, 32'h2);
      foreach (stores[index]) begin
        baddr_t word = stores[index].addr[stores[index].first_lane()];
        logic [31:0] expected = stores[index].wdata[stores[index].first_lane()][31:0];
        logic [31:0] actual;
        for (int offset = 0; offset < 4; offset++) actual[8*offset+:8] = env.store.read(word + offset);
        if (actual != expected)
          tb_error($sformatf("L1 flush round %0d: memory word %h holds %h after the flush, not %h", round, word,
                             actual, expected));
      end
    end
    write_register(env, 16'h0008, 32'h0);
    $display("L1 flush: %0d of 10 flushes found the context's lines in an L1 write cache", caught);
    if (caught == 0) tb_error("no range flush found the context's lines in an L1 write cache");
    finish(env);
  endtask
endclass

function automatic tb_test create_range_test(string name);
  case (name)
    "range_traffic": begin
      test_range_traffic test = new();
      return test;
    end
    "range_l1_flush": begin
      test_range_l1_flush test = new();
      return test;
    end
    "range_store_fence": begin
      test_range_store_fence test = new();
      return test;
    end
    "review_sr1_victim_during_walk": begin
      test_review_sr1 test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
