// System-scope atomics, LR and SC as AXI exclusive pairs

// One AXI transaction as seen on the bus
class tb_bus_transfer;
  int               port;
  bit               write;
  bit               lock;
  baddr_t           addr;
  int               id;
  longint           start;
  longint           finish = -1;
  axi_resp_e        resp;
  bit        [31:0] words;
  int               beats;

  function string describe();
    string channel = "AR";
    if (write) channel = "AW";
    if (lock) channel = {channel, " exclusive"};
    return $sformatf("%s %h id %0d at %0d, %s at %0d, words %h", channel, addr, id, start, resp.name(), finish, words);
  endfunction
endclass

// Records the AXI transactions of every port and breaks exclusive pairs on
// request. It samples after the memory model has taken the cycle's
// handshakes, so a monitor it clears after an exclusive read was accepted
// fails exactly the write of that pair.
class tb_bus_recorder;
  tb_env          env;
  tb_bus_transfer transfers          [$];
  tb_bus_transfer open_read[int][int];
  tb_bus_transfer open_write[int][int];
  tb_bus_transfer awaiting_data[int] [$];
  bit             [7:0] beat_words[int][$];

  // Faults by line
  int             break_pairs[baddr_t];
  axi_resp_e      write_fault[baddr_t];
  bit             read_fault[baddr_t];
  bit             clear_on_response[baddr_t];
  longint         broken_pairs;

  function new(tb_env env);
    this.env = env;
  endfunction

  // Called for every exclusive read the memory accepted
  virtual function void exclusive_read_seen(tb_bus_transfer transfer);
  endfunction

  // Exclusive pairs of this line fail until the count runs out
  function void arm_break(baddr_t line, int count);
    break_pairs[line] = count;
  endfunction

  // The next exclusive write of the line gets this response
  function void arm_write_fault(baddr_t line, axi_resp_e resp);
    write_fault[line] = resp;
  endfunction

  // The next read of the line gets this response; the line must hold no
  // dirty data, because a write-back before the read would get it as well
  function void arm_read_fault(baddr_t line, axi_resp_e resp);
    env.axi.fault[line] = resp;
    read_fault[line] = 1'b1;
  endfunction

  // Fault that applies to the next write of the line, which is already the
  // exclusive write of an SC
  function void arm_next_write_fault(baddr_t line, axi_resp_e resp);
    env.axi.fault[line] = resp;
    clear_on_response[line] = 1'b1;
  endfunction

  function void disarm(baddr_t line);
    break_pairs.delete(line);
    write_fault.delete(line);
    if (read_fault.exists(line) || clear_on_response.exists(line)) env.axi.fault.delete(line);
    read_fault.delete(line);
    clear_on_response.delete(line);
  endfunction

  task automatic run();
    forever begin
      env.cycles(1);
      #9;
      if (in_reset) continue;
      foreach (env.axi_vif[port]) sample(port, env.axi_vif[port]);
    end
  endtask

  function void sample(int port, virtual tb_axi_if vif);
    if (vif.ar_valid === 1'b1 && vif.ar_ready === 1'b1) begin
      tb_bus_transfer transfer = start_transfer(port, 1'b0, vif.ar);
      baddr_t line = transfer.addr >> LineOffW;
      open_read[port][transfer.id] = transfer;
      if (read_fault.exists(line)) begin
        env.axi.fault.delete(line);
        read_fault.delete(line);
      end
      if (transfer.lock) begin
        if (break_pairs.exists(line) && break_pairs[line] > 0) begin
          break_pairs[line]--;
          env.axi.clear_monitors(line);
          broken_pairs++;
        end
        if (write_fault.exists(line)) begin
          env.axi.fault[line] = write_fault[line];
          write_fault.delete(line);
          clear_on_response[line] = 1'b1;
        end
        exclusive_read_seen(transfer);
      end
    end
    if (vif.aw_valid === 1'b1 && vif.aw_ready === 1'b1) begin
      tb_bus_transfer transfer = start_transfer(port, 1'b1, vif.aw);
      open_write[port][transfer.id] = transfer;
      awaiting_data[port].push_back(transfer);
    end
    if (vif.w_valid === 1'b1 && vif.w_ready === 1'b1) begin
      bit [7:0] words;
      for (int word = 0; word < 8; word++) words[word] = |vif.w.strb[4*word+:4];
      beat_words[port].push_back(words);
    end
    while (awaiting_data[port].size() != 0 && beat_words[port].size() != 0) begin
      tb_bus_transfer transfer = awaiting_data[port][0];
      transfer.words[8*transfer.beats+:8] = beat_words[port].pop_front();
      transfer.beats++;
      if (transfer.beats == AxiBeatsPerLine) void'(awaiting_data[port].pop_front());
    end
    if (vif.r_valid === 1'b1 && vif.r_ready === 1'b1 && vif.r.last === 1'b1 && open_read[port].exists(vif.r.id)) begin
      open_read[port][vif.r.id].finish = cycle;
      open_read[port][vif.r.id].resp = axi_resp_e'(vif.r.resp);
      open_read[port].delete(vif.r.id);
    end
    if (vif.b_valid === 1'b1 && vif.b_ready === 1'b1 && open_write[port].exists(vif.b.id)) begin
      tb_bus_transfer transfer = open_write[port][vif.b.id];
      baddr_t line = transfer.addr >> LineOffW;
      transfer.finish = cycle;
      transfer.resp = axi_resp_e'(vif.b.resp);
      open_write[port].delete(vif.b.id);
      if (clear_on_response.exists(line)) begin
        env.axi.fault.delete(line);
        clear_on_response.delete(line);
      end
    end
  endfunction

  function tb_bus_transfer start_transfer(int port, bit write, axi_ax_t ax);
    tb_bus_transfer transfer = new();
    transfer.port = port;
    transfer.write = write;
    transfer.lock = ax.lock;
    transfer.addr = ax.addr;
    transfer.id = int'(ax.id);
    transfer.start = cycle;
    transfer.resp = AXI_OKAY;
    transfers.push_back(transfer);
    return transfer;
  endfunction

  // Transactions of one line that started at or after a cycle, oldest first
  function void of_line(baddr_t line, longint since, ref tb_bus_transfer result[$]);
    result.delete();
    foreach (transfers[index])
    if ((transfers[index].addr >> LineOffW) == line && transfers[index].start >= since)
      result.push_back(transfers[index]);
  endfunction
endclass

virtual class tb_sysatomic_test extends tb_directed_test;
  tb_bus_recorder bus;

  // Memory image with the predicted writes of one instruction on top
  byte unsigned   image           [baddr_t];
  byte unsigned   prior           [baddr_t];
  logic    [63:0] predicted       [NumLane];
  bit      [31:0] predicted_words [baddr_t];
  int             pair_mismatches;

  function logic [63:0] memory_value(tb_env env, baddr_t addr, size_e size);
    logic [63:0] value = '0;
    for (int offset = 0; offset < ((size == SIZE_8B) ? 8 : 4); offset++)
    value[8*offset+:8] = image.exists(addr + offset) ? image[addr+offset] : env.store.read(addr + offset);
    return value;
  endfunction

  function logic [63:0] stored_value(tb_env env, baddr_t addr, size_e size);
    logic [63:0] value = '0;
    for (int offset = 0; offset < ((size == SIZE_8B) ? 8 : 4); offset++)
    value[8*offset+:8] = env.store.read(addr + offset);
    return value;
  endfunction

  // Applies the lanes in lane order to the memory content, as the model defines
  // each operation, and records the words every line's exclusive write covers.
  // With keep set, bytes already in the image stand for data that is newer
  // than memory, such as the issuer's own unreleased store.
  function void predict(tb_env env, tb_event event_, bit keep = 1'b0);
    if (!keep) image.delete();
    prior.delete();
    predicted_words.delete();
    for (int lane = 0; lane < NumLane; lane++)
    if (event_.lanes[lane])
      for (int offset = 0; offset < event_.bytes(); offset++)
      prior[event_.addr[lane]+offset] = env.store.read(event_.addr[lane] + offset);
    for (int lane = 0; lane < NumLane; lane++) begin
      logic [63:0] old_value, new_value;
      baddr_t line = event_.addr[lane] >> LineOffW;
      int word = int'(event_.addr[lane][LineOffW-1:2]);
      bit writes;
      predicted[lane] = '0;
      if (!event_.lanes[lane]) continue;
      old_value = memory_value(env, event_.addr[lane], event_.size);
      predicted[lane] = old_value;
      new_value = tb_model::amo_result(event_.amo, event_.size, old_value, event_.wdata[lane], event_.cmp[lane], writes);
      if (writes)
        for (int offset = 0; offset < event_.bytes(); offset++) image[event_.addr[lane]+offset] = new_value[8*offset+:8];
      if (!predicted_words.exists(line)) predicted_words[line] = '0;
      predicted_words[line][word] = 1'b1;
      if (event_.size == SIZE_8B) predicted_words[line][word+1] = 1'b1;
    end
  endfunction

  // Memory holds the image for every byte the lanes touched, or, when
  // nothing may be written, what it held before
  function void check_memory(tb_env env, tb_event event_, bit written, string what);
    for (int lane = 0; lane < NumLane; lane++) begin
      if (!event_.lanes[lane]) continue;
      for (int offset = 0; offset < event_.bytes(); offset++) begin
        baddr_t addr = event_.addr[lane] + offset;
        byte unsigned expected = prior[addr];
        if (written && image.exists(addr)) expected = image[addr];
        if (env.store.read(addr) !== expected) begin
          tb_error($sformatf("%s: memory byte %h holds %h, expected %h", what, addr, env.store.read(addr), expected));
          return;
        end
      end
    end
  endfunction

  function void check_old_values(tb_event event_, string what);
    for (int lane = 0; lane < NumLane; lane++) begin
      if (!event_.lanes[lane]) continue;
      if (event_.err[lane]) tb_error($sformatf("%s: lane %0d in error", what, lane));
      else if (event_.rdata[lane] !== predicted[lane])
        tb_error($sformatf(
                 "%s: lane %0d %s at %h returned %h, expected %h",
                 what,
                 lane,
                 event_.amo.name(),
                 event_.addr[lane],
                 event_.rdata[lane],
                 predicted[lane]
                 ));
    end
  endfunction

  // Exclusive reads and writes of one line since a cycle, each write paired
  // with the read before it by ID; returns the number of pairs
  function int check_pairs(baddr_t line, longint since, int reads_expected, int writes_expected, string what,
                           output tb_bus_transfer last_write);
    tb_bus_transfer seen[$];
    tb_bus_transfer exclusive_read;
    int reads = 0, writes = 0;
    last_write = null;
    bus.of_line(line, since, seen);
    foreach (seen[index]) begin
      tb_bus_transfer transfer = seen[index];
      if (!transfer.lock) continue;
      if (!transfer.write) begin
        reads++;
        exclusive_read = transfer;
        continue;
      end
      writes++;
      last_write = transfer;
      if (exclusive_read == null)
        tb_error($sformatf("%s: exclusive write without an exclusive read before it: %s", what, transfer.describe()));
      else begin
        if (exclusive_read.id != transfer.id)
          tb_error($sformatf("%s: exclusive write id %0d, its read had id %0d", what, transfer.id, exclusive_read.id));
        if (exclusive_read.resp != AXI_EXOKAY || exclusive_read.finish < 0 || exclusive_read.finish >= transfer.start)
          tb_error($sformatf(
                   "%s: exclusive write before its read returned EXOKAY: %s after %s",
                   what,
                   transfer.describe(),
                   exclusive_read.describe()
                   ));
      end
      exclusive_read = null;
    end
    if (reads != reads_expected || writes != writes_expected) begin
      pair_mismatches++;
      if (pair_mismatches > 3) begin
        error_count++;
        return writes;
      end
      tb_error($sformatf(
               "%s: line %h saw %0d exclusive reads and %0d exclusive writes, expected %0d and %0d",
               what,
               line << LineOffW,
               reads,
               writes,
               reads_expected,
               writes_expected
               ));
      foreach (seen[index]) $display("  %s", seen[index].describe());
    end
    return writes;
  endfunction

  function int plain_writes(baddr_t line, longint since);
    tb_bus_transfer seen[$];
    int count = 0;
    bus.of_line(line, since, seen);
    foreach (seen[index]) if (seen[index].write && !seen[index].lock) count++;
    return count;
  endfunction

  // Error log, interrupt and retry limit
  task automatic set_retry_limit(tb_env env, int limit);
    write_register(env, 16'h0004, limit);
    if (limit > env.retry_limit) env.retry_limit = limit;
  endtask

  task automatic clear_log(tb_env env);
    write_register(env, 16'h0018, 32'h8000_0000);
    write_register(env, 16'h000C, 32'h1);
    write_register(env, 16'h001C, 32'h0);
  endtask

  task automatic expect_log(tb_env env, baddr_t addr, int ctx, int kind, int count, string what);
    env.cycles(40);
    expect_register(env, 16'h0010, addr[31:0], {what, " ERR_ADDR_LO"});
    expect_register(env, 16'h0014, 32'(addr[47:32]), {what, " ERR_ADDR_HI"});
    expect_register(env, 16'h0018, (count == 0) ? 32'h0 : {1'b1, 19'b0, 4'(kind), 4'b0, 4'(ctx)}, {what, " ERR_INFO"});
    expect_register(env, 16'h001C, count, {what, " ERR_COUNT"});
    expect_register(env, 16'h000C, (count == 0) ? 32'h0 : 32'h1, {what, " IRQ_STATUS"});
    if (env.apb_vif.irq !== (count != 0))
      tb_error($sformatf("%s: irq_o %b with %0d errors logged and the error interrupt enabled", what, env.apb_vif.irq,
                         count));
  endtask

  function void start_recorder(tb_env env);
    if (bus == null) bus = new(env);
    fork
      bus.run();
    join_none
  endfunction

  task automatic enable_interrupt(tb_env env);
    write_register(env, 16'h0008, 32'h1);
  endtask

  function logic [63:0] operand(size_e size);
    logic [63:0] value = {$urandom, $urandom};
    case (urange(0, 5))
      0: value = '0;
      1: value = '1;
      2: value = {1'b1, 63'(value)};
      3: value = {33'b1, 31'(value)};
      default: ;
    endcase
    if (size == SIZE_4B) value[63:32] = '0;
    return value;
  endfunction

  // A system-scope atomic with its lanes on the given words
  function tb_event system_atomic(tb_env env, int cu_index, int ctx, int wave, amo_e amo, size_e size, baddr_t words[$]);
    tb_event event_ = env.make(cu_index, ctx, wave, OP_ATOMIC, size);
    event_.amo = amo;
    event_.scope = SCOPE_SYSTEM;
    foreach (words[index]) begin
      int lane;
      logic [63:0] old_value = stored_value(env, words[index], size);
      do lane = urange(0, NumLane - 1); while (event_.lanes[lane]);
      env.add_lane(event_, lane, words[index], operand(size), chance(50) ? old_value : operand(size));
    end
    return event_;
  endfunction

  // An atomic OR of zero at system scope reads memory
  task automatic read_memory_word(tb_env env, int cu_index, int ctx, int wave, baddr_t addr, size_e size,
                                  string what);
    tb_event event_ = env.make(cu_index, ctx, wave, OP_ATOMIC, size);
    logic [63:0] expected = stored_value(env, addr, size);
    event_.amo = AMO_OR;
    event_.scope = SCOPE_SYSTEM;
    env.add_lane(event_, urange(0, NumLane - 1), addr, '0);
    env.cu[cu_index].exec(event_);
    if (lane_value(event_) !== expected)
      tb_error($sformatf("%s: system-scope read of %h returned %h, memory holds %h", what, addr, lane_value(event_),
                         expected));
  endtask

  task automatic host_write_word(tb_env env, baddr_t addr, logic [63:0] value);
    void'(env.model.host_write(addr, value, cycle));
    env.axi.clear_monitors(addr >> LineOffW);
  endtask
endclass

// Every operation at both sizes, several lanes on one word and on two lines.
// The tests of failures below use one lane, so that they do not depend on
// how the lanes of a line request are grouped into pairs.
class test_sysatomic_ops extends tb_sysatomic_test;
  task run(tb_env env);
    max_cycles = 3000000;
    random_backpressure(env, 20, 200);
    start_recorder(env);
    for (int amo = 0; amo < 10; amo++) begin
      for (int size = 0; size < 2; size++) begin
        for (int round = 0; round < 3; round++) begin
          baddr_t line_base = 48'hC000_0000 + baddr_t'((amo * 2 + size) * 3 + round) * 48'h1080;
          baddr_t words[$];
          int cu_index = (amo + round) % env.num_cu;
          int ctx = (amo * 3 + size + round) % NumCtx;
          int step = (size == 1) ? 8 : 4;
          int lines = (round == 2) ? 2 : 1;
          longint since = cycle;
          tb_event event_;
          amo_e operation = amo_e'(amo);
          string what = $sformatf("%s size %0d round %0d", operation.name(), size ? 8 : 4, round);
          baddr_t first_word = line_base + urange(0, 128 / step - 1) * step;
          words.push_back(first_word);
          if (round >= 1) begin
            words.push_back(first_word);
            words.push_back(line_base + ((first_word - line_base + 64) % 128));
          end
          if (lines == 2) words.push_back(line_base + 48'h2_0000 + urange(0, 128 / step - 1) * step);
          event_ = system_atomic(env, cu_index, ctx, 8 + round, operation, size_e'(size), words);
          event_.acq = chance(30);
          event_.rel = chance(30);
          predict(env, event_);
          env.cu[cu_index].exec(event_);
          check_old_values(event_, what);
          check_memory(env, event_, 1'b1, what);
          foreach (predicted_words[line]) begin
            tb_bus_transfer last_write;
            void'(check_pairs(line, since, 1, 1, what, last_write));
            if (last_write != null) begin
              if (last_write.resp != AXI_EXOKAY)
                tb_error($sformatf("%s: exclusive write answered %s", what, last_write.resp.name()));
              if (last_write.words != predicted_words[line] && ++pair_mismatches > 3) error_count++;
              else if (last_write.words != predicted_words[line])
                tb_error($sformatf(
                         "%s: exclusive write strobes cover words %h, the lanes operated on %h",
                         what,
                         last_write.words,
                         predicted_words[line]
                         ));
            end
          end
        end
      end
    end
    if (pair_mismatches > 3) tb_note($sformatf("%0d mismatches of exclusive pairs or strobes in all", pair_mismatches));
    device_read_back(env);
  endtask
endclass

// A line dirty in the L2 from another CU and in the issuer's write cache
class test_sysatomic_dirty_line extends tb_sysatomic_test;
  task run(tb_env env);
    int other = (env.num_cu > 1) ? 1 : 0;
    max_cycles = 3000000;
    random_backpressure(env, 20, 200);
    start_recorder(env);
    for (int round = 0; round < 12; round++) begin
      baddr_t line_base = 48'hC100_0000 + baddr_t'(round) * 48'h2080;
      baddr_t line = line_base >> LineOffW;
      size_e size = size_e'(round % 2);
      baddr_t own_word = line_base + urange(0, 7) * 8;
      baddr_t l2_word = line_base + 48'h40 + urange(0, 3) * 8;
      baddr_t target = (round % 3 == 2) ? line_base + 48'h60 + urange(0, 3) * 8 : own_word;
      logic [63:0] own_value = {$urandom, $urandom};
      logic [63:0] l2_value = {$urandom, $urandom};
      int ctx = 1 + round % 3;
      longint since;
      longint read_start = -1;
      tb_event event_;
      tb_bus_transfer seen[$];
      tb_bus_transfer last_write;
      bit [31:0] written_back = '0;
      baddr_t words[$];
      string what = $sformatf("dirty line round %0d", round);

      // Dirty in the L2, written by another context on another CU
      env.store_word(other, 9, 1, l2_word, l2_value, SIZE_8B);
      env.fence(other, 9, 1, 1'b1, 1'b0, SCOPE_DEVICE);

      // Dirty in the issuer's write cache, same context and CU
      env.store_word(0, ctx, 2, own_word, own_value, SIZE_8B);
      env.cu[0].wait_thread(env.model.thread(0, ctx, 2));

      since = cycle;
      words.push_back(target);
      event_ = system_atomic(env, 0, ctx, 2, (round % 4 == 3) ? AMO_SWAP : AMO_ADD, size, words);
      image.delete();
      for (int offset = 0; offset < 8; offset++) begin
        image[own_word+offset] = own_value[8*offset+:8];
        image[l2_word+offset]  = l2_value[8*offset+:8];
      end
      predict(env, event_, 1'b1);
      env.cu[0].exec(event_);
      check_old_values(event_, what);
      check_memory(env, event_, 1'b1, what);
      if (stored_value(env, l2_word, SIZE_8B) !== l2_value)
        tb_error($sformatf("%s: L2-dirty word %h holds %h in memory, expected %h", what, l2_word,
                           stored_value(env, l2_word, SIZE_8B), l2_value));
      if (target != own_word && stored_value(env, own_word, SIZE_8B) !== own_value)
        tb_error($sformatf("%s: write-cache word %h holds %h in memory, expected %h", what, own_word,
                           stored_value(env, own_word, SIZE_8B), own_value));

      // Both dirty words are written back before the exclusive read
      bus.of_line(line, since, seen);
      foreach (seen[index])
      if (seen[index].lock && !seen[index].write) begin
        read_start = seen[index].start;
        break;
      end
      foreach (seen[index]) begin
        if (seen[index].lock || !seen[index].write) continue;
        if (read_start >= 0 && seen[index].start > read_start)
          tb_error($sformatf("%s: write-back after the exclusive read: %s", what, seen[index].describe()));
        else written_back |= seen[index].words;
      end
      for (int word = 0; word < 2; word++) begin
        if (!written_back[(own_word-line_base)/4+word])
          tb_error($sformatf("%s: write-cache word %h not written back before the exclusive read", what,
                             own_word + 4 * word));
        if (!written_back[(l2_word-line_base)/4+word])
          tb_error($sformatf("%s: L2-dirty word %h not written back before the exclusive read", what,
                             l2_word + 4 * word));
      end
      void'(check_pairs(line, since, 1, 1, what, last_write));
    end
    device_read_back(env);
  endtask
endclass

// A memory without an exclusive monitor answers the exclusive read with OKAY
class test_sysatomic_no_monitor extends tb_sysatomic_test;
  task run(tb_env env);
    max_cycles = 2000000;
    random_backpressure(env, 20, 200);
    start_recorder(env);
    enable_interrupt(env);
    for (int round = 0; round < 8; round++) begin
      baddr_t line_base = 48'hC200_0000 + baddr_t'(round) * 48'h1080;
      baddr_t line = line_base >> LineOffW;
      size_e size = size_e'(round % 2);
      int ctx = (round * 5 + 3) % NumCtx;
      int cu_index = round % env.num_cu;
      longint since;
      tb_event event_;
      tb_bus_transfer seen[$];
      tb_bus_transfer last_write;
      baddr_t words[$];
      int reads = 0;
      string what = $sformatf("no monitor round %0d", round);

      clear_log(env);
      env.axi.monitor_enabled = 1'b0;
      since = cycle;
      if (round % 4 == 3) begin
        event_ = one_lane(env, cu_index, ctx, 4, OP_LR, line_base + 48'h18, '0, size, 1'b0, 1'b0, SCOPE_SYSTEM);
        predict(env, event_);
      end else begin
        words.push_back(line_base + 48'h10 + 48'h30 * (round % 2));
        event_ = system_atomic(env, cu_index, ctx, 4, amo_e'(round % 10), size, words);
        predict(env, event_);
      end
      event_.expect_err = 1'b1;
      env.cu[cu_index].exec(event_);
      env.axi.monitor_enabled = 1'b1;
      if (event_.err != event_.lanes)
        tb_error($sformatf("%s: lane_err %h, expected every lane %h", what, event_.err, event_.lanes));
      check_memory(env, event_, 1'b0, what);

      // One exclusive read, answered OKAY, and nothing written
      bus.of_line(line, since, seen);
      foreach (seen[index]) begin
        if (seen[index].write) tb_error($sformatf("%s: write after an OKAY exclusive read: %s", what,
                                                  seen[index].describe()));
        else if (seen[index].lock) begin
          reads++;
          if (seen[index].resp != AXI_OKAY)
            tb_error($sformatf("%s: the memory answered %s", what, seen[index].resp.name()));
        end
      end
      if (reads != 1) tb_error($sformatf("%s: %0d exclusive reads, expected exactly one", what, reads));
      expect_log(env, line_base, ctx, 5, 1, what);

      // The same line works again once the memory has a monitor
      if (event_.op == OP_ATOMIC) begin
        since = cycle;
        event_ = system_atomic(env, cu_index, ctx, 4, AMO_ADD, size, words);
        predict(env, event_);
        env.cu[cu_index].exec(event_);
        check_old_values(event_, {what, " with the monitor back"});
        check_memory(env, event_, 1'b1, {what, " with the monitor back"});
        void'(check_pairs(line, since, 1, 1, {what, " with the monitor back"}, last_write));
      end
    end
    clear_log(env);
    device_read_back(env);
  endtask
endclass

// Exclusive writes answered OKAY below, at and above the retry limit
class test_sysatomic_retry extends tb_sysatomic_test;
  task run(tb_env env);
    int limits[3] = '{0, 1, 3};
    int case_index = 0;
    max_cycles = 4000000;
    random_backpressure(env, 20, 200);
    start_recorder(env);
    enable_interrupt(env);
    foreach (limits[pick]) begin
      int limit = limits[pick];
      int failures[$];
      failures.push_back(0);
      if (limit >= 1) failures.push_back(1);
      if (limit >= 2) failures.push_back(limit);
      failures.push_back(limit + 1);
      failures.push_back(limit + 2);
      set_retry_limit(env, limit);
      foreach (failures[attempt]) begin
        int forced = failures[attempt];
        bit gives_up = forced > limit;
        int pairs = gives_up ? limit + 1 : forced + 1;
        baddr_t line_base = 48'hC300_0000 + baddr_t'(case_index) * 48'h1080;
        baddr_t line = line_base >> LineOffW;
        size_e size = size_e'(case_index % 2);
        int ctx = (case_index * 7 + 1) % NumCtx;
        int cu_index = case_index % env.num_cu;
        longint since;
        longint broken_before = bus.broken_pairs;
        tb_event event_;
        tb_bus_transfer seen[$];
        tb_bus_transfer last_write;
        baddr_t words[$];
        int okay_writes = 0;
        string what = $sformatf("limit %0d, %0d forced failures", limit, forced);
        case_index++;

        clear_log(env);
        words.push_back(line_base + urange(0, 15) * 8);
        event_ = system_atomic(env, cu_index, ctx, 6, chance(50) ? AMO_ADD : AMO_CAS, size, words);
        predict(env, event_);
        event_.expect_err = gives_up;
        bus.arm_break(line, forced);
        since = cycle;
        env.cu[cu_index].exec(event_);
        bus.disarm(line);

        if (gives_up) begin
          if (event_.err != event_.lanes)
            tb_error($sformatf("%s: lane_err %h, expected every lane %h", what, event_.err, event_.lanes));
          check_memory(env, event_, 1'b0, what);
        end else begin
          check_old_values(event_, what);
          check_memory(env, event_, 1'b1, what);
        end

        // The pairs on the bus: every write but a successful last one is OKAY
        void'(check_pairs(line, since, pairs, pairs, what, last_write));
        bus.of_line(line, since, seen);
        foreach (seen[index]) if (seen[index].write && seen[index].lock && seen[index].resp == AXI_OKAY) okay_writes++;
        if (okay_writes != (gives_up ? pairs : forced))
          tb_error($sformatf("%s: %0d exclusive writes answered OKAY, expected %0d", what, okay_writes,
                             gives_up ? pairs : forced));
        if (bus.broken_pairs - broken_before != (gives_up ? pairs : forced))
          tb_error($sformatf("%s: %0d pairs broken by the memory, expected %0d", what, bus.broken_pairs - broken_before,
                             gives_up ? pairs : forced));
        if (plain_writes(line, since) != 0) tb_error($sformatf("%s: plain write to a clean line", what));
        if (gives_up) expect_log(env, line_base, ctx, 6, 1, what);
        else expect_log(env, 0, 0, 0, 0, what);
      end
    end
    if (bus.broken_pairs == 0) tb_error("no exclusive pair was failed by the memory");
    tb_note($sformatf("%0d exclusive pairs failed by the memory", bus.broken_pairs));
    device_read_back(env);
  endtask
endclass

// SLVERR and DECERR on the exclusive read and on the exclusive write, for
// atomics and for LR and SC
class test_sysatomic_bus_errors extends tb_sysatomic_test;
  task run(tb_env env);
    int case_index = 0;
    max_cycles = 4000000;
    random_backpressure(env, 20, 200);
    start_recorder(env);
    enable_interrupt(env);
    set_retry_limit(env, 3);
    for (int kind = 0; kind < 2; kind++) begin
      axi_resp_e resp = kind ? AXI_DECERR : AXI_SLVERR;
      for (int side = 0; side < 2; side++) begin
        for (int reserve = 0; reserve < 2; reserve++) begin
          for (int size = 0; size < 2; size++) begin
            baddr_t line_base = 48'hC400_0000 + baddr_t'(case_index) * 48'h1080;
            baddr_t line = line_base >> LineOffW;
            int ctx = (case_index * 3 + 2) % NumCtx;
            int cu_index = case_index % env.num_cu;
            longint since;
            tb_event event_;
            tb_bus_transfer seen[$];
            int exclusive_reads = 0, exclusive_writes = 0;
            string side_name = "read";
            string op_name = "an atomic";
            string what;
            if (side) side_name = "write";
            if (reserve) op_name = "LR/SC";
            what = $sformatf("%s on the exclusive %s of %s size %0d", resp.name(), side_name, op_name, size ? 8 : 4);
            case_index++;
            clear_log(env);
            since = cycle;

            if (!reserve) begin
              baddr_t words[$];
              words.push_back(line_base + urange(0, 15) * 8);
              event_ = system_atomic(env, cu_index, ctx, 7, amo_e'(urange(0, 9)), size_e'(size), words);
              predict(env, event_);
              if (side) bus.arm_write_fault(line, resp);
              else bus.arm_read_fault(line, resp);
              event_.expect_err = 1'b1;
              env.cu[cu_index].exec(event_);
            end else begin
              baddr_t addr = line_base + urange(0, 15) * 8;
              event_ = one_lane(env, cu_index, ctx, 7, OP_LR, addr, '0, size_e'(size), 1'b0, 1'b0, SCOPE_SYSTEM);
              if (!side) begin
                bus.arm_read_fault(line, resp);
                event_.expect_err = 1'b1;
              end
              predict(env, event_);
              env.cu[cu_index].exec(event_);
              if (side) begin
                if (event_.err != 0) tb_error($sformatf("%s: LR in error", what));
                else if (lane_value(event_) !== predicted[event_.first_lane()])
                  tb_error($sformatf("%s: LR returned %h, memory holds %h", what, lane_value(event_),
                                     predicted[event_.first_lane()]));
                event_ = one_lane(env, cu_index, ctx, 7, OP_SC, addr, operand(size_e'(size)), size_e'(size), 1'b0,
                                  1'b0, SCOPE_SYSTEM);
                event_.amo = AMO_SWAP;
                predict(env, event_);
                bus.arm_next_write_fault(line, resp);
                event_.expect_err = 1'b1;
                env.cu[cu_index].exec(event_);
              end
            end
            bus.disarm(line);

            if (event_.err != event_.lanes)
              tb_error($sformatf("%s: lane_err %h, expected every lane %h", what, event_.err, event_.lanes));
            if (event_.sc_fail != 0) tb_error($sformatf("%s: sc_fail %h set with lane_err", what, event_.sc_fail));
            check_memory(env, event_, 1'b0, what);
            bus.of_line(line, since, seen);
            foreach (seen[index]) begin
              if (!seen[index].lock) continue;
              if (seen[index].write) exclusive_writes++;
              else exclusive_reads++;
            end
            if (exclusive_reads != 1 || exclusive_writes != side)
              tb_error($sformatf("%s: %0d exclusive reads and %0d exclusive writes, expected 1 and %0d (no retry)",
                                 what, exclusive_reads, exclusive_writes, side));
            if (plain_writes(line, since) != 0) tb_error($sformatf("%s: plain write to a clean line", what));
            expect_log(env, line_base, ctx, side ? 4 : 3, 1, what);
          end
        end
      end
    end

    // An error on the write-back that comes first ends the atomic before
    // any exclusive access. The failed write-back may lose its data, so the
    // lines sit above the range that the final read-back checks.
    for (int round = 0; round < 4; round++) begin
      axi_resp_e resp = (round % 2) ? AXI_DECERR : AXI_SLVERR;
      baddr_t line_base = 48'hF480_0000 + baddr_t'(round) * 48'h1080;
      baddr_t line = line_base >> LineOffW;
      baddr_t dirty_word = line_base + 48'h40 + urange(0, 7) * 8;
      int ctx = 5 + round;
      int cu_index = round % env.num_cu;
      longint since;
      tb_event event_;
      tb_bus_transfer seen[$];
      baddr_t words[$];
      int plain = 0;
      string what = $sformatf("%s on the write-back before an atomic, round %0d", resp.name(), round);
      env.store_word(cu_index, ctx, 9, dirty_word, {$urandom, $urandom}, SIZE_8B);
      env.fence(cu_index, ctx, 9, 1'b1, 1'b0, SCOPE_DEVICE);
      clear_log(env);
      words.push_back(line_base + urange(0, 7) * 8);
      event_ = system_atomic(env, cu_index, ctx, 7, AMO_ADD, size_e'(round / 2), words);
      predict(env, event_);
      env.axi.fault[line] = resp;
      since = cycle;
      event_.expect_err = 1'b1;
      env.cu[cu_index].exec(event_);
      env.axi.fault.delete(line);
      if (event_.err != event_.lanes)
        tb_error($sformatf("%s: lane_err %h, expected every lane %h", what, event_.err, event_.lanes));
      check_memory(env, event_, 1'b0, what);
      bus.of_line(line, since, seen);
      foreach (seen[index]) begin
        if (seen[index].lock) tb_error($sformatf("%s: exclusive access after the failed write-back: %s", what,
                                                 seen[index].describe()));
        else if (seen[index].write) plain++;
      end
      if (plain != 1) tb_error($sformatf("%s: %0d write-backs, expected one", what, plain));
      expect_log(env, line_base, ctx, 4, 1, what);
    end
    clear_log(env);
    device_read_back(env);
  endtask
endclass

// LR and SC at system scope: success, SC without a reservation, and
// reservations broken by the host and by another CU
class test_sysatomic_lr_sc extends tb_sysatomic_test;
  int okay_sc;

  task automatic load_reserved(tb_env env, int cu_index, int ctx, int wave, baddr_t addr, size_e size,
                               string what);
    tb_event event_ = one_lane(env, cu_index, ctx, wave, OP_LR, addr, '0, size, 1'b0, 1'b0, SCOPE_SYSTEM);
    logic [63:0] expected = stored_value(env, addr, size);
    tb_bus_transfer seen[$];
    int reads = 0;
    longint since = cycle;
    env.cu[cu_index].exec(event_);
    if (lane_value(event_) !== expected)
      tb_error($sformatf("%s: LR %h returned %h, memory holds %h", what, addr, lane_value(event_), expected));
    bus.of_line(addr >> LineOffW, since, seen);
    foreach (seen[index]) if (seen[index].lock && !seen[index].write && seen[index].resp == AXI_EXOKAY) reads++;
    if (reads != 1) tb_error($sformatf("%s: LR made %0d exclusive reads answered EXOKAY, expected one", what, reads));
  endtask

  // expect_success is 1 for must succeed and 0 for must fail, and
  // writes_expected the number of exclusive writes, or -1 for either
  task automatic store_conditional(tb_env env, int cu_index, int ctx, int wave, baddr_t addr, size_e size,
                                   int expect_success, int writes_expected, string what);
    logic [63:0] value = operand(size);
    logic [63:0] old_value = stored_value(env, addr, size);
    tb_event event_ = one_lane(env, cu_index, ctx, wave, OP_SC, addr, value, size, 1'b0, 1'b0, SCOPE_SYSTEM);
    tb_bus_transfer seen[$];
    int writes = 0;
    longint since = cycle;
    bit failed;
    string outcome = "succeeded";
    env.cu[cu_index].exec(event_);
    failed = event_.sc_fail != 0;
    if (failed) outcome = "failed";
    if (expect_success == 1 && failed) tb_error($sformatf("%s: SC %h failed, it must succeed", what, addr));
    if (expect_success == 0 && !failed) tb_error($sformatf("%s: SC %h succeeded, it must fail", what, addr));
    if (stored_value(env, addr, size) !== (failed ? old_value : value))
      tb_error($sformatf("%s: memory at %h holds %h after the SC %s, expected %h", what, addr,
                         stored_value(env, addr, size), outcome, failed ? old_value : value));
    bus.of_line(addr >> LineOffW, since, seen);
    // A plain write of the line can only be the write-back of dirty words
    // that comes first, which is allowed
    foreach (seen[index]) begin
      if (!seen[index].write || !seen[index].lock) continue;
      writes++;
      if (seen[index].resp == AXI_OKAY) okay_sc++;
      if (seen[index].words != lane_words(addr, size))
        tb_error($sformatf("%s: SC exclusive write covers words %h, its lane %h", what, seen[index].words,
                           lane_words(addr, size)));
      if ((seen[index].resp == AXI_EXOKAY) == failed)
        tb_error($sformatf("%s: SC %s with its exclusive write answered %s", what, outcome,
                           seen[index].resp.name()));
    end
    if (writes_expected >= 0 && writes != writes_expected)
      tb_error($sformatf("%s: SC made %0d exclusive writes, expected %0d", what, writes, writes_expected));
  endtask

  static function bit [31:0] lane_words(baddr_t addr, size_e size);
    bit [31:0] words = '0;
    words[addr[LineOffW-1:2]] = 1'b1;
    if (size == SIZE_8B) words[addr[LineOffW-1:2]+1] = 1'b1;
    return words;
  endfunction

  task run(tb_env env);
    int other = (env.num_cu > 1) ? 1 : 0;
    max_cycles = 4000000;
    random_backpressure(env, 20, 200);
    start_recorder(env);
    clear_log(env);
    for (int round = 0; round < 8; round++) begin
      size_e size = size_e'(round % 2);
      baddr_t line_base = 48'hC500_0000 + baddr_t'(round) * 48'h2080;
      baddr_t addr = line_base + urange(0, 7) * 8;
      baddr_t neighbour = line_base + 48'h40 + urange(0, 7) * 8;
      int ctx = round % 4;
      string what;

      what = $sformatf("round %0d LR then SC", round);
      load_reserved(env, 0, ctx, 10, addr, size, what);
      store_conditional(env, 0, ctx, 10, addr, size, 1, 1, what);

      what = $sformatf("round %0d second SC", round);
      store_conditional(env, 0, ctx, 10, addr, size, 0, 0, what);

      // The host writes another word of the line in memory only; the slice
      // keeps its reservation, and the memory's monitor fails the write
      what = $sformatf("round %0d host write between LR and SC", round);
      load_reserved(env, 0, ctx, 10, addr, size, what);
      host_write_word(env, neighbour, {$urandom, $urandom});
      store_conditional(env, 0, ctx, 10, addr, size, 0, 1, what);

      // The host releases the line by the host contract
      what = $sformatf("round %0d host write and invalidation between LR and SC", round);
      load_reserved(env, 0, ctx, 10, addr, size, what);
      begin
        baddr_t host_addr[$];
        logic [63:0] host_value[$];
        longint released;
        host_addr.push_back(neighbour);
        host_value.push_back({$urandom, $urandom});
        env.host.write_and_invalidate(host_addr, host_value, released);
      end
      store_conditional(env, 0, ctx, 10, addr, size, 0, -1, what);

      what = $sformatf("round %0d system store-release of another CU between LR and SC", round);
      load_reserved(env, 0, ctx, 10, addr, size, what);
      env.cu[other].exec(one_lane(env, other, ctx + 4, 12, OP_STORE, neighbour, {$urandom, $urandom}, SIZE_8B, 1'b0,
                                  1'b1, SCOPE_SYSTEM));
      store_conditional(env, 0, ctx, 10, addr, size, 0, -1, what);

      what = $sformatf("round %0d SC to another address", round);
      load_reserved(env, 0, ctx, 10, addr, size, what);
      store_conditional(env, 0, ctx, 10, addr ^ 48'h40, size, 0, 0, what);

      what = $sformatf("round %0d SC without LR", round);
      store_conditional(env, 0, ctx, 20 + round, addr, size, 0, 0, what);

      read_memory_word(env, other, ctx + 8, 11, addr, size, what);
      read_memory_word(env, other, ctx + 8, 11, neighbour, SIZE_8B, what);
    end
    if (okay_sc < 8) tb_error($sformatf("only %0d SC exclusive writes were answered OKAY, expected 8", okay_sc));
    expect_log(env, 0, 0, 0, 0, "failed SCs log nothing");
    tb_note($sformatf("%0d SC exclusive writes answered OKAY", okay_sc));
    device_read_back(env);
  endtask
endclass

// One host add, made in the testbench at memory like an atomic
class tb_host_add;
  logic [63:0] old_value;
  logic [63:0] operand;
endclass

// The host adds to the word in memory right after some exclusive reads of
// its line, which breaks those pairs and makes the slice retry them
class tb_contention_recorder extends tb_bus_recorder;
  baddr_t     word;
  int         percent = 40;
  tb_host_add host_adds[$];

  function new(tb_env env, baddr_t word);
    super.new(env);
    this.word = word;
  endfunction

  function void host_add();
    tb_host_add entry = new();
    logic [63:0] value = '0;
    for (int offset = 0; offset < 8; offset++) value[8*offset+:8] = env.store.read(word + offset);
    entry.old_value = value;
    entry.operand = 64'(urange(1, 1 << 16));
    host_adds.push_back(entry);
    void'(env.model.host_write(word, value + entry.operand, cycle));
    env.axi.clear_monitors(word >> LineOffW);
  endfunction

  virtual function void exclusive_read_seen(tb_bus_transfer transfer);
    if ((transfer.addr >> LineOffW) == (word >> LineOffW) && chance(percent)) begin
      host_add();
      broken_pairs++;
    end
  endfunction
endclass

// CUs of several contexts add to one word at system scope while the host adds
// to it in memory; the old values form one chain and memory holds its end
class test_sysatomic_contended extends tb_sysatomic_test;
  baddr_t word = 48'hC600_0010;
  atomic_record issued[$];
  bit stop;

  task automatic worker(tb_env env, int cu_index, int ctx, int wave, int steps);
    for (int step = 0; step < steps; step++) begin
      tb_event event_ = env.make(cu_index, ctx, wave, OP_ATOMIC, SIZE_8B);
      atomic_record record;
      event_.amo = AMO_ADD;
      event_.scope = SCOPE_SYSTEM;
      env.add_lane(event_, urange(0, NumLane - 1), word, 64'(urange(1, 1 << 20)));
      record = new(event_);
      issued.push_back(record);
      env.cu[cu_index].issue(event_);
      if (chance(30)) env.cycles(urange(0, 40));
    end
    env.cu[cu_index].wait_thread(env.model.thread(cu_index, ctx, wave));
  endtask

  task automatic host_background(tb_contention_recorder recorder);
    while (!stop) begin
      recorder.env.cycles(urange(100, 800));
      if (!stop) recorder.host_add();
    end
  endtask

  task run(tb_env env);
    tb_contention_recorder recorder = new(env, word);
    int remaining = 0;
    int lanes_left = 0;
    logic [63:0] value = stored_value(env, word, SIZE_8B);
    longint retried = 0;
    bit used_gpu[int];
    bit used_host[int];
    max_cycles = 6000000;
    random_backpressure(env, 20, 200);
    bus = recorder;
    start_recorder(env);
    set_retry_limit(env, 255);
    fork
      host_background(recorder);
    join_none
    for (int cu_index = 0; cu_index < env.num_cu; cu_index++) begin
      for (int wave = 0; wave < 2; wave++) begin
        automatic int cu_copy = cu_index;
        automatic int wave_copy = wave;
        remaining++;
        fork
          begin
            worker(env, cu_copy, (cu_copy * 2 + wave_copy) % NumCtx, wave_copy, (env.num_cu > 4) ? 8 : 24);
            remaining--;
          end
        join_none
      end
    end
    while (remaining != 0) env.cycles(1);
    stop = 1'b1;
    env.wait_idle();

    // Walk the chain from the initial value through GPU and host adds
    lanes_left = issued.size() + recorder.host_adds.size();
    while (lanes_left != 0) begin
      int found = -1, match_count = 0;
      bit host = 1'b0;
      foreach (issued[index])
      if (!used_gpu.exists(index) && lane_value(issued[index].event_) == value) begin
        if (found < 0) found = index;
        match_count++;
      end
      foreach (recorder.host_adds[index])
      if (!used_host.exists(index) && recorder.host_adds[index].old_value == value) begin
        if (found < 0) begin
          found = index;
          host = 1'b1;
        end
        match_count++;
      end
      if (found < 0) begin
        tb_error($sformatf("word %h: no add read %h, %0d adds left out of the chain", word, value, lanes_left));
        break;
      end
      if (match_count > 1) tb_error($sformatf("word %h: %0d adds read the same old value %h", word, match_count, value));
      if (host) begin
        used_host[found] = 1'b1;
        value += recorder.host_adds[found].operand;
      end else begin
        used_gpu[found] = 1'b1;
        value += issued[found].operand[issued[found].event_.first_lane()];
      end
      lanes_left--;
    end
    if (stored_value(env, word, SIZE_8B) !== value)
      tb_error($sformatf("word %h: memory holds %h, the sum of all adds gives %h", word, stored_value(env, word, SIZE_8B
                         ), value));

    // The race must have happened: pairs retried after a host add
    foreach (bus.transfers[index])
    if (bus.transfers[index].write && bus.transfers[index].lock && bus.transfers[index].resp == AXI_OKAY) retried++;
    tb_note($sformatf("%0d GPU adds, %0d host adds, %0d exclusive pairs broken by the host, %0d retried",
                      issued.size(), recorder.host_adds.size(), bus.broken_pairs, retried));
    if (retried == 0) tb_error("no exclusive pair was retried, so the host never raced an atomic");
    recorder.percent = 0;
    read_memory_word(env, 0, 3, 40, word, SIZE_8B, "contended word");
    device_read_back(env);
  endtask
endclass

// Atomics and SCs with rel count as releases, also when they end in error;
// the others do not
class test_sysatomic_release_counter extends tb_sysatomic_test;
  task run(tb_env env);
    max_cycles = 2000000;
    random_backpressure(env, 20, 200);
    start_recorder(env);
    for (int round = 0; round < 16; round++) begin
      int ctx = 4 + round % 3;
      bit acq = (round % 2) && round < 12;
      bit rel = (round % 4) >= 2;
      scope_e scope = (round >= 8 && round < 12) ? SCOPE_DEVICE : SCOPE_SYSTEM;
      baddr_t words[$];
      tb_event event_;
      logic [31:0] count_before, count_after;
      string what = $sformatf("round %0d %s atomic acq %0d rel %0d", round, scope_name(scope), acq, rel);
      words.push_back(48'hC700_0000 + baddr_t'(round) * 48'h1080 + 48'h8);
      read_register(env, context_register(ctx, 16'h30), count_before);
      if (round >= 12) begin
        // LR, then SC with rel
        env.cu[round % env.num_cu].exec(one_lane(env, round % env.num_cu, ctx, 3, OP_LR, words[0], '0, SIZE_4B,
                                                 1'b0, 1'b0, scope));
        event_ = one_lane(env, round % env.num_cu, ctx, 3, OP_SC, words[0], 64'h5C, SIZE_4B, 1'b0, rel, scope);
      end else begin
        event_ = system_atomic(env, round % env.num_cu, ctx, 3, AMO_ADD, SIZE_4B, words);
        event_.scope = scope;
        event_.acq = acq;
        event_.rel = rel;
      end
      // A release that ends in error counts as well
      if (round == 6 || round == 7) begin
        env.axi.monitor_enabled = 1'b0;
        event_.expect_err = 1'b1;
      end
      env.cu[round % env.num_cu].exec(event_);
      env.axi.monitor_enabled = 1'b1;
      env.cycles(10);
      read_register(env, context_register(ctx, 16'h30), count_after);
      if (count_after - count_before != 32'(rel))
        tb_error($sformatf("%s: RELEASES of context %0d went from %0d to %0d, expected %0d more", what, ctx,
                           count_before, count_after, rel));
    end
    device_read_back(env);
  endtask
endclass

function automatic tb_test create_sysatomic_test(string name);
  case (name)
    "sysatomic_ops": begin
      test_sysatomic_ops test = new();
      return test;
    end
    "sysatomic_dirty_line": begin
      test_sysatomic_dirty_line test = new();
      return test;
    end
    "sysatomic_no_monitor": begin
      test_sysatomic_no_monitor test = new();
      return test;
    end
    "sysatomic_retry": begin
      test_sysatomic_retry test = new();
      return test;
    end
    "sysatomic_bus_errors": begin
      test_sysatomic_bus_errors test = new();
      return test;
    end
    "sysatomic_lr_sc": begin
      test_sysatomic_lr_sc test = new();
      return test;
    end
    "sysatomic_contended": begin
      test_sysatomic_contended test = new();
      return test;
    end
    "sysatomic_release_counter": begin
      test_sysatomic_release_counter test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
