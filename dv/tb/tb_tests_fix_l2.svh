// System releases over other contexts' stores, reservations, write errors and way masks

localparam int FixOwner = 6;
localparam int FixStorer = 7;
localparam int FixReserver = 3;
localparam int FixErrorCtx = 2;
localparam int FixNarrowCtx = 10;
localparam int FixWideCtx = 11;

// Steps a released store is held after its reissue beat until the test lets it go
localparam int FixHoldSteps = 1 << 30;

virtual class tb_fix_l2_test extends tb_range_test;
  function logic [31:0] memory_word(tb_env env, baddr_t addr);
    logic [31:0] value;
    for (int offset = 0; offset < 4; offset++) value[8*offset+:8] = env.store.read(addr + offset);
    return value;
  endfunction

  function tb_event system_fence(tb_env env, int cu_index, int ctx, int wave);
    tb_event event_ = env.make(cu_index, ctx, wave, OP_FENCE);
    event_.pred.w = 1'b1;
    event_.succ.r = 1'b1;
    event_.scope  = SCOPE_SYSTEM;
    return event_;
  endfunction

  // Write addresses taken by the ports, by line
  int aw_taken[baddr_t];

  task automatic watch_write_addresses(tb_env env);
    forever begin
      @(posedge env.host_vif.clk);
      #9;
      foreach (env.axi_vif[port])
      if (env.axi_vif[port].aw_valid === 1'b1 && env.axi_vif[port].aw_ready === 1'b1) begin
        baddr_t line = env.axi_vif[port].aw.addr >> LineOffW;
        aw_taken[line] = aw_taken.exists(line) ? aw_taken[line] + 1 : 1;
      end
    end
  endtask

  function int writes_of(baddr_t addr);
    baddr_t line = addr >> LineOffW;
    return aw_taken.exists(line) ? aw_taken[line] : 0;
  endfunction
endclass

