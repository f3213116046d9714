// Reads whose dirty victims need a write-back entry while every entry is busy

// Readers 0 to 7 load one word from each of 32 new lines per instruction and
// may allocate only in ways 8 to 15. Writers 8 to 15 store whole new lines,
// each into a way of its own, and writer 8 makes every fourth line of each
// CU a store-release, at system scope every sixteenth line and at device
// scope otherwise. Every context's lines fall in the same sixteen set indexes
// of each slice, so a reader's miss mostly evicts a writer's dirty line, and
// with memory at 200 cycles the write-backs keep the general write-back
// entries of the slices busy.
class test_wbwait_gather extends tb_target_test;
  string  name              = "wbwait_gather";
  int     memory_latency    = 200;
  int     ramp_cycles       = 1000;
  int     span_cycles       = 22000;
  int     drain_cycles      = 40000;
  int     bin_cycles        = 1000;
  int     reader_depth      = 2;
  int     writer_depth      = 6;
  int     release_ctx       = 8;
  int     release_every     = 4;
  int     system_every      = 16;
  int     min_releases      = 3;
  logic [15:0] reader_ways  = 16'hFF00;
  real    min_waiting       = 0.9;

  // The 5% over 20,000 cycles of "Downstream shares", applied to the read
  // bytes of the readers and counted on the R channel as the requirement
  // counts them. Even with the write-back entries binding, the readers move
  // over 1,000 lines in such a window at small or mid size, so a weight-1
  // reader is due 50 or more, and one line, at most 2% of its share, fits
  // inside the 5% without widening it.
  int     window_cycles     = 20000;
  real    tolerance         = 0.05;

  // A waiting context wins at least one of every ceil(40 / WEIGHT) grants of
  // a slice, and every busy entry frees within 2L + 64 = 464 cycles, so with
  // the twelve general write-back entries binding a weight-1 context is
  // granted within 4 * 464 cycles and its line reaches the CU 2L + 96 = 496
  // cycles later, 2,352 cycles in all. We allow 4,000 for the L1 and the
  // crossbar in front of the slice. While every wavefront of the releasing
  // writer waits for a release, the synchronization bound judges it instead.
  int     progress_cycles   = 4000;

  // Four progress windows without a line is taken as a hang, and the
  // watchdog ends the run with the outstanding instructions
  int     hang_cycles       = 16000;

  // Case counter. A write-back of writer c's line whose AW is taken while c
  // has stored no later line in the same slice set was evicted by a reader's
  // miss, because only c and the readers allocate in way c. Writer 8 is left
  // out, since its system releases write lines back too. Such a write-back
  // counts as busy when at least twelve writes of its slice, itself
  // included, are in flight at the port (AW taken, B not yet). Only writer 8
  // holds a reserved entry, at most one per slice, so at least eleven of the
  // twelve general entries were busy then. We ask for ten such cases in
  // every 4,000 cycles.
  int     general_entries   = 12;
  int     case_window       = 4000;
  int     min_busy_cases    = 10;

  int     weight            [NumCtx];
  int     next_line         [NumCtx];
  longint read_tally        [NumCtx] [$];
  longint write_tally       [NumCtx] [$];
  longint forced_tally      [$];
  longint busy_tally        [$];
  longint forced_level      [17];
  longint waiting_cycles    [NumCtx];
  longint last_progress     [NumCtx];
  longint longest_gap       [NumCtx];
  int     release_open      [NumCtx];
  baddr_t latest_store      [NumCtx] [int];
  tb_event releases         [$];
  longint window_start      = 64'h7FFF_FFFF_FFFF_FFFF;
  longint window_end        = 64'h7FFF_FFFF_FFFF_FFFF;
  bit     stop;

  function bit writer(int ctx);
    return ctx >= NumCtx / 2;
  endfunction

  // Line n of context c is line number (byte address >> 7)
  // 0x300_0000 | c << 20 | (n >> 7) << 10 | (n & 15) << 3 | (n >> 4) & 7
  function baddr_t line_addr(int ctx, int line);
    baddr_t number;
    if (line >= 1 << 17) tb_error($sformatf("context %0d ran past its 131,072 lines", ctx));
    number = baddr_t'('h300_0000) | baddr_t'(ctx) << 20 | baddr_t'(line >> 7) << 10 | baddr_t'(line & 15) << 3 |
             baddr_t'((line >> 4) & 7);
    return number << LineOffW;
  endfunction

  static function int owner(baddr_t addr);
    baddr_t number = addr >> LineOffW;
    return (number >> 24 == 3) ? int'((number >> 20) & 15) : -1;
  endfunction

  static function int slice_of(baddr_t addr, int slices);
    int width = $clog2(slices);
    baddr_t number = addr >> LineOffW;
    int slice = 0;
    for (int bit_index = 0; bit_index < 48 - LineOffW; bit_index += width)
    slice ^= int'(number >> bit_index) & (slices - 1);
    return slice;
  endfunction

  static function int slice_set(baddr_t addr, int slices);
    return slice_of(addr, slices) << 7 | int'(addr[16:10]);
  endfunction

  static function real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  task automatic reader(tb_env env, int cu_index, int ctx);
    tb_thread thread = env.model.thread(cu_index, ctx, ctx);
    while (!stop) begin
      tb_event event_;
      while (env.cu[cu_index].thread_outstanding.exists(thread.id) &&
             env.cu[cu_index].thread_outstanding[thread.id] >= reader_depth)
        env.cycles(1);
      if (stop) break;
      event_ = env.make(cu_index, ctx, ctx, OP_LOAD);
      for (int lane = 0; lane < NumLane; lane++)
      env.add_lane(event_, lane, line_addr(ctx, next_line[ctx]++) + 4 * lane);
      env.cu[cu_index].issue(event_);
    end
  endtask

  // A release is a synchronization, so issue returns only once it is done
  task automatic store_writer(tb_env env, int cu_index, int ctx);
    int count = 0;
    while (!stop) begin
      int line = next_line[ctx]++;
      tb_event event_ = line_access(env, cu_index, ctx, ctx, OP_STORE, line_addr(ctx, line),
                                    32'(ctx) << 24 | 32'(line));
      count++;
      if (ctx == release_ctx && count % release_every == 0) begin
        event_.rel   = 1'b1;
        event_.scope = (count % system_every == 0) ? SCOPE_SYSTEM : SCOPE_DEVICE;
        release_open[ctx]++;
        env.cu[cu_index].issue(event_);
        release_open[ctx]--;
        if (event_.issue_cycle >= window_start && event_.done_cycle < window_end) releases.push_back(event_);
      end else begin
        env.cu[cu_index].issue(event_);
      end
    end
  endtask

  // Bytes per context in bins of the span, the write-backs that readers
  // forced, and the cycles since each context last completed a line
  task automatic monitor(tb_env env);
    int read_owner[int][int];
    int write_owner[int][$];
    int write_slice[int][int];
    int in_flight[int];
    int unfetched[NumCtx];
    int unacked[NumCtx];
    bit gap_open[NumCtx];
    int bin_count = span_cycles / bin_cycles;
    foreach (read_tally[ctx]) begin
      repeat (bin_count) read_tally[ctx].push_back(0);
      repeat (bin_count) write_tally[ctx].push_back(0);
    end
    repeat (bin_count) forced_tally.push_back(0);
    repeat (bin_count) busy_tally.push_back(0);
    forever begin
      bit queued[NumCtx];
      int bin;
      env.cycles(1);
      #9;
      bin = (cycle >= window_start && cycle < window_end) ? int'((cycle - window_start) / bin_cycles) : -1;

      // Lines requested and completed at the CU ports
      foreach (env.cu_vif[index]) begin
        virtual tb_cu_if cu_port = env.cu_vif[index];
        if (cu_port.req_valid === 1'b1 && cu_port.req_ready[cu_port.req.ctx] === 1'b1) begin
          int ctx = cu_port.req.ctx;
          int lines = test_target_bandwidth_share::request_lines(cu_port.req);
          if (cu_port.req.op == OP_LOAD) unfetched[ctx] += lines;
          if (cu_port.req.op == OP_STORE && !cu_port.req.released) begin
            unacked[ctx] += lines;
            for (int lane = 0; lane < NumLane; lane++)
            if (cu_port.req.lane_mask[lane]) begin
              baddr_t addr = baddr_t'(cu_port.req.lane[lane].addr);
              latest_store[ctx][slice_set(addr, env.num_slice)] = addr >> LineOffW;
            end
          end
        end
        if (cu_port.rsp_valid === 1'b1 && cu_port.rsp_ready === 1'b1) begin
          int ctx = cu_port.rsp.ctx;
          if (cu_port.rsp.retry === 1'b1) begin
            int lines = test_target_bandwidth_share::retry_lines(env, index, cu_port.rsp);
            if (cu_port.rsp.op == OP_LOAD) unfetched[ctx] -= lines;
            else unacked[ctx] -= lines;
          end else if ((cu_port.rsp.lane_done | cu_port.rsp.lane_err) != 0) begin
            last_progress[ctx] = cycle;
            if (cu_port.rsp.op == OP_STORE) unacked[ctx]--;
          end
        end
      end

      // B before AW, so that a write that ends in this cycle is not counted
      // beside one that starts
      foreach (env.axi_vif[port]) begin
        virtual tb_axi_if axi = env.axi_vif[port];
        int ctx;
        if (axi.b_valid === 1'b1 && axi.b_ready === 1'b1) begin
          if (write_slice[port].exists(axi.b.id)) begin
            in_flight[write_slice[port][axi.b.id]]--;
            write_slice[port].delete(axi.b.id);
          end else begin
            tb_error($sformatf("port%0d B of write ID %0d without its AW", port, axi.b.id));
          end
        end
        if (axi.aw_valid === 1'b1 && axi.aw_ready === 1'b1) begin
          baddr_t addr = baddr_t'(axi.aw.addr);
          int slice = slice_of(addr, env.num_slice);
          ctx = owner(addr);
          if (ctx < 0) tb_error($sformatf("port%0d AW to %h outside every context's lines", port, addr));
          write_owner[port].push_back(ctx);
          write_slice[port][axi.aw.id] = slice;
          if (!in_flight.exists(slice)) in_flight[slice] = 0;
          in_flight[slice]++;
          if (bin >= 0 && ctx >= 0 && writer(ctx) && ctx != release_ctx) begin
            int key = slice_set(addr, env.num_slice);
            if (latest_store[ctx].exists(key) && latest_store[ctx][key] == addr >> LineOffW) begin
              forced_tally[bin]++;
              if (in_flight[slice] < 17) forced_level[in_flight[slice]]++;
              if (in_flight[slice] >= general_entries) busy_tally[bin]++;
            end
          end
        end
        if (axi.w_valid === 1'b1 && axi.w_ready === 1'b1) begin
          if (write_owner[port].size() == 0) begin
            tb_error($sformatf("port%0d W beat ahead of its AW", port));
          end else begin
            if (write_owner[port][0] >= 0 && bin >= 0) write_tally[write_owner[port][0]][bin] += 32;
            if (axi.w.last === 1'b1) void'(write_owner[port].pop_front());
          end
        end
        if (axi.ar_valid === 1'b1 && axi.ar_ready === 1'b1) begin
          ctx = owner(baddr_t'(axi.ar.addr));
          if (ctx < 0) tb_error($sformatf("port%0d AR to %h outside every context's lines", port, axi.ar.addr));
          else unfetched[ctx]--;
          read_owner[port][axi.ar.id] = ctx;
        end
        if (axi.r_valid === 1'b1 && axi.r_ready === 1'b1) begin
          ctx = read_owner[port].exists(axi.r.id) ? read_owner[port][axi.r.id] : -1;
          if (ctx >= 0 && bin >= 0) read_tally[ctx][bin] += 32;
        end
      end
      if (bin < 0) continue;

      // Saturation, and the gaps between completed lines
      foreach (env.cu[index]) foreach (env.cu[index].pending[position]) queued[env.cu[index].pending[position].thread.ctx] = 1'b1;
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        longint gap;
        if (queued[ctx] || (writer(ctx) ? unacked[ctx] > 0 : unfetched[ctx] > 0)) waiting_cycles[ctx]++;
        if (release_open[ctx] == env.num_cu) last_progress[ctx] = cycle;
        gap = cycle - last_progress[ctx];
        if (gap > longest_gap[ctx]) longest_gap[ctx] = gap;
        if (gap <= progress_cycles) begin
          gap_open[ctx] = 1'b0;
        end else if (!gap_open[ctx]) begin
          gap_open[ctx] = 1'b1;
          tb_error($sformatf("context %0d (weight %0d) completed no line at a CU port for %0d cycles from cycle %0d",
                             ctx, weight[ctx], progress_cycles, last_progress[ctx]));
        end
        if (gap == hang_cycles) begin
          tb_error($sformatf("context %0d completed no line for %0d cycles, so the run stops", ctx, hang_cycles));
          max_cycles = cycle + 1;
        end
      end
    end
  endtask

  task run(tb_env env);
    int reader_weight = 0;
    int writer_weight = 0;
    int window_count = (span_cycles - window_cycles) / bin_cycles + 1;
    int window_bins = window_cycles / bin_cycles;
    int case_bins = case_window / bin_cycles;
    real worst = 0.0;
    longint forced_sum = 0;
    longint busy_sum = 0;
    longint fewest_busy = -1;
    int device_releases = 0;
    int system_releases = 0;
    longint release_worst = 0;
    real release_total = 0.0;
    max_cycles = ramp_cycles + span_cycles + drain_cycles;
    full_rate(env, memory_latency);
    foreach (env.cu[index]) env.cu[index].max_per_thread = writer_depth;

    // Weights 1 to 4, readers in the writers' ways, writers in write-through
    // mode and one way each
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      weight[ctx] = ctx % 4 + 1;
      env.weight[ctx] = weight[ctx];
      write_register(env, ctx, 'h0C, weight[ctx]);
      if (writer(ctx)) begin
        write_register(env, ctx, 'h04, 32'(1) << ctx);
        write_register(env, ctx, 'h00, 32'd1);
        writer_weight += weight[ctx];
      end else begin
        write_register(env, ctx, 'h04, 32'(reader_ways));
        reader_weight += weight[ctx];
      end
    end

    fork
      monitor(env);
    join_none
    foreach (env.cu[index]) begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        automatic int cu_index = index;
        automatic int ctx_index = ctx;
        fork
          begin
            if (writer(ctx_index)) store_writer(env, cu_index, ctx_index);
            else reader(env, cu_index, ctx_index);
          end
        join_none
      end
    end
    env.cycles(ramp_cycles);
    window_start = cycle;
    window_end   = window_start + span_cycles;
    foreach (last_progress[ctx]) last_progress[ctx] = window_start;
    tb_note($sformatf("span from cycle %0d to %0d", window_start, window_end));
    while (cycle < window_end) env.cycles(1);
    stop = 1'b1;
    env.wait_idle();
    tb_note($sformatf("drained at cycle %0d", cycle));

    // Readers' read bytes against their weights in every window
    for (int first = 0; first < window_count; first++) begin
      longint received[NumCtx];
      longint read_total = 0;
      longint write_total = 0;
      real window_worst = 0.0;
      int worst_ctx = -1;
      string text = "";
      foreach (received[ctx]) begin
        received[ctx] = 0;
        for (int bin = first; bin < first + window_bins; bin++)
        received[ctx] += writer(ctx) ? write_tally[ctx][bin] : read_tally[ctx][bin];
        if (writer(ctx)) write_total += received[ctx];
        else read_total += received[ctx];
      end
      foreach (received[ctx]) begin
        real expected = writer(ctx) ? real'(write_total) * weight[ctx] / writer_weight :
                                      real'(read_total) * weight[ctx] / reader_weight;
        real deviation = (expected == 0.0) ? -1.0 : real'(received[ctx]) / expected - 1.0;
        text = {text, $sformatf(" %0d:%0.3f", ctx, 1.0 + deviation)};
        if (!writer(ctx) && magnitude(deviation) > magnitude(window_worst)) begin
          window_worst = deviation;
          worst_ctx = ctx;
        end
      end
      tb_note($sformatf("window from cycle %0d: %0.1f read and %0.1f written bytes per cycle, received over weighted share by context%s",
                        window_start + first * bin_cycles, real'(read_total) / window_cycles,
                        real'(write_total) / window_cycles, text));
      if (magnitude(window_worst) > magnitude(worst)) worst = window_worst;
      if (worst_ctx >= 0 && magnitude(window_worst) > tolerance)
        tb_error($sformatf("window from cycle %0d: reader context %0d (weight %0d) received %0.1f%% of its weighted share of the read bytes",
                           window_start + first * bin_cycles, worst_ctx, weight[worst_ctx],
                           100.0 * (1.0 + window_worst)));
    end
    $display("MEASURE %s worst reader deviation %0.1f%% of the weighted share of the read bytes over %0d windows of %0d cycles (tolerance %0.0f%%)",
             name, 100.0 * magnitude(worst), window_count, window_cycles, 100.0 * tolerance);

    // Forced write-backs with the general entries busy, in every case window
    for (int first = 0; first + case_bins <= forced_tally.size(); first += case_bins) begin
      longint busy = 0;
      for (int bin = first; bin < first + case_bins; bin++) busy += busy_tally[bin];
      if (fewest_busy < 0 || busy < fewest_busy) fewest_busy = busy;
      if (busy < min_busy_cases)
        tb_error($sformatf("window from cycle %0d: only %0d readers' misses evicted a writer's dirty line with the general write-back entries busy, %0d needed",
                           window_start + first * bin_cycles, busy, min_busy_cases));
    end
    foreach (forced_tally[bin]) begin
      forced_sum += forced_tally[bin];
      busy_sum += busy_tally[bin];
    end
    $display("MEASURE %s %0d write-backs forced by readers' misses, %0d of them with the general entries busy, at least %0d in every %0d cycles",
             name, forced_sum, busy_sum, fewest_busy, case_window);
    begin
      string text = "";
      foreach (forced_level[level]) text = {text, $sformatf(" %0d:%0d", level, forced_level[level])};
      tb_note($sformatf("forced write-backs by writes of their slice in flight at their AW:%s", text));
    end

    // Progress and saturation of every context
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      real waiting = real'(waiting_cycles[ctx]) / span_cycles;
      string role = writer(ctx) ? "writer" : "reader";
      if (ctx == release_ctx) role = "releasing writer, outside its releases,";
      tb_note($sformatf("context %0d weight %0d %s: longest gap between completed lines %0d cycles, waiting %0.1f%% of the span",
                        ctx, weight[ctx], role, longest_gap[ctx], 100.0 * waiting));
      if (waiting < min_waiting)
        tb_error($sformatf("context %0d had a request waiting in only %0.1f%% of the span, so it did not saturate",
                           ctx, 100.0 * waiting));
    end

    // Releases of the writer, which the synchronization bound judges
    foreach (releases[index]) begin
      longint latency = latency_of(releases[index]);
      if (releases[index].scope == SCOPE_SYSTEM) system_releases++;
      else device_releases++;
      release_total += latency;
      if (latency > release_worst) release_worst = latency;
    end
    $display("MEASURE %s %0d device and %0d system store-releases of context %0d, %0.1f cycles mean, %0d worst",
             name, device_releases, system_releases, release_ctx,
             releases.size() == 0 ? 0.0 : release_total / releases.size(), release_worst);
    if (device_releases < min_releases || system_releases < min_releases)
      tb_error($sformatf("only %0d device and %0d system store-releases of context %0d completed in the span, %0d of each needed",
                         device_releases, system_releases, release_ctx, min_releases));
  endtask
endclass

function automatic tb_test create_wbwait_test(string name);
  case (name)
    "wbwait_gather": begin
      test_wbwait_gather test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
