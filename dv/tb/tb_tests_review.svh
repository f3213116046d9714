// Design-review findings, required corner cases and resets

// Cycles in which a fill that did not install found its line in an L1's read
// cache and cleared it, by CU and line, from tb_cov_points.svh
longint unsigned fill_drop_cycle[longint unsigned][$];

virtual class tb_review_test extends tb_directed_test;
  int unsigned serial;

  // Scrambled, so that stores rarely share a byte value and a stale byte
  // cannot pass for a new one
  function logic [31:0] next_value(int tag);
    logic [31:0] mixed;
    serial++;
    mixed = serial * 32'h9E37_79B1;
    return {8'(tag) ^ mixed[31:24], mixed[23:0]};
  endfunction

  task automatic set_mode(tb_env env, int ctx, int mode);
    write_register(env, context_register(ctx, 0), mode);
  endtask

  task automatic release_flag(tb_env env, int cu_index, int ctx, int wave, baddr_t flag, logic [31:0] value,
                              scope_e scope = SCOPE_DEVICE);
    env.cu[cu_index].exec(one_lane(env, cu_index, ctx, wave, OP_STORE, flag, value, SIZE_4B, 1'b0, 1'b1, scope));
  endtask

  // Lines that share a slice, an L2 set and an L1 set with the line at base
  static function baddr_t same_set(baddr_t base, int index);
    return base + (baddr_t'(index) << 19) + (baddr_t'(index) << 22);
  endfunction

  task automatic finish(tb_env env);
    device_read_back(env);
  endtask

  // Evidence that the race of a test took place
  int evidence[string];

  function void count_evidence(string what, int amount = 1);
    if (!evidence.exists(what)) evidence[what] = 0;
    evidence[what] += amount;
  endfunction

  // Prints the count and fails when the race happened too rarely
  function void require_evidence(string what, int minimum);
    int seen = evidence.exists(what) ? evidence[what] : 0;
    tb_note($sformatf("evidence: %s, %0d times (at least %0d needed)", what, seen, minimum));
    if (seen < minimum) tb_error($sformatf("%s happened %0d times, fewer than the %0d the test needs", what, seen, minimum));
  endfunction

  static function bit axi_reading(tb_env env, baddr_t addr);
    return env.axi.read_lines.exists(addr >> LineOffW);
  endfunction

  static function bit axi_writing(tb_env env, baddr_t addr);
    return env.axi.write_lines.exists(addr >> LineOffW);
  endfunction

  // Issues an instruction, synchronizing ones included, and returns once it
  // has transferred on the CU port
  task automatic send(tb_env env, int cu_index, tb_event event_);
    fork
      env.cu[cu_index].issue(event_);
    join_none
    while (event_.issue_cycle < 0) env.cycles(1);
  endtask

  // Returns once the host port has taken the invalidation
  task automatic wait_accepted(tb_env env, int id);
    while (env.host.sent_cycle.exists(id) && env.host.sent_cycle[id] < 0) env.cycles(1);
  endtask

  // Starts an invalidation of the lines from first to last, which probes
  // every L1 holding one of them
  task automatic invalidate_range(tb_env env, baddr_t first, baddr_t last);
    write_register(env, 16'h0020, first[31:0]);
    write_register(env, 16'h0024, 32'(first[47:32]));
    write_register(env, 16'h0028, last[31:0]);
    write_register(env, 16'h002C, 32'(last[47:32]));
    write_register(env, 16'h0030, 32'h0001_0200);
  endtask

  task automatic wait_range_done(tb_env env);
    logic [31:0] status;
    int polls = 0;
    do begin
      read_register(env, 16'h0034, status);
      polls++;
    end while (status[0] && polls < 100000);
    if (status[0]) tb_error("range invalidation still busy after 100000 polls");
  endtask

  static function bit overlaps(tb_event event_, longint first, longint last);
    return event_.issue_cycle >= 0 && event_.issue_cycle <= last && (!event_.done || event_.done_cycle >= first);
  endfunction
endclass

// DR-2: a read of another context on the writer's CU must not install data
// older than the writer's write-through
class test_review_dr2 extends tb_review_test;
  int mode;
  bit atomic;

  function new(int mode, bit atomic);
    this.mode   = mode;
    this.atomic = atomic;
  endfunction

  task run(tb_env env);
    int cu_index = 0;
    max_cycles = 2000000;
    random_backpressure(env, 50, 300);
    if (mode != 0) set_mode(env, 1, mode);
    for (int round = 1; round <= 16; round++) begin
      baddr_t x = 48'hA000_0000 + baddr_t'(round) * 48'h2080 + urange(0, 31) * 4;
      baddr_t flag = 48'hA100_0000 + baddr_t'(round % 4) * 48'h80;
      logic [31:0] value = next_value(8'hD2);
      logic [63:0] old_value;
      int remaining = 2;
      tb_event write, flag_release, loads[$];
      env.load(cu_index, 2, 1, x, old_value);
      fork
        begin
          env.cycles(urange(0, 40));
          if (atomic) begin
            write = env.make(cu_index, 1, 0, OP_ATOMIC);
            write.amo   = AMO_SWAP;
            write.scope = SCOPE_DEVICE;
            env.add_lane(write, urange(0, 31), x, value);
          end else write = one_lane(env, cu_index, 1, 0, OP_STORE, x, value);
          env.cu[cu_index].exec(write);
          flag_release = one_lane(env, cu_index, 1, 0, OP_STORE, flag, round, SIZE_4B, 1'b0, 1'b1, SCOPE_DEVICE);
          env.cu[cu_index].exec(flag_release);
          expect_load(env, cu_index, 1, 0, x, value, $sformatf("DR-2 round %0d writer reads its own data", round));
          env.cycles(urange(0, 30));
          expect_load(env, cu_index, 1, 0, x, value, $sformatf("DR-2 round %0d writer reads again", round));
          remaining--;
        end
        begin
          repeat (urange(
              10, 30
          )) begin
            tb_event seen = one_lane(env, cu_index, 2, 1, OP_LOAD, x);
            loads.push_back(seen);
            env.cu[cu_index].exec(seen);
            env.cycles(urange(0, 8));
          end
          remaining--;
        end
      join_none
      while (remaining != 0) env.cycles(1);

      // The other context's read of X was in flight while X was written
      // through: by the release in release-tracked mode, by the store itself
      // in write-through mode, and by the atomic at the L2
      begin
        longint first = (!atomic && mode == 0) ? flag_release.issue_cycle : write.issue_cycle;
        longint last = atomic ? write.done_cycle : flag_release.done_cycle;
        foreach (loads[index])
          if (overlaps(loads[index], first, last)) begin
            count_evidence("read of the other context in flight across the write-through of X");
            break;
          end
      end
      wait_flag(env, cu_index, 2, 1, flag, round);
      expect_load(env, cu_index, 2, 1, x, value, $sformatf("DR-2 round %0d other context after acquire", round));
    end
    require_evidence("read of the other context in flight across the write-through of X", 8);
    finish(env);
  endtask
endclass

// DR-4: probes are applied while another context hits every cycle
class test_review_dr4 extends tb_review_test;
  bit stop;
  tb_event hits[$];

  task automatic hitter(tb_env env, int cu_index, int ctx, int wave, baddr_t lines[$]);
    while (!stop) begin
      tb_event event_ = env.make(cu_index, ctx, wave, OP_LOAD);
      baddr_t  line = lines[urange(0, lines.size()-1)];
      for (int lane = 0; lane < NumLane; lane++) env.add_lane(event_, lane, line + lane * 4);
      hits.push_back(event_);
      env.cu[cu_index].issue(event_);
    end
  endtask

  task run(tb_env env);
    int holder = 1 % env.num_cu;
    baddr_t lines[$];
    max_cycles = 2000000;
    random_backpressure(env, 100, 200);
    foreach (env.cu[index]) env.cu[index].idle_percent = 0;
    for (int index = 0; index < 4; index++) lines.push_back(48'hA400_0000 + index * 48'h80);
    foreach (lines[index]) begin
      logic [63:0] value;
      env.load(holder, 3, 0, lines[index], value);
    end
    fork
      hitter(env, holder, 3, 0, lines);
    join_none
    for (int round = 1; round <= 12; round++) begin
      baddr_t x = 48'hA500_0000 + baddr_t'(round % 3) * 48'h1100 + urange(0, 31) * 4;
      baddr_t flag = 48'hA600_0000;
      logic [31:0] value = next_value(8'hD4);
      logic [63:0] seen;
      tb_event flag_release;
      int busy = 0;
      env.load(holder, 4, 1, x, seen);
      env.cycles(urange(0, 50));
      env.store_word(0, 5, 0, x, value);
      flag_release = one_lane(env, 0, 5, 0, OP_STORE, flag, round, SIZE_4B, 1'b0, 1'b1, SCOPE_DEVICE);
      env.cu[0].exec(flag_release);

      // The release responds only once the holder took the probe of X, so
      // hits that transferred inside the release competed with it
      foreach (hits[index])
        if (hits[index].issue_cycle >= flag_release.issue_cycle && hits[index].issue_cycle <= flag_release.done_cycle) busy++;
      while (hits.size() != 0 && hits[0].issue_cycle >= 0 && hits[0].issue_cycle <= flag_release.done_cycle)
        void'(hits.pop_front());
      if (busy * 2 >= flag_release.done_cycle - flag_release.issue_cycle) count_evidence("release whose probe met a hit in at least half its cycles");
      count_evidence("hits transferred inside the writer's release", busy);
      wait_flag(env, holder, 4, 1, flag, round);
      expect_load(env, holder, 4, 1, x, value, $sformatf("DR-4 round %0d holder after acquire", round));
    end
    stop = 1'b1;
    env.wait_idle();
    require_evidence("release whose probe met a hit in at least half its cycles", 12);
    require_evidence("hits transferred inside the writer's release", 12);
    finish(env);
  endtask
endclass

// DR-6: releases while other wavefronts of the context keep storing, in all
// three modes, and five releases of one context outstanding on one CU
class test_review_dr6 extends tb_review_test;
  bit fifth;
  bit stop;
  tb_event stores[int][$];
  tb_event releases[int][$];
  int arrived[int];

  function new(bit fifth);
    this.fifth = fifth;
  endfunction

  task automatic storer(tb_env env, int cu_index, int ctx, int wave, baddr_t base);
    while (!stop) begin
      tb_event event_ = env.make(cu_index, ctx, wave, OP_STORE);
      for (int lane = 0; lane < 4; lane++)
      env.add_lane(event_, lane * 8 + urange(0, 7), base + urange(0, 39) * 48'h80 + lane * 16 + wave * 4, next_value(
                   wave));
      stores[ctx].push_back(event_);
      env.cu[cu_index].issue(event_);
      if (chance(20)) env.cycles(urange(0, 5));
    end
  endtask

  task automatic releaser(tb_env env, int cu_index, int ctx, int wave, int reader_cu, baddr_t data, baddr_t flag,
                          int lines, int rounds);
    for (int round = 1; round <= rounds; round++) begin
      logic [31:0] values[$];
      for (int line = 0; line < lines; line++) begin
        values.push_back(next_value(8'hD6));
        env.store_word(cu_index, ctx, wave, data + line * 48'h80, values[line]);
      end

      // The releasers of a context meet here, so that all five are in flight together
      if (fifth) begin
        arrived[ctx] = arrived.exists(ctx) ? arrived[ctx] + 1 : 1;
        while (arrived[ctx] < 5 * round) env.cycles(1);
      end
      begin
        tb_event flag_release = one_lane(env, cu_index, ctx, wave, OP_STORE, flag, round, SIZE_4B, 1'b0, 1'b1, SCOPE_DEVICE);
        releases[ctx].push_back(flag_release);
        env.cu[cu_index].exec(flag_release);
      end
      wait_flag(env, reader_cu, ctx, wave + 20, flag, round);
      for (int line = 0; line < lines; line++)
      expect_load(env, reader_cu, ctx, wave + 20, data + line * 48'h80, values[line], $sformatf(
                  "DR-6 ctx %0d wave %0d round %0d line %0d", ctx, wave, round, line));
    end
  endtask

  task run(tb_env env);
    int remaining = 0;
    int most = 0;
    max_cycles = 3000000;
    random_backpressure(env, 50, 250);
    for (int mode = 0; mode < 3; mode++) begin
      if (mode != 0) set_mode(env, 2 + mode, mode);
    end
    for (int mode = 0; mode < 3; mode++) begin
      automatic int ctx = 2 + mode;
      automatic int cu_index = mode % env.num_cu;
      automatic int reader_cu = (mode + 1) % env.num_cu;
      automatic baddr_t base = 48'hA800_0000 + baddr_t'(mode) * 48'h10_0000;
      if (!fifth) begin
        for (int wave = 1; wave <= 3; wave++) begin
          automatic int wave_copy = wave;
          fork
            storer(env, cu_index, ctx, wave_copy, base + 48'h8_0000);
          join_none
        end
      end
      for (int wave = 0; wave < (fifth ? 5 : 1); wave++) begin
        automatic int wave_copy = wave;
        remaining++;
        fork
          begin
            releaser(env, cu_index, ctx, wave_copy, reader_cu, base + wave_copy * 48'h4000,
                     base + 48'h4_0000 + wave_copy * 48'h80, fifth ? 2 : 4, fifth ? 6 : 10);
            remaining--;
          end
        join_none
      end
    end
    while (remaining != 0) env.cycles(1);
    stop = 1'b1;
    env.wait_idle();

    // Stores of the other wavefronts that transferred while a release was
    // in flight, and the most releases of one context in flight at once
    foreach (releases[ctx]) begin
      foreach (releases[ctx][index]) begin
        tb_event flag_release = releases[ctx][index];
        int together = 0;
        if (stores.exists(ctx))
          foreach (stores[ctx][other])
            if (stores[ctx][other].issue_cycle >= flag_release.issue_cycle && stores[ctx][other].issue_cycle <= flag_release.done_cycle) begin
              count_evidence("release with stores of other wavefronts transferring while it waited");
              break;
            end
        foreach (releases[ctx][other])
          if (releases[ctx][other].issue_cycle <= flag_release.issue_cycle && releases[ctx][other].done_cycle >= flag_release.issue_cycle)
            together++;
        if (together >= 5) count_evidence("release transferred while four more of its context were in flight");
        if (together > most) most = together;
      end
    end
    tb_note($sformatf("at most %0d releases of one context were in flight on a CU at once", most));
    if (fifth) require_evidence("release transferred while four more of its context were in flight", 3);
    else require_evidence("release with stores of other wavefronts transferring while it waited", 15);
    finish(env);
  endtask
endclass

// DR-7: a write to a line whose fill, or whose write-back, is in flight
class test_review_dr7 extends tb_review_test;
  bit writeback;

  function new(bit writeback);
    this.writeback = writeback;
  endfunction

  task run(tb_env env);
    int reader = 1 % env.num_cu;
    int owner = 2 % env.num_cu;
    max_cycles = 3000000;
    random_backpressure(env, 250, 400);
    for (int round = 1; round <= 12; round++) begin
      baddr_t line = 48'hAA00_0000 + baddr_t'(round) * 48'h1080;
      baddr_t flag = 48'hAB00_0000;
      logic [31:0] value = next_value(8'hD7);
      logic [31:0] owner_value = next_value(8'hD8);
      int remaining = 1;
      longint writes_before = env.axi.write_bursts;
      if (writeback) begin
        // Dirty in the L2 for the owner, then written back by a range flush
        env.store_word(owner, 6, 0, line + 48'h40, owner_value);
        release_flag(env, owner, 6, 0, flag + 48'h80, round);
        write_register(env, 16'h0020, line[31:0]);
        write_register(env, 16'h0024, 32'(line[47:32]));
        write_register(env, 16'h0028, line[31:0]);
        write_register(env, 16'h002C, 32'(line[47:32]));
        write_register(env, 16'h0030, 32'h0001_0106);
      end else begin
        fork
          begin
            logic [63:0] seen;
            env.load(reader, 1, 0, line + 48'h40, seen);
            remaining--;
          end
        join_none
      end
      // Write once the fill or the write-back of the line is on AXI, giving
      // up after 2,000 cycles so that a missing one fails below instead of hanging
      begin
        int waited = 0;
        tb_event write = one_lane(env, 0, 2, 0, OP_STORE, line + urange(0, 15) * 4, value);
        while (waited < 2000 && !(writeback ? axi_writing(env, line) : axi_reading(env, line))) begin
          env.cycles(1);
          waited++;
        end
        env.cycles(urange(0, 20));
        send(env, 0, write);
        if (writeback ? axi_writing(env, line) : axi_reading(env, line))
          count_evidence(writeback ? "write transferred during the write-back of its line" :
                                     "write transferred during the fill of its line");
        env.cu[0].wait_done(write);
      end
      env.store_word(0, 2, 0, line + 48'h7C, value);
      release_flag(env, 0, 2, 0, flag, round);
      while (writeback ? 0 : remaining != 0) env.cycles(1);
      wait_flag(env, reader, 3, 1, flag, round);
      expect_load(env, reader, 3, 1, line + 48'h7C, value, $sformatf("DR-7 round %0d", round));
      if (writeback) begin
        logic [31:0] status;
        do begin
          read_register(env, 16'h0034, status);
        end while (status[0]);
        if (env.axi.write_bursts == writes_before)
          tb_error($sformatf("DR-7 round %0d: the range flush wrote nothing back, so no write-back was in flight", round
                   ));
        wait_flag(env, reader, 3, 1, flag + 48'h80, round);
        expect_load(env, reader, 3, 1, line + 48'h40, owner_value, $sformatf("DR-7 round %0d owner data", round));
      end
    end
    require_evidence(writeback ? "write transferred during the write-back of its line" :
                                 "write transferred during the fill of its line", 6);
    finish(env);
  endtask
endclass

// DR-10: back-to-back stores of one wavefront to one line keep every byte
class test_review_dr10 extends tb_review_test;
  task run(tb_env env);
    max_cycles = 2000000;
    random_backpressure(env, 20, 200);
    foreach (env.cu[index]) env.cu[index].idle_percent = 0;
    for (int round = 1; round <= 12; round++) begin
      baddr_t line = 48'hAC00_0000 + baddr_t'(round) * 48'h2100;
      baddr_t flag = 48'hAD00_0000;
      logic [31:0] expected[32];
      tb_event event_;
      tb_event burst[$];
      for (int word = 0; word < 32; word++) expected[word] = env.model.init_lane(line + word * 4, SIZE_4B);
      repeat (urange(
          20, 48
      )) begin
        size_e size = chance(30) ? SIZE_8B : SIZE_4B;
        bit used[int];
        event_ = env.make(0, 1, 0, OP_STORE, size);
        repeat (urange(
            1, 4
        )) begin
          int word = (size == SIZE_8B) ? urange(0, 15) * 2 : urange(0, 31);
          logic [63:0] value = {next_value(8'hDB), next_value(8'hDA)};
          int lane;
          if (used.exists(word)) continue;
          used[word] = 1'b1;
          do lane = urange(0, 31); while (event_.lanes[lane]);
          env.add_lane(event_, lane, line + word * 4, value);
          expected[word] = value[31:0];
          if (size == SIZE_8B) expected[word+1] = value[63:32];
        end
        env.cu[0].issue(event_);
        burst.push_back(event_);
      end
      if (chance(50)) begin
        event_ = env.make(0, 1, 0, OP_LOAD);
        for (int word = 0; word < 32; word++) env.add_lane(event_, word, line + word * 4);
        env.cu[0].exec(event_);
        for (int word = 0; word < 32; word++)
        if (event_.rdata[word][31:0] != expected[word])
          tb_error($sformatf(
                   "DR-10 round %0d own read of word %0d: %h, expected %h",
                   round,
                   word,
                   event_.rdata[word][31:0],
                   expected[word]
                   ));
      end
      release_flag(env, 0, 1, 0, flag, round);

      // Every store transferred before the release did
      for (int index = 1; index < burst.size(); index++)
        if (burst[index].issue_cycle == burst[index-1].issue_cycle + 1)
          count_evidence("stores of the wavefront to the line in consecutive cycles");
      wait_flag(env, 1 % env.num_cu, 2, 1, flag, round);
      event_ = env.make(1 % env.num_cu, 2, 1, OP_LOAD);
      for (int word = 0; word < 32; word++) env.add_lane(event_, 31 - word, line + word * 4);
      env.cu[1%env.num_cu].exec(event_);
      for (int word = 0; word < 32; word++)
      if (event_.rdata[31-word][31:0] != expected[word])
        tb_error($sformatf(
                 "DR-10 round %0d word %0d: %h, expected %h", round, word, event_.rdata[31-word][31:0], expected[word]
                 ));
    end
    require_evidence("stores of the wavefront to the line in consecutive cycles", 24);
    finish(env);
  endtask
endclass

// SR-2: a store-release waits for the wavefront's earlier load, so the load
// cannot return a value written after an acquire of the release
class test_review_sr2 extends tb_review_test;
  task run(tb_env env);
    int other = 1 % env.num_cu;
    max_cycles = 2000000;
    random_backpressure(env, 300, 400);
    for (int round = 1; round <= 12; round++) begin
      baddr_t x = 48'hAE00_0000 + baddr_t'(round) * 48'h1080 + urange(0, 31) * 4;
      baddr_t flag = 48'hAF00_0000 + baddr_t'(round % 2) * 48'h80;
      logic [31:0] late = next_value(8'h52);
      tb_event early_load = one_lane(env, 0, 1, 0, OP_LOAD, x);
      int remaining = 1;
      fork
        begin
          wait_flag(env, other, 2, 0, flag, round);
          release_flag(env, other, 2, 0, x, late);
          remaining--;
        end
      join_none
      env.cu[0].issue(early_load);
      begin
        tb_event flag_release = one_lane(env, 0, 1, 0, OP_STORE, flag, round, SIZE_4B, 1'b0, 1'b1, SCOPE_DEVICE);
        env.cu[0].exec(flag_release);
        if (!early_load.done || early_load.done_cycle > flag_release.issue_cycle) count_evidence("release transferred before the earlier load returned");
      end
      while (remaining != 0 || !early_load.done) env.cycles(1);
      if (lane_value(early_load) == late)
        tb_error($sformatf(
                 "SR-2 round %0d: load of %h returned %h, written after the acquire of the release", round, x, late));
    end
    require_evidence("release transferred before the earlier load returned", 6);
    finish(env);
  endtask
endclass

// SR-3: a second write to a line whose first write still has probes pending.
// The crowd's releases fill the holder's probe queue, CU 0 then writes x and
// releases, and CU 1 writes x + 4 and releases as soon as CU 0's release has
// transferred, without waiting for it. CU 1's write-through can then reach
// the slice while the probe of CU 0's write still waits for the holder, and
// must not be acknowledged before it. The holder acquires CU 1's flag and must
// see the second write, while x may hold its old value or the first write.
class test_review_sr3 extends tb_review_test;
  task run(tb_env env);
    int holder = 2 % env.num_cu;
    int second_cu = 1 % env.num_cu;
    baddr_t crowd[$];
    max_cycles = 3000000;
    random_backpressure(env, 50, 150);
    for (int index = 0; index < 24; index++) crowd.push_back(48'hB000_0000 + index * 48'h80);
    for (int round = 1; round <= 8; round++) begin
      baddr_t x = 48'hB100_0000 + baddr_t'(round) * 48'h1080;
      baddr_t first_flag = 48'hB200_0000, second_flag = 48'hB200_0080;
      logic [31:0] first = next_value(8'h53), second = next_value(8'h54);
      logic [31:0] old_x;
      logic [63:0] value;
      int remaining = 0;
      tb_event crowd_releases[$];
      tb_event first_release, second_release;
      tb_event event_ = env.make(holder, 3, 1, OP_LOAD);
      env.add_lane(event_, 0, x);
      env.add_lane(event_, 1, x + 4);
      foreach (crowd[index]) if (index + 2 < NumLane) env.add_lane(event_, index + 2, crowd[index]);
      env.cu[holder].exec(event_);
      old_x = event_.rdata[0][31:0];

      // Every other CU writes lines the holder has, so its probe queue fills
      for (int cu_index = 3; cu_index < env.num_cu; cu_index++) begin
        automatic int writer = cu_index;
        remaining++;
        fork
          begin
            for (int index = 0; index < 3; index++)
            env.store_word(writer, 4 + writer % 8, 2, crowd[(writer*3+index)%crowd.size()] + writer * 4, next_value(
                           writer));
            begin
              tb_event flag_release = one_lane(env, writer, 4 + writer % 8, 2, OP_STORE, 48'hB300_0000 + writer * 48'h80,
                                          round, SIZE_4B, 1'b0, 1'b1, SCOPE_DEVICE);
              crowd_releases.push_back(flag_release);
              env.cu[writer].exec(flag_release);
            end
            remaining--;
          end
        join_none
      end

      // The first write, then the second as soon as the first release has
      // transferred
      env.cycles(urange(0, 10));
      env.store_word(0, 1, 0, x, first);
      first_release = one_lane(env, 0, 1, 0, OP_STORE, first_flag, round, SIZE_4B, 1'b0, 1'b1, SCOPE_DEVICE);
      second_release = one_lane(env, second_cu, 2, 0, OP_STORE, second_flag, round, SIZE_4B, 1'b0, 1'b1, SCOPE_DEVICE);
      send(env, 0, first_release);
      env.cycles(urange(0, 4));
      env.store_word(second_cu, 2, 0, x + 4, second);
      env.cu[second_cu].exec(second_release);
      env.cu[0].wait_done(first_release);

      wait_flag(env, holder, 3, 1, second_flag, round);
      expect_load(env, holder, 3, 1, x + 4, second, $sformatf("SR-3 round %0d second write", round));
      env.load(holder, 3, 1, x, value);
      if (value[31:0] != old_x && value[31:0] != first)
        tb_error($sformatf("SR-3 round %0d: x holds %h, neither its old value %h nor the first write %h", round,
                           value[31:0], old_x, first));
      while (remaining != 0) env.cycles(1);

      // Probe queues are not visible at the ports, so these count the second
      // release transferring while the first one, which waits for the probes
      // of x, and releases of the crowd were still in flight
      if (overlaps(first_release, second_release.issue_cycle, second_release.issue_cycle)) begin
        count_evidence("second release transferred while the first release was in flight");
        foreach (crowd_releases[index])
          if (overlaps(crowd_releases[index], second_release.issue_cycle, second_release.issue_cycle)) begin
            count_evidence("second release transferred while the first release and crowd releases were in flight");
            break;
          end
      end
    end
    require_evidence("second release transferred while the first release was in flight", 4);
    require_evidence("second release transferred while the first release and crowd releases were in flight", 4);
    finish(env);
  endtask
endclass

// An invalidation meets an in-flight read miss: the fill must not be kept.
// Odd rounds invalidate from the host while the miss reads memory, even
// rounds from another CU's write and release.
class test_corner_inval_miss extends tb_review_test;
  task automatic host_round(tb_env env, int reader, baddr_t x, int round, tb_event miss);
    logic [63:0] data = {next_value(8'hC2), next_value(8'hC1)};
    baddr_t flag = 48'hB500_0100;
    tb_event written;
    int id, waited = 0;
    longint when;
    while (waited < 2000 && !miss.done && !axi_reading(env, x)) begin
      env.cycles(1);
      waited++;
    end
    written = env.model.host_write(x & ~48'h7, data, cycle);
    env.axi.clear_monitors(x >> LineOffW);
    env.host.invalidate(x >> LineOffW, id);
    wait_accepted(env, id);
    if (!miss.done && axi_reading(env, x)) count_evidence("host invalidation taken while the miss read memory");
    env.host.wait_ack(id, when);
    env.model.host_visible(written, when);
    begin
      baddr_t flags[$] = '{flag};
      logic [63:0] values[$] = '{64'(round)};
      longint released;
      env.host.write_and_invalidate(flags, values, released);
    end
    env.cu[reader].wait_done(miss);
    wait_flag(env, reader, 1, 0, flag, round, SCOPE_SYSTEM);
    expect_load(env, reader, 1, 0, x, (x & 48'h4) ? data[63:32] : data[31:0], $sformatf(
                "host-invalidated miss round %0d", round));
  endtask

  task run(tb_env env);
    int reader = 1 % env.num_cu;
    max_cycles = 2000000;
    random_backpressure(env, 200, 300);
    for (int round = 1; round <= 16; round++) begin
      baddr_t x = 48'hB400_0000 + baddr_t'(round) * 48'h1080 + urange(0, 31) * 4;
      baddr_t flag = 48'hB500_0000;
      logic [31:0] value = next_value(8'hC1);
      tb_event miss = one_lane(env, reader, 1, 0, OP_LOAD, x);
      env.cu[reader].issue(miss);
      if (round % 2 == 1) begin
        host_round(env, reader, x, round, miss);
        continue;
      end
      env.cycles(urange(0, 250));
      env.store_word(0, 2, 0, x, value);
      release_flag(env, 0, 2, 0, flag, round);
      if (!miss.done) count_evidence("writer's release done while the miss was outstanding");
      env.cu[reader].wait_done(miss);
      wait_flag(env, reader, 1, 0, flag, round);
      expect_load(env, reader, 1, 0, x, value, $sformatf("invalidated miss round %0d", round));
    end
    require_evidence("host invalidation taken while the miss read memory", 6);
    require_evidence("writer's release done while the miss was outstanding", 1);
    finish(env);
  endtask
endclass

// Two CUs write disjoint words of lines that one context's single L2 way and
// write-cache evictions keep pushing out
class test_corner_disjoint_evict extends tb_review_test;
  logic [31:0] expected[baddr_t];
  bit watching;
  bit counted[int];

  // A store of either writer outstanding while its line is written back to memory
  task automatic watch(tb_env env, int writers[2]);
    while (watching) begin
      env.cycles(1);
      foreach (writers[index])
        foreach (env.cu[writers[index]].outstanding[key]) begin
          tb_event event_ = env.cu[writers[index]].outstanding[key];
          if (event_.op != OP_STORE || counted.exists(event_.id)) continue;
          if (axi_writing(env, event_.addr[event_.first_lane()])) begin
            counted[event_.id] = 1'b1;
            count_evidence("store outstanding while its line was written back");
          end
        end
    end
  endtask

  task automatic writer(tb_env env, int cu_index, int ctx, int first_word, baddr_t base, int round);
    for (int step = 0; step < 24; step++) begin
      int index = urange(0, 7);
      baddr_t addr = same_set(base, index) + (first_word + urange(0, 15)) * 4;
      logic [31:0] value = next_value(ctx);
      env.store_word(cu_index, ctx, 0, addr, value);
      expected[addr] = value;
      if (chance(30)) env.cycles(urange(0, 10));
      if (chance(15)) env.fence(cu_index, ctx, 0, 1'b1, 1'b0, SCOPE_DEVICE);
    end
    release_flag(env, cu_index, ctx, 0, 48'hB700_0000 + ctx * 48'h80, round);
  endtask

  task run(tb_env env);
    int other = 1 % env.num_cu;
    max_cycles = 3000000;
    random_backpressure(env, 20, 200);
    write_register(env, context_register(1, 16'h04), 32'h0001);
    write_register(env, context_register(2, 16'h04), 32'h0001);
    watching = 1'b1;
    fork
      watch(env, '{0, other});
    join_none
    for (int round = 1; round <= 6; round++) begin
      baddr_t base = 48'hB600_0000 + baddr_t'(round) * 48'h400;
      int remaining = 2;
      expected.delete();
      fork
        begin
          writer(env, 0, 1, 0, base, round);
          remaining--;
        end
        begin
          writer(env, other, 2, 16, base, round);
          remaining--;
        end
      join_none
      while (remaining != 0) env.cycles(1);
      wait_flag(env, 2 % env.num_cu, 3, 1, 48'hB700_0000 + 48'h80, round);
      wait_flag(env, 2 % env.num_cu, 3, 1, 48'hB700_0000 + 48'h100, round);
      foreach (expected[addr])
      expect_load(env, 2 % env.num_cu, 3, 1, addr, expected[addr], $sformatf("disjoint words round %0d", round));
    end
    watching = 1'b0;
    require_evidence("store outstanding while its line was written back", 6);
    finish(env);
  endtask
endclass

// A release racing the eviction of one of its lines from the write cache.
// The context stores more lines than the 17 it may hold, so it evicts its
// oldest ones, and all lines share one L2 set with a single way, so each
// eviction reaching the L2 pushes the previous line out to memory. An AXI
// write of one of the lines in flight when the release transfers shows that
// evictions were still running.
class test_corner_release_evict extends tb_review_test;
  task run(tb_env env);
    int reader = 1 % env.num_cu;
    max_cycles = 3000000;
    random_backpressure(env, 20, 250);
    write_register(env, context_register(1, 16'h04), 32'h0001);
    for (int round = 1; round <= 8; round++) begin
      baddr_t base = 48'hB800_0000 + baddr_t'(round) * 48'h1000;
      logic [31:0] values[$];
      int lines = urange(24, 40);
      tb_event flag_release = one_lane(env, 0, 1, 0, OP_STORE, 48'hB900_0000, round, SIZE_4B, 1'b0, 1'b1, SCOPE_DEVICE);
      bit writing = 1'b0;
      for (int line = 0; line < lines; line++) begin
        tb_event store;
        values.push_back(next_value(8'hC3));
        store = one_lane(env, 0, 1, 0, OP_STORE, same_set(base, line) + 48'h20, values[line]);
        env.cu[0].issue(store);
      end
      send(env, 0, flag_release);
      for (int line = 0; line < lines; line++) if (axi_writing(env, same_set(base, line))) writing = 1'b1;
      if (writing) count_evidence("release transferred while a line of its context was written back");
      env.cu[0].wait_done(flag_release);
      wait_flag(env, reader, 2, 0, 48'hB900_0000, round);
      for (int line = 0; line < lines; line++)
      expect_load(env, reader, 2, 0, same_set(base, line) + 48'h20, values[line], $sformatf(
                  "release racing eviction round %0d line %0d", round, line));
    end
    require_evidence("release transferred while a line of its context was written back", 4);
    finish(env);
  endtask
endclass

// An atomic, LR or SC to a line dirty in the issuer's write cache
class test_corner_atomic_dirty extends tb_review_test;
  task run(tb_env env);
    max_cycles = 2000000;
    random_backpressure(env, 20, 200);
    for (int round = 1; round <= 12; round++) begin
      baddr_t x = 48'hBA00_0000 + baddr_t'(round) * 48'h1080 + urange(0, 15) * 8;
      size_e size = size_e'(round % 2);
      logic [63:0] value = {next_value(8'hC4), next_value(8'hC5)};
      logic [63:0] neighbour = next_value(8'hC6);
      int writer_wave = (round % 3 == 0) ? 1 : 0;
      tb_event event_;
      if (size == SIZE_4B) value[63:32] = '0;
      env.store_word(0, 1, writer_wave, x, value, size);
      env.store_word(0, 1, writer_wave, (x & ~48'h7F) + 48'h78 - (x & 48'h40), neighbour);
      env.cu[0].wait_thread(env.model.thread(0, 1, writer_wave));

      // A read from a CU that never had the line gets the L2's copy, so the
      // old value there shows the store still sat in the issuer's write cache
      begin
        tb_event probe = one_lane(env, 2 % env.num_cu, 3, 2, OP_LOAD, x);
        env.cu[2%env.num_cu].exec(probe);
        if (lane_value(probe) == env.model.init_lane(x, SIZE_4B))
          count_evidence("atomic issued while its line was dirty only in the issuer's write cache");
      end
      case (round % 4)
        0, 1: begin
          event_ = env.make(0, 1, 0, OP_ATOMIC, size);
          event_.amo = AMO_ADD;
          event_.scope = SCOPE_DEVICE;
          env.add_lane(event_, urange(0, 31), x, 3);
        end
        default: begin
          event_ = env.make(0, 1, 0, OP_LR, size);
          event_.scope = SCOPE_DEVICE;
          env.add_lane(event_, urange(0, 31), x);
        end
      endcase
      env.cu[0].exec(event_);
      if (lane_value(event_) != value)
        tb_error($sformatf(
                 "atomic on a dirty line round %0d: %s returned %h, expected %h",
                 round,
                 event_.op.name(),
                 lane_value(
                     event_
                 ),
                 value
                 ));
      if (event_.op == OP_ATOMIC) value = (size == SIZE_8B) ? value + 3 : {32'b0, value[31:0] + 32'd3};
      else begin
        tb_event conditional = env.make(0, 1, 0, OP_SC, size);
        logic [63:0] update = {next_value(8'hC7), next_value(8'hC8)};
        if (size == SIZE_4B) update[63:32] = '0;
        conditional.scope = SCOPE_DEVICE;
        env.add_lane(conditional, urange(0, 31), x, update);
        env.cu[0].exec(conditional);
        if (conditional.sc_fail != 0) tb_error($sformatf("SC after LR on a dirty line round %0d failed", round));
        else value = update;
      end
      release_flag(env, 0, 1, 0, 48'hBB00_0000, round);
      wait_flag(env, 1 % env.num_cu, 2, 0, 48'hBB00_0000, round);
      expect_load(env, 1 % env.num_cu, 2, 0, x, value, $sformatf("atomic on a dirty line round %0d result", round),
                  size);
      if (writer_wave == 0)
        expect_load(env, 1 % env.num_cu, 2, 0, (x & ~48'h7F) + 48'h78 - (x & 48'h40), neighbour, $sformatf(
                    "atomic on a dirty line round %0d neighbour", round));
    end
    require_evidence("atomic issued while its line was dirty only in the issuer's write cache", 6);
    finish(env);
  endtask
endclass

// A host invalidation of the lines a system-scope release is writing back
class test_corner_hinv_release extends tb_review_test;
  task run(tb_env env);
    int reader = 1 % env.num_cu;
    max_cycles = 3000000;
    random_backpressure(env, 50, 250);
    for (int round = 1; round <= 10; round++) begin
      baddr_t base = 48'hBC00_0000 + baddr_t'(round) * 48'h1_0000;
      logic [31:0] values[8];
      tb_event flag_release = one_lane(env, 0, 1, 0, OP_STORE, 48'hBD00_0000, round, SIZE_4B, 1'b0, 1'b1, SCOPE_SYSTEM);
      int remaining = 1;
      for (int line = 0; line < 8; line++) begin
        values[line] = next_value(8'hC9);
        env.store_word(0, 1, 0, base + line * 48'h80 + 48'h8, values[line]);
      end
      send(env, 0, flag_release);
      fork
        begin
          int ids[$];
          env.cycles(urange(0, 120));
          for (int line = 0; line < 8; line++) begin
            int id;
            env.host.invalidate((base + line * 48'h80) >> LineOffW, id);
            ids.push_back(id);
          end
          foreach (ids[index]) begin
            longint when;
            wait_accepted(env, ids[index]);
            if (!flag_release.done) count_evidence("host invalidation of a released line taken during the release");
            env.host.wait_ack(ids[index], when);
          end
          remaining--;
        end
      join_none
      env.cu[0].wait_done(flag_release);
      wait_flag(env, reader, 2, 0, 48'hBD00_0000, round);
      for (int line = 0; line < 8; line++)
      expect_load(env, reader, 2, 0, base + line * 48'h80 + 48'h8, values[line], $sformatf(
                  "host invalidation during release round %0d line %0d", round, line));
      while (remaining != 0) env.cycles(1);
    end
    require_evidence("host invalidation of a released line taken during the release", 20);
    finish(env);
  endtask
endclass

// Every ready output rises in one cycle within 256 cycles of reset, and every
// port accepts an access in that cycle
class test_reset_first_cycle extends tb_review_test;
  longint rise[string];

  task automatic watch(tb_env env);
    forever begin
      @(posedge env.host_vif.clk);
      #8;
      foreach (env.cu_vif[index])
      if (env.cu_vif[index].req_ready !== '0 && !rise.exists($sformatf("cu%0d", index)))
        rise[$sformatf("cu%0d", index)] = cycle;
      foreach (env.axi_vif[index]) begin
        if (env.axi_vif[index].r_ready === 1'b1 && !rise.exists($sformatf("r%0d", index)))
          rise[$sformatf("r%0d", index)] = cycle;
        if (env.axi_vif[index].b_ready === 1'b1 && !rise.exists($sformatf("b%0d", index)))
          rise[$sformatf("b%0d", index)] = cycle;
      end
      if (env.host_vif.req_ready === 1'b1 && !rise.exists("host")) rise["host"] = cycle;
      if (env.apb_vif.pready === 1'b1 && !rise.exists("apb")) rise["apb"] = cycle;
    end
  endtask

  task automatic check_first_cycle(tb_env env, longint released);
    tb_event loads[$];
    int id;
    longint first = -1;
    logic [31:0] value;
    bit slverr;
    baddr_t line = 48'hBE00_0000;
    rise.delete();
    foreach (env.cu_vif[index])
      if (env.cu_vif[index].req_ready !== '0) tb_error($sformatf("cu%0d request ready high right after reset", index));
    if (env.host_vif.req_ready !== 1'b0) tb_error("host invalidation ready high right after reset");
    fork
      watch(env);
    join_none
    foreach (env.cu[index]) begin
      tb_event event_ = one_lane(env, index, index % NumCtx, 40, OP_LOAD, line + index * 48'h80 + 48'h4);
      env.cu[index].idle_percent = 0;
      loads.push_back(event_);
      env.cu[index].issue(event_);
    end
    env.host.invalidate(line >> LineOffW, id);
    env.apb.max_wait = 400;
    env.apb.read(context_register(0, 16'h0C), value, slverr);
    env.apb.max_wait = 3;
    if (value !== 32'h1 || slverr) tb_error($sformatf("first APB read: %h pslverr %b", value, slverr));
    while (rise.size() < env.num_cu + 2 * env.num_port + 2 && cycle < released + 600) env.cycles(1);
    foreach (rise[name]) if (first < 0 || rise[name] < first) first = rise[name];
    foreach (rise[name])
      if (rise[name] != first) tb_error($sformatf("ready of %s rose at %0d, others at %0d", name, rise[name], first));
    if (rise.size() != env.num_cu + 2 * env.num_port + 2)
      tb_error($sformatf("only %0d of the ready outputs rose", rise.size()));
    if (first - released > 256) tb_error($sformatf("ready outputs rose %0d cycles after reset", first - released));
    foreach (loads[index]) begin
      env.cu[index].wait_done(loads[index]);
      if (loads[index].issue_cycle != first + 1)
        tb_error($sformatf(
                 "cu%0d first load transferred at %0d, ready rose at %0d", index, loads[index].issue_cycle - 1, first));
    end
    begin
      longint when;
      longint writes = env.axi.write_bursts;
      env.host.wait_ack(id, when);
      if (env.axi.write_bursts != writes) tb_error("first host invalidation caused a write-back");
    end
    tb_note($sformatf("ready outputs rose %0d cycles after reset", first - released));
  endtask

  task run(tb_env env);
    max_cycles = 200000;
    check_first_cycle(env, cycle - 1);
  endtask
endclass

// Reset in mid-traffic: every transaction is abandoned, the memory model is
// reset with the block, and fresh traffic then works
class test_reset_mid_traffic extends test_reset_first_cycle;
  // Each round uses its own lines, because the data a reset drops would
  // otherwise show up as atomics reading one old value twice
  task automatic traffic(tb_env env, int cu_index, int wave, baddr_t base);
    int ctx = (cu_index + wave) % NumCtx;
    forever begin
      baddr_t addr = base + urange(0, 15) * 48'h80 + urange(0, 31) * 4;
      case (urange(
          0, 3
      ))
        0: env.store_word(cu_index, ctx, wave, addr, next_value(cu_index));
        1: begin
          logic [63:0] value;
          env.load(cu_index, ctx, wave, addr, value);
        end
        2: env.fence(cu_index, ctx, wave, 1'b1, chance(50), SCOPE_DEVICE);
        default: begin
          tb_event event_ = env.make(cu_index, ctx, wave, OP_ATOMIC);
          event_.scope = SCOPE_DEVICE;
          env.add_lane(event_, urange(0, 31), addr & ~48'h3, 1);
          env.cu[cu_index].issue(event_);
        end
      endcase
    end
  endtask

  // Testbench state of abandoned transactions
  function void abandon(tb_env env);
    foreach (env.cu[index]) begin
      env.cu[index].pending.delete();
      env.cu[index].presented = null;
      env.cu[index].outstanding.delete();
      env.cu[index].wave_outstanding.delete();
      env.cu[index].thread_outstanding.delete();
      env.cu[index].thread_sync.delete();
      env.cu[index].forget_handbacks();
    end
    foreach (env.port[index]) begin
      env.port[index].reads.delete();
      env.port[index].active_read = null;
      env.port[index].aw_queue.delete();
      env.port[index].w_queue.delete();
      env.port[index].responses.delete();
      env.port[index].active_write = null;
      env.port[index].read_ids.delete();
      env.port[index].write_ids.delete();
      env.port[index].exclusive_ready.delete();
      env.port[index].aw_offered_queue.delete();
      env.port[index].r_ready_seen = 1'b0;
      env.port[index].b_ready_seen = 1'b0;
      env.port[index].ar_waiting = 1'b0;
      env.port[index].aw_waiting = 1'b0;
      env.port[index].w_waiting = 1'b0;
    end
    env.axi.read_lines.delete();
    env.axi.write_lines.delete();
    env.axi.monitor_addr.delete();
    env.axi.monitor_len.delete();
    env.host.queue.delete();
    env.host.presenting = 1'b0;
    env.host.sent_cycle.delete();
    env.host.acked_cycle.delete();
  endfunction

  task automatic check_quiet(tb_env env, string when);
    foreach (env.cu_vif[index])
      if (env.cu_vif[index].rsp_valid !== 1'b0 || env.cu_vif[index].req_ready !== '0)
        tb_error($sformatf("%s: cu%0d response valid or request ready not low", when, index));
    foreach (env.axi_vif[index])
      if ({env.axi_vif[index].ar_valid, env.axi_vif[index].aw_valid, env.axi_vif[index].w_valid,
           env.axi_vif[index].r_ready, env.axi_vif[index].b_ready} !== 5'b0)
        tb_error($sformatf("%s: port%0d valid or ready not low", when, index));
    if ({env.host_vif.req_ready, env.host_vif.ack_valid, env.apb_vif.pready, env.apb_vif.irq} !== 4'b0)
      tb_error($sformatf("%s: host, APB or interrupt output not low", when));
  endtask

  task run(tb_env env);
    baddr_t kept = 48'hBF80_0000;
    logic [63:0] value;
    max_cycles = 2000000;
    random_backpressure(env, 100, 300);
    check_first_cycle(env, cycle - 1);

    for (int round = 0; round < 3; round++) begin
      tb_event host_write;
      env.load(0, 0, 50 + round, kept, value);
      fork
        begin
          for (int cu_index = 0; cu_index < env.num_cu; cu_index++)
          for (int wave = 0; wave < 2; wave++) begin
            automatic int cu_copy = cu_index;
            automatic int wave_copy = 44 + round * 2 + wave;
            fork
              traffic(env, cu_copy, wave_copy, 48'hBF00_0000 + baddr_t'(round) * 48'h1_0000);
            join_none
          end
          begin
            int id;
            env.host.invalidate((48'hBF00_0000 + baddr_t'(round) * 48'h1_0000 + urange(0, 15) * 48'h80) >> LineOffW,
                                id);
          end
          env.cycles(urange(50, 1500));
          disable fork;
        end
      join

      // Reset with the block and its AXI slaves, and hold it a while
      tb_top.rst_n = 1'b0;
      in_reset = 1'b1;
      #1;
      check_quiet(env, "right after reset assertion");
      abandon(env);
      repeat (urange(
          3, 30
      )) begin
        env.cycles(1);
        #8;
        check_quiet(env, "during reset");
      end
      host_write = env.model.host_write(kept, {32'hEE00_0000 | round, 32'h1234_0000 | round}, cycle);
      env.model.host_visible(host_write, cycle);
      @(posedge env.host_vif.clk);
      #2;
      tb_top.rst_n = 1'b1;
      in_reset = 1'b0;
      @(posedge env.host_vif.clk);
      check_first_cycle(env, cycle - 1);
      expect_load(env, 1 % env.num_cu, 1, 60 + round, kept, {32'hEE00_0000 | round, 32'h1234_0000 | round},
                  "memory content after reset", SIZE_8B);
    end

    // Fresh traffic after the last reset
    begin
      baddr_t flag = 48'hBF90_0000;
      logic [31:0] data = next_value(8'hEF);
      env.store_word(0, 2, 62, 48'hBFA0_0010, data);
      release_flag(env, 0, 2, 62, flag, 1);
      wait_flag(env, 1 % env.num_cu, 3, 63, flag, 1);
      expect_load(env, 1 % env.num_cu, 3, 63, 48'hBFA0_0010, data, "message after reset");
    end
    env.wait_idle();
  endtask
endclass

// DR-1: context 5 may allocate in one L2 way, so its store to B evicts its
// dirty line A of the same set, or the host invalidates A. The write of A is
// held at the port while 5 releases at system scope, and the release must
// not respond before that write has its response.
class test_review_dr1 extends tb_review_test;
  longint open_until;
  baddr_t watched;

  task automatic watch_line(tb_env env);
    forever begin
      env.cycles(1);
      #9;
      if (env.axi.aw_hold.exists(watched >> LineOffW) || axi_writing(env, watched)) open_until = cycle;
    end
  endtask

  task run(tb_env env);
    int ctx = 5;
    max_cycles = 3000000;
    random_backpressure(env, 20, 200);
    env.axi.aw_hold_cycles = 1500;
    write_register(env, context_register(ctx, 16'h04), 32'h0001);
    watched = '1;
    fork
      watch_line(env);
    join_none
    for (int round = 1; round <= 8; round++) begin
      baddr_t base = 48'hC800_0000 + baddr_t'(round) * 48'h4000;
      baddr_t line_a = same_set(base, 0);
      baddr_t line_b = same_set(base, 1);
      logic [31:0] value_a = next_value(8'hD1);
      bit by_host = round % 2 == 0;
      tb_event release_;
      longint start;
      longint acknowledged;
      int id;

      // A dirty in the L2 for the context, then its write held at the port
      env.store_word(0, ctx, 0, line_a + 48'h10, value_a);
      env.fence(0, ctx, 0, 1'b1, 1'b0, SCOPE_DEVICE);
      watched = line_a;
      open_until = -1;
      env.axi.aw_hold[line_a>>LineOffW] = -1;
      if (by_host) begin
        env.host.invalidate(line_a >> LineOffW, id);
      end else begin
        env.store_word(0, ctx, 0, line_b + 48'h30, next_value(8'hD2));
        env.fence(0, ctx, 0, 1'b1, 1'b0, SCOPE_DEVICE);
      end
      start = cycle;
      while (env.axi.aw_hold.exists(line_a >> LineOffW) && env.axi.aw_hold[line_a>>LineOffW] < 0) begin
        if (cycle - start > 20000) break;
        env.cycles(1);
      end

      // The system release while the write of A waits
      release_ = env.make(0, ctx, 0, OP_FENCE);
      release_.pred = '{r: 1'b1, w: 1'b1};
      release_.succ = '{r: 1'b0, w: 1'b1};
      release_.scope = SCOPE_SYSTEM;
      send(env, 0, release_);
      if (env.axi.aw_hold.exists(line_a >> LineOffW) && env.axi.aw_hold[line_a>>LineOffW] >= 0)
        count_evidence(by_host ? "system release sent while a host invalidation's write-back of its line was held" :
                                 "system release sent while a victim write-back of its line was held");
      env.cu[0].wait_done(release_);
      env.cycles(2);
      if (open_until >= release_.done_cycle)
        tb_error($sformatf("DR-1 round %0d: the system release responded at cycle %0d while the write of line %h was open until %0d",
                           round, release_.done_cycle, line_a, open_until));
      env.axi.aw_hold.delete(line_a >> LineOffW);
      if (by_host) env.host.wait_ack(id, acknowledged);
      env.wait_idle();
    end
    require_evidence("system release sent while a victim write-back of its line was held", 3);
    require_evidence("system release sent while a host invalidation's write-back of its line was held", 3);
    finish(env);
  endtask
endclass

// DR-9: every CU misses with all sixteen contexts on lines of their own, so
// the slices must keep 32 misses each in flight and fill every read ID of a
// port against slow memory
class test_review_dr9 extends tb_review_test;
  localparam int ReadsPerPort = 64;

  bit     spread;
  bit     stop;
  int     most_reads            [$];
  int     most_set_fetches;
  longint full_set_cycles;

  function new(bit spread);
    this.spread = spread;
  endfunction

  // A fetch locks its way until the merge and a miss may wait for a way of
  // its set, so a set holds at most 16 fetches. To measure the transaction
  // entries and read IDs alone, the spread pattern places thread t at
  // t * 4 KB, so that addr[16:10] covers all 128 L2 sets and every set of
  // every slice gets eight of the lines at mid and full. The concentrated
  // pattern places the threads 1 MB apart, where all lines fall into four
  // sets per slice.
  function baddr_t line_base(int thread);
    if (spread) return 48'hC000_0000 + baddr_t'(thread) * 48'h1000;
    return 48'hC000_0000 + baddr_t'(thread) * 48'h10_0000;
  endfunction

  function int slice_of(tb_env env, baddr_t line);
    int bits = $clog2(env.num_slice);
    int slice = 0;
    if (bits == 0) return 0;
    for (int position = 0; position < 41; position += bits) slice ^= int'((line >> position) & ((48'd1 << bits) - 1));
    return slice;
  endfunction

  task automatic watch_reads(tb_env env);
    while (!stop) begin
      int  set_fetches[int];
      bit  every_id = 1'b1;
      bit  set_full = 1'b0;

      env.cycles(1);
      foreach (env.port[index]) begin
        int in_use = env.port[index].read_ids.size();
        if (in_use > most_reads[index]) most_reads[index] = in_use;
        if (in_use < ReadsPerPort) every_id = 1'b0;
      end
      if (every_id) count_evidence("cycles with every read ID of every port in use");

      // Fetches at memory per slice and L2 set
      foreach (env.axi.read_lines[line]) begin
        int key = slice_of(env, line) * 128 + int'((line >> 3) & 48'h7F);
        set_fetches[key] = set_fetches.exists(key) ? set_fetches[key] + 1 : 1;
      end
      foreach (set_fetches[key]) begin
        if (set_fetches[key] > most_set_fetches) most_set_fetches = set_fetches[key];
        if (set_fetches[key] >= 16) set_full = 1'b1;
      end
      if (set_full) full_set_cycles++;
    end
  endtask

  task run(tb_env env);
    int remaining = 0;
    max_cycles = 1000000;
    env.axi.latency_min   = 400;
    env.axi.latency_max   = 400;
    env.axi.ready_percent = 100;
    foreach (env.cu[index]) begin
      env.cu[index].idle_percent = 0;
      env.cu[index].rsp_ready_percent = 100;
    end
    foreach (env.port[index]) most_reads.push_back(0);
    fork
      watch_reads(env);
    join_none
    foreach (env.cu[index]) begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        automatic int cu_index = index;
        automatic int thread_ctx = ctx;
        remaining++;
        fork
          begin
            baddr_t base = line_base(cu_index * NumCtx + thread_ctx);
            for (int line = 0; line < 32; line++)
              env.cu[cu_index].issue(one_lane(env, cu_index, thread_ctx, thread_ctx, OP_LOAD, base + baddr_t'(line) * 48'h80 +
                                              baddr_t'(urange(0, 31)) * 4));
            remaining--;
          end
        join_none
      end
    end
    while (remaining != 0) env.cycles(1);
    env.wait_idle();
    stop = 1'b1;
    foreach (most_reads[index])
      tb_note($sformatf("port%0d had at most %0d of its %0d read IDs in use at once", index, most_reads[index], ReadsPerPort));
    tb_note($sformatf("at most %0d fetches of one L2 set at memory, %0d cycles with a set at 16", most_set_fetches,
                      full_set_cycles));
    require_evidence("cycles with every read ID of every port in use", 5);
    if (!spread) begin
      count_evidence("cycles with the 16 ways of an L2 set fetching", int'(full_set_cycles));
      require_evidence("cycles with the 16 ways of an L2 set fetching", 1);
    end
    finish(env);
  endtask
endclass

// A fill that brings newer data of a line the reader's read cache still
// holds, then later loads of the same wavefront. Write-throughs, a range
// invalidation and host invalidations of lines the reader holds queue probes
// for it at every slice, and a streaming store of x joins them, so the reader
// can get the new value from the slice while the probe for x still waits
// there. The other CUs of the reader's sharer group hold lines that the CUs
// outside it write, and every probe of those lines goes to the reader as
// well. Another context of the reader's CU reloads x, so an older copy is
// back in the read cache before each later try. With acquire set, the
// wavefront's own acquire load brings the new value. Without it, a plain load
// of the wavefront misses behind another wavefront's acquire on the line (an
// entry that does not install) and brings it.
class test_corner_fill_newer extends tb_review_test;
  bit      acquire;
  bit      reading;
  bit      reached;
  int      rounds         = 6;
  int      needed         = 4;
  int      reader_ctx     = 3;
  int      keeper_ctx     = 4;
  int      flood_ctx      = 2;
  int      writer_ctx     = 5;
  int      spinners[$]    = '{2, 5, 6, 7};
  int      acquirers[$]   = '{1, 8, 9, 10};
  int      lines          = 64;
  int      sharer_lines   = 192;
  int      store_low      = 30;
  int      store_high     = 90;
  int      first_try_low  = 4;
  int      first_try_high = 30;
  tb_event x_store;
  tb_event release_;
  tb_event trail[$];
  tb_event kept[$];
  bit      quiet;
  bit      keeping;
  int      tries;

  function new(bit acquire);
    this.acquire = acquire;
  endfunction

  // The writer's release has not completed, so the reader has not yet
  // accepted the probe of x
  function bit probes_open(longint when);
    return release_ != null && (!release_.done || release_.done_cycle > when);
  endfunction

  // A fill cleared x from the read cache while the load brought the new
  // value. Every load of the reader's context on x in flight then returned
  // the new value, so the fill carried it, and every load of the keeper
  // issued before then returned the old one, so the copy it found was older.
  function bit old_copy_dropped(int cu_index, baddr_t x, tb_event event_, logic [31:0] value);
    longint unsigned key = (longint'(cu_index) << 48) | longint'(x >> LineOffW);
    if (!fill_drop_cycle.exists(key)) return 1'b0;
    foreach (fill_drop_cycle[key][index]) begin
      longint drop = longint'(fill_drop_cycle[key][index]);
      bit newer = 1'b1;
      if (drop < event_.issue_cycle || drop > event_.done_cycle + 8) continue;
      foreach (trail[other])
        if (trail[other].issue_cycle <= drop && (!trail[other].done || trail[other].done_cycle + 8 >= drop) &&
            lane_value(trail[other]) != value)
          newer = 1'b0;
      foreach (kept[other])
        if (kept[other].issue_cycle >= 0 && kept[other].issue_cycle < drop &&
            (!kept[other].done || lane_value(kept[other]) == value))
          newer = 1'b0;
      if (newer) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Another context of the CU reloads x, which installs the copy it reads.
  // It pauses while a try of the reader is in flight, because one of its
  // loads that misses after the try's fill has dropped x brings the new
  // value, and then the copy the fill found cannot be shown to be older.
  task automatic keeper(tb_env env, int cu_index, baddr_t x);
    while (reading) begin
      tb_event event_;
      if (quiet) begin
        env.cycles(1);
        continue;
      end
      event_ = one_lane(env, cu_index, keeper_ctx, 4, OP_LOAD, x);
      kept.push_back(event_);
      keeping = 1'b1;
      env.cu[cu_index].exec(event_);
      keeping = 1'b0;
    end
  endtask

  // A load of the keeper issued after the reader's latest one ended was
  // quick, so it most likely hit a copy of x
  function bit copy_held();
    longint last = 0;
    foreach (trail[index]) if (trail[index].done && trail[index].done_cycle > last) last = trail[index].done_cycle;
    for (int index = kept.size() - 1; index >= 0; index--)
      if (kept[index].done && kept[index].issue_cycle > last) return kept[index].done_cycle - kept[index].issue_cycle < 16;
    return 1'b0;
  endfunction

  // Stores to lines the reader holds, written through by a release
  task automatic flooder(tb_env env, baddr_t first);
    for (int start = 0; start < lines; start += NumLane) begin
      tb_event stores = env.make(0, flood_ctx, 0, OP_STORE);
      for (int lane = 0; lane < NumLane; lane++)
        env.add_lane(stores, lane, first + baddr_t'(start + lane) * 48'h80 + 48'h10, next_value(8'hE1));
      env.cu[0].issue(stores);
    end
    env.fence(0, flood_ctx, 0, 1'b1, 1'b0, SCOPE_DEVICE);
  endtask

  task automatic hold_lines(tb_env env, int cu_index, baddr_t first, int count);
    for (int start = 0; start < count; start += NumLane) begin
      tb_event holds = env.make(cu_index, reader_ctx, 3, OP_LOAD);
      for (int lane = 0; lane < NumLane; lane++)
        env.add_lane(holds, lane, first + baddr_t'(start + lane) * 48'h80 + 48'h8);
      env.cu[cu_index].exec(holds);
    end
  endtask

  // Stores of a CU outside the reader's sharer group to lines its other
  // members hold, written through by a release
  task automatic far_writer(tb_env env, int cu_index, baddr_t targets[$]);
    for (int start = 0; start < targets.size(); start += NumLane) begin
      tb_event stores = env.make(cu_index, flood_ctx, 0, OP_STORE);
      for (int lane = 0; lane < NumLane && start + lane < targets.size(); lane++)
        env.add_lane(stores, lane, targets[start+lane] + 48'h14, next_value(8'hE3));
      env.cu[cu_index].issue(stores);
    end
    env.fence(cu_index, flood_ctx, 0, 1'b1, 1'b0, SCOPE_DEVICE);
  endtask

  // A streaming store of x, sent to its slice at once, and a release that
  // answers once the probes of x have been taken
  task automatic writer(tb_env env, baddr_t x, logic [31:0] value, int round);
    x_store = one_lane(env, 0, writer_ctx, 1, OP_STORE, x, value);
    env.cu[0].exec(x_store);
    release_ = one_lane(env, 0, writer_ctx, 1, OP_STORE, 48'hB700_0000, round, SIZE_4B, 1'b0, 1'b1, SCOPE_DEVICE);
    env.cu[0].exec(release_);
  endtask

  // Tries until a load of the reader brings the new value, each later try
  // once the keeper has a copy of x back, then loads x again at once
  task automatic chaser(tb_env env, int cu_index, baddr_t x, logic [31:0] value);
    tb_event newest;

    // The first try follows the store of x by a random delay
    while (x_store == null || x_store.issue_cycle < 0) env.cycles(1);
    env.cycles(urange(first_try_low, first_try_high));
    for (int turn = 0; turn < 20000; turn++) begin
      int wave = spinners[turn % spinners.size()];
      int waited = 0;
      while (turn > 0 && !copy_held() && waited < 200) begin
        env.cycles(1);
        waited++;
      end
      quiet = 1'b1;
      while (keeping) env.cycles(1);
      newest = one_lane(env, cu_index, reader_ctx, wave, OP_LOAD, x, '0, SIZE_4B, acquire, 1'b0,
                        acquire ? SCOPE_DEVICE : SCOPE_WAVEFRONT);
      if (acquire) begin
        trail.push_back(newest);
        env.cu[cu_index].exec(newest);
      end else begin
        tb_event entry = one_lane(env, cu_index, reader_ctx, acquirers[turn % acquirers.size()], OP_LOAD, x, '0,
                                  SIZE_4B, 1'b1, 1'b0, SCOPE_DEVICE);
        trail.push_back(entry);
        send(env, cu_index, entry);
        env.cycles(urange(1, 4));
        trail.push_back(newest);
        env.cu[cu_index].exec(newest);
        env.cu[cu_index].wait_done(entry);
      end
      quiet = 1'b0;
      tries = turn + 1;
      if (lane_value(newest) == value) break;
    end
    if (lane_value(newest) != value) tb_error("the reader never saw the new value of x");
    for (int again = 0; again < 4; again++) begin
      tb_event later = one_lane(env, cu_index, reader_ctx, newest.thread.wave, OP_LOAD, x);
      trail.push_back(later);
      env.cu[cu_index].exec(later);
      if (again == 0 && old_copy_dropped(cu_index, x, newest, value) && probes_open(later.issue_cycle)) reached = 1'b1;
    end
  endtask

  task run(tb_env env);
    int holder = 1 % env.num_cu;
    string case_name = acquire ? "acquire load" : "plain load behind a non-installing entry";
    string what = $sformatf("rounds in which the %s found the old copy of its line and the next load followed it before the writer's probes were all taken",
                            case_name);
    int sharers[$];
    int far[$];
    baddr_t shared[$];
    max_cycles = 2000000;
    random_backpressure(env, 20, 60);
    foreach (env.cu[index]) begin
      env.cu[index].idle_percent = 0;
      env.cu[index].rsp_ready_percent = 100;
      if (index == 0 || index == holder) continue;
      if (index / CuPerGroup == holder / CuPerGroup) sharers.push_back(index);
      else far.push_back(index);
    end
    foreach (sharers[index])
      for (int line = 0; line < sharer_lines; line++)
        shared.push_back(48'hC000_0000 + baddr_t'(index) * 48'h4_0000 + baddr_t'(line) * 48'h80);
    set_mode(env, writer_ctx, MODE_STREAMING);
    count_evidence(what, 0);
    for (int round = 1; round <= rounds; round++) begin
      baddr_t base = 48'hB800_0000;
      baddr_t ranged = base + 48'h1_0000;
      baddr_t hosted = base + 48'h2_0000;
      baddr_t flooded = base + 48'h3_0000;
      baddr_t x = base + baddr_t'(urange(0, 31)) * 4;
      logic [31:0] value = next_value(8'hE2);
      logic [63:0] seen;
      int ids[$];
      int holding;

      // Three groups of lines, one to each L1 set, and x, all read by the holder
      for (int group = 0; group < 3; group++)
        for (int start = 0; start < lines; start += NumLane) begin
          tb_event holds = env.make(holder, reader_ctx, 3, OP_LOAD);
          for (int lane = 0; lane < NumLane; lane++)
            env.add_lane(holds, lane, ranged + baddr_t'(group) * 48'h1_0000 + baddr_t'(start + lane) * 48'h80 + 48'h8);
          env.cu[holder].exec(holds);
        end
      env.load(holder, reader_ctx, 2, x, seen);

      // Lines of the other CUs of the reader's sharer group
      holding = sharers.size();
      foreach (sharers[index]) begin
        automatic int cu_index = sharers[index];
        automatic baddr_t first = shared[index*sharer_lines];
        fork
          begin
            hold_lines(env, cu_index, first, sharer_lines);
            holding--;
          end
        join_none
      end
      while (holding != 0) env.cycles(1);

      x_store = null;
      release_ = null;
      reached = 1'b0;
      trail.delete();
      kept.delete();
      reading = 1'b1;
      fork
        keeper(env, holder, x);
      join_none

      // Probes of the three groups queue at both slices as x is stored
      fork
        flooder(env, flooded);
      join_none
      foreach (far[index]) begin
        automatic int cu_index = far[index];
        automatic baddr_t targets[$];
        for (int line = index; line < shared.size(); line += far.size()) targets.push_back(shared[line]);
        fork
          far_writer(env, cu_index, targets);
        join_none
      end
      invalidate_range(env, ranged, ranged + baddr_t'(lines - 1) * 48'h80);
      fork
        for (int line = 0; line < lines; line++) begin
          int id;
          env.host.invalidate(hosted + baddr_t'(line) * 48'h80, id);
          ids.push_back(id);
        end
        begin
          env.cycles(urange(store_low, store_high));
          writer(env, x, value, round);
        end
      join_none
      chaser(env, holder, x, value);
      if (reached) count_evidence(what);
      tb_note($sformatf("round %0d: x stored at cycle %0d, new value returned at %0d after %0d tries, release done at %0d, %0s",
                        round, x_store.issue_cycle, trail[trail.size() - 5].done_cycle, tries,
                        release_ == null ? -1 : release_.done_cycle, reached ? "reached" : "not reached"));
      reading = 1'b0;
      env.wait_idle();
      while (ids.size() < lines) env.cycles(1);
      foreach (ids[index]) begin
        longint when;
        env.host.wait_ack(ids[index], when);
      end
      wait_range_done(env);
    end
    require_evidence(what, needed);
    finish(env);
  endtask
endclass

function automatic tb_test create_review_test(string name);
  case (name)
    "review_dr1_writeback_before_walk": begin
      test_review_dr1 test = new();
      return test;
    end
    "review_dr2_read_overtakes_write": begin
      test_review_dr2 test = new(0, 0);
      return test;
    end
    "review_dr2_write_through": begin
      test_review_dr2 test = new(1, 0);
      return test;
    end
    "review_dr2_atomic": begin
      test_review_dr2 test = new(0, 1);
      return test;
    end
    "review_dr4_probes_under_hits": begin
      test_review_dr4 test = new();
      return test;
    end
    "review_dr6_release_under_stores": begin
      test_review_dr6 test = new(0);
      return test;
    end
    "review_dr6_fifth_release": begin
      test_review_dr6 test = new(1);
      return test;
    end
    "review_dr7_write_during_fill": begin
      test_review_dr7 test = new(0);
      return test;
    end
    "review_dr7_write_during_writeback": begin
      test_review_dr7 test = new(1);
      return test;
    end
    "review_dr9_misses_in_flight": begin
      test_review_dr9 test = new(1);
      return test;
    end
    "review_dr9_misses_set_conflicts": begin
      test_review_dr9 test = new(0);
      return test;
    end
    "review_dr10_back_to_back_stores": begin
      test_review_dr10 test = new();
      return test;
    end
    "review_sr2_release_waits_loads": begin
      test_review_sr2 test = new();
      return test;
    end
    "review_sr3_second_write_probes_pending": begin
      test_review_sr3 test = new();
      return test;
    end
    "corner_inval_meets_read_miss": begin
      test_corner_inval_miss test = new();
      return test;
    end
    "corner_disjoint_bytes_evict": begin
      test_corner_disjoint_evict test = new();
      return test;
    end
    "corner_release_races_evict": begin
      test_corner_release_evict test = new();
      return test;
    end
    "corner_atomic_dirty_in_write_cache": begin
      test_corner_atomic_dirty test = new();
      return test;
    end
    "corner_fill_newer_after_acquire": begin
      test_corner_fill_newer test = new(1);
      return test;
    end
    "corner_fill_newer_without_install": begin
      test_corner_fill_newer test = new(0);
      return test;
    end
    "corner_hinv_during_release": begin
      test_corner_hinv_release test = new();
      return test;
    end
    "reset_first_cycle": begin
      test_reset_first_cycle test = new();
      return test;
    end
    "reset_mid_traffic": begin
      test_reset_mid_traffic test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
