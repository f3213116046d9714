// Completion bound of every instruction

class tb_bound;
  // Line requests of an instruction, each chunk of an atomic line counted
  static function int line_count(tb_event event_);
    int lanes[baddr_t];
    int requests = 0;
    if (event_.op == OP_FENCE) return 0;
    foreach (event_.lanes[lane]) begin
      baddr_t line = event_.addr[lane] >> LineOffW;
      if (!event_.lanes[lane]) continue;
      if (!lanes.exists(line)) lanes[line] = 0;
      if (event_.addr[lane] % event_.bytes() == 0) lanes[line]++;
    end
    foreach (lanes[line]) requests += (event_.op == OP_ATOMIC && lanes[line] > 8) ? (lanes[line] + 7) / 8 : 1;
    return requests;
  endfunction

  static function bit is_release(tb_event event_);
    return (event_.rel && event_.may_write()) || (event_.op == OP_FENCE && event_.pred.w);
  endfunction

  static function bit overlaps(tb_event a, tb_event b);
    return a.issue_cycle <= b.done_cycle && b.issue_cycle <= a.done_cycle;
  endfunction

  // Line requests of an instruction at each slice
  static function void slice_requests(tb_event event_, int slice_bits, output int requests[int]);
    int lanes[baddr_t];
    requests.delete();
    if (event_.op == OP_FENCE) return;
    foreach (event_.lanes[lane]) begin
      baddr_t line = event_.addr[lane] >> LineOffW;
      if (!event_.lanes[lane]) continue;
      if (!lanes.exists(line)) lanes[line] = 0;
      if (event_.addr[lane] % event_.bytes() == 0) lanes[line]++;
    end
    foreach (lanes[line]) begin
      int slice = 0;
      if (slice_bits != 0)
        for (int position = 0; position < 41; position += slice_bits)
        slice ^= int'((line >> position) & ((48'd1 << slice_bits) - 1));
      if (!requests.exists(slice)) requests[slice] = 0;
      requests[slice] += (event_.op == OP_ATOMIC && lanes[line] > 8) ? (lanes[line] + 7) / 8 : 1;
    end
  endfunction

  // Most requests in flight at once, from their issue and completion cycles
  static function int most_at_once(longint starts[$], longint ends[$]);
    int level = 0;
    int most = 0;
    int next_end = 0;
    starts.sort();
    ends.sort();
    foreach (starts[index]) begin
      while (next_end < ends.size() && ends[next_end] < starts[index]) begin
        level--;
        next_end++;
      end
      level++;
      if (level > most) most = level;
    end
    return most;
  endfunction

  static function longint ceil_div(longint numerator, longint denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction
endclass

// Running line count of one context's stores on one CU, in issue order
class tb_line_tally;
  longint issued[$];
  longint total [$];

  function void add(longint issue_cycle, int lines);
    total.push_back(((total.size() == 0) ? 0 : total[$]) + lines);
    issued.push_back(issue_cycle);
  endfunction

  // First entry issued at or after the cycle
  function int first_at(longint issue_cycle);
    int low = 0;
    int high = issued.size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (issued[middle] < issue_cycle) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  // Lines of the entries issued after one cycle and before another
  function int between(longint from_cycle, longint to_cycle);
    int first = first_at(from_cycle + 1);
    int last = first_at(to_cycle);
    if (last <= first) return 0;
    return int'(total[last-1] - ((first == 0) ? 0 : total[first-1]));
  endfunction
endclass

// The peers of an instruction are found through indexes, because a scan of
// every instruction for every instruction took most of a long test's time.
// Instructions are taken in issue order, so the peers in flight with one lie
// within the longest latency before it, the latest completed releases grow
// as the instructions go on, and the older stores of a context and CU are a
// range of its running line count.
function automatic void tb_env::check_sync_bounds();
  tb_event gpu[$];
  int lines[$];
  int slice_lines[int][int];
  int slice_bits = $clog2(num_slice);
  longint longest_latency = 0;
  longint memory = axi.longest;
  int failures = 0;
  int window_low = 0;
  int capped = 0;
  int backlogged = 0;
  int walked = 0;
  int most_walks = 0;
  real walked_share = 0.0;

  // Releases by completion, with the latest issue so far per context and CU
  tb_event releases[$];
  int next_release = 0;
  longint device_released[int][int];
  longint system_released_by[int];

  // Stores and atomics of each context and CU, and every instruction, in issue order
  tb_line_tally writes[int][int];
  tb_line_tally all = new();

  if (!check_bounds) return;
  foreach (model.events[index])
  if (!model.events[index].thread.host && model.events[index].done)
    gpu.push_back(model.events[index]);

  // Issue order, kept stable; the CU models issue in cycle order already
  for (int index = 1; index < gpu.size(); index++) begin
    tb_event moved = gpu[index];
    int place = index;
    while (place > 0 && gpu[place-1].issue_cycle > moved.issue_cycle) begin
      gpu[place] = gpu[place-1];
      place--;
    end
    gpu[place] = moved;
  end

  for (int position = 0; position < gpu.size(); position++) begin
    tb_event event_ = gpu[position];
    int ctx = event_.thread.ctx;
    int cu = event_.thread.cu;
    int per_slice[int];
    lines.push_back(tb_bound::line_count(event_));
    tb_bound::slice_requests(event_, slice_bits, per_slice);
    if (per_slice.size() != 0) slice_lines[position] = per_slice;
    all.add(event_.issue_cycle, 0);
    if (event_.done_cycle - event_.issue_cycle > longest_latency)
      longest_latency = event_.done_cycle - event_.issue_cycle;
    if (tb_bound::is_release(event_)) releases.push_back(event_);
    if (event_.may_write()) begin
      if (!writes.exists(ctx) || !writes[ctx].exists(cu)) writes[ctx][cu] = new();
      writes[ctx][cu].add(event_.issue_cycle, lines[position]);
    end
  end
  releases.sort with (item.done_cycle);

  for (int index = 0; index < gpu.size(); index++) begin
    tb_event subject = gpu[index];
    int ctx = subject.thread.ctx;
    int cu = subject.thread.cu;
    int weight_sum = 0;
    bit busy_ctx[int];
    bit system_atomic = 1'b0;
    int requests = lines[index];
    int older = 0;
    int others = 0;
    longint released = -1;
    longint system_released = -1;
    int walks = 0;
    int cap = 17;
    longint starts[int][$];
    longint ends[int][$];
    int ratio, group, group_wb, distinct;
    bit system_release;
    longint hold, hold_wb, latency;
    real bound;
    if (bound_only.size() != 0 && !bound_only.exists(subject.id)) continue;

    // Contexts in flight with the subject, and other requests of its context
    while (gpu[window_low].issue_cycle + longest_latency < subject.issue_cycle) window_low++;
    for (int other = window_low; other < gpu.size(); other++) begin
      tb_event peer = gpu[other];
      if (peer.issue_cycle > subject.done_cycle) break;
      if (!tb_bound::overlaps(peer, subject)) continue;
      busy_ctx[peer.thread.ctx] = 1'b1;
      if (peer.scope == SCOPE_SYSTEM && peer.op inside {OP_ATOMIC, OP_LR, OP_SC})
        system_atomic = 1'b1;
    end
    foreach (busy_ctx[busy]) weight_sum += weight[busy];
    foreach (host.busy_from[entry])
    if (host.busy_from[entry] <= subject.done_cycle && host.busy_to[entry] >= subject.issue_cycle) begin
      weight_sum += 15;
      break;
    end
    ratio = int'(tb_bound::ceil_div(weight_sum, weight[ctx]));

    // Latest completed releases of the context before the subject
    while (next_release < releases.size() && releases[next_release].done_cycle < subject.issue_cycle) begin
      tb_event peer = releases[next_release++];
      int peer_ctx = peer.thread.ctx;
      int peer_cu = peer.thread.cu;
      if (peer.scope >= SCOPE_DEVICE && (!device_released[peer_ctx].exists(peer_cu)
          || peer.issue_cycle > device_released[peer_ctx][peer_cu]))
        device_released[peer_ctx][peer_cu] = peer.issue_cycle;
      if (peer.scope == SCOPE_SYSTEM && (!system_released_by.exists(peer_ctx)
          || peer.issue_cycle > system_released_by[peer_ctx]))
        system_released_by[peer_ctx] = peer.issue_cycle;
    end
    if (device_released.exists(ctx) && device_released[ctx].exists(cu)) released = device_released[ctx][cu];
    if (system_released_by.exists(ctx)) system_released = system_released_by[ctx];

    // N: lines of the context's stores on this CU issued after that release
    if (writes.exists(ctx) && writes[ctx].exists(cu)) older = writes[ctx][cu].between(released, subject.issue_cycle);

    // K: the context's other requests in flight with the subject
    for (int other = window_low; other < gpu.size(); other++) begin
      tb_event peer = gpu[other];
      bit counted_older;
      if (peer.issue_cycle > subject.done_cycle) break;
      if (peer.thread.ctx != ctx) continue;
      if (peer == subject) begin
        if (slice_lines.exists(other))
        foreach (slice_lines[other][slice])
        repeat (slice_lines[other][slice]) begin
          starts[slice].push_back(subject.issue_cycle);
          ends[slice].push_back(subject.done_cycle);
        end
        continue;
      end
      counted_older = peer.thread.cu == subject.thread.cu && peer.may_write() &&
          peer.issue_cycle < subject.issue_cycle && peer.issue_cycle > released;
      if (!counted_older && tb_bound::overlaps(peer, subject)) others += lines[other];
      if (tb_bound::overlaps(peer, subject) && slice_lines.exists(other))
      foreach (slice_lines[other][slice])
      repeat (slice_lines[other][slice]) begin
        starts[slice].push_back((peer.issue_cycle > subject.issue_cycle) ? peer.issue_cycle : subject.issue_cycle);
        ends[slice].push_back(peer.done_cycle);
      end
      if (peer.scope == SCOPE_SYSTEM && tb_bound::is_release(peer) && tb_bound::overlaps(peer, subject))
        walks++;
    end

    // m: the lowest MISS_CAP while the subject is in flight. A cap above 17
    // acts as 17. We keep the old value for 16 cycles after a write because
    // the L1s take the new one a few cycles after the access.
    foreach (apb.cap_cycle[ctx][entry]) begin
      int value = (apb.cap_value[ctx][entry] < 17) ? apb.cap_value[ctx][entry] : 17;
      if (apb.cap_cycle[ctx][entry] > subject.done_cycle) break;
      if (apb.cap_cycle[ctx][entry] + 16 < subject.issue_cycle) cap = value;
      else if (value < cap) cap = value;
    end

    // A backlog at a slice needs more of the context's requests there at once
    // than QUOTA.TXN, so we take m as 4 whenever the in-flight intervals allow that.
    if (cap < 17) capped++;
    if (cap > 4)
    foreach (starts[slice])
    if (tb_bound::most_at_once(starts[slice], ends[slice]) > quota_txn[ctx]) begin
      cap = 4;
      backlogged++;
      break;
    end

    group = ratio;
    if (tb_bound::ceil_div(32, quota_txn[ctx]) > group) group = int'(tb_bound::ceil_div(32, quota_txn[ctx]));
    if (tb_bound::ceil_div(17, cap) > group) group = int'(tb_bound::ceil_div(17, cap));
    group_wb = (ratio > tb_bound::ceil_div(12, quota_wb[ctx])) ? ratio :
        int'(tb_bound::ceil_div(12, quota_wb[ctx]));
    hold = system_atomic ? (6 + 4 * retry_limit) * memory + 128 : 2 * memory + 64;
    hold_wb = 2 * memory + 64;
    requests += older + others;
    bound = 300.0 + 16.0 * ratio * requests;
    if (requests != 0) bound += hold * (1.0 + real'(group) * requests / 32.0);

    // Y: every system-scope release of the context in flight beside the
    // subject can hold its messages at a slice for one walk
    system_release = subject.scope == SCOPE_SYSTEM && tb_bound::is_release(subject);
    if (!system_release && requests == 0) walks = 0;
    if (system_release || walks != 0) begin
      real walk;
      bit mine[baddr_t];
      int writers[baddr_t][int];
      for (int other = all.first_at(system_released); other < gpu.size(); other++) begin
        tb_event peer = gpu[other];
        if (peer.issue_cycle > subject.done_cycle) break;
        if (!peer.may_write()) continue;
        foreach (peer.lanes[lane]) begin
          if (!peer.lanes[lane]) continue;
          writers[peer.addr[lane]>>LineOffW][peer.thread.ctx] = 1;
          if (peer.thread.ctx == ctx) mine[peer.addr[lane]>>LineOffW] = 1'b1;
        end
      end
      distinct = 0;
      foreach (writers[line]) if (mine.exists(line) || writers[line].size() >= 2) distinct++;
      walk = 512.0 * ratio + 2.0 * ratio * distinct + hold_wb * (3.0 + real'(group_wb) * distinct / 12.0);
      bound += walk * walks;
      if (system_release) bound += walk;
      if (system_release && subject.op == OP_STORE) bound += hold_wb;
    end
    if (subject.scope == SCOPE_SYSTEM && subject.op inside {OP_ATOMIC, OP_LR, OP_SC})
      bound += (6 + 4 * retry_limit) * memory + 128;

    latency = subject.done_cycle - subject.issue_cycle - (subject.low_at_done - subject.low_at_issue) -
        subject.replay_wait;
    if (bound_only.size() != 0) bound_found[subject.id] = bound;
    if (regulated[ctx]) continue;
    if (walks != 0) begin
      walked++;
      if (walks > most_walks) most_walks = walks;
      if (real'(latency) / bound > walked_share) walked_share = real'(latency) / bound;
    end
    if (real'(latency) > bound) begin
      failures++;
      tb_error($sformatf(
               "%s took %0d cycles, bound %0d (R %0d, G %0d, N+K+a %0d, Y %0d, L %0d)",
               subject.describe(),
               latency,
               longint'(bound),
               ratio,
               group,
               requests,
               walks,
               memory
               ));
    end
  end
  tb_note($sformatf("bound checked with MISS_CAP below 17 for %0d instructions, with a possible backlog for %0d",
                    capped, backlogged));
  tb_note($sformatf("bound checked with Y above 0 for %0d instructions, Y at most %0d, latency at most %0.1f%% of such a bound",
                    walked, most_walks, 100.0 * walked_share));
endfunction
