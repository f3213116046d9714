// L1 corner cases of wide atomics, ready bits and per-context counters

// Atomics picked for sending in the cycle their context's epoch closes, per
// CU, counted by tb_top
int unsigned l1_close_picks[16];

// Context 5 on CU 0 holds two transaction entries per slice. Wavefront 2
// gathers 32 lines of two slices and sends a 32-lane SMAX of one line (four
// chunks) right behind, then an empty load. The gather's misses reach the
// slices at their quota while the SMAX line is under way, so the context gets
// a backlog there, and the line's later chunks must still take their entries.
// Each round uses new lines.
class test_l1_wide_atomic_backlog extends tb_isolation_test;
  int      ctx               = 5;
  int      wave              = 2;
  int      rounds            = 32;
  int      min_rounds_met    = 8;
  baddr_t  gather_lines  [$];
  int      gather_slice  [$];
  baddr_t  atomic_line;
  bit      line_read     [baddr_t];
  tb_event gather;
  tb_event atomic;
  int      atomic_issues;
  longint  atomic_read_cycle;
  longint  backlog_cycles;
  longint  backlog_last_issue;

  // A slice has a backlog of the gather when the context has QUOTA.TXN reads
  // of it at memory there and another of its lines issued and not yet read
  task automatic watch_backlog(tb_env env);
    forever begin
      int at_memory[2];
      int waiting  [2];
      bit backlog;
      @(posedge env.host_vif.clk);
      #9;
      if (atomic == null) continue;
      at_memory = '{0, 0};
      waiting   = '{0, 0};
      foreach (gather_lines[lane]) begin
        baddr_t line = gather_lines[lane] >> LineOffW;
        if (env.axi.read_lines.exists(line)) begin
          line_read[line] = 1'b1;
          at_memory[gather_slice[lane]]++;
        end else if (!line_read.exists(line) && gather.open_lanes[lane]) begin
          waiting[gather_slice[lane]]++;
        end
      end
      if (env.axi.read_lines.exists(atomic_line >> LineOffW) && atomic_read_cycle < 0) atomic_read_cycle = cycle;

      // Backlog cycles since the latest issue of the SMAX transferred
      if (atomic.issues != atomic_issues) begin
        atomic_issues = atomic.issues;
        backlog_last_issue = 0;
      end
      backlog = 1'b0;
      foreach (at_memory[slice]) if (at_memory[slice] >= env.quota_txn[ctx] && waiting[slice] > 0) backlog = 1'b1;
      if (!backlog) continue;
      backlog_cycles++;
      if (atomic.issues > 0 && !atomic.done) backlog_last_issue++;
    end
  endtask

  task automatic round(tb_env env, int index, output bit met);
    tb_event next_gather, next_atomic, empty;
    int tag = 'h400 + index * 'h40;

    // Sixteen gather lines in each of slices 0 and 1, the SMAX line in slice 0
    gather_lines.delete();
    gather_slice.delete();
    for (int lane = 0; lane < NumLane; lane++) begin
      gather_lines.push_back(place(lane % 2, 8 + lane, tag + lane));
      gather_slice.push_back(lane % 2);
    end
    atomic_line = place(0, 100, tag + NumLane);
    next_gather = env.make(0, ctx, wave, OP_LOAD);
    foreach (gather_lines[lane]) env.add_lane(next_gather, lane, gather_lines[lane] + 4 * urange(0, 31));
    next_atomic = env.make(0, ctx, wave, OP_ATOMIC);
    next_atomic.amo = AMO_SMAX;
    next_atomic.scope = SCOPE_DEVICE;
    for (int lane = 0; lane < NumLane; lane++)
      env.add_lane(next_atomic, lane, atomic_line + 4 * (28 + lane % 2), {32'h0, $urandom});
    empty = env.make(0, ctx, wave, OP_LOAD);
    atomic_issues = 0;
    atomic_read_cycle = -1;
    backlog_cycles = 0;
    backlog_last_issue = 0;
    gather = next_gather;
    atomic = next_atomic;

    // A hang shows as the phase limit, far above the bound of the SMAX
    set_phase($sformatf("round %0d", index), 40000);
    env.cu[0].issue(gather);
    env.cu[0].issue(atomic);
    env.cu[0].issue(empty);
    env.wait_idle();
    env.cycles(2);
    set_phase("run");

    tb_note($sformatf(
            "round %0d: SMAX issued %0d times, its line read at cycle %0d and done at %0d; gather handed back %0d times; %0d cycles with a backlog at a slice, %0d of them after the last issue of the SMAX",
            index, atomic.issues, atomic_read_cycle, atomic.done_cycle, gather.retry_beats, backlog_cycles,
            backlog_last_issue));
    if (atomic_read_cycle < 0) tb_error($sformatf("round %0d: the SMAX line was never read from memory", index));
    foreach (atomic.retry_cycles[beat])
      if (atomic_read_cycle >= 0 && atomic.retry_cycles[beat] > atomic_read_cycle)
        tb_error($sformatf("round %0d: lanes %h of the SMAX were handed back at cycle %0d, after its first chunk had reached the slice",
                           index, atomic.retry_masks[beat], atomic.retry_cycles[beat]));
    if (atomic.done_mask != '1 || atomic.err != '0)
      tb_error($sformatf("round %0d: SMAX done lanes %h, error lanes %h", index, atomic.done_mask, atomic.err));
    met = backlog_last_issue > 0;
  endtask

  task run(tb_env env);
    int met_rounds = 0;
    max_cycles = 400000;
    start_watch(env);
    env.axi.latency_min = 8;
    env.axi.latency_max = 40;
    env.cu[0].idle_percent = 0;
    set_quota(env, ctx, 2, 1);
    env.cycles(5);
    fork
      watch_backlog(env);
    join_none
    for (int index = 0; index < rounds; index++) begin
      bit met;
      round(env, index, met);
      if (met) met_rounds++;
    end
    tb_note($sformatf("%0d of %0d rounds had a backlog at a slice while the last issue of the SMAX was in flight",
                      met_rounds, rounds));
    if (met_rounds < min_rounds_met)
      tb_error($sformatf("a backlog met the last issue of the SMAX in %0d rounds, %0d needed", met_rounds,
                         min_rounds_met));
  endtask
endclass

// Context 3 on CU 0 is handed back lanes over and over while context 12 has
// nothing to send. Context 12's ready bit must stay high throughout.
class test_l1_ready_other_handback extends tb_isolation_test;
  int     busy_ctx        = 3;
  int     watch_ctx       = 12;
  int     span            = 800;
  int     min_retry_beats = 40;
  bit     watched;
  longint low_cycles;
  longint span_retry_beats;

  // Starts with the first retry beat of the busy context
  virtual task automatic wait_busy(tb_env env);
    while (env.cu[0].ctx_retry_beats[busy_ctx] == 0) env.cycles(1);
  endtask

  virtual function void sample_busy(tb_env env);
  endfunction

  task automatic watch_ready(tb_env env);
    longint beats_before;
    wait_busy(env);
    beats_before = env.cu[0].ctx_retry_beats[busy_ctx];
    repeat (span) begin
      @(posedge env.host_vif.clk);
      #9;
      if (env.cu_vif[0].req_ready[watch_ctx] !== 1'b1) low_cycles++;
      sample_busy(env);
    end
    span_retry_beats = env.cu[0].ctx_retry_beats[busy_ctx] - beats_before;
    watched = 1'b1;
  endtask

  // Twelve gathers of 32 new lines each, back to back
  virtual task automatic keep_busy(tb_env env);
    for (int load = 0; load < 12; load++) begin
      tb_event event_ = env.make(0, busy_ctx, 0, OP_LOAD);
      for (int lane = 0; lane < NumLane; lane++)
        env.add_lane(event_, lane, 48'h7_1000_0000 + baddr_t'(load * NumLane + lane) * 48'h80 + 4 * urange(0, 31));
      env.cu[0].issue(event_);
    end
  endtask

  virtual function void check_busy(tb_env env);
    if (span_retry_beats < min_retry_beats)
      tb_error($sformatf("%0d retry beats of context %0d while context %0d was watched, %0d needed", span_retry_beats,
                         busy_ctx, watch_ctx, min_retry_beats));
  endfunction

  task run(tb_env env);
    max_cycles = 400000;
    env.axi.latency_min = 8;
    env.axi.latency_max = 40;
    fork
      watch_ready(env);
    join_none
    keep_busy(env);
    while (!watched) env.cycles(1);
    env.wait_idle();

    tb_note($sformatf("context %0d ready low in %0d of %0d cycles; context %0d had %0d retry beats in them and %0d in all",
                      watch_ctx, low_cycles, span, busy_ctx, span_retry_beats, env.cu[0].ctx_retry_beats[busy_ctx]));
    if (low_cycles != 0)
      tb_error($sformatf("ready bit of context %0d, which had nothing outstanding, was low in %0d of %0d cycles",
                         watch_ctx, low_cycles, span));
    check_busy(env);
  endtask
endclass

// The same watch while context 3 keeps many wavefronts in system-scope
// release fences, each behind a store of its own
class test_l1_ready_other_system_fences extends test_l1_ready_other_handback;
  int      waves           = 24;
  int      rounds          = 8;
  int      min_two_fences  = 200;
  tb_event fences      [$];
  longint  span_two_fences;
  longint  span_transfers;

  function int fences_in_flight();
    int count = 0;
    foreach (fences[index]) if (fences[index].issue_cycle >= 0 && !fences[index].done) count++;
    return count;
  endfunction

  // Starts once two fences of the busy context are in flight together
  virtual task automatic wait_busy(tb_env env);
    while (fences_in_flight() < 2) env.cycles(1);
  endtask

  virtual function void sample_busy(tb_env env);
    if (fences_in_flight() >= 2) span_two_fences++;
    if (env.cu_vif[0].req_valid === 1'b1 && env.cu_vif[0].req.ctx == ctx_t'(busy_ctx) &&
        env.cu_vif[0].req.op == OP_FENCE && env.cu_vif[0].req_ready[busy_ctx] === 1'b1)
      span_transfers++;
  endfunction

  task automatic fencer(tb_env env, int wave);
    for (int round = 0; round < rounds; round++) begin
      tb_event event_ = env.make(0, busy_ctx, wave, OP_FENCE);
      env.store_word(0, busy_ctx, wave, 48'h7_2000_0000 + baddr_t'(wave * rounds + round) * 48'h80 + 4 * urange(0, 31),
                     next_value(busy_ctx));
      event_.pred  = '{r: 1'b1, w: 1'b1};
      event_.succ  = '{r: 1'b0, w: 1'b1};
      event_.scope = SCOPE_SYSTEM;
      fences.push_back(event_);
      env.cu[0].exec(event_);
    end
  endtask

  virtual task automatic keep_busy(tb_env env);
    for (int wave = 0; wave < waves; wave++) begin
      automatic int wave_copy = wave;
      fork
        fencer(env, wave_copy);
      join_none
    end
  endtask

  virtual function void check_busy(tb_env env);
    tb_note($sformatf("%0d cycles of the watch with two or more fences of context %0d in flight, %0d fences transferred",
                      span_two_fences, busy_ctx, span_transfers));
    if (span_two_fences < min_two_fences)
      tb_error($sformatf("two fences of context %0d were in flight in %0d watched cycles, %0d needed", busy_ctx,
                         span_two_fences, min_two_fences));
  endfunction
endclass

// Every CU offers a load of one context from the first cycle after a reset
// until it transfers, so every cycle with the request waiting falls in
// initialization. STALL of the context must read zero.
class test_l1_stall_initialization extends test_reset_mid_traffic;
  int     watched_ctx;
  bit     watching;
  longint rise_cycle;
  longint stall_cycles;
  int     early_offers[int];
  int     early_gaps  [int];

  task automatic watch_port(tb_env env);
    forever begin
      bit stalled = 1'b0;
      @(posedge env.host_vif.clk);
      #8;
      if (!watching) continue;
      if (rise_cycle < 0 && env.cu_vif[0].req_ready !== '0) rise_cycle = cycle;
      foreach (env.cu_vif[index]) begin
        bit offered = env.cu_vif[index].req_valid === 1'b1 && env.cu_vif[index].req.ctx == ctx_t'(watched_ctx);
        if (rise_cycle < 0) begin
          if (offered) early_offers[index]++;
          else early_gaps[index]++;
        end else if (offered && env.cu_vif[index].req_ready[watched_ctx] !== 1'b1) begin
          stalled = 1'b1;
        end
      end
      if (stalled) stall_cycles++;
    end
  endtask

  task automatic read_counter(tb_env env, int ctx, int offset, output longint value);
    logic [31:0] low, high;
    read_register(env, context_register(ctx, offset), low);
    read_register(env, context_register(ctx, offset + 4), high);
    value = {high[15:0], low};
  endtask

  task automatic reset_with_loads(tb_env env, int ctx, int wave, baddr_t base);
    tb_event loads[$];
    longint stall;
    env.wait_idle();
    env.cycles(20);
    tb_top.rst_n = 1'b0;
    in_reset = 1'b1;
    #1;
    abandon(env);
    env.cycles(10);

    // Queued during reset, so each CU offers its load from the first cycle
    watched_ctx = ctx;
    rise_cycle = -1;
    stall_cycles = 0;
    early_offers.delete();
    early_gaps.delete();
    foreach (env.cu[index]) begin
      tb_event event_ = one_lane(env, index, ctx, wave, OP_LOAD, base + baddr_t'(index) * 48'h80 + 4 * urange(0, 31));
      env.cu[index].idle_percent = 0;
      env.cu[index].blocked_offer_percent = 100;
      loads.push_back(event_);
      env.cu[index].issue(event_);
    end
    @(posedge env.host_vif.clk);
    #2;
    tb_top.rst_n = 1'b1;
    in_reset = 1'b0;
    @(posedge env.host_vif.clk);
    watching = 1'b1;

    foreach (loads[index]) env.cu[index].wait_done(loads[index]);
    watching = 1'b0;
    foreach (env.cu[index]) begin
      env.cu[index].idle_percent = 10;
      env.cu[index].blocked_offer_percent = 20;
    end
    read_counter(env, ctx, 16'h48, stall);

    tb_note($sformatf("context %0d: ready rose at cycle %0d, STALL reads %0d, %0d stalled cycles after initialization",
                      ctx, rise_cycle, stall, stall_cycles));
    foreach (loads[index]) begin
      int offers = early_offers.exists(index) ? early_offers[index] : 0;
      int gaps = early_gaps.exists(index) ? early_gaps[index] : 0;
      count_evidence("cycles of initialization with a load offered", offers);
      if (offers == 0) tb_error($sformatf("cu%0d offered its load in no cycle of initialization", index));
      if (gaps != 0) tb_error($sformatf("cu%0d left its load unoffered in %0d cycles of initialization", index, gaps));
      if (loads[index].issue_cycle != rise_cycle + 1)
        tb_error($sformatf("cu%0d load transferred at %0d, ready rose at %0d", index, loads[index].issue_cycle - 1,
                           rise_cycle));
    end
    if (stall_cycles != 0)
      tb_error($sformatf("%0d cycles after initialization had a load of context %0d waiting", stall_cycles, ctx));
    if (stall != stall_cycles)
      tb_error($sformatf("STALL of context %0d reads %0d after a reset, expected %0d", ctx, stall, stall_cycles));
  endtask

  task run(tb_env env);
    max_cycles = 100000;
    fork
      watch_port(env);
    join_none
    reset_with_loads(env, 0, 20, 48'h7_3000_0000);
    reset_with_loads(env, 1, 21, 48'h7_3001_0000);
    require_evidence("cycles of initialization with a load offered", 2 * env.num_cu);
    env.wait_idle();
  endtask
endclass

// Context 4 at a miss cap of 4 gathers 64 lines with wavefront 1 and, while
// the gathers are handed back, sends an instruction with rel that the request
// checks refuse. A device release fence of the same wavefront after CNT_CLEAR
// must be the only release counted, with its own latency.
class test_l1_rel_lat_refused extends tb_isolation_test;
  typedef enum {
    REFUSED_LOAD,
    REFUSED_FENCE,
    REFUSED_STORE
  } refused_e;

  refused_e kind;
  int       ctx               = 4;
  int       wave              = 1;
  int       min_retries_after = 1;

  function new(refused_e kind);
    this.kind = kind;
  endfunction

  task automatic read_counter(tb_env env, int offset, output longint value);
    logic [31:0] low, high;
    read_register(env, context_register(ctx, offset), low);
    read_register(env, context_register(ctx, offset + 4), high);
    value = {high[15:0], low};
  endtask

  function tb_event refused_instruction(tb_env env);
    tb_event event_;
    baddr_t addr = 48'h7_4100_0000 + 4 * urange(0, 31);
    case (kind)
      REFUSED_LOAD: begin
        event_ = one_lane(env, 0, ctx, wave, OP_LOAD, addr);
        event_.rel = 1'b1;
      end
      REFUSED_FENCE: begin
        event_ = env.make(0, ctx, wave, OP_FENCE);
        event_.pred = '{r: 1'b1, w: 1'b1};
        event_.succ = '{r: 1'b0, w: 1'b1};
        event_.rel  = 1'b1;
      end
      default: begin
        event_ = one_lane(env, 0, ctx, wave, OP_STORE, addr, next_value(ctx));
        event_.acq = 1'b1;
        event_.rel = 1'b1;
      end
    endcase
    event_.scope = SCOPE_DEVICE;
    event_.expect_refusal = 1'b1;
    return event_;
  endfunction

  task run(tb_env env);
    tb_event refused, fence;
    longint retries_before, retries_after, latency, value;
    logic [31:0] info, count;
    max_cycles = 400000;
    write_register(env, context_register(ctx, 'h50), 4);
    env.cycles(5);

    // Two gathers of 32 lines, and the refused instruction once they are
    // handed back
    for (int load = 0; load < 2; load++) begin
      tb_event event_ = env.make(0, ctx, wave, OP_LOAD);
      for (int lane = 0; lane < NumLane; lane++)
        env.add_lane(event_, lane, 48'h7_4000_0000 + baddr_t'(load * NumLane + lane) * 48'h80 + 4 * urange(0, 31));
      env.cu[0].issue(event_);
    end
    while (env.cu[0].ctx_retry_beats[ctx] == 0) env.cycles(1);
    refused = refused_instruction(env);
    fork
      env.cu[0].issue(refused);
    join_none
    while (refused.issue_cycle < 0) env.cycles(1);
    retries_before = env.cu[0].ctx_retry_beats[ctx];
    env.wait_idle();
    retries_after = env.cu[0].ctx_retry_beats[ctx] - retries_before;
    env.cycles(400);

    // One release after clearing the counters
    write_register(env, context_register(ctx, 'h1C), 1);
    fence = env.make(0, ctx, wave, OP_FENCE);
    fence.pred  = '{r: 1'b1, w: 1'b1};
    fence.succ  = '{r: 1'b0, w: 1'b1};
    fence.scope = SCOPE_DEVICE;
    env.cu[0].exec(fence);
    latency = fence.done_cycle - fence.issue_cycle + 1;
    env.cycles(20);

    tb_note($sformatf("refused %s transferred at cycle %0d; %0d retry beats of context %0d after it, %0d in all",
                      kind.name(), refused.issue_cycle - 1, retries_after, ctx, env.cu[0].ctx_retry_beats[ctx]));
    read_register(env, 16'h001C, count);
    read_register(env, 16'h0018, info);
    if (count != 1 || info != {1'b1, 19'b0, 4'd2, 4'b0, 4'(ctx)})
      tb_error($sformatf("error log holds ERR_INFO %h and ERR_COUNT %0d, expected one REQ_FIELD of context %0d", info,
                         count, ctx));
    if (retries_after < min_retries_after)
      tb_error($sformatf("%0d retry beats of context %0d after the refused instruction transferred, %0d needed",
                         retries_after, ctx, min_retries_after));
    read_counter(env, 16'h30, value);
    if (value != 1) tb_error($sformatf("RELEASES %0d after one release fence, expected 1", value));
    read_counter(env, 16'h38, value);
    if (value < latency - 1 || value > latency + 1)
      tb_error($sformatf("REL_LAT_TOTAL %0d, the fence took %0d cycles", value, latency));
    read_counter(env, 16'h40, value);
    if (value < latency - 1 || value > latency + 1)
      tb_error($sformatf("REL_LAT_MAX %0d, the fence took %0d cycles", value, latency));
  endtask
endclass

// Wavefronts 0 to 3 of context 6 on CU 0 stream one-lane device-scope adds
// while wavefronts 4 to 7 release with device-scope fences. An add that the
// miss entries pick in the cycle a release closes the open epoch is counted
// in the next epoch, and the test needs at least min_close_picks of them. The
// model checks every add's result, and the epoch assertions of tg_sync check
// every count and acknowledgment.
class test_l1_atomic_pick_at_close extends tb_isolation_test;
  int     ctx             = 6;
  int     adds            = 96;
  int     min_close_picks = 4;
  baddr_t base            = 48'h7_6000_0000;

  task automatic adder(tb_env env, int wave);
    for (int index = 0; index < adds; index++) begin
      tb_event event_ = env.make(0, ctx, wave, OP_ATOMIC);
      event_.amo   = AMO_ADD;
      event_.scope = SCOPE_DEVICE;
      env.add_lane(event_, urange(0, NumLane - 1),
                   base + baddr_t'(wave * 16 + index % 16) * 48'h80 + 4 * urange(0, 31), 1);
      env.cu[0].issue(event_);
    end
  endtask

  task automatic releaser(tb_env env, int wave);
    while (!stop) begin
      tb_event fence = env.make(0, ctx, wave, OP_FENCE);
      fence.pred.w = 1'b1;
      fence.succ.w = 1'b1;
      fence.scope  = SCOPE_DEVICE;
      env.cu[0].exec(fence);
      env.cycles(urange(0, 6));
    end
  endtask

  task run(tb_env env);
    int adding = 0;
    int releasing = 0;
    int unsigned picks_before;
    max_cycles = 1000000;
    picks_before = l1_close_picks[0];
    stop = 1'b0;
    for (int wave = 0; wave < 8; wave++) begin
      automatic int worker = wave;
      if (worker < 4) adding++;
      else releasing++;
      fork
        begin
          if (worker < 4) begin
            adder(env, worker);
            adding--;
          end else begin
            releaser(env, worker);
            releasing--;
          end
        end
      join_none
    end
    while (adding != 0) env.cycles(1);
    stop = 1'b1;
    while (releasing != 0) env.cycles(1);
    env.wait_idle();

    tb_note($sformatf("%0d adds of context %0d picked in the cycle of an epoch close", l1_close_picks[0] - picks_before,
                      ctx));
    if (l1_close_picks[0] - picks_before < min_close_picks)
      tb_error($sformatf("%0d adds picked in the cycle of an epoch close, %0d needed",
                         l1_close_picks[0] - picks_before, min_close_picks));
    device_read_back(env);
  endtask
endclass

function automatic tb_test create_fix_l1_test(string name);
  case (name)
    "l1_atomic_pick_at_close": begin
      test_l1_atomic_pick_at_close test = new();
      return test;
    end
    "l1_wide_atomic_backlog": begin
      test_l1_wide_atomic_backlog test = new();
      return test;
    end
    "l1_ready_other_handback": begin
      test_l1_ready_other_handback test = new();
      return test;
    end
    "l1_ready_other_system_fences": begin
      test_l1_ready_other_system_fences test = new();
      return test;
    end
    "l1_stall_initialization": begin
      test_l1_stall_initialization test = new();
      return test;
    end
    "l1_rel_lat_refused_load": begin
      test_l1_rel_lat_refused test = new(test_l1_rel_lat_refused::REFUSED_LOAD);
      return test;
    end
    "l1_rel_lat_refused_fence": begin
      test_l1_rel_lat_refused test = new(test_l1_rel_lat_refused::REFUSED_FENCE);
      return test;
    end
    "l1_rel_lat_refused_store": begin
      test_l1_rel_lat_refused test = new(test_l1_rel_lat_refused::REFUSED_STORE);
      return test;
    end
    default: return null;
  endcase
endfunction
