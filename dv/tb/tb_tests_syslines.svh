// System-scope store lines, their latency counters and failed system-scope SCs

virtual class tb_syslines_test extends tb_review_test;
  function logic [31:0] memory_word(tb_env env, baddr_t addr);
    logic [31:0] value;
    for (int offset = 0; offset < 4; offset++) value[8*offset+:8] = env.store.read(addr + offset);
    return value;
  endfunction

  task automatic read_counter(tb_env env, int ctx, int offset, output longint value);
    logic [31:0] low, high;
    read_register(env, context_register(ctx, offset), low);
    read_register(env, context_register(ctx, offset + 4), high);
    value = {high[15:0], low};
  endtask

  // Latency in the counters' terms: the difference of the transfer cycles
  // of the first issue and the last beat
  static function longint transfer_span(tb_event event_);
    return event_.done_cycle + 1 - event_.issue_cycle;
  endfunction

  function tb_event system_store(tb_env env, int cu_index, int ctx, int wave);
    tb_event event_ = env.make(cu_index, ctx, wave, OP_STORE);
    event_.rel   = 1'b1;
    event_.scope = SCOPE_SYSTEM;
    return event_;
  endfunction

  function int lines_of(tb_event event_);
    bit lines[baddr_t];
    foreach (event_.lanes[lane]) if (event_.lanes[lane]) lines[event_.addr[lane] >> LineOffW] = 1'b1;
    return lines.size();
  endfunction

  function int waiting_lines(tb_event event_);
    bit lines[baddr_t];
    foreach (event_.lanes[lane])
      if (event_.lanes[lane] && !event_.done_mask[lane]) lines[event_.addr[lane] >> LineOffW] = 1'b1;
    return lines.size();
  endfunction
endclass

