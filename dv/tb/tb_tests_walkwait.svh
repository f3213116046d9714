// Other contexts' misses and writes during a long system-release walk

// Context 3 dirties 384 lines of slice 1, four in each of sets 0 to 95, and
// releases them at system scope, so its walk keeps the general write-back
// entries of the slice busy for thousands of cycles. Contexts 8 and 10 have
// filled sets 100 to 114 of the same slice with their own dirty lines
// beforehand. During the first walk context 8 does device-scope load-acquires
// of new lines in sets 101 to 104, during the second device-scope
// store-releases in sets 106 to 109, and during the third context 10, in
// write-through mode, stores in sets 111 to 114 and releases each store with
// a device-scope fence. Each of these evicts one of its own context's dirty
// lines, and none of them depends on the walk, so each must complete within
// Tdev. Every figure is also taken once with context 3 idle.
class test_walk_other_context_waits extends tb_range_test;
  string  name              = "walk_other_context_waits";
  int     walk_slice        = 1;
  int     read_latency      = 40;
  int     write_latency     = 200;
  int     walker            = 3;
  int     reader            = 8;
  int     through           = 10;
  int     walk_rounds       = 3;
  int     walk_sets         = 96;
  int     lines_per_set     = 4;
  int     full_lines        = 16;
  int     offsets       [4] = '{50, 1550, 3050, 4550};
  int     min_walk_cycles   = 3000;

  // Sets of the subjects, by round, and the sets read and written idle
  int     first_set     [3] = '{101, 106, 111};
  int     idle_load_set     = 100;
  int     idle_store_set    = 105;
  int     idle_fence_set    = 110;

  int     walker_cu         = 0;
  int     other_cu;
  tb_event walks            [$];
  tb_event subjects         [$];
  string  subject_names     [$];
  int     subject_round     [$];
  tb_event victim_makers    [$];

  // Write addresses taken at the ports before the drain
  longint aw_cycle          [$];
  baddr_t aw_line           [$];
  bit     watching          = 1'b1;

  // Writes of the walked slice in flight at the port (AW taken, B not yet),
  // by cycle
  int     slice_writes      [longint];

  // Lines of one context fall in its own 64 MB, so the owner of a
  // write-back shows in its address
  static function baddr_t set_base(int ctx, int set);
    return 48'h4000_0000 | baddr_t'(ctx) << 26 | baddr_t'(set) << 10;
  endfunction

  static function int owner(baddr_t line);
    baddr_t addr = line << LineOffW;
    if (addr < 48'h4000_0000 || addr >= 48'h8000_0000) return -1;
    return int'(addr >> 26) & 15;
  endfunction

  function baddr_t line_addr(tb_env env, int ctx, int set, int index);
    baddr_t lines[$];
    set_in_slice(env, set_base(ctx, set), walk_slice, index + 1, lines);
    return lines[index];
  endfunction

  task automatic watch_writes(tb_env env);
    bit open[int];
    int level = 0;
    forever begin
      env.cycles(1);
      #9;
      foreach (env.axi_vif[port]) begin
        virtual tb_axi_if axi = env.axi_vif[port];
        if (axi.b_valid === 1'b1 && axi.b_ready === 1'b1 && open.exists(port * 256 + int'(axi.b.id))) begin
          open.delete(port * 256 + int'(axi.b.id));
          level--;
        end
        if (axi.aw_valid === 1'b1 && axi.aw_ready === 1'b1) begin
          baddr_t line = baddr_t'(axi.aw.addr) >> LineOffW;
          if (slice_of_addr(env, line << LineOffW) == walk_slice) begin
            open[port*256+int'(axi.aw.id)] = 1'b1;
            level++;
          end
          if (watching) begin
            aw_cycle.push_back(cycle);
            aw_line.push_back(line);
          end
        end
      end
      if (watching) slice_writes[cycle] = level;
    end
  endtask

  // Write-backs of a context's lines in one set of the walked slice, or in
  // any set when set is negative, from one cycle to another
  function int write_backs(tb_env env, int ctx, int set, longint first, longint last, int max_index = -1);
    int count = 0;
    foreach (aw_line[index]) begin
      baddr_t addr = aw_line[index] << LineOffW;
      if (aw_cycle[index] < first || aw_cycle[index] > last) continue;
      if (owner(aw_line[index]) != ctx || slice_of_addr(env, addr) != walk_slice) continue;
      if (set >= 0 && int'(addr[16:10]) != set) continue;
      if (max_index >= 0) begin
        bit setup_line = 1'b0;
        for (int line = 0; line < max_index; line++)
        if (line_addr(env, ctx, set, line) == addr) setup_line = 1'b1;
        if (!setup_line) continue;
      end
      count++;
    end
    return count;
  endfunction

  function int distinct_write_backs(tb_env env, int ctx, longint first, longint last);
    bit lines[baddr_t];
    foreach (aw_line[index])
    if (aw_cycle[index] >= first && aw_cycle[index] <= last && owner(aw_line[index]) == ctx &&
        slice_of_addr(env, aw_line[index] << LineOffW) == walk_slice)
      lines[aw_line[index]] = 1'b1;
    return lines.size();
  endfunction

  // One word in each of the given lines, a lane per line
  task automatic store_lines(tb_env env, int cu_index, int ctx, int wave, baddr_t lines[$]);
    while (lines.size() != 0) begin
      tb_event event_ = env.make(cu_index, ctx, wave, OP_STORE);
      for (int lane = 0; lane < NumLane && lines.size() != 0; lane++)
      env.add_lane(event_, lane, lines.pop_front() + baddr_t'(lane) * 4, next_value(ctx));
      env.cu[cu_index].issue(event_);
    end
  endtask

  task automatic fill_sets(tb_env env, int ctx, int wave, int first, int last);
    for (int set = first; set <= last; set++) begin
      baddr_t lines[$];
      for (int index = 0; index < full_lines; index++) lines.push_back(line_addr(env, ctx, set, index));
      store_lines(env, other_cu, ctx, wave, lines);
    end
    env.fence(other_cu, ctx, wave, 1'b1, 1'b0, SCOPE_DEVICE);
  endtask

  function void add_subject(tb_event event_, string what, int round, tb_event maker = null);
    subjects.push_back(event_);
    subject_names.push_back(what);
    subject_round.push_back(round);
    victim_makers.push_back(maker == null ? event_ : maker);
  endfunction

  // The subjects of one walk, each from its own wavefront
  task automatic subject(tb_env env, int round, int step, longint start);
    int set = first_set[round] + step;
    int wave = 2 + 4 * round + step;
    baddr_t addr = line_addr(env, (round == 2) ? through : reader, set, full_lines) + baddr_t'(step) * 4;
    tb_event first, fence;
    while (cycle < start + offsets[step]) env.cycles(1);
    case (round)
      0: begin
        first = one_lane(env, other_cu, reader, wave, OP_LOAD, addr, '0, SIZE_4B, 1'b1, 1'b0, SCOPE_DEVICE);
        add_subject(first, $sformatf("context %0d load-acquire in set %0d", reader, set), round);
        env.cu[other_cu].exec(first);
      end
      1: begin
        first = one_lane(env, other_cu, reader, wave, OP_STORE, addr, next_value(reader), SIZE_4B, 1'b0, 1'b1,
                         SCOPE_DEVICE);
        add_subject(first, $sformatf("context %0d store-release in set %0d", reader, set), round);
        env.cu[other_cu].exec(first);
      end
      default: begin
        first = one_lane(env, other_cu, through, wave, OP_STORE, addr, next_value(through));
        fence = release_fence(env, other_cu, through, wave);
        add_subject(first, $sformatf("context %0d store in set %0d", through, set), round);
        add_subject(fence, $sformatf("context %0d release fence after its store in set %0d", through, set), round,
                    first);
        env.cu[other_cu].issue(first);
        env.cu[other_cu].exec(fence);
      end
    endcase
  endtask

  function tb_event release_fence(tb_env env, int cu_index, int ctx, int wave, scope_e scope = SCOPE_DEVICE);
    tb_event event_ = env.make(cu_index, ctx, wave, OP_FENCE);
    event_.pred  = '{r: 1'b1, w: 1'b1};
    event_.succ  = '{r: 1'b0, w: 1'b1};
    event_.scope = scope;
    return event_;
  endfunction

  // The figures the bound check uses
  static function longint latency_of(tb_event event_);
    return event_.done_cycle - event_.issue_cycle - (event_.low_at_done - event_.low_at_issue) - event_.replay_wait;
  endfunction

  task automatic walk(tb_env env, int round);
    baddr_t lines[$];
    tb_event release_;
    int remaining = $size(offsets);
    for (int set = 0; set < walk_sets; set++)
    for (int index = 0; index < lines_per_set; index++)
    lines.push_back(line_addr(env, walker, set, round * lines_per_set + index));
    store_lines(env, walker_cu, walker, 0, lines);
    env.fence(walker_cu, walker, 0, 1'b1, 1'b0, SCOPE_DEVICE);
    env.wait_idle();
    while (!env.memory_idle()) env.cycles(1);
    env.cycles(20);

    release_ = release_fence(env, walker_cu, walker, 0, SCOPE_SYSTEM);
    walks.push_back(release_);
    send(env, walker_cu, release_);
    tb_note($sformatf("walk %0d of context %0d starts", round + 1, walker));
    for (int step = 0; step < $size(offsets); step++) begin
      automatic int step_index = step;
      fork
        begin
          subject(env, round, step_index, release_.issue_cycle);
          remaining--;
        end
      join_none
    end
    env.cu[walker_cu].wait_done(release_);
    while (remaining != 0) env.cycles(1);
    env.wait_idle();
    while (!env.memory_idle()) env.cycles(1);
  endtask

  task run(tb_env env);
    tb_event event_;
    longint window_end;
    max_cycles = 400000;
    other_cu = 1 % env.num_cu;
    if (env.num_slice <= walk_slice) begin
      tb_error($sformatf("%s needs slice %0d, the build has %0d slices", name, walk_slice, env.num_slice));
      return;
    end

    // Memory and ports at fixed rates
    env.axi.latency_min       = read_latency;
    env.axi.latency_max       = read_latency;
    env.axi.write_latency_min = write_latency;
    env.axi.write_latency_max = write_latency;
    env.axi.ready_percent     = 100;
    foreach (env.cu[index]) begin
      env.cu[index].rsp_ready_percent = 100;
      env.cu[index].idle_percent      = 0;
    end
    env.host.ready_percent = 100;
    set_mode(env, through, MODE_WRITE_THROUGH);
    fork
      watch_writes(env);
    join_none

    // Sets 100 to 114 full of one context's dirty lines
    fork
      fill_sets(env, reader, 1, idle_load_set, first_set[1] + $size(offsets) - 1);
      fill_sets(env, through, 2 + 4 * walk_rounds, idle_fence_set, first_set[2] + $size(offsets) - 1);
    join
    env.wait_idle();
    while (!env.memory_idle()) env.cycles(1);

    // Idle figures
    event_ = one_lane(env, other_cu, reader, 1, OP_LOAD, line_addr(env, reader, idle_load_set, full_lines), '0,
                      SIZE_4B, 1'b1, 1'b0, SCOPE_DEVICE);
    add_subject(event_, $sformatf("context %0d load-acquire in set %0d", reader, idle_load_set), -1);
    env.cu[other_cu].exec(event_);
    event_ = one_lane(env, other_cu, reader, 1, OP_STORE, line_addr(env, reader, idle_store_set, full_lines),
                      next_value(reader), SIZE_4B, 1'b0, 1'b1, SCOPE_DEVICE);
    add_subject(event_, $sformatf("context %0d store-release in set %0d", reader, idle_store_set), -1);
    env.cu[other_cu].exec(event_);
    begin
      tb_event store = one_lane(env, other_cu, through, 2 + 4 * walk_rounds, OP_STORE,
                                line_addr(env, through, idle_fence_set, full_lines), next_value(through));
      event_ = release_fence(env, other_cu, through, 2 + 4 * walk_rounds);
      add_subject(store, $sformatf("context %0d store in set %0d", through, idle_fence_set), -1);
      add_subject(event_, $sformatf("context %0d release fence after its store in set %0d", through,
                                    idle_fence_set), -1, store);
      env.cu[other_cu].issue(store);
      env.cu[other_cu].exec(event_);
    end
    env.wait_idle();
    while (!env.memory_idle()) env.cycles(1);

    for (int round = 0; round < walk_rounds; round++) walk(env, round);
    env.cycles(1000);
    watching = 1'b0;
    window_end = cycle;
    finish(env);

    // Each walk long, and all of context 3's lines written back by it
    foreach (walks[round]) begin
      tb_event release_ = walks[round];
      int lines = distinct_write_backs(env, walker, release_.issue_cycle, release_.done_cycle);
      $display("MEASURE %s walk %0d of context %0d took %0d cycles and wrote back %0d of its lines", name,
               round + 1, walker, latency_of(release_), lines);
      if (latency_of(release_) < min_walk_cycles)
        tb_error($sformatf("walk %0d of context %0d took %0d cycles, under the %0d the test needs", round + 1,
                           walker, latency_of(release_), min_walk_cycles));
      if (lines < walk_sets * lines_per_set)
        tb_error($sformatf("walk %0d of context %0d wrote back %0d of its %0d dirty lines", round + 1, walker, lines,
                           walk_sets * lines_per_set));
    end

    // Every subject inside its walk, with the walk still writing back, and
    // a dirty line of its own context evicted for it
    foreach (subjects[index]) begin
      tb_event subject_ = subjects[index];
      tb_event maker = victim_makers[index];
      int round = subject_round[index];
      int ctx = maker.thread.ctx;
      int set = 0;
      int earlier, later, walking;
      foreach (maker.lanes[lane]) if (maker.lanes[lane]) set = int'(maker.addr[lane][16:10]);
      earlier = write_backs(env, ctx, set, 0, maker.issue_cycle - 1, full_lines);
      later = write_backs(env, ctx, set, maker.issue_cycle, window_end, full_lines);
      if (round >= 0) begin
        tb_event release_ = walks[round];
        walking = write_backs(env, walker, -1, subject_.issue_cycle, release_.done_cycle);
        tb_note($sformatf("walk %0d: %s issued %0d cycles into the walk, with %0d writes of slice %0d in flight at the port and %0d write-backs of context %0d after it",
                          round + 1, subject_names[index], subject_.issue_cycle - release_.issue_cycle,
                          slice_writes.exists(subject_.issue_cycle) ? slice_writes[subject_.issue_cycle] : -1,
                          walk_slice, walking, walker));
        if (subject_.issue_cycle <= release_.issue_cycle || subject_.issue_cycle >= release_.done_cycle)
          tb_error($sformatf("walk %0d: %s issued at cycle %0d, outside the walk from %0d to %0d", round + 1,
                             subject_names[index], subject_.issue_cycle, release_.issue_cycle,
                             release_.done_cycle));
        else if (walking == 0)
          tb_error($sformatf("walk %0d: %s issued at cycle %0d after the last write-back of the walk", round + 1,
                             subject_names[index], subject_.issue_cycle));
      end
      if (maker == subject_) begin
        tb_note($sformatf("%s: %0d of the %0d dirty lines of context %0d in set %0d written back after its issue, %0d before",
                          subject_names[index], later, full_lines, ctx, set, earlier));
        if (earlier != 0)
          tb_error($sformatf("%s: %0d of the dirty lines of context %0d in set %0d were written back before it",
                             subject_names[index], earlier, ctx, set));
        if (later == 0)
          tb_error($sformatf("%s evicted no dirty line of context %0d from set %0d", subject_names[index], ctx,
                             set));
      end
    end

    // Bounds of the subjects here, the rest in the final check
    foreach (subjects[index]) env.bound_only[subjects[index].id] = 1'b1;
    env.check_sync_bounds();
    foreach (subjects[index]) begin
      string when = (subject_round[index] < 0) ? "idle" : $sformatf("walk %0d", subject_round[index] + 1);
      real bound = env.bound_found.exists(subjects[index].id) ? env.bound_found[subjects[index].id] : -1.0;
      $display("MEASURE %s %s: %s took %0d cycles, bound %0.0f", name, when, subject_names[index],
               latency_of(subjects[index]), bound);
      if (bound < 0.0) tb_error($sformatf("%s has no bound", subject_names[index]));
    end
    env.bound_only.delete();
    foreach (env.model.events[index]) begin
      tb_event other = env.model.events[index];
      bit listed = 1'b0;
      foreach (subjects[position]) if (subjects[position] == other) listed = 1'b1;
      if (!listed) env.bound_only[other.id] = 1'b1;
    end
  endtask
endclass

function automatic tb_test create_walkwait_test(string name);
  case (name)
    "walk_other_context_waits": begin
      test_walk_other_context_waits test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