// Context 6 leaves x dirty in the L2 with a device release, context 7 stores
// x at system scope, and context 6 then releases at system scope at a sweep
// of spacings after context 7's issue again. Memory must hold context 6's
// value or context 7's when context 6's release responds.
class test_fix_l2_release_over_store extends tb_fix_l2_test;
  int two_cu_spacings[$] = '{0, 1, 2, 3, 4, 6, 8, 10, 12, 16, 20, 24, 28, 32, 36, 40};
  int one_cu_spacings[$] = '{1, 2, 3, 4, 6, 8, 10, 12, 16, 20, 24, 28, 32, 36, 40};
  int passes = 2;
  int reached[int][int];
  int checked;

  // Memory at the cycle the release responds
  task automatic check_at_response(tb_env env, tb_event release_event, tb_event store_b, baddr_t x, logic [31:0] a,
                                   logic [31:0] b, string where);
    logic [31:0] held;
    longint spacing;
    while (!release_event.done) begin
      @(posedge env.host_vif.clk);
      #9;
    end
    held = memory_word(env, x);
    spacing = release_event.issue_cycle - store_b.released_cycle;
    if (cycle != release_event.done_cycle)
      tb_error($sformatf("%s: release response seen at cycle %0d, it transferred at %0d", where, cycle,
                         release_event.done_cycle));
    if (held != a && held != b)
      tb_error($sformatf(
               "%s: context %0d's system release responded at cycle %0d, %0d cycles after context %0d's store issued again, with memory word %h holding %h (a %h, b %h)",
               where, FixOwner, release_event.done_cycle, spacing, FixStorer, x, held, a, b));
    checked++;
  endtask

  task automatic round(tb_env env, bit one_cu, int spacing, int index);
    int owner_cu = 0;
    int storer_cu = one_cu ? 0 : 1;
    baddr_t x = 48'h7100_0000 + baddr_t'(index) * 48'h2080 + baddr_t'(urange(0, 31)) * 4;
    logic [31:0] old_value = memory_word(env, x);
    logic [31:0] a = next_value(8'h6A);
    logic [31:0] b = next_value(8'h7B);
    string placement = one_cu ? "one CU" : "two CUs";
    string where = $sformatf("round %0d (%s, spacing %0d)", index, placement, spacing);
    tb_event store_b;
    tb_event release_event;
    int actual;

    // a dirty in the L2 for context 6
    env.store_word(owner_cu, FixOwner, 0, x, a);
    env.fence(owner_cu, FixOwner, 0, 1'b1, 1'b0, SCOPE_DEVICE);
    env.cu[owner_cu].wait_thread(env.model.thread(owner_cu, FixOwner, 0));

    // Context 7's store-release up to its reissue beat
    store_b = one_lane(env, storer_cu, FixStorer, 1, OP_STORE, x, b, SIZE_4B, 1'b0, 1'b1, SCOPE_SYSTEM);
    fork
      env.cu[storer_cu].issue(store_b);
    join_none
    while (!store_b.released) env.cycles(1);
    if (memory_word(env, x) != old_value)
      tb_error($sformatf("%s: memory word %h holds %h before context %0d's store issued again, not its old %h",
                         where, x, memory_word(env, x), FixStorer, old_value));

    // Issue again, then the system release after the spacing
    release_event = system_fence(env, owner_cu, FixOwner, 0);
    store_b.hold_step = 0;
    if (spacing > 0) env.cycles(spacing);
    fork
      env.cu[owner_cu].issue(release_event);
      check_at_response(env, release_event, store_b, x, a, b, where);
    join_none
    while (release_event.issue_cycle < 0 || store_b.released_cycle < 0) env.cycles(1);
    actual = int'(release_event.issue_cycle - store_b.released_cycle);
    if (!reached[one_cu].exists(actual)) reached[one_cu][actual] = 0;
    reached[one_cu][actual]++;

    env.cu[owner_cu].wait_done(release_event);
    env.cu[storer_cu].wait_done(store_b);
    env.cycles(2);
    if (memory_word(env, x) != b)
      tb_error($sformatf("%s: memory word %h holds %h after context %0d's store-release responded, not its %h",
                         where, x, memory_word(env, x), FixStorer, b));
    else count_evidence("store-release written over dirty data of the other context");
  endtask

  task run(tb_env env);
    int index = 0;
    int rounds = 0;
    max_cycles = 2000000;
    env.axi.latency_min = 120;
    env.axi.latency_max = 120;
    foreach (env.cu[cu_index]) begin
      env.cu[cu_index].idle_percent = 0;
      env.cu[cu_index].reissue_hold_min = FixHoldSteps;
      env.cu[cu_index].reissue_hold_max = FixHoldSteps;
    end
    for (int pass = 0; pass < passes; pass++) begin
      if (env.num_cu > 1)
        foreach (two_cu_spacings[position]) begin
          round(env, 1'b0, two_cu_spacings[position], index++);
          rounds++;
        end
      foreach (one_cu_spacings[position]) begin
        round(env, 1'b1, one_cu_spacings[position], index++);
        rounds++;
      end
    end
    env.wait_idle();

    // Every spacing of the sweep must have happened
    if (env.num_cu > 1)
      foreach (two_cu_spacings[position])
      if (!reached[0].exists(two_cu_spacings[position]))
        tb_error($sformatf("two CUs: the release never transferred %0d cycles after the store's issue again",
                           two_cu_spacings[position]));
    foreach (one_cu_spacings[position])
    if (!reached[1].exists(one_cu_spacings[position]))
      tb_error($sformatf("one CU: the release never transferred %0d cycles after the store's issue again",
                         one_cu_spacings[position]));
    foreach (reached[placement])
      foreach (reached[placement][spacing]) begin
        string text = placement ? "one CU" : "two CUs";
        tb_note($sformatf("%s, spacing %0d: %0d releases", text, spacing, reached[placement][spacing]));
      end
    if (checked != rounds) tb_error($sformatf("memory checked at %0d of %0d release responses", checked, rounds));
    require_evidence("store-release written over dirty data of the other context", rounds);
  endtask
endclass

// LR, a host store to the line in memory and an invalidation of the line (a
// host invalidation, or a range invalidation), then an SC at the same scope,
// which must fail and write nothing. Before each such round the same
// wavefront's LR and SC on the line, with nothing between them, must succeed.
class test_fix_l2_sc_after_invalidation extends tb_fix_l2_test;
  bit by_range;
  int repeats = 2;

  function new(bit by_range);
    this.by_range = by_range;
  endfunction

  function tb_event reserve_op(tb_env env, op_e op, baddr_t x, logic [31:0] data, scope_e scope);
    tb_event event_ = env.make(0, FixReserver, 1, op);
    event_.scope = scope;
    env.add_lane(event_, urange(0, NumLane - 1), x, data);
    return event_;
  endfunction

  task automatic host_store(tb_env env, baddr_t addr, logic [63:0] value, output longint released);
    baddr_t line = addr & ~baddr_t'(LineBytes - 1);
    if (!by_range) begin
      baddr_t addresses[$];
      logic [63:0] values[$];
      addresses.push_back(addr);
      values.push_back(value);
      env.host.write_and_invalidate(addresses, values, released);
    end else begin
      tb_event written = env.model.host_write(addr, value, cycle);
      env.axi.clear_monitors(line >> LineOffW);
      invalidate_range(env, line, line);
      wait_range_done(env);
      released = cycle;
      env.model.host_visible(written, released);
    end
  endtask

  task automatic round(tb_env env, scope_e scope, bit other_word, int index);
    baddr_t line = 48'h7300_0000 + baddr_t'(index) * 48'h2080;
    baddr_t x = line + baddr_t'(urange(0, 15)) * 8;
    baddr_t host_addr = other_word ? line + ((x - line + baddr_t'(urange(1, 15)) * 8) % LineBytes) : x;
    logic [31:0] control = next_value(8'hC0);
    logic [31:0] refused = next_value(8'h5C);
    logic [63:0] host_value = {next_value(8'hB0), next_value(8'hB1)};
    logic [31:0] expected_x;
    string target = other_word ? "another word of the line" : "the word";
    string kind = by_range ? "range" : "host";
    string where = $sformatf("round %0d (%s scope, host store to %s)", index, scope_name(scope), target);
    tb_event lr;
    tb_event sc;
    tb_event release_event;
    longint released;

    // LR and SC with nothing between them
    lr = reserve_op(env, OP_LR, x, '0, scope);
    env.cu[0].exec(lr);
    if (lr.err != 0 || lane_value(lr) != 64'(memory_word(env, x)))
      tb_error($sformatf("%s: first LR returned %h (lane_err %h), memory holds %h", where, lane_value(lr), lr.err,
                         memory_word(env, x)));
    sc = reserve_op(env, OP_SC, x, control, scope);
    env.cu[0].exec(sc);
    if (sc.sc_fail != 0 || sc.err != 0)
      tb_error($sformatf("%s: SC right after its LR failed (sc_fail %h, lane_err %h)", where, sc.sc_fail, sc.err));
    else count_evidence($sformatf("%s-scope reservation held from LR to SC", scope_name(scope)));

    // Control value in memory, line left clean
    env.cu[0].exec(system_fence(env, 0, FixReserver, 1));
    if (memory_word(env, x) != control)
      tb_error($sformatf("%s: memory word %h holds %h after the system release, not the SC's %h", where, x,
                         memory_word(env, x), control));

    // LR, host store and invalidation, SC
    lr = reserve_op(env, OP_LR, x, '0, scope);
    env.cu[0].exec(lr);
    if (lr.err != 0 || lane_value(lr) != 64'(control))
      tb_error($sformatf("%s: LR returned %h (lane_err %h), expected %h", where, lane_value(lr), lr.err, control));
    host_store(env, host_addr, host_value, released);
    sc = reserve_op(env, OP_SC, x, refused, scope);
    env.cu[0].exec(sc);
    if (lr.done_cycle < released && released < sc.issue_cycle && lr.err == 0)
      count_evidence($sformatf("%s-scope LR, host store and invalidation, SC", scope_name(scope)));
    if (sc.sc_fail == 0)
      tb_error($sformatf("%s: SC succeeded although the %s invalidation of its line was done at cycle %0d, after the LR",
                         where, kind, released));

    // Nothing written by the SC
    release_event = system_fence(env, 0, FixReserver, 1);
    env.cu[0].exec(release_event);
    expected_x = other_word ? control : host_value[31:0];
    if (memory_word(env, x) != expected_x)
      tb_error($sformatf("%s: memory word %h holds %h after the SC and a system release, expected %h (SC value %h)",
                         where, x, memory_word(env, x), expected_x, refused));
    if (other_word && (memory_word(env, host_addr) != host_value[31:0] ||
                       memory_word(env, host_addr + 4) != host_value[63:32]))
      tb_error($sformatf("%s: host word %h holds %h_%h, expected %h", where, host_addr, memory_word(env, host_addr + 4),
                         memory_word(env, host_addr), host_value));
  endtask

  task run(tb_env env);
    scope_e scopes[3] = '{SCOPE_WORKGROUP, SCOPE_DEVICE, SCOPE_SYSTEM};
    int index = 0;
    max_cycles = 2000000;
    random_backpressure(env, 20, 200);
    for (int repeat_index = 0; repeat_index < repeats; repeat_index++)
      foreach (scopes[position])
        for (int other_word = 0; other_word < 2; other_word++) round(env, scopes[position], other_word, index++);
    env.wait_idle();
    foreach (scopes[position]) begin
      require_evidence($sformatf("%s-scope reservation held from LR to SC", scope_name(scopes[position])), 2 * repeats);
      require_evidence($sformatf("%s-scope LR, host store and invalidation, SC", scope_name(scopes[position])),
                       2 * repeats);
    end
  endtask
endclass

// LR at workgroup or device scope, then a system-scope ADD or SWAP of
// another agent on the word, then the SC of the LR's wavefront. The SC must
// fail, and memory must keep the atomic's result (interface, "Atomics and
// reservations").
class test_fix_l2_sc_after_system_atomic extends tb_fix_l2_test;
  int repeats = 2;

  function tb_event word_op(tb_env env, int cu_index, int ctx, int wave, op_e op, baddr_t x, logic [31:0] data,
                            scope_e scope);
    tb_event event_ = env.make(cu_index, ctx, wave, op);
    event_.scope = scope;
    env.add_lane(event_, urange(0, NumLane - 1), x, data);
    return event_;
  endfunction

  task automatic round(tb_env env, scope_e scope, amo_e amo, bit same_cu, int index);
    baddr_t line = 48'h7640_0000 + baddr_t'(index) * 48'h2080;
    baddr_t x = line + baddr_t'(urange(0, 31)) * 4;
    int other_cu = (same_cu || env.num_cu == 1) ? 0 : 1;
    int other_ctx = same_cu ? FixReserver + 1 : FixReserver;
    logic [31:0] control = next_value(8'hC1);
    logic [31:0] operand = next_value(8'hA1);
    logic [31:0] refused = next_value(8'h5D);
    logic [31:0] expected_x;
    string where = $sformatf("round %0d (%s-scope LR, system %s from cu%0d/ctx%0d)", index, scope_name(scope),
                             amo.name(), other_cu, other_ctx);
    tb_event lr;
    tb_event sc;
    tb_event atom;

    // Leave the control value dirty in the slice
    lr = word_op(env, 0, FixReserver, 1, OP_LR, x, '0, scope);
    env.cu[0].exec(lr);
    sc = word_op(env, 0, FixReserver, 1, OP_SC, x, control, scope);
    env.cu[0].exec(sc);
    if (sc.sc_fail != 0 || sc.err != 0)
      tb_error($sformatf("%s: SC right after its LR failed (sc_fail %h, lane_err %h)", where, sc.sc_fail, sc.err));

    // LR, the other agent's atomic, SC
    lr = word_op(env, 0, FixReserver, 1, OP_LR, x, '0, scope);
    env.cu[0].exec(lr);
    if (lr.err != 0 || lane_value(lr) != 64'(control))
      tb_error($sformatf("%s: LR returned %h (lane_err %h), expected %h", where, lane_value(lr), lr.err, control));
    atom = word_op(env, other_cu, other_ctx, 2, OP_ATOMIC, x, operand, SCOPE_SYSTEM);
    atom.amo = amo;
    env.cu[other_cu].exec(atom);
    if (atom.err != 0 || lane_value(atom) != 64'(control))
      tb_error($sformatf("%s: atomic returned %h (lane_err %h), expected %h", where, lane_value(atom), atom.err,
                         control));
    sc = word_op(env, 0, FixReserver, 1, OP_SC, x, refused, scope);
    env.cu[0].exec(sc);
    if (lr.done_cycle < atom.issue_cycle && atom.done_cycle < sc.issue_cycle && atom.err == 0)
      count_evidence($sformatf("%s-scope LR, system %s, SC", scope_name(scope), amo.name()));
    if (sc.sc_fail == 0)
      tb_error($sformatf("%s: SC succeeded although the system-scope atomic wrote the word at cycle %0d, after the LR",
                         where, atom.done_cycle));

    // The atomic's value in memory, nothing written by the SC
    env.cu[0].exec(system_fence(env, 0, FixReserver, 1));
    expected_x = (amo == AMO_ADD) ? control + operand : operand;
    if (memory_word(env, x) != expected_x)
      tb_error($sformatf("%s: memory word %h holds %h after the SC and a system release, expected %h (SC value %h)",
                         where, x, memory_word(env, x), expected_x, refused));
  endtask

  task run(tb_env env);
    scope_e scopes[2] = '{SCOPE_WORKGROUP, SCOPE_DEVICE};
    amo_e amos[2] = '{AMO_ADD, AMO_SWAP};
    int index = 0;
    max_cycles = 2000000;
    random_backpressure(env, 20, 200);
    for (int repeat_index = 0; repeat_index < repeats; repeat_index++)
      foreach (scopes[position])
        foreach (amos[kind])
          for (int same_cu = 0; same_cu < 2; same_cu++) round(env, scopes[position], amos[kind], same_cu, index++);
    env.wait_idle();
    foreach (scopes[position])
      foreach (amos[kind])
        require_evidence($sformatf("%s-scope LR, system %s, SC", scope_name(scopes[position]), amos[kind].name()),
                         2 * repeats);
  endtask
endclass

// A system-scope store-release of context 2 whose write to memory is answered
// DECERR after its reissue beat. The lanes of the failed line must complete
// with lane_err, and those of a line written without error must not.
class test_fix_l2_store_write_error extends tb_fix_l2_test;
  task automatic round(tb_env env, int cu_index, int lines, int failing, int index);
    baddr_t base = 48'h7500_0000 + baddr_t'(index) * 48'h4100;
    baddr_t line_addr[2] = '{base, base + 48'h1080};
    baddr_t failed_line = line_addr[failing];
    lane_mask_t expected = '0;
    logic [31:0] values[4];
    logic [31:0] info;
    logic [31:0] address_low;
    logic [31:0] count;
    string where = $sformatf("round %0d (%0d of 2 lines, line %0d fails)", index, lines, failing);
    tb_event store = env.make(cu_index, FixErrorCtx, 1, OP_STORE);
    int writes_before;

    // Words 0 and 1 of each line
    store.rel = 1'b1;
    store.scope = SCOPE_SYSTEM;
    store.expect_err = 1'b1;
    for (int lane = 0; lane < 2 * lines; lane++) begin
      values[lane] = next_value(8'hE0 + lane);
      env.add_lane(store, lane, line_addr[lane/2] + baddr_t'(lane % 2) * 4, values[lane]);
      if (lane / 2 == failing) expected[lane] = 1'b1;
    end
    write_register(env, 16'h0018, 32'h8000_0000);
    write_register(env, 16'h001C, 32'h0);

    // Error on the write, armed after the reissue beat
    fork
      env.cu[cu_index].issue(store);
    join_none
    while (!store.released) env.cycles(1);
    writes_before = writes_of(failed_line);
    env.axi.fault[failed_line>>LineOffW] = AXI_DECERR;
    env.cu[cu_index].wait_done(store);
    env.cycles(2);
    env.axi.fault.delete(failed_line >> LineOffW);

    // The write was taken and answered DECERR, and logged
    if (writes_of(failed_line) == writes_before)
      tb_error($sformatf("%s: no write of line %h reached a port", where, failed_line));
    else count_evidence("system-scope store write answered DECERR");
    read_register(env, 16'h0018, info);
    read_register(env, 16'h0010, address_low);
    read_register(env, 16'h001C, count);
    if (!info[31] || info[11:8] != 4 || info[3:0] != FixErrorCtx || address_low != failed_line[31:0] || count == 0)
      tb_error($sformatf("%s: error log ERR_INFO %h, ERR_ADDR_LO %h, ERR_COUNT %0d, expected AXI_WRITE of line %h by context %0d",
                         where, info, address_low, count, failed_line, FixErrorCtx));

    // Lanes in error exactly on the failed line
    if (store.err != expected)
      tb_error($sformatf("%s: store-release completed with lane_err %h, expected %h: %s", where, store.err, expected,
                         store.describe()));
    for (int lane = 0; lane < 2 * lines; lane++) begin
      baddr_t addr = line_addr[lane/2] + baddr_t'(lane % 2) * 4;
      if (!expected[lane] && memory_word(env, addr) != values[lane])
        tb_error($sformatf("%s: memory word %h holds %h after the store-release responded, not %h", where, addr,
                           memory_word(env, addr), values[lane]));
    end
  endtask

  task run(tb_env env);
    int index = 0;
    max_cycles = 1000000;
    random_backpressure(env, 20, 200);
    fork
      watch_write_addresses(env);
    join_none
    for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
      int cu_index = repeat_index % env.num_cu;
      round(env, cu_index, 1, 0, index++);
      round(env, cu_index, 2, 0, index++);
      round(env, cu_index, 2, 1, index++);
    end
    env.wait_idle();
    require_evidence("system-scope store write answered DECERR", 6);
  endtask
endclass

// Context 10 allocates in way 10 alone and context 11 in ways 12 and 13,
// and four wavefronts of each load random words of twelve lines of one L2
// set, so reads wait behind their own context's earlier reads of a line
// while every way of their mask is locked. The slices' assertions check
// that each fetch took a granted entry.
class test_fix_l2_way_mask_set extends tb_fix_l2_test;
  int loads_per_wave = 300;
  baddr_t lines[$];
  tb_event loads[$];

  task automatic thread(tb_env env, int cu_index, int ctx, int wave);
    for (int step = 0; step < loads_per_wave; step++) begin
      tb_event event_ = env.make(cu_index, ctx, wave, OP_LOAD);
      int count = urange(1, 4);
      for (int lane = 0; lane < count; lane++)
      env.add_lane(event_, urange(0, NumLane - 1), lines[urange(0, lines.size() - 1)] + baddr_t'(urange(0, 31)) * 4);
      loads.push_back(event_);
      env.cu[cu_index].issue(event_);
      if (chance(20)) env.cycles(urange(1, 20));
    end
  endtask

  // Loads of one CU and context that transferred while an earlier load of
  // theirs on the same line was still outstanding
  function int overlapping_loads();
    int found = 0;
    foreach (loads[later])
    for (int earlier = 0; earlier < later; earlier++) begin
      tb_event first = loads[earlier];
      tb_event second = loads[later];
      bit shared = 1'b0;
      if (first.thread.cu != second.thread.cu || first.thread.ctx != second.thread.ctx) continue;
      if (second.issue_cycle <= first.issue_cycle || second.issue_cycle >= first.done_cycle) continue;
      foreach (first.lanes[lane])
      if (first.lanes[lane])
        foreach (second.lanes[other])
        if (second.lanes[other] && (first.addr[lane] >> LineOffW) == (second.addr[other] >> LineOffW)) shared = 1'b1;
      if (shared) found++;
    end
    return found;
  endfunction

  task run(tb_env env);
    int remaining = 0;
    longint reads_before;
    max_cycles = 2000000;
    env.axi.latency_min = 2;
    env.axi.latency_max = 30;
    write_register(env, context_register(FixNarrowCtx, 16'h04), 32'h0000_0400);
    write_register(env, context_register(FixWideCtx, 16'h04), 32'h0000_3000);
    set_in_slice(env, 48'h7700_0000, slice_of_addr(env, 48'h7700_0000), 12, lines);
    reads_before = env.axi.read_bursts;
    for (int wave = 0; wave < 4; wave++) begin
      automatic int wave_index = wave;
      remaining += 2;
      fork
        begin
          thread(env, wave_index % env.num_cu, FixNarrowCtx, wave_index);
          remaining--;
        end
        begin
          thread(env, (wave_index + 1) % env.num_cu, FixWideCtx, 4 + wave_index);
          remaining--;
        end
      join_none
    end
    while (remaining != 0) env.cycles(1);
    env.wait_idle();
    count_evidence("load behind an outstanding load of its CU and context on the line", overlapping_loads());
    count_evidence("AXI read", int'(env.axi.read_bursts - reads_before));
    require_evidence("load behind an outstanding load of its CU and context on the line", 1000);
    require_evidence("AXI read", 500);
  endtask
endclass

function automatic tb_test create_fix_l2_test(string name);
  case (name)
    "fix_l2_release_over_store": begin
      test_fix_l2_release_over_store test = new();
      return test;
    end
    "fix_l2_sc_after_host_invalidation": begin
      test_fix_l2_sc_after_invalidation test = new(1'b0);
      return test;
    end
    "fix_l2_sc_after_range_invalidation": begin
      test_fix_l2_sc_after_invalidation test = new(1'b1);
      return test;
    end
    "fix_l2_sc_after_system_atomic": begin
      test_fix_l2_sc_after_system_atomic test = new();
      return test;
    end
    "fix_l2_store_write_error": begin
      test_fix_l2_store_write_error test = new();
      return test;
    end
    "fix_l2_way_mask_set": begin
      test_fix_l2_way_mask_set test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
