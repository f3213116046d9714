// Atomic instructions with more than eight lanes on one line, and atomics
// with rel of one context in flight together

// Lane placement shared by the tests below
class tb_atomlanes_plan;
  // Lanes of one chunk of an atomic line request
  static int ChunkLanes = 8;

  // Words each chunk of a line's lanes operates on, in lane order
  static function void chunk_words(tb_event event_, ref bit [31:0] words[baddr_t][$]);
    int count[baddr_t];
    words.delete();
    for (int lane = 0; lane < NumLane; lane++) begin
      baddr_t line;
      int word;
      if (!event_.lanes[lane]) continue;
      line = event_.addr[lane] >> LineOffW;
      word = int'(event_.addr[lane][LineOffW-1:2]);
      if (!count.exists(line)) count[line] = 0;
      if (count[line] % ChunkLanes == 0) words[line].push_back('0);
      words[line][count[line]/ChunkLanes][word] = 1'b1;
      if (event_.size == SIZE_8B) words[line][count[line]/ChunkLanes][word+1] = 1'b1;
      count[line]++;
    end
  endfunction

  // Distinct lanes, count of them, in random order
  static function void pick_lanes(int count, ref int lanes[$]);
    int all[$];
    lanes.delete();
    for (int lane = 0; lane < NumLane; lane++) all.push_back(lane);
    all.shuffle();
    for (int index = 0; index < count; index++) lanes.push_back(all[index]);
  endfunction

  // Words of one line for a round: one word, or two to eight words
  static function void pick_words(baddr_t line_base, size_e size, bit one_word, ref baddr_t words[$]);
    int step = (size == SIZE_8B) ? 8 : 4;
    int count = one_word ? 1 : urange(2, 8);
    int slots[$];
    words.delete();
    for (int slot = 0; slot < 128 / step; slot++) slots.push_back(slot);
    slots.shuffle();
    for (int index = 0; index < count; index++) words.push_back(line_base + baddr_t'(slots[index] * step));
  endfunction

  // Lanes of the instruction on each line; a round is void below nine
  static function int fewest_on_a_line(tb_event event_);
    int per_line[baddr_t];
    int fewest = NumLane + 1;
    for (int lane = 0; lane < NumLane; lane++) begin
      baddr_t line;
      if (!event_.lanes[lane]) continue;
      line = event_.addr[lane] >> LineOffW;
      per_line[line] = per_line.exists(line) ? per_line[line] + 1 : 1;
    end
    foreach (per_line[line]) if (per_line[line] < fewest) fewest = per_line[line];
    return fewest;
  endfunction
endclass

// Device scope: 9 to 32 lanes on one word, on several words of a line and on
// two lines, checked lane by lane against the model's operations, then CUs
// adding to one word with wide instructions at once, whose lanes must each
// form an unbroken run
class test_atomlanes_device extends tb_atomic_test;
  int unsigned wide_lines;

  function void require_wide(tb_event event_, string what);
    int fewest = tb_atomlanes_plan::fewest_on_a_line(event_);
    if (fewest < 9) tb_error($sformatf("%s: only %0d lanes on a line", what, fewest));
    else wide_lines++;
  endfunction

  task automatic sequential(tb_env env);
    for (int round = 0; round < 30; round++) begin
      int kind = round % 3;
      amo_e amo = amo_e'(urange(0, 9));
      size_e size = size_e'(urange(0, 1));
      int cu_index = round % env.num_cu;
      int ctx = (round * 5 + 2) % NumCtx;
      baddr_t line_base = 48'h8400_0000 + baddr_t'(round) * 48'h2100;
      baddr_t words[$];
      baddr_t second[$];
      int lanes[$];
      logic [63:0] running[baddr_t];
      tb_event event_ = env.make(cu_index, ctx, 7, OP_ATOMIC, size);
      atomic_record record;
      string what = $sformatf("device round %0d %s size %0d", round, amo.name(), size ? 8 : 4);

      tb_atomlanes_plan::pick_words(line_base, size, kind == 0, words);
      if (kind == 2) begin
        tb_atomlanes_plan::pick_words(line_base + 48'h1_0000, size, 1'b0, second);
        tb_atomlanes_plan::pick_lanes(urange(18, 32), lanes);
      end else begin
        tb_atomlanes_plan::pick_lanes(urange(9, 32), lanes);
      end
      foreach (words[index]) running[words[index]] = current(env, words[index], size);
      foreach (second[index]) running[second[index]] = current(env, second[index], size);
      event_.amo = amo;
      event_.scope = SCOPE_DEVICE;
      event_.acq = chance(20);
      event_.rel = chance(20);

      // Lanes go to the lines alternately, so each line gets at least nine
      // when 18 or more lanes are split over two
      lanes.sort();
      foreach (lanes[index]) begin
        baddr_t addr = (kind == 2 && index % 2) ? second[urange(0, second.size() - 1)] :
            words[urange(0, words.size() - 1)];
        logic [63:0] compare = chance(50) ? running[addr] : operand(amo, size, running[addr]);
        logic [63:0] value = operand(amo, size, running[addr]);
        bit writes;
        logic [63:0] result;
        env.add_lane(event_, lanes[index], addr, value, compare);
        result = tb_model::amo_result(amo, size, running[addr], value, compare, writes);
        if (writes) running[addr] = result;
      end
      require_wide(event_, what);
      record = new(event_);
      env.cu[cu_index].exec(event_);
      check_lanes(env, record, what);
      read_back(env, (cu_index + 1) % env.num_cu, 3, 5, words[0], size, {what, " read back"});
      if (kind == 2) read_back(env, (cu_index + 1) % env.num_cu, 3, 5, second[0], size, {what, " second line"});
    end
  endtask

  // Every CU adds to one word with 4-byte instructions of 9 to 32 lanes. A
  // lane returns what the lane before it in its chunk of eight left, so within
  // a chunk the old values must step by exactly the operands, and over all
  // instructions the final value is the first plus every operand. Chunks of
  // different instructions may fall between two chunks of one.
  atomic_record issued[$];

  task automatic adder(tb_env env, int cu_index, baddr_t word);
    int ctx = (cu_index * 3 + 1) % NumCtx;
    for (int step = 0; step < 8; step++) begin
      tb_event event_ = env.make(cu_index, ctx, 12, OP_ATOMIC, SIZE_4B);
      int lanes[$];
      atomic_record record;
      event_.amo = AMO_ADD;
      event_.scope = SCOPE_DEVICE;
      tb_atomlanes_plan::pick_lanes(urange(9, 32), lanes);
      foreach (lanes[index]) env.add_lane(event_, lanes[index], word, 64'(urange(1, 1 << 16)));
      record = new(event_);
      issued.push_back(record);
      env.cu[cu_index].issue(event_);
    end
    env.cu[cu_index].wait_thread(env.model.thread(cu_index, ctx, 12));
  endtask

  task automatic concurrent(tb_env env);
    baddr_t word = 48'h8480_0040;
    logic [31:0] first_value = current(env, word, SIZE_4B);
    logic [31:0] total = 0;
    int overlaps = 0;
    int broken_runs = 0;
    int remaining = 0;
    for (int cu_index = 0; cu_index < env.num_cu; cu_index++) begin
      automatic int cu_copy = cu_index;
      remaining++;
      fork
        begin
          adder(env, cu_copy, word);
          remaining--;
        end
      join_none
    end
    while (remaining != 0) env.cycles(1);

    foreach (issued[index]) begin
      tb_event event_ = issued[index].event_;
      logic [31:0] expected;
      bit started = 1'b0;
      int performed = 0;
      require_wide(event_, $sformatf("concurrent instruction %0d", index));
      for (int lane = 0; lane < NumLane; lane++) begin
        if (!event_.lanes[lane]) continue;
        if (performed % tb_atomlanes_plan::ChunkLanes == 0) begin
          if (started && event_.rdata[lane][31:0] !== expected) broken_runs++;
          started = 1'b0;
        end
        performed++;
        if (event_.err[lane]) tb_error($sformatf("concurrent instruction %0d lane %0d in error", index, lane));
        if (started && event_.rdata[lane][31:0] !== expected)
          tb_error($sformatf(
                   "concurrent instruction %0d of cu%0d: lane %0d returned %h, the lane before it left %h",
                   index,
                   event_.thread.cu,
                   lane,
                   event_.rdata[lane][31:0],
                   expected
                   ));
        expected = event_.rdata[lane][31:0] + issued[index].operand[lane][31:0];
        total += issued[index].operand[lane][31:0];
        started = 1'b1;
      end
      foreach (issued[other])
      if (other > index && issued[other].event_.thread.cu != event_.thread.cu &&
          issued[other].event_.issue_cycle <= event_.done_cycle &&
          event_.issue_cycle <= issued[other].event_.done_cycle)
        overlaps++;
    end
    tb_note($sformatf("%0d pairs of wide instructions from different CUs in flight together, %0d chunks found another write before them",
                      overlaps, broken_runs));
    if (overlaps < 4) tb_error($sformatf("only %0d overlapping pairs of wide instructions, 4 needed", overlaps));
    remember(word, SIZE_4B, 64'(first_value + total));
    read_back(env, 0, 3, 5, word, SIZE_4B, "concurrent word");
  endtask

  task run(tb_env env);
    max_cycles = 3000000;
    random_backpressure(env, 20, 200);
    sequential(env);
    concurrent(env);
    tb_note($sformatf("%0d instructions with nine or more lanes on every line", wide_lines));
    device_read_back(env);
  endtask
endclass

// System scope: the same shapes as one exclusive pair per chunk of eight
// lanes of a line, whose write covers exactly the words the chunk's lanes
// operated on, and a pair that the memory fails, retried as a whole
class test_atomlanes_system extends tb_sysatomic_test;
  int unsigned wide_lines;

  task automatic one_round(tb_env env, int round, int kind, int forced, string what);
    amo_e amo = amo_e'(urange(0, 9));
    size_e size = size_e'(urange(0, 1));
    int cu_index = round % env.num_cu;
    int ctx = (round * 7 + 3) % NumCtx;
    baddr_t line_base = 48'hC800_0000 + baddr_t'(round) * 48'h2100;
    baddr_t words[$];
    baddr_t second[$];
    int lanes[$];
    tb_event event_ = env.make(cu_index, ctx, 9, OP_ATOMIC, size);
    longint since;
    longint broken_before = bus.broken_pairs;
    int pairs_seen = 0;
    int okay_writes = 0;
    int fewest;
    int chunks = 0;
    bit [31:0] words_of[baddr_t][$];
    tb_bus_transfer seen[$];

    tb_atomlanes_plan::pick_words(line_base, size, kind == 0, words);
    if (kind == 2) begin
      tb_atomlanes_plan::pick_words(line_base + 48'h1_0000, size, 1'b0, second);
      tb_atomlanes_plan::pick_lanes(urange(18, 32), lanes);
    end else begin
      tb_atomlanes_plan::pick_lanes(urange(9, 32), lanes);
    end
    event_.amo = amo;
    event_.scope = SCOPE_SYSTEM;
    event_.acq = chance(20);
    event_.rel = chance(20);
    lanes.sort();
    foreach (lanes[index]) begin
      baddr_t addr = (kind == 2 && index % 2) ? second[urange(0, second.size() - 1)] :
          words[urange(0, words.size() - 1)];
      logic [63:0] old_value = stored_value(env, addr, size);
      env.add_lane(event_, lanes[index], addr, operand(size), chance(50) ? old_value : operand(size));
    end
    fewest = tb_atomlanes_plan::fewest_on_a_line(event_);
    if (fewest < 9) tb_error($sformatf("%s: only %0d lanes on a line", what, fewest));
    else wide_lines++;

    predict(env, event_);
    if (forced != 0) bus.arm_break(line_base >> LineOffW, forced);
    since = cycle;
    env.cu[cu_index].exec(event_);
    bus.disarm(line_base >> LineOffW);
    check_old_values(event_, what);
    check_memory(env, event_, 1'b1, what);

    // One pair per chunk, plus the failed ones, in lane order, and each
    // successful write covers exactly the words of its chunk's lanes
    tb_atomlanes_plan::chunk_words(event_, words_of);
    foreach (predicted_words[line]) begin
      tb_bus_transfer last_write;
      int done = 0;
      int expected_pairs = words_of[line].size() + ((line == (line_base >> LineOffW)) ? forced : 0);
      chunks += words_of[line].size();
      pairs_seen += check_pairs(line, since, expected_pairs, expected_pairs, what, last_write);
      if (last_write == null) continue;
      if (last_write.resp != AXI_EXOKAY)
        tb_error($sformatf("%s: last exclusive write of line %h answered %s", what, line << LineOffW,
                           last_write.resp.name()));
      bus.of_line(line, since, seen);
      foreach (seen[index]) begin
        if (!seen[index].write || !seen[index].lock) continue;
        if (seen[index].resp == AXI_OKAY) begin
          okay_writes++;
          continue;
        end
        if (done < words_of[line].size() && seen[index].words != words_of[line][done])
          tb_error($sformatf(
                   "%s: exclusive write %0d of line %h covers words %h, the lanes of its chunk operated on %h",
                   what,
                   done,
                   line << LineOffW,
                   seen[index].words,
                   words_of[line][done]
                   ));
        done++;
      end
    end
    if (pairs_seen != chunks + forced)
      tb_error($sformatf("%s: %0d exclusive pairs for %0d chunks on %0d lines and %0d forced failures", what,
                         pairs_seen, chunks, predicted_words.size(), forced));
    if (bus.broken_pairs - broken_before != forced || okay_writes != forced)
      tb_error($sformatf("%s: %0d pairs broken and %0d exclusive writes answered OKAY, %0d forced", what,
                         bus.broken_pairs - broken_before, okay_writes, forced));
  endtask

  task run(tb_env env);
    int round = 0;
    max_cycles = 4000000;
    random_backpressure(env, 20, 200);
    start_recorder(env);
    set_retry_limit(env, 3);
    for (int index = 0; index < 24; index++) begin
      one_round(env, round, index % 3, 0, $sformatf("system round %0d", round));
      round++;
    end
    // The memory fails the first pairs of the first line; each retry reads
    // the line again and applies every lane once more
    for (int index = 0; index < 6; index++) begin
      int forced = 1 + index % 2;
      one_round(env, round, index % 3, forced, $sformatf("system round %0d, %0d forced failures", round, forced));
      round++;
    end
    tb_note($sformatf("%0d instructions with nine or more lanes on every line, %0d pairs failed by the memory",
                      wide_lines, bus.broken_pairs));
    if (bus.broken_pairs < 9) tb_error($sformatf("only %0d exclusive pairs failed by the memory", bus.broken_pairs));
    device_read_back(env);
  endtask
endclass

// Atomics with rel of one context from several wavefronts of a CU, in flight
// together; RELEASES must grow by exactly the number issued. The CUs take
// response beats rarely, so a beat waits at the port while the next atomic's
// release completes and its line requests leave the coalescer.
class test_atomic_release_overlap extends tb_sysatomic_test;
  task run(tb_env env);
    int ctx = 5;
    int waves = 6;
    int per_wave = 6;
    int issued = 0;
    int remaining = 0;
    int overlaps = 0;
    int deepest = 0;
    tb_event events[$];
    logic [31:0] count_before, count_after;
    max_cycles = 3000000;
    random_backpressure(env, 20, 200);
    for (int cu_index = 0; cu_index < env.num_cu; cu_index++) env.cu[cu_index].rsp_ready_percent = 5;
    start_recorder(env);
    read_register(env, context_register(ctx, 16'h30), count_before);
    for (int cu_index = 0; cu_index < env.num_cu && cu_index < 2; cu_index++) begin
      for (int wave = 0; wave < waves; wave++) begin
        automatic int worker = cu_index;
        automatic int thread_wave = 20 + wave;
        remaining++;
        fork
          begin
            for (int step = 0; step < per_wave; step++) begin
              baddr_t words[$];
              tb_event event_;
              scope_e scope = chance(30) ? SCOPE_SYSTEM : SCOPE_DEVICE;
              int lines = urange(1, 3);
              for (int line = 0; line < lines; line++)
              words.push_back(48'hCA00_0000 + baddr_t'(worker * 64 + (thread_wave - 20) * 16 + line) * 48'h1080 +
                              urange(0, 15) * 8);
              event_ = system_atomic(env, worker, ctx, thread_wave, AMO_ADD, SIZE_4B, words);
              event_.scope = scope;
              event_.rel = 1'b1;
              event_.acq = chance(30);
              events.push_back(event_);
              issued++;
              env.cu[worker].issue(event_);
              env.cu[worker].wait_done(event_);
            end
            remaining--;
          end
        join_none
      end
    end
    while (remaining != 0) env.cycles(1);
    for (int cu_index = 0; cu_index < env.num_cu; cu_index++) env.cu[cu_index].rsp_ready_percent = 70;
    env.cycles(20);
    read_register(env, context_register(ctx, 16'h30), count_after);

    // How many were in flight at once, from the CU port
    foreach (events[index]) begin
      int together = 1;
      foreach (events[other])
      if (other != index && events[other].thread.cu == events[index].thread.cu &&
          events[other].issue_cycle <= events[index].done_cycle &&
          events[index].issue_cycle <= events[other].done_cycle)
        together++;
      if (together > 1) overlaps++;
      if (together > deepest) deepest = together;
    end
    tb_note($sformatf("%0d atomics with rel issued, %0d in flight beside another of the context on their CU, up to %0d",
                      issued, overlaps, deepest));
    if (overlaps < issued / 2 || deepest < 3)
      tb_error($sformatf("%0d of %0d atomics overlapped, up to %0d at once; half and three needed", overlaps, issued,
                         deepest));
    if (count_after - count_before != 32'(issued))
      tb_error($sformatf("RELEASES of context %0d went from %0d to %0d after %0d atomics with rel", ctx, count_before,
                         count_after, issued));
    device_read_back(env);
  endtask
endclass

function automatic tb_test create_atomlanes_test(string name);
  case (name)
    "atomlanes_device": begin
      test_atomlanes_device test = new();
      return test;
    end
    "atomlanes_system": begin
      test_atomlanes_system test = new();
      return test;
    end
    "atomic_release_overlap": begin
      test_atomic_release_overlap test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
