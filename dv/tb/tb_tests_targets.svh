// Performance target tests and their factory

// Base of the target tests: full-rate agents, whole-line accesses, reporting
virtual class tb_target_test extends tb_test;
  // Targets are stated for the full block. A test may also allow the mid
  // block as a quicker check.
  bit mid_allowed;

  function bit full_size(tb_env env);
    if (env.num_cu == 16 && env.num_slice == 8) return 1'b1;
    if (mid_allowed && env.num_cu == 4 && env.num_slice == 2) return 1'b1;
    tb_error($sformatf("%s measures the full block, not %0d CUs and %0d slices", test_name, env.num_cu, env.num_slice));
    return 1'b0;
  endfunction

  // Fixed memory latency, no backpressure anywhere
  function void full_rate(tb_env env, int latency);
    env.axi.latency_min   = latency;
    env.axi.latency_max   = latency;
    env.axi.ready_percent = 100;
    foreach (env.cu[index]) begin
      env.cu[index].rsp_ready_percent = 100;
      env.cu[index].idle_percent      = 0;
    end
    env.host.ready_percent = 100;
  endfunction

  task automatic write_register(tb_env env, int ctx, int offset, logic [31:0] value);
    bit slverr;
    env.apb.write(16'h1000 + 16'(ctx) * 16'h100 + 16'(offset), value, slverr);
    if (slverr) tb_error($sformatf("register %h of context %0d refused %h", offset, ctx, value));
  endtask

  // One instruction covering a whole line, 32 lanes of 4 bytes
  function tb_event line_access(tb_env env, int cu_index, int ctx, int wave, op_e op, baddr_t line,
                                logic [31:0] stamp = '0);
    tb_event event_ = env.make(cu_index, ctx, wave, op);
    for (int lane = 0; lane < NumLane; lane++)
    env.add_lane(event_, lane, line + baddr_t'(lane) * 4, (op == OP_STORE) ? {32'b0, stamp ^ 32'(lane)} : '0);
    return event_;
  endfunction

  function tb_event release_fence(tb_env env, int cu_index, int ctx, int wave, scope_e scope);
    tb_event event_ = env.make(cu_index, ctx, wave, OP_FENCE);
    event_.pred.r = 1'b1;
    event_.pred.w = 1'b1;
    event_.succ.r = 1'b0;
    event_.succ.w = 1'b1;
    event_.scope  = scope;
    return event_;
  endfunction

  // From the cycle the request transfers to the cycle its last beat transfers
  static function longint latency_of(tb_event event_);
    return event_.done_cycle - event_.issue_cycle + 1;
  endfunction
endclass

// L2 read bandwidth: every CU reads random lines that hit in the L2.
// The contexts run in streaming mode, where a plain load is performed at the
// L2 and never kept in the L1, so every response byte at the CU ports comes
// from an L2 slice and none from an L1 hit.
class test_target_l2_bandwidth extends tb_target_test;
  baddr_t base          = 48'h0800_0000;
  int     working_lines = 2048;
  int     ramp_cycles   = 1000;
  int     window_cycles = 4000;
  real    target        = 0.85;
  longint window_start;
  longint window_end;
  longint bytes;
  longint beats;
  longint offered;
  longint refused;
  bit     stop;

  // Load data accepted at the CU ports inside the window
  task automatic count_responses(tb_env env);
    forever begin
      env.cycles(1);
      #9;
      if (cycle < window_start || cycle >= window_end) continue;
      foreach (env.cu_vif[index]) begin
        if (env.cu_vif[index].req_valid === 1'b1) begin
          offered++;
          if (env.cu_vif[index].req_ready[env.cu_vif[index].req.ctx] !== 1'b1) refused++;
        end
        if (env.cu_vif[index].rsp_valid !== 1'b1 || env.cu_vif[index].rsp_ready !== 1'b1) continue;
        if (env.cu_vif[index].rsp.op != OP_LOAD) continue;
        bytes += 4 * $countones(env.cu_vif[index].rsp.lane_done & ~env.cu_vif[index].rsp.lane_err);
        beats++;
      end
    end
  endtask

  task automatic reader(tb_env env, int cu_index, int ctx, int wave);
    while (!stop) begin
      baddr_t line = base + baddr_t'($urandom % working_lines) * LineBytes;
      env.cu[cu_index].issue(line_access(env, cu_index, ctx, wave, OP_LOAD, line));
    end
  endtask

  task run(tb_env env);
    int modes[NumCtx];
    int remaining;
    longint reads_before, reads_after;
    real measured;
    max_cycles = 100000;
    if (!full_size(env)) return;
    full_rate(env, 100);
    // The O(n^2) bound check over tens of thousands of loads would take
    // longer than the test; the loads are still checked by the model.
    env.check_bounds = 1'b0;
    foreach (modes[ctx]) modes[ctx] = MODE_STREAMING;
    set_modes(env, modes);

    // Warm the L2 with the working set, a share per CU
    remaining = env.num_cu;
    foreach (env.cu[index]) begin
      automatic int cu_index = index;
      fork
        begin
          for (int line = cu_index; line < working_lines; line += env.num_cu)
          env.cu[cu_index].issue(line_access(env, cu_index, cu_index, 0, OP_LOAD, base + baddr_t'(line) * LineBytes));
          remaining--;
        end
      join_none
    end
    while (remaining != 0) env.cycles(1);
    env.wait_idle();
    tb_note($sformatf("working set of %0d lines warm after %0d AXI reads", working_lines, env.axi.read_bursts));

    // Two contexts and two wavefronts per CU keep 64 loads per CU queued
    window_start = cycle + ramp_cycles;
    window_end   = window_start + window_cycles;
    fork
      count_responses(env);
    join_none
    foreach (env.cu[index]) begin
      for (int thread = 0; thread < 4; thread++) begin
        automatic int cu_index = index;
        automatic int ctx = (thread < 2) ? index : (index + 8) % NumCtx;
        automatic int wave = 1 + thread;
        fork
          reader(env, cu_index, ctx, wave);
        join_none
      end
    end
    while (cycle < window_start) env.cycles(1);
    reads_before = env.axi.read_bursts;
    while (cycle < window_end) env.cycles(1);
    reads_after = env.axi.read_bursts;
    stop = 1'b1;
    env.wait_idle();

    measured = real'(bytes) / window_cycles / 512.0;
    $display("MEASURE l2_read_bandwidth %0.3f of 512 bytes per cycle (%0.1f bytes per cycle, target %0.2f)", measured,
             real'(bytes) / window_cycles, target);
    tb_note($sformatf(
            "window of %0d cycles from cycle %0d: %0d load beats, %0d AXI reads during the window",
            window_cycles,
            window_start,
            beats,
            reads_after - reads_before
            ));
    begin
      longint loads = 0;
      real latency_sum = 0.0;
      foreach (env.model.events[index]) begin
        tb_event event_ = env.model.events[index];
        if (event_.op != OP_LOAD || event_.issue_cycle < window_start || event_.done_cycle >= window_end) continue;
        loads++;
        latency_sum += latency_of(event_);
      end
      // Refused offers show the block pushing back on the CUs
      tb_note($sformatf(
              "mean load latency %0.1f cycles, CU requests offered in %0.1f%% of CU cycles, %0.1f%% of them refused",
              loads == 0 ? 0.0 : latency_sum / loads,
              100.0 * offered / (window_cycles * env.num_cu),
              offered == 0 ? 0.0 : 100.0 * refused / offered
              ));
    end
    if (measured < target)
      tb_error($sformatf("L2 read bandwidth %0.3f of 512 bytes per cycle is below the target %0.2f", measured, target));
  endtask
endclass

// Device-scope release latency of one context while another context keeps
// the block busy with its own 2,000 dirty lines. The background either
// releases them at system scope (the stated target) or stores and releases
// them at device scope.
class test_target_release_latency extends tb_target_test;
  scope_e background_scope;
  int     background_ctx        = 1;
  int     background_cus        = 4;
  int     background_lines      = 2000;
  int     probe_ctx             = 9;
  int     probe_cu              = 8;
  int     dirty_lines           = 8;
  int     max_samples           = 200;
  int     min_samples           = 3;
  longint limit                 = 150;
  int     memory_latency        = 200;
  baddr_t background_base       = 48'h4000_0000;
  baddr_t probe_base            = 48'h5000_0000;
  int     probe_round;
  longint samples          [$];
  bit     background_done;
  longint background_start;
  longint background_end;

  function new(scope_e background_scope);
    this.background_scope = background_scope;
  endfunction

  // Plain stores of background lines [first, first + count) from one CU
  task automatic background_stores(tb_env env, int cu_index, int first, int count);
    for (int line = first; line < first + count; line++)
      env.cu[cu_index].issue(
          line_access(
          env, cu_index, background_ctx, 0, OP_STORE, background_base + baddr_t'(line) * LineBytes, 32'(line) << 8));
    env.cu[cu_index].wait_thread(env.model.thread(cu_index, background_ctx, 0));
  endtask

  // Eight dirty lines, then a device-scope release fence; returns its event
  task automatic probe_release(tb_env env, output tb_event fence);
    for (int line = 0; line < dirty_lines; line++)
      env.cu[probe_cu].issue(line_access(
                             env,
                             probe_cu,
                             probe_ctx,
                             0,
                             OP_STORE,
                             probe_base + baddr_t'(probe_round * dirty_lines + line) * LineBytes,
                             32'hB000_0000 | 32'(probe_round) << 8
                             ));
    env.cu[probe_cu].wait_thread(env.model.thread(probe_cu, probe_ctx, 0));
    probe_round++;
    fence = release_fence(env, probe_cu, probe_ctx, 0, SCOPE_DEVICE);
    env.cu[probe_cu].exec(fence);
  endtask

  // Probe releases until the background finishes; only those that complete
  // while it still runs are kept
  task automatic sample (tb_env env);
    while (!background_done && samples.size() < max_samples) begin
      tb_event fence;
      probe_release(env, fence);
      if (background_done) break;
      samples.push_back(latency_of(fence));
    end
  endtask

  task run(tb_env env);
    int remaining;
    int per_cu = background_lines / background_cus;
    tb_event background_release;
    longint worst = 0;
    real total = 0.0;
    string name = (background_scope == SCOPE_SYSTEM) ? "device_release_under_system_release" :
        "device_release_under_device_stores";
    max_cycles = 200000;
    if (!full_size(env)) return;
    full_rate(env, memory_latency);

    // Background stores, a share per CU
    if (background_scope == SCOPE_SYSTEM) begin
      remaining = background_cus;
      for (int index = 0; index < background_cus; index++) begin
        automatic int cu_index = index;
        fork
          begin
            background_stores(env, cu_index, cu_index * per_cu, per_cu);
            // Every line goes to the L2, so the system-scope release below
            // finds all of them dirty there
            env.cu[cu_index].exec(release_fence(env, cu_index, background_ctx, 0, SCOPE_DEVICE));
            remaining--;
          end
        join_none
      end
      while (remaining != 0) env.cycles(1);

      // First dirty lines of the probe before the system-scope release
      background_release = release_fence(env, 0, background_ctx, 0, SCOPE_SYSTEM);
      fork
        begin
          env.cu[0].exec(background_release);
          background_done = 1'b1;
        end
      join_none
      env.cycles(50);
      sample (env);
      while (!background_done) env.cycles(1);
      background_start = background_release.issue_cycle;
      background_end   = background_release.done_cycle;
      $display("MEASURE system_release_2000_lines %0d cycles (from the cycle the fence transfers)", latency_of(
               background_release));
    end else begin
      remaining = background_cus;
      background_start = cycle;
      for (int index = 0; index < background_cus; index++) begin
        automatic int cu_index = index;
        fork
          begin
            background_stores(env, cu_index, cu_index * per_cu, per_cu);
            env.cu[cu_index].exec(release_fence(env, cu_index, background_ctx, 0, SCOPE_DEVICE));
            remaining--;
          end
        join_none
      end
      fork
        begin
          while (remaining != 0) env.cycles(1);
          background_end  = cycle;
          background_done = 1'b1;
        end
      join_none
      env.cycles(50);
      sample (env);
      while (!background_done) env.cycles(1);
    end
    env.wait_idle();

    foreach (samples[index]) begin
      total += samples[index];
      if (samples[index] > worst) worst = samples[index];
    end
    tb_note($sformatf(
            "background of context %0d ran from cycle %0d to %0d", background_ctx, background_start, background_end));
    $display("MEASURE %s %0d cycles worst, %0.1f mean, over %0d releases of %0d dirty lines (target %0d)", name, worst,
             samples.size() == 0 ? 0.0 : total / samples.size(), samples.size(), dirty_lines, limit);
    if (samples.size() < min_samples)
      tb_error(
          $sformatf(
          "only %0d device-scope releases completed while the background ran, %0d needed", samples.size(), min_samples
          ));
    foreach (samples[index])
      if (samples[index] > limit)
        tb_error($sformatf("device-scope release %0d took %0d cycles, target %0d", index, samples[index], limit));
  endtask
endclass

// Queue probe of the share tests, run with +queue_probe. The testbench's
// probe (tb_queue_probe.svh) adds each stage's occupancy per context in every
// cycle of the span, and the cycles in which the stage refused the context.
typedef enum int {
  STAGE_L1_ENTRY,
  STAGE_L1_UNSENT,
  STAGE_L1_OQ,
  STAGE_L1_WC,
  STAGE_L1_TRACK,
  STAGE_XBAR,
  STAGE_SLICE_IN,
  STAGE_SLICE_TXN,
  STAGE_SLICE_WB,
  STAGE_MEM_RD,
  STAGE_MEM_WR,
  STAGE_AXI_RD,
  STAGE_AXI_WR,
  STAGE_COUNT
} probe_stage_e;

// Whole pools used up, in instance-cycles
typedef enum int {
  POOL_L1_ENTRIES,
  POOL_L1_OQ_SHARED,
  POOL_XBAR_OUT,
  POOL_SLICE_IN_SHARED,
  POOL_SLICE_TXN,
  POOL_SLICE_WB,
  POOL_AXI_RD_IDS,
  POOL_AXI_WR_IDS,
  POOL_REG_REFUSED,
  POOL_COUNT
} probe_pool_e;

// Steps of a device release on the probe CU
typedef enum int {
  PHASE_COALESCER,
  PHASE_HOLD,
  PHASE_MARKER,
  PHASE_LINES,
  PHASE_CLOSE,
  PHASE_DRAIN,
  PHASE_COUNT
} probe_phase_e;

bit     queue_span;
longint queue_cycles;
longint queue_held         [NumCtx] [STAGE_COUNT];
longint queue_refused      [NumCtx] [STAGE_COUNT];
longint queue_pool         [POOL_COUNT];
int     queue_release_cu   = -1;
int     queue_release_ctx  = -1;
int     queue_release_wave = -1;
bit     queue_release_open;
longint queue_releases;
longint queue_phase_cycles [PHASE_COUNT];
longint queue_phase_held   [PHASE_COUNT] [STAGE_COUNT];

// Places of the share tests' contexts on the CUs
typedef enum int {
  SHARE_ONE_WEIGHT_PER_CU,
  SHARE_ONE_OF_EACH_WEIGHT,
  SHARE_ALL_ON_EVERY_CU
} share_layout_e;

// Downstream bandwidth share: sixteen contexts with weights 1 to 4
// (ctx % 4 + 1) read lines that miss everywhere, each from its own address
// range, so every AXI burst belongs to the context of its range. Every
// context offers the same stream, so only the block can make the shares
// differ. The layout puts one context of each weight on every CU, or all
// sixteen on every CU, or the four contexts of one weight on each CU.
// In the write variants contexts 8 to 15 store new lines in streaming mode
// instead, each into an L2 way of its own, so once a writer has filled its
// way every store evicts one of its own dirty lines. Readers keep ways 0 to
// 7, the weights of readers and writers add up to 20 each, and readers are
// judged on the read bytes, writers on the written bytes.
// In the evict variant readers keep every way and load whole lines, writers
// write through, and every context's lines fall in sixteen set indexes of
// each slice. Readers' misses then evict writers' dirty lines from the start,
// and every such victim needs a general write-back entry.
// The gather variant keeps the evict layout, but every reader load takes
// one word from each of 32 new lines, and the lines of all contexts sit in
// one range with the slice and set bits spread over the low seven bits of n.
class test_target_bandwidth_share extends tb_target_test;
  share_layout_e layout;
  bit            writes;
  int            window_cycles     = 20000;
  int            bin_cycles        = 1000;
  int            span_cycles       = 40000;
  int            ramp_cycles       = 2000;
  int            fill_ramp_cycles  = 12000;
  int            memory_latency    = 200;
  int            per_thread        = 16;
  real           tolerance         = 0.05;
  real           min_waiting       = 0.9;
  string         name              = "bandwidth_share";
  bit            evict;
  bit            gather;

  // Gather variant: write-backs of a writer's line that only a reader's
  // miss can have forced, per bin of the span. A store can reach its slice
  // after a later one of another CU, so a write-back counts only when every
  // other line that writer stored to the same slice and set has been written
  // back already. Its own stores cannot have evicted it then, and each count
  // stands for a distinct reader's eviction.
  real           min_forced        = 0.01;
  longint        forced_tally      [$];
  longint        forced_by_writer  [NumCtx] [$];
  bit            unwritten         [NumCtx] [int] [baddr_t];

  // Written variant: readers and writers judged apart, each writer on the
  // written bytes of its own lines, and enough of every writer's write-backs
  // forced by readers' misses. A write-back is a four-beat burst whatever
  // its strobes, so each counts 128 bytes.
  bit            written;
  real           min_forced_written = 0.01;

  // Context 12 stores one word to each of 32 lines, so each of its
  // write-backs carries one strobed word in four beats
  int            scattered_ctx     = 12;

  // A weight-1 context that only runs wide compare-and-swaps with rel on one CU
  int            swap_ctx          = -1;
  int            swap_cu           = 0;
  int            swap_wave         = 40;
  int            swap_rounds       = 8;
  int            swap_min_rounds   = 4;
  tb_event       swap_current;
  longint        swap_flight;
  longint        swap_saturated;
  longint        swap_refused;
  tb_event       swaps             [$];
  real           swap_busy         [$];
  int            swap_refusals     [$];
  bit            swap_running;

  // A writer that follows every line it stores with a store-release of the
  // next one, and a reader that releases eight dirty lines on one CU
  // instead of reading there
  int            release_ctx       = -1;
  int            release_waves     = 2;
  int            probe_ctx         = -1;
  int            probe_cu          = 8;
  int            probe_wave        = 48;
  int            dirty_lines       = 8;
  longint        probe_limit       = 150;
  int            probe_min_samples = 3;
  int            probe_round;
  longint        probe_samples     [$];
  bit            probe_running;

  int            fill_lines;
  int            weight            [NumCtx];
  int            next_line         [NumCtx];
  longint        read_tally        [NumCtx] [$];
  longint        write_tally       [NumCtx] [$];
  longint        cu_lines_sum      [NumCtx];
  longint        axi_reads_sum     [NumCtx];
  longint        waiting_cycles    [NumCtx];
  longint        trip_sum          [NumCtx] [$];
  longint        trip_count        [NumCtx] [$];
  longint        fetched_at        [baddr_t];
  longint        window_start      = 64'h7FFF_FFFF_FFFF_FFFF;
  longint        window_end        = 64'h7FFF_FFFF_FFFF_FFFF;
  bit            stop;

  function new(share_layout_e layout, bit writes = 1'b0);
    this.layout = layout;
    this.writes = writes;
  endfunction

  function bit writer(int ctx);
    return writes && ctx >= NumCtx / 2;
  endfunction

  function bit scattered(int ctx);
    return writer(ctx) && ctx == scattered_ctx;
  endfunction

  function bit runs_on(int ctx, int cu_index);
    if (ctx == swap_ctx) return 1'b0;
    if (ctx == probe_ctx && cu_index == probe_cu) return 1'b0;
    case (layout)
      SHARE_ONE_WEIGHT_PER_CU:  return cu_index % 4 == ctx % 4;
      SHARE_ONE_OF_EACH_WEIGHT: return cu_index % 4 == ctx / 4;
      default:                  return 1'b1;
    endcase
  endfunction

  // Contexts held to the 5% of their weighted share
  function bit judged(int ctx);
    if (release_ctx >= 0) return ctx == release_ctx;
    return swap_ctx < 0;
  endfunction

  static function int request_lines(cu_req_t request);
    bit lines[baddr_t];
    for (int lane = 0; lane < NumLane; lane++)
    if (request.lane_mask[lane]) lines[baddr_t'(request.lane[lane].addr) >> LineOffW] = 1'b1;
    return lines.size();
  endfunction

  // Lines of a retry beat, from the instruction the CU model keeps outstanding
  static function int retry_lines(tb_env env, int cu_index, cu_rsp_t response);
    int key = tb_cu_agent::key_of(response.wave, response.tag);
    bit lines[baddr_t];
    if (!env.cu[cu_index].outstanding.exists(key)) return 0;
    for (int lane = 0; lane < NumLane; lane++)
    if (response.lane_retry[lane]) lines[env.cu[cu_index].outstanding[key].addr[lane] >> LineOffW] = 1'b1;
    return lines.size();
  endfunction

  static function baddr_t range_base(int ctx);
    return 48'h10_0000_0000 + baddr_t'(ctx) * 48'h1000_0000;
  endfunction

  // Line n of a context. In the evict variant bits 13:7 take the low seven
  // bits of n and bits 16:14 stay zero, so the lines cover sixteen set
  // indexes in every slice and each group of 128 puts one line in every
  // slice and set of them.
  // In the gather variant the line number (byte address >> 7) is
  // 0x300_0000 | c << 20 | (n >> 7) << 10 | (n & 15) << 3 | (n >> 4) & 7.
  // The set index takes n & 15 and the slice fold the rest, so again every
  // group of 128 covers sixteen sets in every slice.
  function baddr_t line_addr(int ctx, int line);
    baddr_t number;
    if (!evict) return range_base(ctx) + baddr_t'(line) * LineBytes;
    if (!gather) return range_base(ctx) + (baddr_t'(line >> 7) << 17) + baddr_t'(line % 128) * LineBytes;
    if (line >= 1 << 17) tb_error($sformatf("context %0d ran past its 131,072 lines", ctx));
    number = baddr_t'('h300_0000) | baddr_t'(ctx) << 20 | baddr_t'(line >> 7) << 10 | baddr_t'(line & 15) << 3 |
             baddr_t'((line >> 4) & 7);
    return number << LineOffW;
  endfunction

  function int owner(baddr_t addr);
    baddr_t number = addr >> LineOffW;
    if (gather) return (number >> 24 == 3) ? int'((number >> 20) & 15) : -1;
    if (addr < range_base(0) || addr >= range_base(NumCtx)) return -1;
    return int'((addr - range_base(0)) >> 28);
  endfunction

  // Slice and L2 set of a line: the XOR fold of addr[47:7] into the slice
  // number, and addr[16:10]
  static function int slice_set(baddr_t addr, int slices);
    int width = $clog2(slices);
    baddr_t number = addr >> LineOffW;
    int slice = 0;
    for (int bit_index = 0; bit_index < 48 - LineOffW; bit_index += width)
    slice ^= int'(number >> bit_index) & (slices - 1);
    return slice << 7 | int'(addr[16:10]);
  endfunction

  static function real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  task automatic read_counter(tb_env env, int ctx, int offset, output longint value);
    logic [31:0] low, high;
    bit slverr_low, slverr_high;
    env.apb.read(16'h1000 + 16'(ctx) * 16'h100 + 16'(offset), low, slverr_low);
    env.apb.read(16'h1000 + 16'(ctx) * 16'h100 + 16'(offset + 4), high, slverr_high);
    if (slverr_low || slverr_high) tb_error($sformatf("counter %h of context %0d refused", offset, ctx));
    value = {high[15:0], low};
  endtask

  // Beats of each context in 1,000-cycle bins of the span, R through the AR
  // that asked for them and W through the AW order of their port, with the
  // port figures summed per cycle
  task automatic monitor(tb_env env);
    int read_owner[int][int];
    int write_owner[int][$];
    int cu_lines[NumCtx];
    int axi_reads[NumCtx];
    int unfetched[NumCtx];
    longint accepted_at[int][int];
    int bin_count = span_cycles / bin_cycles;
    foreach (read_tally[ctx]) begin
      repeat (bin_count) read_tally[ctx].push_back(0);
      repeat (bin_count) write_tally[ctx].push_back(0);
      repeat (bin_count) trip_sum[ctx].push_back(0);
      repeat (bin_count) trip_count[ctx].push_back(0);
      repeat (bin_count) forced_by_writer[ctx].push_back(0);
    end
    repeat (bin_count) forced_tally.push_back(0);
    forever begin
      bit queued[NumCtx];
      bit swap_watch;
      bit all_waiting = 1'b1;
      int bin;
      env.cycles(1);
      #9;
      bin = (cycle >= window_start && cycle < window_end) ? int'((cycle - window_start) / bin_cycles) : -1;

      // Line requests accepted and answered at the CU ports
      foreach (env.cu_vif[index]) begin
        if (env.cu_vif[index].req_valid === 1'b1 &&
            env.cu_vif[index].req_ready[env.cu_vif[index].req.ctx] === 1'b1) begin
          int ctx = env.cu_vif[index].req.ctx;
          accepted_at[index][tb_cu_agent::key_of(env.cu_vif[index].req.wave, env.cu_vif[index].req.tag)] = cycle;
          cu_lines[ctx] += request_lines(env.cu_vif[index].req);
          if (env.cu_vif[index].req.op == OP_LOAD) unfetched[ctx] += request_lines(env.cu_vif[index].req);
          if (gather && writer(ctx) && env.cu_vif[index].req.op == OP_STORE)
            for (int lane = 0; lane < NumLane; lane++)
            if (env.cu_vif[index].req.lane_mask[lane]) begin
              baddr_t addr = baddr_t'(env.cu_vif[index].req.lane[lane].addr);
              unwritten[ctx][slice_set(addr, env.num_slice)][addr >> LineOffW] = 1'b1;
            end
        end

        // A retry beat takes back the lines its issue again will add
        if (env.cu_vif[index].rsp_valid === 1'b1 && env.cu_vif[index].rsp_ready === 1'b1) begin
          int ctx = env.cu_vif[index].rsp.ctx;
          if (env.cu_vif[index].rsp.retry === 1'b1) begin
            int lines = retry_lines(env, index, env.cu_vif[index].rsp);
            cu_lines[ctx] -= lines;
            if (env.cu_vif[index].rsp.op == OP_LOAD) unfetched[ctx] -= lines;
          end else if ((env.cu_vif[index].rsp.lane_done | env.cu_vif[index].rsp.lane_err) != 0) begin
            int key = tb_cu_agent::key_of(env.cu_vif[index].rsp.wave, env.cu_vif[index].rsp.tag);
            cu_lines[ctx]--;
            if (bin >= 0 && accepted_at[index].exists(key)) begin
              trip_sum[ctx][bin] += cycle - accepted_at[index][key];
              trip_count[ctx][bin]++;
            end
          end
        end
      end

      foreach (env.axi_vif[port]) begin
        int ctx;
        if (env.axi_vif[port].aw_valid === 1'b1 && env.axi_vif[port].aw_ready === 1'b1) begin
          ctx = owner(env.axi_vif[port].aw.addr);
          if (ctx < 0)
            tb_error($sformatf("port%0d AW to %h outside every context range", port, env.axi_vif[port].aw.addr));
          write_owner[port].push_back(ctx);
          if (written && ctx >= 0 && writer(ctx) && env.axi_vif[port].aw.len !== 3)
            tb_error($sformatf("port%0d write-back of %h of writer context %0d has AWLEN %0d, not a whole line", port,
                               env.axi_vif[port].aw.addr, ctx, env.axi_vif[port].aw.len));
          if (gather && ctx >= 0 && writer(ctx)) begin
            int key = slice_set(env.axi_vif[port].aw.addr, env.num_slice);
            baddr_t number = env.axi_vif[port].aw.addr >> LineOffW;
            if (unwritten[ctx].exists(key) && unwritten[ctx][key].exists(number)) begin
              unwritten[ctx][key].delete(number);
              if (bin >= 0 && unwritten[ctx][key].size() == 0) begin
                forced_tally[bin]++;
                forced_by_writer[ctx][bin]++;
              end
            end
          end
        end
        if (env.axi_vif[port].w_valid === 1'b1 && env.axi_vif[port].w_ready === 1'b1) begin
          if (write_owner[port].size() == 0) begin
            tb_error($sformatf("port%0d W beat ahead of its AW", port));
          end else begin
            if (write_owner[port][0] >= 0 && bin >= 0) write_tally[write_owner[port][0]][bin] += 32;
            if (env.axi_vif[port].w.last === 1'b1) void'(write_owner[port].pop_front());
          end
        end
        if (env.axi_vif[port].ar_valid === 1'b1 && env.axi_vif[port].ar_ready === 1'b1) begin
          ctx = owner(env.axi_vif[port].ar.addr);
          read_owner[port][env.axi_vif[port].ar.id] = ctx;
          fetched_at[env.axi_vif[port].ar.addr] = cycle;
          if (ctx >= 0) begin
            axi_reads[ctx]++;
            unfetched[ctx]--;
          end
        end
        if (env.axi_vif[port].r_valid !== 1'b1 || env.axi_vif[port].r_ready !== 1'b1) continue;
        ctx = read_owner[port].exists(env.axi_vif[port].r.id) ? read_owner[port][env.axi_vif[port].r.id] : -1;
        if (ctx < 0) begin
          tb_error($sformatf("port%0d R beat of id %0d outside every context range", port, env.axi_vif[port].r.id));
          continue;
        end
        if (bin >= 0) read_tally[ctx][bin] += 32;
        if (env.axi_vif[port].r.last === 1'b1) axi_reads[ctx]--;
      end
      swap_watch = swap_current != null && !swap_current.done && swap_current.issue_cycle >= 0;
      if (bin < 0 && !swap_watch) continue;

      // A context waits while a CU holds an instruction of it back, or while
      // it has a load without its AR or a store without its acknowledgment
      foreach (env.cu[index]) foreach (env.cu[index].pending[position]) queued[env.cu[index].pending[position].thread.ctx] = 1'b1;
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        bit waiting = queued[ctx] || unfetched[ctx] > 0 || (writer(ctx) && cu_lines[ctx] > 0);
        if (ctx != swap_ctx && !waiting) all_waiting = 1'b0;
        if (bin < 0) continue;
        cu_lines_sum[ctx]  += cu_lines[ctx];
        axi_reads_sum[ctx] += axi_reads[ctx];
        if (waiting) waiting_cycles[ctx]++;
      end

      // The other contexts around a compare-and-swap in flight
      if (swap_watch) begin
        swap_flight++;
        if (all_waiting) swap_saturated++;
        if ($countones(~env.cu_vif[swap_cu].req_ready & ~(16'(1) << swap_ctx)) >= NumCtx / 2) swap_refused++;
      end
    end
  endtask

  // One lane per load, because a miss fetches the whole line anyway, 32
  // lanes of one line in the evict variant and one word of each of 32 lines
  // in the gather variant
  task automatic reader(tb_env env, int cu_index, int ctx, int wave);
    while (!stop) begin
      tb_event event_;
      if (gather) begin
        event_ = env.make(cu_index, ctx, wave, OP_LOAD);
        for (int lane = 0; lane < NumLane; lane++)
        env.add_lane(event_, lane, line_addr(ctx, next_line[ctx]++) + 4 * lane);
      end else if (evict) begin
        event_ = line_access(env, cu_index, ctx, wave, OP_LOAD, line_addr(ctx, next_line[ctx]++));
      end else begin
        event_ = env.make(cu_index, ctx, wave, OP_LOAD);
        env.add_lane(event_, 0, line_addr(ctx, next_line[ctx]++));
      end
      env.cu[cu_index].issue(event_);
    end
  endtask

  // One store covering a whole line, or one word in each of 32 lines. Once
  // its way is full the release writer makes every second line a
  // store-release at device scope, which waits for the line before it.
  task automatic store_writer(tb_env env, int cu_index, int ctx, int wave);
    while (!stop) begin
      if (scattered(ctx)) begin
        tb_event event_ = env.make(cu_index, ctx, wave, OP_STORE);
        for (int lane = 0; lane < NumLane; lane++) begin
          int line = next_line[ctx]++;
          env.add_lane(event_, lane, range_base(ctx) + baddr_t'(line) * LineBytes + 4 * lane, {32'b0, 32'(line)});
        end
        env.cu[cu_index].issue(event_);
      end else begin
        int line = next_line[ctx]++;
        tb_event event_ = line_access(env, cu_index, ctx, wave, OP_STORE, line_addr(ctx, line), 32'(line));
        if (ctx == release_ctx && line > fill_lines && line % 2 == 1) begin
          event_.rel   = 1'b1;
          event_.scope = SCOPE_DEVICE;
        end
        env.cu[cu_index].issue(event_);
      end
    end
  endtask

  // Compare-and-swaps over the 32 words of a new line, each finding the
  // words at their initial values
  task automatic wide_swaps(tb_env env);
    for (int round = 0; round < swap_rounds && cycle + 4000 < window_end; round++) begin
      baddr_t line = range_base(swap_ctx) + baddr_t'(round) * LineBytes;
      tb_event swap = env.make(swap_cu, swap_ctx, swap_wave, OP_ATOMIC);
      swap.amo   = AMO_CAS;
      swap.rel   = 1'b1;
      swap.scope = SCOPE_DEVICE;
      for (int lane = 0; lane < NumLane; lane++) begin
        logic [63:0] initial_word = '0;
        for (int offset = 0; offset < 4; offset++)
        initial_word[8*offset+:8] = tb_store::init_byte(line + 4 * lane + offset);
        env.add_lane(swap, lane, line + 4 * lane, {32'b0, 32'hCA50_0000 | 32'(round) << 8 | 32'(lane)}, initial_word);
      end
      swap_flight    = 0;
      swap_saturated = 0;
      swap_refused   = 0;
      swap_current   = swap;
      env.cu[swap_cu].exec(swap);
      swap_current = null;
      swaps.push_back(swap);
      swap_busy.push_back(swap_flight == 0 ? 0.0 : real'(swap_saturated) / swap_flight);
      swap_refusals.push_back(int'(swap_refused));
      env.cycles(urange(500, 1500));
    end
    swap_running = 1'b0;
  endtask

  // Eight dirty lines, then a device-scope release fence, until the span ends
  task automatic probe_releases(tb_env env);
    baddr_t base = range_base(probe_ctx) + 48'h0800_0000;
    while (cycle < window_end) begin
      tb_event fence;
      for (int line = 0; line < dirty_lines; line++)
        env.cu[probe_cu].issue(line_access(env, probe_cu, probe_ctx, probe_wave, OP_STORE,
                                           base + baddr_t'(probe_round * dirty_lines + line) * LineBytes,
                                           32'hB000_0000 | 32'(probe_round) << 8));
      env.cu[probe_cu].wait_thread(env.model.thread(probe_cu, probe_ctx, probe_wave));
      probe_round++;
      fence = release_fence(env, probe_cu, probe_ctx, probe_wave, SCOPE_DEVICE);
      if (queue_span) queue_releases++;
      queue_release_open = 1'b1;
      env.cu[probe_cu].exec(fence);
      queue_release_open = 1'b0;
      if (fence.issue_cycle >= window_start && fence.done_cycle < window_end) probe_samples.push_back(latency_of(fence));
      env.cycles(urange(100, 300));
    end
    probe_running = 1'b0;
  endtask

  task run(tb_env env);
    int reader_weight = 0;
    int writer_weight = 0;
    int window_count = (span_cycles - window_cycles) / bin_cycles + 1;
    int window_bins = window_cycles / bin_cycles;
    int members[NumCtx];
    longint stall_start[NumCtx];
    longint stall_end[NumCtx];
    real ctx_worst[NumCtx];
    real ctx_mean[NumCtx];
    real worst = 0.0;
    real channel_worst[2] = '{0.0, 0.0};
    longint start;
    longint limit;
    max_cycles = fill_ramp_cycles + ramp_cycles + span_cycles + 40000;
    if (!full_size(env)) return;
    full_rate(env, memory_latency);
    env.check_bounds = 1'b0;
    fill_lines = 128 * env.num_slice;
    if (layout == SHARE_ALL_ON_EVERY_CU && !evict) per_thread = 8;
    foreach (env.cu[index]) env.cu[index].max_per_thread = per_thread;

    // Weights 1 to 4, MISS_CAP left at reset, writers in ways of their own
    // and in streaming mode, or in write-through mode in the evict variant.
    // The readers of the evict variant keep every way, so their misses
    // evict the writers' lines.
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      weight[ctx] = ctx % 4 + 1;
      env.weight[ctx] = weight[ctx];
      write_register(env, ctx, 'h0C, weight[ctx]);
      if (evict && writer(ctx)) begin
        write_register(env, ctx, 'h04, 32'(1) << ctx);
        write_register(env, ctx, 'h00, 32'd1);
      end else if (writes && !evict) begin
        write_register(env, ctx, 'h04, writer(ctx) ? 32'(1) << (8 + ctx - NumCtx / 2) : 32'h0000_00FF);
        if (writer(ctx)) write_register(env, ctx, 'h00, 32'd2);
      end
      if (writer(ctx)) writer_weight += weight[ctx];
      else if (ctx != swap_ctx) reader_weight += weight[ctx];
      members[ctx] = 0;
      foreach (env.cu[index]) if (runs_on(ctx, index)) members[ctx]++;
    end

    fork
      monitor(env);
    join_none
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      foreach (env.cu[index]) begin
        automatic int cu_index = index;
        automatic int ctx_index = ctx;
        if (!runs_on(ctx, index) || !writer(ctx)) continue;
        for (int wave = 0; wave < ((ctx == release_ctx) ? release_waves : 1); wave++) begin
          automatic int wave_index = ctx + NumCtx * wave;
          fork
            store_writer(env, cu_index, ctx_index, wave_index);
          join_none
        end
      end
    end

    // Every writer fills its way before the span, or its early stores evict
    // nothing and the windows measure the fill. The readers start after the
    // fill so that they do not slow it down. In the evict variant the ways
    // fill at once, and everyone starts together.
    start = cycle;
    if (writes && !evict) begin
      bit filled = 1'b0;
      while (!filled && cycle < start + fill_ramp_cycles) begin
        env.cycles(100);
        filled = 1'b1;
        for (int ctx = 0; ctx < NumCtx; ctx++) if (writer(ctx) && next_line[ctx] <= fill_lines + 256) filled = 1'b0;
      end
      for (int ctx = 0; ctx < NumCtx; ctx++)
        if (writer(ctx) && next_line[ctx] <= fill_lines)
          tb_error($sformatf("writer context %0d stored only %0d lines in the %0d cycles of the fill", ctx,
                             next_line[ctx], cycle - start));
      tb_note($sformatf("writers filled their ways in %0d cycles", cycle - start));
    end
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      foreach (env.cu[index]) begin
        automatic int cu_index = index;
        automatic int ctx_index = ctx;
        if (!runs_on(ctx, index) || writer(ctx)) continue;
        fork
          reader(env, cu_index, ctx_index, ctx_index);
        join_none
      end
    end
    env.cycles(ramp_cycles);
    window_start = cycle;
    window_end   = window_start + span_cycles;
    tb_note($sformatf("span from cycle %0d to %0d", window_start, window_end));
    if ($test$plusargs("queue_probe")) begin
      queue_release_cu   = probe_cu;
      queue_release_ctx  = probe_ctx;
      queue_release_wave = probe_wave;
      queue_span         = 1'b1;
    end
    if (swap_ctx >= 0) begin
      swap_running = 1'b1;
      fork
        wide_swaps(env);
      join_none
    end
    if (probe_ctx >= 0) begin
      probe_running = 1'b1;
      fork
        probe_releases(env);
      join_none
    end
    for (int ctx = 0; ctx < NumCtx; ctx++) read_counter(env, ctx, 'h48, stall_start[ctx]);
    while (cycle < window_end) env.cycles(1);
    queue_span = 1'b0;
    for (int ctx = 0; ctx < NumCtx; ctx++) read_counter(env, ctx, 'h48, stall_end[ctx]);
    while (swap_running || probe_running) env.cycles(1);
    stop = 1'b1;
    env.wait_idle();

    // Every window of the span against the weighted shares of its channel
    foreach (ctx_worst[ctx]) begin
      ctx_worst[ctx] = 0.0;
      ctx_mean[ctx] = 0.0;
    end
    for (int first = 0; first < window_count; first++) begin
      longint received[NumCtx];
      longint read_total = 0;
      longint write_total = 0;
      longint forced = 0;
      real window_worst = 0.0;
      int worst_ctx = -1;
      real side_worst[2] = '{0.0, 0.0};
      int side_ctx[2] = '{-1, -1};
      string side_names[2] = '{"reader", "writer"};
      string side_bytes[2] = '{"read", "written"};
      string text = "";
      foreach (received[ctx]) begin
        received[ctx] = 0;
        for (int bin = first; bin < first + window_bins; bin++)
        received[ctx] += writer(ctx) ? write_tally[ctx][bin] : read_tally[ctx][bin];
        if (writer(ctx)) write_total += received[ctx];
        else if (ctx != swap_ctx) read_total += received[ctx];
      end
      for (int bin = first; bin < first + window_bins; bin++) forced += forced_tally[bin];
      foreach (received[ctx]) begin
        longint total = writer(ctx) ? write_total : read_total;
        int weight_sum = writer(ctx) ? writer_weight : reader_weight;
        real expected = (ctx == swap_ctx) ? 0.0 : real'(total) * weight[ctx] / weight_sum;
        real deviation = (expected == 0.0) ? -1.0 : real'(received[ctx]) / expected - 1.0;
        if (ctx == swap_ctx) continue;
        ctx_mean[ctx] += (1.0 + deviation) / window_count;
        if (magnitude(deviation) > magnitude(ctx_worst[ctx])) ctx_worst[ctx] = deviation;
        if (judged(ctx) && magnitude(deviation) > magnitude(window_worst)) begin
          window_worst = deviation;
          worst_ctx = ctx;
        end
        if (judged(ctx) && magnitude(deviation) > magnitude(side_worst[writer(ctx)])) begin
          side_worst[writer(ctx)] = deviation;
          side_ctx[writer(ctx)] = ctx;
        end
        text = {text, $sformatf(" %0d:%0.3f", ctx, 1.0 + deviation)};
      end
      tb_note($sformatf("window from cycle %0d: %0.1f read and %0.1f written bytes per cycle, received over weighted share by context%s",
                        window_start + first * bin_cycles, real'(read_total) / window_cycles,
                        real'(write_total) / window_cycles, text));
      if (magnitude(window_worst) > magnitude(worst)) worst = window_worst;
      foreach (side_worst[side])
        if (magnitude(side_worst[side]) > magnitude(channel_worst[side])) channel_worst[side] = side_worst[side];

      // Readers' misses with a writer's dirty victim
      if (gather) begin
        longint read_lines = read_total / LineBytes;
        tb_note($sformatf("window from cycle %0d: %0d of the readers' %0d lines read evicted a writer's dirty line",
                          window_start + first * bin_cycles, forced, read_lines));
        if (real'(forced) < min_forced * read_lines)
          tb_error($sformatf("window from cycle %0d: only %0d of the readers' %0d lines read evicted a writer's dirty line, %0.0f%% needed",
                             window_start + first * bin_cycles, forced, read_lines, 100.0 * min_forced));
      end
      // Every writer's write-backs that readers forced, against its lines written
      if (written) begin
        longint written_lines = write_total / LineBytes;
        string counts = "";
        for (int ctx = 0; ctx < NumCtx; ctx++) begin
          longint own = 0;
          if (!writer(ctx)) continue;
          for (int bin = first; bin < first + window_bins; bin++) own += forced_by_writer[ctx][bin];
          counts = {counts, $sformatf(" %0d:%0d/%0d", ctx, own, received[ctx] / LineBytes)};
          if (real'(own) < min_forced_written * (received[ctx] / LineBytes))
            tb_error($sformatf("window from cycle %0d: only %0d of the %0d lines written back by writer context %0d were forced out by readers, %0.0f%% needed",
                               window_start + first * bin_cycles, own, received[ctx] / LineBytes, ctx,
                               100.0 * min_forced_written));
        end
        tb_note($sformatf("window from cycle %0d: %0d of the writers' %0d lines written back were forced out by readers, by context%s",
                          window_start + first * bin_cycles, forced, written_lines, counts));
        foreach (side_ctx[side])
          if (side_ctx[side] >= 0 && magnitude(side_worst[side]) > tolerance)
            tb_error($sformatf("window from cycle %0d: %s context %0d (weight %0d) received %0.1f%% of its weighted share of the %s bytes",
                               window_start + first * bin_cycles, side_names[side], side_ctx[side],
                               weight[side_ctx[side]], 100.0 * (1.0 + side_worst[side]), side_bytes[side]));
      end else if (worst_ctx >= 0 && magnitude(window_worst) > tolerance)
        tb_error($sformatf("window from cycle %0d: context %0d (weight %0d) received %0.1f%% of its weighted share",
                           window_start + first * bin_cycles, worst_ctx, weight[worst_ctx], 100.0 * (1.0 + window_worst)));
    end
    if (swap_ctx < 0)
      $display("MEASURE %s worst deviation %0.1f%% of the weighted share over %0d windows of %0d cycles (target 5%%)",
               name, 100.0 * magnitude(worst), window_count, window_cycles);
    if (written)
      $display("MEASURE %s readers %0.1f%% and writers %0.1f%% off their weighted shares of the read and the written bytes at worst (target 5%%)",
               name, 100.0 * magnitude(channel_worst[0]), 100.0 * magnitude(channel_worst[1]));

    // Per context: share, misses in flight, round trip, waiting and STALL
    limit = 2 * env.axi.longest + 96;
    begin
      longint count[NumCtx];
      real latency_sum[NumCtx];
      longint fetch_worst[NumCtx];
      foreach (count[ctx]) begin
        count[ctx] = 0;
        latency_sum[ctx] = 0.0;
        fetch_worst[ctx] = 0;
      end
      foreach (env.model.events[index]) begin
        tb_event event_ = env.model.events[index];
        int ctx = event_.thread.ctx;
        if (event_.thread.host || event_.issue_cycle < window_start || event_.issue_cycle >= window_end) continue;
        if (ctx == probe_ctx && event_.thread.wave == probe_wave) continue;
        count[ctx]++;
        latency_sum[ctx] += latency_of(event_);
        if (event_.op == OP_LOAD && gather) begin
          // From the last of the gather's reads
          longint fetched = -1;
          foreach (event_.lanes[lane]) begin
            baddr_t line = event_.addr[lane] >> LineOffW << LineOffW;
            if (event_.lanes[lane] && fetched_at.exists(line) && fetched_at[line] > fetched) fetched = fetched_at[line];
          end
          if (fetched >= 0 && event_.done_cycle - fetched > fetch_worst[ctx]) fetch_worst[ctx] = event_.done_cycle - fetched;
        end else if (event_.op == OP_LOAD && fetched_at.exists(event_.addr[0]) &&
            event_.done_cycle - fetched_at[event_.addr[0]] > fetch_worst[ctx])
          fetch_worst[ctx] = event_.done_cycle - fetched_at[event_.addr[0]];
      end
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        real waiting = real'(waiting_cycles[ctx]) / span_cycles;
        real latency = count[ctx] == 0 ? 0.0 : latency_sum[ctx] / count[ctx];
        longint trips = 0;
        real round_trip = 0.0;
        string role = "reader";
        if (ctx == swap_ctx) continue;
        for (int bin = 0; bin < trip_sum[ctx].size(); bin++) begin
          round_trip += trip_sum[ctx][bin];
          trips += trip_count[ctx][bin];
        end
        round_trip = (trips == 0) ? 0.0 : round_trip / trips;
        if (scattered(ctx)) role = "scattered writer";
        else if (ctx == release_ctx) role = "release writer";
        else if (writer(ctx)) role = "writer";
        tb_note($sformatf(
                "context %0d weight %0d %s on %0d CUs: %0.1f%% of its share on average, %0.1f%% in its worst window, %0.1f lines in flight at the CU ports and %0.1f reads at AXI, round trip %0.0f cycles per line at the CU port (%0d from AR at most, %0.0f per instruction from its first transfer), waiting %0.1f%% of cycles, STALL %0.1f%%",
                ctx, weight[ctx], role, members[ctx], 100.0 * ctx_mean[ctx],
                100.0 * (1.0 + ctx_worst[ctx]), real'(cu_lines_sum[ctx]) / span_cycles,
                real'(axi_reads_sum[ctx]) / span_cycles, round_trip,
                fetch_worst[ctx], latency, 100.0 * waiting, 100.0 * (stall_end[ctx] - stall_start[ctx]) / span_cycles));
        if (waiting < min_waiting)
          tb_error($sformatf("context %0d had a request waiting in only %0.1f%% of the span, so it did not saturate",
                             ctx, 100.0 * waiting));
        if (count[ctx] == 0) tb_error($sformatf("context %0d completed nothing in the span", ctx));
        if (fetch_worst[ctx] > limit)
          tb_error($sformatf("a miss of context %0d took %0d cycles from its AR to its response, above 2L + 96 = %0d",
                             ctx, fetch_worst[ctx], limit));
      end
    end
    if (swap_ctx >= 0) judge_swaps(env);
    if (probe_ctx >= 0) judge_probes();
    if (queue_cycles > 0) print_queues(env);
  endtask

  // Average occupancy of every stage per context over the span, and the
  // share of instance-cycles in which the stage refused the context
  function void print_queues(tb_env env);
    string stage_names[STAGE_COUNT] = '{"L1 entries", "L1 unsent", "L1 OQ flits", "L1 WC lines", "L1 track",
                                        "xbar flits", "slice in", "slice txn", "slice wb", "mem rd q", "mem wr q",
                                        "AXI rd ids", "AXI wr ids"};
    string pool_names[POOL_COUNT] = '{"L1 entries all busy (per CU)", "L1 OQ shared places all taken (per CU)",
                                      "crossbar output FIFO full (per slice)",
                                      "slice input shared places all taken (per slice)",
                                      "slice transaction entries all busy (per slice)",
                                      "slice write-back entries all busy (per slice)",
                                      "AXI read IDs all busy (per port)", "AXI write IDs all busy (per port)",
                                      "token-bucket asks refused (per slice)"};
    real env_cus = real'(env.num_cu);
    real env_slices = real'(env.num_slice);
    real pool_instances[POOL_COUNT] = '{env_cus, env_cus, env_slices, env_slices, env_slices, env_slices,
                                        env_slices / 2.0, env_slices / 2.0, env_slices};
    string phase_names[PHASE_COUNT] = '{"coalescer and response", "held for older stores", "marker",
                                        "lines written through", "epoch close", "epoch drain (acks)"};
    string line;
    real cycles = real'(queue_cycles);
    $display("QUEUE %s occupancy per context summed over the block, mean over %0d cycles", name, queue_cycles);
    line = "QUEUE ctx w   ";
    foreach (stage_names[stage]) line = {line, $sformatf(" %11s", stage_names[stage])};
    $display("%s", line);
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      line = $sformatf("QUEUE %3d %d   ", ctx, weight[ctx]);
      foreach (stage_names[stage]) line = {line, $sformatf(" %11.2f", queue_held[ctx][stage] / cycles)};
      $display("%s", line);
    end
    $display("QUEUE %s refusals per context, percent of instance-cycles", name);
    $display("QUEUE ctx w    L1 entry refused  unsent, OQ no room  OQ, xbar refused  slice in at limit  wb grant wait  mem rd q full  mem wr q full");
    for (int ctx = 0; ctx < NumCtx; ctx++)
      $display("QUEUE %3d %d   %17.1f %18.1f %17.1f %18.1f %14.1f %14.1f %14.1f", ctx, weight[ctx],
               100.0 * queue_refused[ctx][STAGE_L1_ENTRY] / (cycles * env_cus),
               100.0 * queue_refused[ctx][STAGE_L1_UNSENT] / (cycles * env_cus),
               100.0 * queue_refused[ctx][STAGE_L1_OQ] / (cycles * env_cus),
               100.0 * queue_refused[ctx][STAGE_SLICE_IN] / (cycles * env_slices),
               100.0 * queue_refused[ctx][STAGE_SLICE_WB] / (cycles * env_slices),
               100.0 * queue_refused[ctx][STAGE_MEM_RD] / (cycles * env_slices),
               100.0 * queue_refused[ctx][STAGE_MEM_WR] / (cycles * env_slices));
    foreach (pool_names[pool])
      $display("QUEUE %s: %0.1f%% of instance-cycles", pool_names[pool],
               100.0 * queue_pool[pool] / (cycles * pool_instances[pool]));
    if (queue_releases == 0) return;
    $display("QUEUE %s device releases of context %0d on CU %0d: %0d, cycles per release by step, with the context's lines meanwhile",
             name, queue_release_ctx, queue_release_cu, queue_releases);
    $display("QUEUE step                      cycles   WC lines   track   OQ flits  xbar flits  slice in  slice txn  slice wb");
    foreach (phase_names[phase]) begin
      real spent = real'(queue_phase_cycles[phase]);
      if (spent == 0.0) spent = 1.0;
      $display("QUEUE %-24s %8.1f %10.2f %7.2f %10.2f %11.2f %9.2f %10.2f %9.2f", phase_names[phase],
               queue_phase_cycles[phase] / real'(queue_releases), queue_phase_held[phase][STAGE_L1_WC] / spent,
               queue_phase_held[phase][STAGE_L1_TRACK] / spent, queue_phase_held[phase][STAGE_L1_OQ] / spent,
               queue_phase_held[phase][STAGE_XBAR] / spent, queue_phase_held[phase][STAGE_SLICE_IN] / spent,
               queue_phase_held[phase][STAGE_SLICE_TXN] / spent, queue_phase_held[phase][STAGE_SLICE_WB] / spent);
    end
  endfunction

  // Each compare-and-swap against its synchronization bound, with every
  // other context waiting in most of its flight
  function void judge_swaps(tb_env env);
    int busy_rounds = 0;
    longint longest = 0;
    foreach (swaps[index]) env.bound_only[swaps[index].id] = 1'b1;
    env.check_bounds = 1'b1;
    env.check_sync_bounds();
    env.check_bounds = 1'b0;
    foreach (swaps[index]) begin
      tb_event swap = swaps[index];
      real bound = env.bound_found.exists(swap.id) ? env.bound_found[swap.id] : -1.0;
      tb_note($sformatf(
              "compare-and-swap %0d of context %0d took %0d cycles, bound %0.0f, with every other context waiting in %0.1f%% of them and half or more refused at CU %0d in %0d",
              index, swap_ctx, latency_of(swap), bound, 100.0 * swap_busy[index], swap_cu,
              swap_refusals[index]));
      if (latency_of(swap) > longest) longest = latency_of(swap);
      if (bound < 0.0) tb_error($sformatf("compare-and-swap %0d has no bound", index));
      if (swap_busy[index] >= min_waiting) busy_rounds++;
    end
    $display("MEASURE %s %0d cycles at most over %0d compare-and-swaps of 32 lanes with rel, %0d of them with the others saturating",
             name, longest, swaps.size(), busy_rounds);
    if (busy_rounds < swap_min_rounds)
      tb_error($sformatf("only %0d compare-and-swaps ran with every other context waiting in %0.0f%% of their cycles, %0d needed",
                         busy_rounds, 100.0 * min_waiting, swap_min_rounds));
  endfunction

  function void judge_probes();
    longint longest = 0;
    real total = 0.0;

    // Every late release is printed, so that a known row can check each one
    if (error_print_limit < error_count + probe_samples.size())
      error_print_limit = error_count + probe_samples.size();
    foreach (probe_samples[index]) begin
      total += probe_samples[index];
      if (probe_samples[index] > longest) longest = probe_samples[index];
      if (probe_samples[index] > probe_limit)
        tb_error($sformatf("device-scope release %0d of context %0d took %0d cycles, target %0d", index, probe_ctx,
                           probe_samples[index], probe_limit));
    end
    $display("MEASURE %s device release of %0d dirty lines %0d cycles worst, %0.1f mean, over %0d releases (target %0d)",
             name, dirty_lines, longest, probe_samples.size() == 0 ? 0.0 : total / probe_samples.size(),
             probe_samples.size(), probe_limit);
    if (probe_samples.size() < probe_min_samples)
      tb_error($sformatf("only %0d device-scope releases completed in the span, %0d needed", probe_samples.size(),
                         probe_min_samples));
  endfunction
endclass

function automatic tb_test create_target_test(string name);
  test_target_release_latency release_latency;
  test_target_bandwidth_share share;
  case (name)
    "target_l2_bandwidth": begin
      test_target_l2_bandwidth test = new();
      return test;
    end
    "target_release_latency": begin
      release_latency = new(SCOPE_SYSTEM);
      return release_latency;
    end
    "target_release_latency_device": begin
      release_latency = new(SCOPE_DEVICE);
      return release_latency;
    end
    "target_bandwidth_share_mixed": begin
      share = new(SHARE_ONE_OF_EACH_WEIGHT);
      share.name = "bandwidth_share_mixed";
      return share;
    end
    "target_bandwidth_share_all": begin
      share = new(SHARE_ALL_ON_EVERY_CU);
      share.name = "bandwidth_share_all";
      return share;
    end
    "target_bandwidth_share_write": begin
      share = new(SHARE_ALL_ON_EVERY_CU, 1'b1);
      share.name = "bandwidth_share_write";
      return share;
    end
    "target_bandwidth_share_one_weight_per_cu": begin
      share = new(SHARE_ONE_WEIGHT_PER_CU);
      share.name = "bandwidth_share_one_weight_per_cu";
      return share;
    end
    "target_bandwidth_share_evict": begin
      share = new(SHARE_ALL_ON_EVERY_CU, 1'b1);
      share.name = "bandwidth_share_evict";
      share.evict = 1'b1;
      share.mid_allowed = 1'b1;
      share.scattered_ctx = -1;
      share.per_thread = 6;
      share.ramp_cycles = 1000;
      return share;
    end
    "target_bandwidth_share_evict_gather": begin
      share = new(SHARE_ALL_ON_EVERY_CU, 1'b1);
      share.name = "bandwidth_share_evict_gather";
      share.evict = 1'b1;
      share.gather = 1'b1;
      share.mid_allowed = 1'b1;
      share.scattered_ctx = -1;
      share.per_thread = 6;
      share.ramp_cycles = 1000;
      return share;
    end
    "target_bandwidth_share_evict_written": begin
      share = new(SHARE_ALL_ON_EVERY_CU, 1'b1);
      share.name = "bandwidth_share_evict_written";
      share.evict = 1'b1;
      share.gather = 1'b1;
      share.written = 1'b1;
      share.mid_allowed = 1'b1;
      share.scattered_ctx = -1;
      share.per_thread = 6;
      share.ramp_cycles = 1000;
      share.span_cycles = 21000;
      return share;
    end
    "target_share_wide_cas_release": begin
      share = new(SHARE_ALL_ON_EVERY_CU);
      share.name = "share_wide_cas_release";
      share.swap_ctx = 0;
      return share;
    end
    "target_share_release_every_line": begin
      share = new(SHARE_ALL_ON_EVERY_CU, 1'b1);
      share.name = "share_release_every_line";
      share.scattered_ctx = -1;
      share.release_ctx = 8;
      share.probe_ctx = 1;
      return share;
    end
    default: return null;
  endcase
endfunction
