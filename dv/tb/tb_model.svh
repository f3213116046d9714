// Transaction-level model of scoped release consistency

// Vector clock over model threads; a missing entry means nothing of that thread
class tb_clock;
  int stamp[int];

  function int get(int thread_id);
    if (stamp.exists(thread_id)) return stamp[thread_id];
    return -1;
  endfunction

  function tb_clock copy();
    tb_clock result = new();
    result.stamp = stamp;
    return result;
  endfunction

  function void merge(tb_clock other);
    foreach (other.stamp[thread_id]) begin
      if (!stamp.exists(thread_id) || stamp[thread_id] < other.stamp[thread_id])
        stamp[thread_id] = other.stamp[thread_id];
    end
  endfunction

  static function tb_clock meet(tb_clock left, tb_clock right);
    tb_clock result = new();
    foreach (left.stamp[thread_id]) begin
      if (right.stamp.exists(thread_id))
        result.stamp[thread_id] = (left.stamp[thread_id] < right.stamp[thread_id]) ?
            left.stamp[thread_id] : right.stamp[thread_id];
    end
    return result;
  endfunction
endclass

// One wavefront of one context on one CU, or the host
class tb_thread;
  int      id;
  int      cu;
  int      ctx;
  int      wave;
  bit      host;
  int      next_seq;
  int      frontier                 = -1;
  bit      completed[int];
  tb_clock clock                    = new();

  // Release fence that later plain stores carry
  bit      fence_release_valid;
  tb_clock fence_release_clock;
  scope_e  fence_release_scope;

  // Releases observed by plain loads, for a later acquire fence
  tb_clock observed_clock      [$];
  scope_e  observed_scope      [$];
  int      observed_thread     [$];

  // Latest completed system-scope release
  int      drained_seq              = -1;
  int      released_seq             = -1;

  function string name();
    if (host) return "host";
    return $sformatf("cu%0d/ctx%0d/wave%0d", cu, ctx, wave);
  endfunction
endclass

// One instruction as issued by a CU model or the host
class tb_event;
  int                id;
  tb_thread          thread;
  int                seq;
  int                frontier;
  tb_clock           clock;
  op_e               op;
  amo_e              amo;
  size_e             size;
  bit                acq;
  bit                rel;
  fence_set_t        pred;
  fence_set_t        succ;
  scope_e            scope;
  lane_mask_t        lanes;
  baddr_t            addr           [NumLane];
  logic       [63:0] wdata          [NumLane];
  logic       [63:0] cmp            [NumLane];
  logic       [63:0] rdata          [NumLane];
  bit                writes         [NumLane];
  lane_mask_t        done_mask;
  longint            lane_cycle     [NumLane];
  lane_mask_t        err;
  lane_mask_t        sc_fail;
  longint            issue_cycle               = -1;
  longint            done_cycle                = -1;
  longint            global_cycle              = -1;
  bit                expect_err;
  bit                release_valid;
  tb_clock           release_clock;
  scope_e            release_scope;
  bit                done;
  int                tag;
  int                beats;
  bit                expect_refusal;
  longint            low_at_issue;
  longint            low_at_done;

  // Hand-back state kept by the CU model
  int                issues;
  lane_mask_t        send_lanes;
  lane_mask_t        issue_lanes;
  lane_mask_t        issue_done;
  lane_mask_t        open_lanes;
  lane_mask_t        retried;
  lane_mask_t        issue_masks    [$];
  longint            transfer_step             = -1;
  bit                replay;
  bit                whole_due;
  int                retry_beats;
  longint            replay_wait;
  longint            back_step;
  longint            retry_cycles   [$];
  lane_mask_t        retry_masks    [$];
  lane_mask_t        retry_issues   [$];
  longint            hold_step;

  // Release step handed back: reissue beats taken, and the transfer of the
  // first issue marked released
  int                reissue_beats;
  longint            reissue_cycle             = -1;
  bit                released;
  longint            released_cycle            = -1;

  function new();
    amo = AMO_ADD;
    size = SIZE_4B;
    pred = '0;
    succ = '0;
    scope = SCOPE_WAVEFRONT;
    lanes = '0;
    done_mask = '0;
    err = '0;
    sc_fail = '0;
    foreach (addr[lane]) begin
      addr[lane]  = '0;
      wdata[lane] = '0;
      cmp[lane]   = '0;
      rdata[lane] = '0;
    end
  endfunction

  function int unsigned bytes();
    return (size == SIZE_8B) ? 8 : 4;
  endfunction

  function bit is_sync();
    return acq || rel || op == OP_FENCE;
  endfunction

  function bit reads();
    return op inside {OP_LOAD, OP_ATOMIC, OP_LR};
  endfunction

  function bit may_write();
    return op inside {OP_STORE, OP_ATOMIC, OP_SC};
  endfunction

  // A release that the L1 hands back for its release step
  function bit needs_reissue();
    return rel && may_write() && lanes != 0;
  endfunction

  function int first_lane();
    foreach (lanes[lane]) if (lanes[lane]) return lane;
    return 0;
  endfunction

  function string lanes_text(bit read_data);
    string text = "";
    foreach (lanes[lane])
    if (lanes[lane])
      text = {
        text, $sformatf(" %0d:%h=%h", lane, addr[lane], read_data ? rdata[lane] : wdata[lane])
      };
    return text;
  endfunction

  function string describe();
    string text;
    text = $sformatf("%s %s", thread.name(), op.name());
    if (op == OP_ATOMIC) text = {text, ".", amo.name()};
    if (acq) text = {text, ".acq"};
    if (rel) text = {text, ".rel"};
    if (op == OP_FENCE)
      text = {
        text,
        $sformatf(
            " pred=%s%s succ=%s%s",
            pred.r ? "r" : "",
            pred.w ? "w" : "",
            succ.r ? "r" : "",
            succ.w ? "w" : ""
        )
      };
    if (is_sync() || op == OP_ATOMIC) text = {text, ".", scope_name(scope)};
    text = {text, $sformatf(" lanes=%h issued=%0d", lanes, issue_cycle)};
    for (int lane = 0; lane < NumLane; lane++) begin
      if (lanes[lane]) begin
        text = {text, $sformatf(" first lane %0d addr=%h", lane, addr[lane])};
        break;
      end
    end
    return text;
  endfunction
