// Completion bound of every instruction

class tb_bound;
  static function int line_count(tb_event event_);
    bit lines[baddr_t];
    if (event_.op == OP_FENCE) return 0;
    foreach (event_.lanes[lane]) if (event_.lanes[lane]) lines[event_.addr[lane]>>LineOffW] = 1'b1;
    return lines.size();
  endfunction

  static function bit is_release(tb_event event_);
    return (event_.rel && event_.may_write()) || (event_.op == OP_FENCE && event_.pred.w);
  endfunction

  static function bit overlaps(tb_event a, tb_event b);
    return a.issue_cycle <= b.done_cycle && b.issue_cycle <= a.done_cycle;
  endfunction

  static function longint ceil_div(longint numerator, longint denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction
endclass

function automatic void tb_env::check_sync_bounds();
  tb_event gpu[$];
  longint longest_latency = 0;
  longint memory = axi.longest;
  int failures = 0;
  if (!check_bounds) return;
  foreach (model.events[index])
  if (!model.events[index].thread.host && model.events[index].done)
    gpu.push_back(model.events[index]);
  foreach (gpu[index])
  if (gpu[index].done_cycle - gpu[index].issue_cycle > longest_latency)
    longest_latency = gpu[index].done_cycle - gpu[index].issue_cycle;

  foreach (gpu[index]) begin
    tb_event subject = gpu[index];
    int ctx = subject.thread.ctx;
    int weight_sum = 0;
    bit busy_ctx[int];
    bit system_atomic = 1'b0;
    int requests = tb_bound::line_count(subject);
    int older = 0;
    int others = 0;
    longint released = -1;
    longint system_released = -1;
    int system_copies = 0;
    int ratio, group, group_wb, distinct;
    longint hold, hold_wb, latency;
    real bound;

    // Contexts in flight with the subject, and other requests of its context
    for (int other = 0; other < gpu.size(); other++) begin
      tb_event peer = gpu[other];
      if (peer.issue_cycle > subject.done_cycle) break;
      if (peer.issue_cycle + longest_latency < subject.issue_cycle) continue;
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
    for (int other = 0; other < index; other++) begin
      tb_event peer = gpu[other];
      if (peer.thread.ctx != ctx || !tb_bound::is_release(
              peer
          ) || peer.done_cycle >= subject.issue_cycle)
        continue;
      if (peer.scope >= SCOPE_DEVICE && peer.thread.cu == subject.thread.cu && peer.issue_cycle > released)
        released = peer.issue_cycle;
      if (peer.scope == SCOPE_SYSTEM && peer.issue_cycle > system_released)
        system_released = peer.issue_cycle;
    end

    // N and K
    foreach (gpu[other]) begin
      tb_event peer = gpu[other];
      bit counted_older;
      if (peer == subject || peer.thread.ctx != ctx) continue;
      counted_older = peer.thread.cu == subject.thread.cu && peer.may_write() &&
          peer.issue_cycle < subject.issue_cycle && peer.issue_cycle > released;
      if (counted_older) older += tb_bound::line_count(peer);
      else if (tb_bound::overlaps(peer, subject)) others += tb_bound::line_count(peer);
      if (peer.scope == SCOPE_SYSTEM && tb_bound::is_release(
              peer
          ) && peer.issue_cycle < subject.issue_cycle && peer.done_cycle > subject.issue_cycle)
        system_copies++;
    end

    group = (ratio > tb_bound::ceil_div(32, quota_txn[ctx])) ? ratio :
        int'(tb_bound::ceil_div(32, quota_txn[ctx]));
    group_wb = (ratio > tb_bound::ceil_div(12, quota_wb[ctx])) ? ratio :
        int'(tb_bound::ceil_div(12, quota_wb[ctx]));
    hold = system_atomic ? (6 + 4 * retry_limit) * memory + 128 : 2 * memory + 64;
    hold_wb = 2 * memory + 64;
    requests += older + others;
    bound = 300.0 + 16.0 * ratio * requests;
    if (requests != 0) bound += hold * (1.0 + real'(group) * requests / 32.0);

    if (subject.scope == SCOPE_SYSTEM && tb_bound::is_release(subject)) begin
      real walk;
      bit mine[baddr_t];
      int writers[baddr_t][int];
      foreach (gpu[other]) begin
        tb_event peer = gpu[other];
        if (!peer.may_write() || peer.issue_cycle < system_released || peer.issue_cycle > subject.done_cycle)
          continue;
        foreach (peer.lanes[lane]) begin
          if (!peer.lanes[lane]) continue;
          writers[peer.addr[lane]>>LineOffW][peer.thread.ctx] = 1;
          if (peer.thread.ctx == ctx) mine[peer.addr[lane]>>LineOffW] = 1'b1;
        end
      end
      distinct = 0;
      foreach (writers[line]) if (mine.exists(line) || writers[line].size() >= 2) distinct++;
      walk = 512.0 * ratio + 2.0 * ratio * distinct + hold_wb * (3.0 + real'(group_wb) * distinct / 12.0);
      bound += walk * (1 + system_copies);
      if (subject.op == OP_STORE) bound += hold_wb;
    end
    if (subject.scope == SCOPE_SYSTEM && subject.op inside {OP_ATOMIC, OP_LR, OP_SC})
      bound += (6 + 4 * retry_limit) * memory + 128;

    latency = subject.done_cycle - subject.issue_cycle - (subject.low_at_done - subject.low_at_issue);
    if (regulated[ctx]) continue;
    if (real'(latency) > bound) begin
      failures++;
      tb_error($sformatf(
               "%s took %0d cycles, bound %0d (R %0d, N+K+a %0d, L %0d)",
               subject.describe(),
               latency,
               longint'(bound),
               ratio,
               requests,
               memory
               ));
    end
  end
endfunction