// Context 12 (wave 8 of CU 0) warms eight lines into the L2 and times
// device-scope acquire loads of them with the rest of the CU idle. Then
// context 3 fills the CU with 64 released system-scope store lines while
// memory takes 600 cycles to answer each write, and context 12 times the
// same loads again. They must stay within three times the idle figure, and
// context 12's ready bit must never drop.
class test_syslines_other_context extends tb_syslines_test;
  int     busy_ctx       = 3;
  int     watch_ctx      = 12;
  int     watch_wave     = 8;
  int     lines          = 8;
  int     write_latency  = 600;
  int     slowdown       = 3;
  int     min_waiting    = 33;
  baddr_t watch_base     = 48'h7_8000_0000;
  baddr_t store_base     = 48'h7_9000_0000;
  bit     watching;
  longint low_cycles;
  longint watched_cycles;

  task automatic watch_ready(tb_env env);
    forever begin
      @(posedge env.host_vif.clk);
      #9;
      if (!watching) continue;
      watched_cycles++;
      if (env.cu_vif[0].req_ready[watch_ctx] !== 1'b1) low_cycles++;
    end
  endtask

  task automatic timed_loads(tb_env env, baddr_t words[$], output longint longest, output longint first);
    longest = 0;
    first = -1;
    foreach (words[index]) begin
      tb_event event_ = one_lane(env, 0, watch_ctx, watch_wave, OP_LOAD, words[index], '0, SIZE_4B, 1'b1, 1'b0,
                                 SCOPE_DEVICE);
      env.cu[0].exec(event_);
      if (first < 0) first = transfer_span(event_);
      if (transfer_span(event_) > longest) longest = transfer_span(event_);
    end
  endtask

  task run(tb_env env);
    baddr_t words[$];
    tb_event stores[2];
    longint baseline, baseline_first, busy, busy_first, released, waiting;
    logic [63:0] value;
    max_cycles = 400000;
    env.axi.latency_min = 20;
    env.axi.latency_max = 20;
    env.cu[0].idle_percent = 0;
    env.cu[0].blocked_offer_percent = 0;
    env.cu[0].rsp_ready_percent = 100;
    fork
      watch_ready(env);
    join_none

    // Warm the lines, then time the idle case twice
    for (int line = 0; line < lines; line++) words.push_back(watch_base + baddr_t'(line) * 48'h1080 + 4 * urange(0, 31));
    foreach (words[index]) env.load(0, watch_ctx, watch_wave, words[index], value);
    timed_loads(env, words, baseline, baseline_first);
    timed_loads(env, words, busy, busy_first);
    if (busy > baseline) baseline = busy;
    tb_note($sformatf("context %0d acquire loads with context %0d idle: %0d cycles at most", watch_ctx, busy_ctx,
                      baseline));

    // Context 3's released system-scope stores, 32 new lines each
    env.axi.write_latency_min = write_latency;
    env.axi.write_latency_max = write_latency;
    foreach (stores[wave]) begin
      stores[wave] = system_store(env, 0, busy_ctx, wave);
      for (int lane = 0; lane < NumLane; lane++)
        env.add_lane(stores[wave], lane, store_base + baddr_t'(wave * NumLane + lane) * 48'h1080 + 4 * urange(0, 31),
                     next_value(8'h30 + wave));
    end
    foreach (stores[wave]) begin
      automatic tb_event store = stores[wave];
      fork
        env.cu[0].issue(store);
      join_none
    end
    while (stores[0].released_cycle < 0 || stores[1].released_cycle < 0) env.cycles(1);
    released = stores[0].released_cycle > stores[1].released_cycle ? stores[0].released_cycle :
        stores[1].released_cycle;
    while (cycle < released + 40) env.cycles(1);

    // The same loads with context 3's lines at memory
    waiting = waiting_lines(stores[0]) + waiting_lines(stores[1]);
    watching = 1'b1;
    timed_loads(env, words, busy, busy_first);
    watching = 1'b0;
    env.wait_idle();

    tb_note($sformatf("context %0d acquire loads with %0d lines of context %0d waiting: first %0d cycles, %0d at most (bound %0d); ready low %0d of %0d cycles",
                      watch_ctx, waiting, busy_ctx, busy_first, busy, slowdown * baseline, low_cycles, watched_cycles));
    count_evidence("context 3 system-scope store lines waiting when context 12's loads began", int'(waiting));
    require_evidence("context 3 system-scope store lines waiting when context 12's loads began", min_waiting);
    if (busy > slowdown * baseline)
      tb_error($sformatf("context %0d acquire load took %0d cycles behind context %0d's system-scope store lines, bound %0d (%0d times the %0d cycles with context %0d idle)",
                         watch_ctx, busy, busy_ctx, slowdown * baseline, slowdown, baseline, busy_ctx));
    if (low_cycles != 0)
      tb_error($sformatf("ready bit of context %0d was low in %0d of %0d cycles while context %0d's system-scope store lines waited",
                         watch_ctx, low_cycles, watched_cycles, busy_ctx));
    foreach (stores[wave])
      if (stores[wave].err != '0)
        tb_error($sformatf("store-release of context %0d wave %0d completed with lane_err %h", busy_ctx, wave,
                           stores[wave].err));
  endtask
endclass

// Context 6, wave 1, stores word 0 of line L (lane 0) and of line M (lane 1)
// at system scope with rel. After its issue with released, wave 2 stores word
// 1 of L and releases at device scope while memory still holds wave 1's write
// of L, so the slice acknowledges wave 2's write of L first. In every other
// round memory answers wave 1's write of L with DECERR. Each lane's beat must
// come after the B of its own line's write, and lane 0 must carry lane_err
// exactly when that B was DECERR. The first half of the rounds runs in MODE
// 0, the second in MODE 1.
class test_syslines_line_ack extends tb_syslines_test;
  int     ctx           = 6;
  int     rounds        = 18;
  int     write_latency = 300;
  baddr_t base          = 48'h7_A000_0000;

  function longint first_b(tb_env env, baddr_t line, longint after, output axi_resp_e resp);
    resp = AXI_OKAY;
    foreach (env.axi.b_lines[index])
      if (env.axi.b_lines[index] == line && env.axi.b_cycles[index] >= after) begin
        resp = env.axi.b_resps[index];
        return env.axi.b_cycles[index];
      end
    return -1;
  endfunction

  task automatic round(tb_env env, int index, int mode);
    baddr_t line_l = base + baddr_t'(index) * 48'h4100;
    baddr_t line_m = line_l + 48'h1080;
    bit fault = index % 2 == 1;
    int gap = urange(6, 48);
    string where = $sformatf("round %0d (MODE %0d, %s)", index, mode, fault ? "DECERR on L" : "no error");
    tb_event store = system_store(env, 0, ctx, 1);
    tb_event plain;
    tb_event fence;
    longint b_l, b_m;
    axi_resp_e resp_l, resp_m;
    lane_mask_t expected;

    store.expect_err = fault;
    env.add_lane(store, 0, line_l, next_value(8'h61));
    env.add_lane(store, 1, line_m, next_value(8'h62));
    env.axi.b_watch[line_l>>LineOffW] = 1'b1;
    env.axi.b_watch[line_m>>LineOffW] = 1'b1;

    // Wave 1 up to its issue with released, the fault armed after the reissue beat
    fork
      env.cu[0].issue(store);
    join_none
    while (!store.released) env.cycles(1);
    if (fault) env.axi.fault_next_write[line_l>>LineOffW] = AXI_DECERR;
    while (store.released_cycle < 0) env.cycles(1);
    while (cycle < store.released_cycle + gap) env.cycles(1);

    // Wave 2 writes L and releases at device scope
    plain = one_lane(env, 0, ctx, 2, OP_STORE, line_l + 4, next_value(8'h63), SIZE_4B, 1'b0, 1'b0, SCOPE_DEVICE);
    env.cu[0].issue(plain);
    fence = env.make(0, ctx, 2, OP_FENCE);
    fence.pred  = '{r: 1'b0, w: 1'b1};
    fence.succ  = '{r: 1'b0, w: 1'b1};
    fence.scope = SCOPE_DEVICE;
    env.cu[0].exec(fence);
    env.cu[0].wait_done(store);

    // Both writes answered, then the checks
    repeat (4 * write_latency) begin
      if (first_b(env, line_l >> LineOffW, store.released_cycle, resp_l) >= 0 &&
          first_b(env, line_m >> LineOffW, store.released_cycle, resp_m) >= 0)
        break;
      env.cycles(1);
    end
    b_l = first_b(env, line_l >> LineOffW, store.released_cycle, resp_l);
    b_m = first_b(env, line_m >> LineOffW, store.released_cycle, resp_m);
    env.axi.fault_next_write.delete(line_l >> LineOffW);
    env.axi.b_watch.delete(line_l >> LineOffW);
    env.axi.b_watch.delete(line_m >> LineOffW);
    tb_note($sformatf("%s: issue with released at %0d, wave 2 released L at %0d, B of L at %0d (%s), of M at %0d; beats of L at %0d, of M at %0d, lane_err %h",
                      where, store.released_cycle, fence.done_cycle, b_l, resp_l.name(), b_m,
                      store.lane_cycle[0], store.lane_cycle[1], store.err));
    if (b_l < 0 || b_m < 0) begin
      tb_error($sformatf("%s: no write response of L or M after wave 1's issue with released", where));
      return;
    end
    if (fence.issue_cycle < b_l) count_evidence("wave 2's device release of L sent while wave 1's write of L waited for B");
    if (fault && resp_l == AXI_DECERR) count_evidence("write of L answered DECERR");
    if (fault && resp_l != AXI_DECERR)
      tb_error($sformatf("%s: the first write of L after the issue with released was answered %s, not DECERR", where,
                         resp_l.name()));
    if (store.lane_cycle[0] <= b_l)
      tb_error($sformatf("%s: beat of lane 0 (line L) at cycle %0d, the B of L's write at %0d", where,
                         store.lane_cycle[0], b_l));
    if (store.lane_cycle[1] <= b_m)
      tb_error($sformatf("%s: beat of lane 1 (line M) at cycle %0d, the B of M's write at %0d", where,
                         store.lane_cycle[1], b_m));
    expected = '0;
    expected[0] = resp_l != AXI_OKAY;
    expected[1] = resp_m != AXI_OKAY;
    if (store.err != expected)
      tb_error($sformatf("%s: store-release completed with lane_err %h, expected %h (B of L %s, of M %s)", where,
                         store.err, expected, resp_l.name(), resp_m.name()));
  endtask

  task run(tb_env env);
    max_cycles = 1000000;
    env.axi.latency_min = 20;
    env.axi.latency_max = 100;
    env.axi.write_latency_min = write_latency;
    env.axi.write_latency_max = write_latency;
    for (int index = 0; index < rounds; index++) begin
      int mode = index < rounds / 2 ? 0 : 1;
      if (index == rounds / 2) begin
        env.wait_idle();
        env.fence(0, ctx, 1, 1'b1, 1'b0, SCOPE_SYSTEM);
        env.cycles(20);
        set_mode(env, ctx, mode);
      end
      round(env, index, mode);
    end
    env.wait_idle();
    require_evidence("wave 2's device release of L sent while wave 1's write of L waited for B", rounds);
    require_evidence("write of L answered DECERR", rounds / 2);
  endtask
endclass

// Context 5, wave 2 on CU 0, clears its counters and sends a system-scope
// store-release of 32 lanes over 4 to 16 lines while the CU drops
// cu_rsp_ready_i for 30-cycle spells, so the beats of answered lines queue
// up. REL_LAT_MAX and REL_LAT_TOTAL must equal the span from the first
// transfer to the last beat, and RELEASES must read 1 afterwards and 0 in
// every read that finished before the last beat.
class test_syslines_rel_lat extends tb_syslines_test;
  int     ctx          = 5;
  int     wave         = 2;
  int     rounds       = 64;
  int     min_queued   = 16;
  baddr_t base         = 48'h7_B000_0000;
  bit     polling;

  task automatic poll_releases(tb_env env, tb_event store, string where);
    while (!store.done) begin
      logic [31:0] value;
      read_register(env, context_register(ctx, 'h30), value);
      if (value != 0 && !store.done)
        tb_error($sformatf("%s: RELEASES reads %0d at cycle %0d, before the store's last beat", where, value, cycle));
    end
    polling = 1'b0;
  endtask

  // Lines answered by memory whose beats had not left when the store's last
  // line was answered
  function int queued_at_last_answer(tb_env env, tb_event store, output longint last_answer);
    longint answer[baddr_t];
    longint beat[baddr_t];
    int queued = 0;
    foreach (env.axi.b_lines[index])
      if (env.axi.b_cycles[index] >= store.released_cycle && !answer.exists(env.axi.b_lines[index]))
        answer[env.axi.b_lines[index]] = env.axi.b_cycles[index];
    foreach (store.lanes[lane])
      if (store.lanes[lane] && !beat.exists(store.addr[lane] >> LineOffW))
        beat[store.addr[lane]>>LineOffW] = store.lane_cycle[lane];
    last_answer = -1;
    foreach (answer[line]) if (answer[line] > last_answer) last_answer = answer[line];
    foreach (answer[line]) if (answer[line] < last_answer && beat.exists(line) && beat[line] > last_answer) queued++;
    return queued;
  endfunction

  task automatic round(tb_env env, int index, output bit queued);
    int lines = 4 * (1 + index % 4);
    int latency = 20 + ((index % 16) * 140) / 15;
    baddr_t first_line = base + baddr_t'(index) * 48'h2_0000;
    string where = $sformatf("round %0d (%0d lines, memory %0d cycles)", index, lines, latency);
    tb_event store = system_store(env, 0, ctx, wave);
    longint expected, total, longest, releases, last_answer, first_beat = -1;
    int waiting;

    env.axi.write_latency_min = latency;
    env.axi.write_latency_max = latency;
    env.axi.b_lines.delete();
    env.axi.b_cycles.delete();
    env.axi.b_resps.delete();
    env.axi.b_watch.delete();
    for (int lane = 0; lane < NumLane; lane++) begin
      baddr_t addr = first_line + baddr_t'(lane % lines) * 48'h1080 + 4 * (lane / lines);
      env.add_lane(store, lane, addr, next_value(8'h50));
      env.axi.b_watch[addr>>LineOffW] = 1'b1;
    end
    write_register(env, context_register(ctx, 'h1C), 1);
    env.cycles(20);

    polling = 1'b1;
    fork
      env.cu[0].issue(store);
      poll_releases(env, store, where);
    join_none
    env.cu[0].wait_done(store);
    while (polling) env.cycles(1);
    env.cycles(20);
    read_counter(env, ctx, 'h40, longest);
    read_counter(env, ctx, 'h38, total);
    read_counter(env, ctx, 'h30, releases);

    expected = transfer_span(store);
    foreach (store.lane_cycle[lane]) if (first_beat < 0 || store.lane_cycle[lane] < first_beat) first_beat = store.lane_cycle[lane];
    waiting = queued_at_last_answer(env, store, last_answer);
    queued = waiting > 0;
    tb_note($sformatf("%s: first transfer %0d, beats %0d to %0d, last line answered at %0d with %0d answered lines' beats queued; REL_LAT_MAX %0d, REL_LAT_TOTAL %0d, RELEASES %0d, expected %0d",
                      where, store.issue_cycle, first_beat, store.done_cycle, last_answer, waiting, longest, total,
                      releases, expected));
    if (releases != 1) tb_error($sformatf("%s: RELEASES %0d after one store-release, expected 1", where, releases));
    if (longest != expected)
      tb_error($sformatf("%s: REL_LAT_MAX %0d, the store took %0d cycles from its transfer to its last beat", where,
                         longest, expected));
    if (total != expected)
      tb_error($sformatf("%s: REL_LAT_TOTAL %0d, the store took %0d cycles from its transfer to its last beat", where,
                         total, expected));
    if (store.err != '0) tb_error($sformatf("%s: store-release completed with lane_err %h", where, store.err));
  endtask

  task run(tb_env env);
    int queued_rounds = 0;
    max_cycles = 800000;
    env.axi.latency_min = 20;
    env.axi.latency_max = 60;
    env.cu[0].rsp_ready_percent = 100;
    env.cu[0].rsp_pause_percent = 4;
    env.cu[0].rsp_pause_cycles = 30;
    for (int index = 0; index < rounds; index++) begin
      bit queued;
      round(env, index, queued);
      if (queued) queued_rounds++;
    end
    env.cu[0].rsp_pause_percent = 0;
    env.axi.b_watch.delete();
    env.wait_idle();
    count_evidence("rounds with answered lines' beats queued when the last line was answered", queued_rounds);
    require_evidence("rounds with answered lines' beats queued when the last line was answered", min_queued);
  endtask
endclass

// Context 3 on CU 0: wave 2 reserves x at system scope, wave 1 at workgroup
// or device scope, and wave 2's system-scope SC then fails because memory
// answers its exclusive write OKAY. That SC wrote nothing, so wave 1's SC at
// its own scope must succeed and write x.
class test_syslines_sc_fail_keeps extends tb_syslines_test;
  int     ctx    = 3;
  int     rounds = 6;
  baddr_t base   = 48'h7_C000_0000;

  function tb_event word_op(tb_env env, int wave, op_e op, baddr_t x, logic [31:0] data, scope_e scope);
    tb_event event_ = env.make(0, ctx, wave, op);
    event_.scope = scope;
    env.add_lane(event_, urange(0, NumLane - 1), x, data);
    return event_;
  endfunction

  task automatic round(tb_env env, int index);
    scope_e scope = index % 2 ? SCOPE_DEVICE : SCOPE_WORKGROUP;
    baddr_t x = base + baddr_t'(index) * 48'h2080 + 4 * urange(0, 31);
    logic [31:0] old_value = memory_word(env, x);
    logic [31:0] refused = next_value(8'h5E);
    logic [31:0] kept = next_value(8'h1C);
    string where = $sformatf("round %0d (wave 1 at %s scope)", index, scope_name(scope));
    tb_event lr_system, lr_scope, sc_system, sc_scope, fence;
    longint injected;

    lr_system = word_op(env, 2, OP_LR, x, '0, SCOPE_SYSTEM);
    env.cu[0].exec(lr_system);
    lr_scope = word_op(env, 1, OP_LR, x, '0, scope);
    env.cu[0].exec(lr_scope);
    if (lane_value(lr_system) != 64'(old_value) || lane_value(lr_scope) != 64'(old_value))
      tb_error($sformatf("%s: LRs returned %h and %h, memory holds %h", where, lane_value(lr_system),
                         lane_value(lr_scope), old_value));

    // Wave 2's SC, its exclusive write answered OKAY
    injected = env.axi.excl_failures_injected;
    env.axi.excl_write_failures = 1;
    sc_system = word_op(env, 2, OP_SC, x, refused, SCOPE_SYSTEM);
    env.cu[0].exec(sc_system);
    env.axi.excl_write_failures = 0;
    if (env.axi.excl_failures_injected > injected) count_evidence("system-scope SC answered OKAY at memory");
    else tb_error($sformatf("%s: wave 2's system-scope SC sent no exclusive write that memory could fail", where));
    if (sc_system.sc_fail == 0)
      tb_error($sformatf("%s: wave 2's system-scope SC succeeded although memory answered its exclusive write OKAY",
                         where));

    // Wave 1's SC keeps its reservation
    sc_scope = word_op(env, 1, OP_SC, x, kept, scope);
    env.cu[0].exec(sc_scope);
    if (sc_scope.sc_fail != 0)
      tb_error($sformatf("%s: wave 1's SC failed after wave 2's system-scope SC failed at memory", where));
    else count_evidence("SC kept its reservation over a failed system-scope SC");

    fence = env.make(0, ctx, 1, OP_FENCE);
    fence.pred  = '{r: 1'b1, w: 1'b1};
    fence.succ  = '{r: 1'b1, w: 1'b1};
    fence.scope = SCOPE_SYSTEM;
    env.cu[0].exec(fence);
    if (memory_word(env, x) != (sc_scope.sc_fail ? old_value : kept))
      tb_error($sformatf("%s: memory word %h holds %h after a system release, expected %h (wave 2's SC value %h)",
                         where, x, memory_word(env, x), sc_scope.sc_fail ? old_value : kept, refused));
  endtask

  task run(tb_env env);
    max_cycles = 1000000;
    random_backpressure(env, 20, 200);
    for (int index = 0; index < rounds; index++) round(env, index);
    env.wait_idle();
    require_evidence("system-scope SC answered OKAY at memory", rounds);
    require_evidence("SC kept its reservation over a failed system-scope SC", rounds);
    device_read_back(env);
  endtask
endclass

function automatic tb_test create_syslines_test(string name);
  case (name)
    "syslines_other_context": begin
      test_syslines_other_context test = new();
      return test;
    end
    "syslines_line_ack": begin
      test_syslines_line_ack test = new();
      return test;
    end
    "syslines_rel_lat": begin
      test_syslines_rel_lat test = new();
      return test;
    end
    "syslines_sc_fail_keeps": begin
      test_syslines_sc_fail_keeps test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