endclass

// One lane of a write, as seen by one byte
class tb_write;
  tb_event event_;
  int      lane;

  function byte unsigned value(baddr_t byte_addr);
    logic [63:0] word = event_.wdata[lane];
    return word[8*(byte_addr-event_.addr[lane])+:8];
  endfunction
endclass

class tb_model;
  tb_thread threads[int];
  tb_event  events            [      $];
  tb_write  writes            [baddr_t] [      $];
  tb_write  observed[int]               [baddr_t] [$];
  bit       observed_key[int]           [baddr_t] [int];
  tb_store  store;
  int       next_event;
  int       host_id                                    = 1 << 20;
  int       host_acknowledged                          = -1;
  bit       check_memory                               = 1'b1;

  // Coherence order learnt from observations, per word, beyond happens-before
  tb_write  co_next           [baddr_t] [int] [$];
  tb_write  co_sources        [baddr_t] [      $];
  bit       co_known          [longint];
  int       co_count          [baddr_t];
  bit       atomic_word       [baddr_t];

  // Word addresses each context's stores and atomics write, for the memory
  // check of a system-scope release
  bit       context_words     [int] [baddr_t];

  // Values of the last memory write of each byte, for stale overwrite checks
  tb_write  memory_holder     [baddr_t] [      $];
  bit       memory_holder_init[baddr_t];

  function new(tb_store store);
    this.store = store;
  endfunction

  function tb_thread thread(int cu, int ctx, int wave);
    int key = (cu * NumCtx + ctx) * NumWave + wave;
    if (!threads.exists(key)) begin
      tb_thread created = new();
      created.id   = key;
      created.cu   = cu;
      created.ctx  = ctx;
      created.wave = wave;
      threads[key] = created;
    end
    return threads[key];
  endfunction

  function tb_thread host_thread();
    if (!threads.exists(host_id)) begin
      tb_thread created = new();
      created.id = host_id;
      created.host = 1'b1;
      threads[host_id] = created;
    end
    return threads[host_id];
  endfunction

  // Whether a synchronization of this scope joins the two threads
  static function bit scope_covers(scope_e scope, tb_thread left, tb_thread right);
    case (scope)
      SCOPE_WAVEFRONT: return left == right;
      SCOPE_WORKGROUP:
      return !left.host && !right.host && left.cu == right.cu && left.ctx == right.ctx;
      SCOPE_DEVICE: return !left.host && !right.host;
      default: return 1'b1;
    endcase
  endfunction

  // Write a happens before write b
  static function bit write_before(tb_event a, tb_event b);
    if (a == b) return 1'b0;
    if (a.thread == b.thread) return a.seq < b.seq;
    return a.seq <= b.clock.get(a.thread.id);
  endfunction

  // Store a happens before access b, or precedes it in b's program order
  static function bit visible_to(tb_event a, tb_event b);
    if (a == b) return 1'b0;
    if (a.thread == b.thread) return a.seq < b.seq;
    return a.seq <= b.clock.get(a.thread.id);
  endfunction

  // Lanes of one instruction on one word take effect in lane order
  static function bit entry_before(tb_write a, tb_write b);
    if (a.event_ == b.event_) return a.lane < b.lane;
    return write_before(a.event_, b.event_);
  endfunction

  static function int entry_key(tb_write entry);
    return entry.event_.id * NumLane + entry.lane;
  endfunction

  function void add_co_edge(baddr_t word_addr, tb_write from, tb_write to);
    int key = entry_key(from);
    longint pair = {32'(key), 32'(entry_key(to))};
    if (key == entry_key(to) || co_known.exists(pair) || entry_before(from, to)) return;

    // Words that atomics write are left to the add-chain check, and a word
    // stops learning after 256 orderings. The search below grows with the
    // square of the orderings, and contended atomics or a hot flag would
    // otherwise take minutes at full size.
    if (atomic_word.exists(word_addr)) return;
    if (co_count.exists(word_addr) && co_count[word_addr] >= 256) return;
    co_count[word_addr] = co_count.exists(word_addr) ? co_count[word_addr] + 1 : 1;
    co_known[pair] = 1'b1;
    if (!co_next.exists(word_addr) || !co_next[word_addr].exists(key))
      co_sources[word_addr].push_back(from);
    co_next[word_addr][key].push_back(to);
  endfunction

  // Store a is before store b in every coherence order still possible
  function bit co_before(baddr_t word_addr, tb_write a, tb_write b);
    tb_write frontier[$];
    bit seen[int];
    if (entry_before(a, b)) return 1'b1;
    if (!co_sources.exists(word_addr)) return 1'b0;
    frontier.push_back(a);
    seen[entry_key(a)] = 1'b1;
    while (frontier.size() != 0) begin
      tb_write node = frontier.pop_front();
      foreach (co_sources[word_addr][index]) begin
        tb_write source = co_sources[word_addr][index];
        if (entry_key(source) != entry_key(node) && !entry_before(node, source)) continue;
        foreach (co_next[word_addr][entry_key(source)][link]) begin
          tb_write next = co_next[word_addr][entry_key(source)][link];
          if (entry_key(next) == entry_key(b) || entry_before(next, b)) return 1'b1;
          if (!seen.exists(entry_key(next))) begin
            seen[entry_key(next)] = 1'b1;
            frontier.push_back(next);
          end
        end
      end
    end
    return 1'b0;
  endfunction

  function void issue(tb_event event_, longint now);
    tb_thread thread = event_.thread;
    event_.id = next_event++;
    event_.seq = thread.next_seq++;
    event_.frontier = thread.frontier;
    event_.clock = thread.clock;
    event_.issue_cycle = now;
    events.push_back(event_);

    // Release clocks cover everything the thread issued before
    // The signalling write of a release is its own write, so an acquirer
    // that reads it is ordered after the write itself, not only after the
    // accesses before it. Leaving it out accepts the forbidden WRC outcome.
    if (event_.rel && event_.may_write()) begin
      event_.release_valid = 1'b1;
      event_.release_clock = thread.clock.copy();
      event_.release_clock.stamp[thread.id] = event_.seq;
      event_.release_scope = event_.scope;
    end else if (event_.may_write() && thread.fence_release_valid) begin
      event_.release_valid = 1'b1;
      event_.release_clock = thread.fence_release_clock;
      event_.release_scope = thread.fence_release_scope;
    end
    if (event_.op == OP_FENCE && event_.pred.w && event_.succ.w) begin
      thread.fence_release_valid = 1'b1;
      thread.fence_release_clock = thread.clock.copy();
      thread.fence_release_clock.stamp[thread.id] = event_.seq - 1;
      thread.fence_release_scope = event_.scope;
    end

    if (event_.may_write()) begin
      for (int lane = 0; lane < NumLane; lane++) begin
        if (!event_.lanes[lane]) continue;
        if (event_.op != OP_STORE)
          for (int offset = 0; offset < event_.bytes(); offset += 4) atomic_word[event_.addr[lane]+offset] = 1'b1;
        event_.writes[lane] = (event_.op == OP_STORE);
        for (int offset = 0; offset < event_.bytes(); offset++) begin
          tb_write entry = new();
          entry.event_ = event_;
          entry.lane   = lane;
          writes[event_.addr[lane]+offset].push_back(entry);
          if (!thread.host && ((event_.addr[lane] + offset) & 48'h3) == 0)
            context_words[thread.ctx][event_.addr[lane]+offset] = 1'b1;
        end
      end
    end
  endfunction

  // Writes whose whole lane value equals what a read lane returned
  function void source_release(tb_event reader, int lane, output bit valid, output tb_clock clock,
                               output scope_e scope, output tb_thread source);
    baddr_t address = reader.addr[lane];
    int match_count = 0;
    valid  = 1'b0;
    clock  = null;
    source = null;
    scope  = SCOPE_SYSTEM;
    if (!writes.exists(address)) return;
    foreach (writes[address][index]) begin
      tb_event writer = writes[address][index].event_;
      logic [63:0] mask = (reader.size == SIZE_8B) ? '1 : 64'hFFFF_FFFF;
      if (writer == reader || !writer.writes[writes[address][index].lane]) continue;
      if (writer.addr[writes[address][index].lane] != address || writer.size != reader.size)
        continue;
      if (((writer.wdata[writes[address][index].lane] ^ reader.rdata[lane]) & mask) != 0) continue;
      if (writer.issue_cycle > reader.done_cycle) continue;
      match_count++;
      if (!writer.release_valid) begin
        valid = 1'b0;
        return;
      end
      // Ambiguous sources give only what all of them would give
      if (clock == null) begin
        clock  = writer.release_clock;
        scope  = writer.release_scope;
        source = writer.thread;
      end else begin
        clock = tb_clock::meet(clock, writer.release_clock);
        if (writer.thread != source || writer.release_scope != scope) return;
      end
    end
    // The initial value has no release
    if (((init_lane(
            address, reader.size
        ) ^ reader.rdata[lane]) &
            ((reader.size == SIZE_8B) ? 64'hFFFF_FFFF_FFFF_FFFF : 64'hFFFF_FFFF)) == 0)
      return;
    valid = match_count > 0 && clock != null;
  endfunction

  function logic [63:0] init_lane(baddr_t address, size_e size);
    logic [63:0] value = '0;
    for (int offset = 0; offset < ((size == SIZE_8B) ? 8 : 4); offset++)
    value[8*offset+:8] = tb_store::init_byte(address + offset);
    return value;
  endfunction

  static function logic [63:0] amo_result(amo_e amo, size_e size, logic [63:0] old_value,
                                          logic [63:0] operand, logic [63:0] compare,
                                          output bit writes);
    logic [63:0] result;
    logic signed [63:0] old_signed, operand_signed;
    bit less_signed, less_unsigned;
    if (size == SIZE_4B) begin
      old_value = {32'b0, old_value[31:0]};
      operand = {32'b0, operand[31:0]};
      compare = {32'b0, compare[31:0]};
      old_signed = 64'(signed'(old_value[31:0]));
      operand_signed = 64'(signed'(operand[31:0]));
    end else begin
      old_signed = old_value;
      operand_signed = operand;
    end
    less_signed = operand_signed < old_signed;
    less_unsigned = operand < old_value;
    writes = 1'b1;
    case (amo)
      AMO_ADD:  result = old_value + operand;
      AMO_AND:  result = old_value & operand;
      AMO_OR:   result = old_value | operand;
      AMO_XOR:  result = old_value ^ operand;
      AMO_SMIN: result = less_signed ? operand : old_value;
      AMO_SMAX: result = less_signed ? old_value : operand;
      AMO_UMIN: result = less_unsigned ? operand : old_value;
      AMO_UMAX: result = less_unsigned ? old_value : operand;
      AMO_SWAP: result = operand;
      default: begin
        writes = old_value == compare;
        result = operand;
      end
    endcase
    if (size == SIZE_4B) result[63:32] = '0;
    return result;
  endfunction

  function void join_clock(tb_thread thread, tb_clock clock);
    tb_clock joined = thread.clock.copy();
    joined.merge(clock);
    joined.stamp.delete(thread.id);
    thread.clock = joined;
  endfunction

  function void complete(tb_event event_, longint now);
    tb_thread thread = event_.thread;
    event_.done_cycle = now;
    event_.done = 1'b1;
    thread.completed[event_.seq] = 1'b1;
    while (thread.completed.exists(
        thread.frontier + 1
    )) begin
      thread.completed.delete(thread.frontier + 1);
      thread.frontier++;
    end

    // Atomic and conditional writes become known now
    for (int lane = 0; lane < NumLane; lane++) begin
      if (!event_.lanes[lane]) continue;
      if (event_.err[lane]) event_.writes[lane] = 1'b0;
      else if (event_.op == OP_ATOMIC) begin
        bit writes_lane;
        event_.wdata[lane] = amo_result(
            event_.amo,
            event_.size,
            event_.rdata[lane],
            event_.wdata[lane],
            event_.cmp[lane],
            writes_lane
        );
        event_.writes[lane] = writes_lane;
      end else if (event_.op == OP_SC) event_.writes[lane] = !event_.sc_fail[lane];
    end

    // Acquire side
    if (event_.reads()) begin
      for (int lane = 0; lane < NumLane; lane++) begin
        bit valid;
        tb_clock clock;
        scope_e scope;
        tb_thread source;
        if (!event_.lanes[lane] || event_.err[lane]) continue;
        source_release(event_, lane, valid, clock, scope, source);
        if (!valid) continue;
        if (event_.acq) begin
          if (scope_covers(scope, source, thread) && scope_covers(event_.scope, source, thread))
            join_clock(thread, clock);
        end else begin
          thread.observed_clock.push_back(clock);
          thread.observed_scope.push_back(scope);
          thread.observed_thread.push_back(source.id);
        end
      end
    end
    if (event_.op == OP_FENCE && event_.succ.r && event_.pred.r) begin
      foreach (thread.observed_clock[index]) begin
        tb_thread source = threads[thread.observed_thread[index]];
        if (scope_covers(
                thread.observed_scope[index], source, thread
            ) && scope_covers(
                event_.scope, source, thread
            ))
          join_clock(thread, thread.observed_clock[index]);
      end
      thread.observed_clock.delete();
      thread.observed_scope.delete();
      thread.observed_thread.delete();
    end

    if (event_.scope >= SCOPE_DEVICE && ((event_.op == OP_FENCE && event_.pred.w) || event_.rel) &&
        !thread.host && event_.err == 0)
      thread.released_seq = event_.seq;

    // Drained by a system-scope release
    if (event_.scope == SCOPE_SYSTEM && ((event_.op == OP_FENCE && event_.pred.w) || event_.rel) &&
        !thread.host && event_.err == 0) begin
      thread.drained_seq = event_.seq;
      if (check_memory) check_release_in_memory(event_);
    end

  endfunction

  // When a system-scope release of context c responds, memory holds for
  // every word the latest store of c that happens before it, or a later one.
  function void check_release_in_memory(tb_event release_event);
    int shown = 0;
    int ctx = release_event.thread.ctx;
    if (!context_words.exists(ctx)) return;
    foreach (context_words[ctx][address]) begin
      tb_write covered[$];
      logic [31:0] actual;
      bit found;
      string text;
      foreach (writes[address][index]) begin
        tb_write entry = writes[address][index];
        tb_event writer = entry.event_;
        if (writer.thread.host || writer.thread.ctx != release_event.thread.ctx || !writer.writes[entry.lane])
          continue;
        if (writer == release_event || (writer.thread == release_event.thread && writer.seq < release_event.seq) ||
            (writer.thread != release_event.thread && writer.seq <= release_event.clock.get(
                writer.thread.id
            )))
          covered.push_back(entry);
      end
      if (covered.size() == 0) continue;
      for (int offset = 0; offset < 4; offset++) actual[8*offset+:8] = store.read(address + offset);
      found = 1'b0;
      text  = "";
      foreach (writes[address][index]) begin
        tb_write entry = writes[address][index];
        bit hidden = 1'b0;
        if (!entry.event_.writes[entry.lane] || entry.event_.issue_cycle > release_event.done_cycle)
          continue;
        if (word_value(entry, address) != actual) continue;
        foreach (covered[other]) begin
          if (entry_before(entry, covered[other])) begin
            hidden = 1'b1;
            break;
          end
        end
        if (!hidden) found = 1'b1;
      end
      if (!found) begin
        foreach (covered[index])
        if (index < 4)
          text = {
            text,
            $sformatf(
                " %h(event %0d %s)",
                word_value(
                    covered[index], address
                ),
                covered[index].event_.id,
                covered[index].event_.thread.name()
            )
          };
        shown++;
        if (shown <= 4)
          tb_error($sformatf(
                   "after %s responded, memory word %h holds %h, not a store at least as new as {%s}",
                   release_event.describe(),
                   address,
                   actual,
                   text
                   ));
        else error_count++;
      end
    end
  endfunction

  // Host writes go straight to the backing store
  function tb_event host_write(baddr_t address, logic [63:0] value, longint now);
    tb_event event_ = new();
    event_.thread = host_thread();
    event_.op = OP_STORE;
    event_.size = SIZE_8B;
    event_.scope = SCOPE_SYSTEM;
    event_.lanes = 1;
    event_.addr[0] = address;
    event_.wdata[0] = value;
    issue(event_, now);
    event_.release_valid = 1'b1;
    event_.release_clock = event_.thread.clock.copy();
    event_.release_clock.stamp[event_.thread.id] = host_acknowledged;
    event_.release_scope = SCOPE_SYSTEM;
    complete(event_, now);
    for (int offset = 0; offset < 8; offset++) begin
      mem_write(address + offset, value[8*offset+:8], 1'b0);
      store.write(address + offset, value[8*offset+:8]);
    end
    return event_;
  endfunction

  // An acknowledged invalidation orders the host store before later ones
  function void host_visible(tb_event event_, longint now);
    event_.global_cycle = now;
    if (event_.seq > host_acknowledged) host_acknowledged = event_.seq;
  endfunction

  // Everything a thread issued before its completed release at this scope
  // becomes visible to a reader that acquires at the same scope afterwards.
  function void join_drained(tb_thread reader, scope_e scope = SCOPE_SYSTEM);
    tb_clock clock = new();
    foreach (threads[key]) begin
      int seq = (scope == SCOPE_SYSTEM) ? threads[key].drained_seq : threads[key].released_seq;
      if (threads[key] != reader && seq >= 0) clock.stamp[key] = seq - 1;
    end
    join_clock(reader, clock);
  endfunction

  function logic [31:0] word_value(tb_write entry, baddr_t word_addr);
    logic [63:0] data = entry.event_.wdata[entry.lane];
    return data[8*(word_addr-entry.event_.addr[entry.lane])+:32];
  endfunction

  function logic [31:0] init_word(baddr_t word_addr);
    return init_lane(word_addr, SIZE_4B);
  endfunction

  // Stores a load word may return, with the stores its agent already read.
  // latest gets the stores the load must not be older than.
  function void allowed(tb_event reader, baddr_t word_addr, ref tb_write result[$], ref tb_write latest[$],
                        output bit init_ok);
    tb_write visible[$];
    result.delete();
    latest.delete();
    init_ok = 1'b1;
    if (!writes.exists(word_addr)) return;
    foreach (writes[word_addr][index]) begin
      tb_write entry = writes[word_addr][index];
      if (entry.event_.writes[entry.lane] && visible_to(entry.event_, reader)) visible.push_back(entry);
    end
    if (observed.exists(reader.thread.id) && observed[reader.thread.id].exists(word_addr))
      foreach (observed[reader.thread.id][word_addr][index])
      visible.push_back(observed[reader.thread.id][word_addr][index]);
    init_ok = visible.size() == 0;
    foreach (visible[index]) begin
      bit newest = 1'b1;
      foreach (visible[other]) begin
        if (entry_before(visible[index], visible[other])) begin
          newest = 1'b0;
          break;
        end
      end
      if (newest) latest.push_back(visible[index]);
    end
    foreach (writes[word_addr][index]) begin
      tb_write entry = writes[word_addr][index];
      bit hidden = 1'b0;
      if (!entry.event_.writes[entry.lane] || entry.event_ == reader) continue;
      if (entry.event_.issue_cycle > reader.done_cycle) continue;
      if (entry.event_.thread == reader.thread && entry.event_.seq > reader.seq) continue;
      if (entry.event_.thread != reader.thread && entry.event_.clock.get(
              reader.thread.id
          ) >= reader.seq)
        continue;
      foreach (latest[other]) begin
        if (co_before(word_addr, entry, latest[other])) begin
          hidden = 1'b1;
          break;
        end
      end
      if (!hidden) result.push_back(entry);
    end
  endfunction

  // One word of a load; a single matching store becomes an observation, and
  // every store the load had to see is then before it in coherence order
  function bit check_word(tb_event reader, baddr_t word_addr, logic [31:0] value,
                          output string allowed_text);
    tb_write candidates[$];
    tb_write latest[$];
    tb_write matching[$];
    bit init_ok;
    bit init_match;
    allowed(reader, word_addr, candidates, latest, init_ok);
    init_match   = init_ok && init_word(word_addr) == value;
    allowed_text = init_ok ? $sformatf("init %h", init_word(word_addr)) : "";
    foreach (candidates[index]) begin
      if (word_value(candidates[index], word_addr) == value) matching.push_back(candidates[index]);
      if (index < 8)
        allowed_text = {
          allowed_text,
          $sformatf(
              " %h(event %0d %s)",
              word_value(
                  candidates[index], word_addr
              ),
              candidates[index].event_.id,
              candidates[index].event_.thread.name()
          )
        };
    end
    // A store read again is kept once. A thread that polls a flag would
    // otherwise add one copy per load, and every later load of the word
    // compares all copies with each other.
    if (matching.size() == 1 && !init_match) begin
      int key = entry_key(matching[0]);
      if (!observed_key.exists(reader.thread.id) || !observed_key[reader.thread.id].exists(word_addr)
          || !observed_key[reader.thread.id][word_addr].exists(key)) begin
        observed[reader.thread.id][word_addr].push_back(matching[0]);
        observed_key[reader.thread.id][word_addr][key] = 1'b1;
      end
      foreach (latest[index]) add_co_edge(word_addr, latest[index], matching[0]);
    end
    return init_match || matching.size() != 0;
  endfunction

  // A store follows in coherence order every store its agent already read
  function void order_after_observed(tb_event writer);
    int id = writer.thread.id;
    if (!observed.exists(id)) return;
    for (int lane = 0; lane < NumLane; lane++) begin
      if (!writer.lanes[lane] || !writer.writes[lane]) continue;
      for (int offset = 0; offset < writer.bytes(); offset += 4) begin
        baddr_t word_addr = writer.addr[lane] + offset;
        if (!observed[id].exists(word_addr) || !writes.exists(word_addr)) continue;
        foreach (writes[word_addr][index]) begin
          tb_write entry = writes[word_addr][index];
          if (entry.event_ != writer || entry.lane != lane) continue;
          foreach (observed[id][word_addr][seen]) add_co_edge(word_addr, observed[id][word_addr][seen], entry);
        end
      end
    end
  endfunction

  // Chunk of eight performed lanes of its line that an atomic lane is in
  function int chunk_of(tb_event reader, int lane);
    int performed = 0;
    for (int earlier = 0; earlier < lane; earlier++)
    if (reader.lanes[earlier] && !reader.err[earlier] &&
        reader.addr[earlier][47:LineOffW] == reader.addr[lane][47:LineOffW])
      performed++;
    return performed / 8;
  endfunction

  // An atomic lane after another lane of its chunk on the same word returns
  // exactly what that lane left. The first lane of a chunk on a word returns
  // what the instruction's last earlier lane there left, or, when another
  // agent's write fell between the chunks, a value any other read could see.
  function bit earlier_lane(tb_event reader, int lane, output logic [63:0] expected, output bit same_chunk);
    logic [63:0] mask = (reader.size == SIZE_8B) ? '1 : 64'hFFFF_FFFF;
    if (reader.op != OP_ATOMIC) return 1'b0;
    for (int earlier = lane - 1; earlier >= 0; earlier--) begin
      if (!reader.lanes[earlier] || reader.err[earlier] || reader.addr[earlier] != reader.addr[lane]) continue;
      same_chunk = chunk_of(reader, earlier) == chunk_of(reader, lane);
      expected = (reader.writes[earlier] ? reader.wdata[earlier] : reader.rdata[earlier]) & mask;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every load word against the set the model allows; counts failing lanes
  function int check_loads();
    int failures = 0;
    observed.delete();
    observed_key.delete();
    co_next.delete();
    co_sources.delete();
    co_known.delete();
    co_count.delete();
    foreach (events[index]) begin
      tb_event reader = events[index];
      if (!reader.done) continue;
      if (!reader.reads()) begin
        if (reader.may_write()) order_after_observed(reader);
        continue;
      end
      for (int lane = 0; lane < NumLane; lane++) begin
        string text = "";
        logic [63:0] expected;
        bit same_chunk;
        bit earlier;
        if (!reader.lanes[lane] || reader.err[lane]) continue;
        earlier = earlier_lane(reader, lane, expected, same_chunk);
        if (earlier && same_chunk) begin
          if (reader.rdata[lane] != expected)
            text = $sformatf(" [lane after an earlier lane on the word, allowed {%h}]", expected);
        end else if (!earlier || reader.rdata[lane] != expected) begin
          for (int offset = 0; offset < reader.bytes(); offset += 4) begin
            string allowed_text;
            logic [31:0] value = reader.rdata[lane][8*offset+:32];
            if (!check_word(reader, reader.addr[lane] + offset, value, allowed_text))
              text = {
                text,
                $sformatf(
                    " [word %h got %h allowed {%s}]", reader.addr[lane] + offset, value, allowed_text
                )
              };
          end
        end
        if (text != "") begin
          failures++;
          tb_error($sformatf(
                   "load value not allowed: %s lane %0d data %h done=%0d%s",
                   reader.describe(),
                   lane,
                   reader.rdata[lane],
                   reader.done_cycle,
                   text
                   ));
        end
      end
      if (reader.may_write()) order_after_observed(reader);
    end
    return failures;
  endfunction

  // After a drain every written byte holds one of its last writes
  function int check_final_memory();
    int failures = 0;
    foreach (writes[address]) begin
      tb_write last[$];
      byte unsigned actual = store.read(address);
      bit found = 1'b0;
      string text = "";
      foreach (writes[address][index]) begin
        tb_write entry = writes[address][index];
        bit hidden = 1'b0;
        if (!entry.event_.writes[entry.lane]) continue;
        foreach (writes[address][other]) begin
          tb_write later = writes[address][other];
          if (later.event_.writes[later.lane] && entry_before(entry, later)) begin
            hidden = 1'b1;
            break;
          end
        end
        if (!hidden) last.push_back(entry);
      end
      if (last.size() == 0) continue;
      foreach (last[index]) begin
        if (last[index].value(address) == actual) found = 1'b1;
        text = {
          text,
          $sformatf(
              " %h(event %0d %s)",
              last[index].value(
                  address
              ),
              last[index].event_.id,
              last[index].event_.thread.name()
          )
        };
      end
      if (!found) begin
        failures++;
        if (failures <= 8)
          tb_error($sformatf(
                   "stored byte lost: memory %h holds %h, last writes {%s}", address, actual, text
                   ));
        else error_count++;
      end
    end
    if (failures > 8) $display("NOTE  %0d stored bytes lost in all", failures);
    return failures;
  endfunction

  // A memory write must carry a stored value no older than what it replaces
  function void mem_write(baddr_t address, byte unsigned value, bit check);
    tb_write sources[$];
    bit init_source = tb_store::init_byte(address) == value;
    if (writes.exists(address)) begin
      foreach (writes[address][index]) begin
        tb_write entry = writes[address][index];
        if (entry.event_.done && !entry.event_.writes[entry.lane]) continue;
        if (entry.event_.done && entry.value(address) != value) continue;
        if (!entry.event_.done && entry.event_.op == OP_STORE && entry.value(address) != value)
          continue;
        sources.push_back(entry);
      end
    end
    if (check && sources.size() == 0 && store.read(address) != value)
      tb_error($sformatf(
               "memory write of byte %h with %h, a value never stored there", address, value));
    if (check && memory_holder.exists(address) && memory_holder[address].size() != 0) begin
      bit newer_ok = init_source && memory_holder_init[address];
      foreach (sources[index]) begin
        bit older = 1'b0;
        foreach (memory_holder[address][held]) begin
          if (write_before(sources[index].event_, memory_holder[address][held].event_)) begin
            older = 1'b1;
            break;
          end
        end
        if (!older) newer_ok = 1'b1;
      end
      if (!newer_ok)
        tb_error($sformatf("memory byte %h overwritten with older value %h", address, value));
    end
    if (sources.size() != 0 || init_source) begin
      memory_holder[address] = sources;
      memory_holder_init[address] = init_source;
    end
  endfunction

  // Adds on one location must each read a different old value
  function int check_atomic_chains();
    tb_event by_address[baddr_t][$];
    int failures = 0;
    foreach (events[index]) begin
      tb_event event_ = events[index];
      if (event_.op != OP_ATOMIC || !event_.done) continue;
      // Once per address, however many lanes of the instruction it has
      for (int lane = 0; lane < NumLane; lane++) begin
        baddr_t address = event_.addr[lane];
        if (!event_.lanes[lane] || event_.err[lane]) continue;
        if (by_address.exists(address) && by_address[address].size() != 0 && by_address[address][$] == event_)
          continue;
        by_address[address].push_back(event_);
      end
    end
    foreach (by_address[address]) begin
      int consumed[logic [63:0]];
      bit plain = 1'b0;
      if (writes.exists(address)) begin
        foreach (writes[address][index])
        if (writes[address][index].event_.op != OP_ATOMIC) plain = 1'b1;
      end
      if (plain) continue;
      foreach (by_address[address][index]) begin
        tb_event event_ = by_address[address][index];
        for (int lane = 0; lane < NumLane; lane++) begin
          if (!event_.lanes[lane] || event_.addr[lane] != address || event_.err[lane]) continue;
          if (!event_.writes[lane] || event_.amo != AMO_ADD || event_.wdata[lane] == event_.rdata[lane])
            continue;
          if (consumed.exists(event_.rdata[lane])) begin
            failures++;
            tb_error($sformatf(
                     "two atomics at %h read old value %h: events %0d and %0d",
                     address,
                     event_.rdata[lane],
                     consumed[event_.rdata[lane]],
                     event_.id
                     ));
          end
          consumed[event_.rdata[lane]] = event_.id;
        end
      end
    end
    return failures;
  endfunction
endclass
