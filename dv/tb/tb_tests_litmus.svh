// Litmus programs at wavefront, workgroup and device scope

typedef enum int {
  PLACE_SAME,
  PLACE_CU,
  PLACE_CTX
} litmus_place_e;

class litmus_op;
  op_e        op;
  int         loc;
  int         value;
  bit         acq;
  bit         rel;
  fence_set_t pred;
  fence_set_t succ;
  int         register_index = -1;
endclass

// Loads of one round, filled in by its threads
class litmus_round;
  tb_event loads[$];
endclass

// Each run places its threads, runs the steps for some rounds and sorts
// the outcomes into allowed and forbidden ones
class test_litmus extends tb_directed_test;
  string    pattern;
  int       scope_filter                       = -1;
  int       place_filter                       = -1;
  int       rounds                             = 10;
  int       threads;
  int       locations;
  int       registers;
  litmus_op steps                     [4] [$];
  int       outcomes[string];
  bit       outcome_forbidden[string];
  int       forbidden_count;
  int       round_count;
  int       register_loc              [$];
  bit       shared_writes;
  int       current_scope[int];

  static function string scope_text(int scope);
    return scope_name(scope_e'(scope));
  endfunction

  static function string place_text(int place);
    case (place)
      PLACE_SAME: return "same";
      PLACE_CU:   return "cu2";
      default:    return "ctx2";
    endcase
  endfunction

  // litmus_PATTERN or litmus_PATTERN_SCOPE_PLACE
  static function test_litmus by_name(string name);
    test_litmus test = new();
    string parts[$];
    int start = 0;
    for (int index = 0; index <= name.len(); index++) begin
      if (index == name.len() || name[index] == "_") begin
        parts.push_back(name.substr(start, index - 1));
        start = index + 1;
      end
    end
    if (parts.size() != 2 && parts.size() != 4) return null;
    test.pattern = parts[1];
    if (parts.size() == 4) begin
      for (int scope = 0; scope < 3; scope++) if (parts[2] == scope_text(scope)) test.scope_filter = scope;
      for (int place = 0; place < 3; place++) if (parts[3] == place_text(place)) test.place_filter = place;
      if (test.scope_filter < 0 || test.place_filter < 0) return null;
    end
    if (!test.build()) return null;
    return test;
  endfunction

  function void add(int thread, op_e op, int loc = 0, int value = 0, bit acq = 1'b0, bit rel = 1'b0,
                    fence_set_t pred = '0, fence_set_t succ = '0);
    litmus_op entry = new();
    entry.op = op;
    entry.loc = loc;
    entry.value = value;
    entry.acq = acq;
    entry.rel = rel;
    entry.pred = pred;
    entry.succ = succ;
    if (op == OP_LOAD) begin
      entry.register_index = registers++;
      register_loc.push_back(loc);
    end
    if (thread + 1 > threads) threads = thread + 1;
    if (op != OP_FENCE && loc + 1 > locations) locations = loc + 1;
    steps[thread].push_back(entry);
  endfunction

  // Locations x, y, z are 0, 1, 2
  function bit build();
    fence_set_t r = '{r: 1'b1, w: 1'b0};
    fence_set_t w = '{r: 1'b0, w: 1'b1};
    case (pattern)
      "mp": begin
        add(0, OP_STORE, 0, 1);
        add(0, OP_STORE, 1, 1, 0, 1);
        add(1, OP_LOAD, 1, 0, 1);
        add(1, OP_LOAD, 0);
      end
      "mpfence": begin
        add(0, OP_STORE, 0, 1);
        add(0, OP_FENCE, 0, 0, 0, 0, w, w);
        add(0, OP_STORE, 1, 1);
        add(1, OP_LOAD, 1);
        add(1, OP_FENCE, 0, 0, 0, 0, r, r);
        add(1, OP_LOAD, 0);
      end
      "sb": begin
        add(0, OP_STORE, 0, 1);
        add(0, OP_FENCE, 0, 0, 0, 0, w, r);
        add(0, OP_LOAD, 1);
        add(1, OP_STORE, 1, 1);
        add(1, OP_FENCE, 0, 0, 0, 0, w, r);
        add(1, OP_LOAD, 0);
      end
      "lb": begin
        add(0, OP_LOAD, 0, 0, 1);
        add(0, OP_STORE, 1, 1, 0, 1);
        add(1, OP_LOAD, 1, 0, 1);
        add(1, OP_STORE, 0, 1, 0, 1);
      end
      "corr": begin
        add(0, OP_STORE, 0, 1);
        add(0, OP_STORE, 0, 2);
        add(1, OP_LOAD, 0);
        add(1, OP_LOAD, 0);
      end
      "cowr": begin
        add(0, OP_STORE, 0, 1);
        add(0, OP_LOAD, 0);
        add(1, OP_STORE, 0, 2);
        add(1, OP_LOAD, 0);
      end
      "corw": begin
        add(0, OP_LOAD, 0);
        add(0, OP_STORE, 0, 1);
        add(1, OP_LOAD, 0);
        add(1, OP_STORE, 0, 2);
      end
      "coww": begin
        add(0, OP_STORE, 0, 1);
        add(0, OP_STORE, 0, 2);
        add(1, OP_STORE, 0, 3);
      end
      "raw": begin
        add(0, OP_STORE, 0, 1);
        add(0, OP_LOAD, 0);
        add(0, OP_STORE, 0, 2);
        add(0, OP_LOAD, 0);
        add(0, OP_STORE, 1, 1);
        add(0, OP_LOAD, 1);
      end
      "iriw": begin
        add(0, OP_STORE, 0, 1, 0, 1);
        add(1, OP_STORE, 1, 1, 0, 1);
        add(2, OP_LOAD, 0, 0, 1);
        add(2, OP_LOAD, 1, 0, 1);
        add(3, OP_LOAD, 1, 0, 1);
        add(3, OP_LOAD, 0, 0, 1);
      end
      "2p2w": begin
        add(0, OP_STORE, 0, 1);
        add(0, OP_STORE, 1, 2, 0, 1);
        add(1, OP_STORE, 1, 1);
        add(1, OP_STORE, 0, 2, 0, 1);
      end
      "wrc", "wrcplain": begin
        add(0, OP_STORE, 0, 1, 0, pattern == "wrc");
        add(1, OP_LOAD, 0, 0, 1);
        add(1, OP_STORE, 1, 1, 0, 1);
        add(2, OP_LOAD, 1, 0, 1);
        add(2, OP_LOAD, 0);
      end
      "isa2": begin
        add(0, OP_STORE, 0, 1);
        add(0, OP_STORE, 1, 1, 0, 1);
        add(1, OP_LOAD, 1, 0, 1);
        add(1, OP_STORE, 2, 1, 0, 1);
        add(2, OP_LOAD, 2, 0, 1);
        add(2, OP_LOAD, 0);
      end
      default: return 1'b0;
    endcase

    // Stores of two threads to one word have no coherence order with the
    // previous round's, so such programs start each round on fresh words
    for (int loc = 0; loc < locations; loc++) begin
      int writers = 0;
      for (int thread = 0; thread < threads; thread++) begin
        bit writes = 1'b0;
        foreach (steps[thread][index])
        if (steps[thread][index].op == OP_STORE && steps[thread][index].loc == loc) writes = 1'b1;
        writers += writes;
      end
      if (writers > 1) shared_writes = 1'b1;
    end
    return 1'b1;
  endfunction

  // Outcomes the specification forbids. Loaded values are numbered by the
  // store of this round they come from, 0 for anything older, and final
  // values are what a device-scope observer reads after every thread
  // released. Synchronization is effective when its scope covers both
  // agents.
  function bit forbidden(int value[$], int final_value[$], bit effective);
    case (pattern)
      "mp", "mpfence": return effective && value[0] == 1 && value[1] == 0;
      "lb": return effective && value[0] == 1 && value[1] == 1;
      "corr": return value[1] < value[0] || final_value[0] != 2;
      "cowr":
      return value[0] == 0 || value[1] == 0 || final_value[0] == 0 || (final_value[0] == 2 && value[1] == 1) ||
          (final_value[0] == 1 && value[0] == 2);
      "corw":
      return value[0] == 1 || value[1] == 2 || final_value[0] == 0 || (value[0] == 2 && final_value[0] == 2) ||
          (value[1] == 1 && final_value[0] == 1);
      "coww": return final_value[0] != 2 && final_value[0] != 3;
      "raw": return value[0] != 1 || value[1] != 2 || value[2] != 1 || final_value[0] != 2 || final_value[1] != 1;
      "wrc", "isa2": return effective && value[0] == 1 && value[1] == 1 && value[2] == 0;
      default: return 1'b0;
    endcase
  endfunction

  static function logic [31:0] store_value(int loc, int copy, int round, int value);
    return {4'hA, 4'(loc), 8'(copy), 12'(round), 4'(value)};
  endfunction

  task automatic run_thread(tb_env env, int thread, int cu_index, int ctx, int wave, baddr_t address[$], int copy,
                            int round, baddr_t done_flag, litmus_round results);
    env.cycles(urange(0, 30));
    foreach (steps[thread][index]) begin
      litmus_op entry = steps[thread][index];
      tb_event  event_;
      if (chance(60)) env.cycles(urange(0, 15));
      if (entry.op == OP_FENCE) begin
        event_ = env.make(cu_index, ctx, wave, OP_FENCE);
        event_.pred = entry.pred;
        event_.succ = entry.succ;
      end else begin
        event_ = one_lane(
            env,
            cu_index,
            ctx,
            wave,
            entry.op,
            address[entry.loc],
            store_value(
                entry.loc, copy, round, entry.value
            ),
            SIZE_4B,
            entry.acq,
            entry.rel
        );
      end
      if (entry.acq || entry.rel || entry.op == OP_FENCE) event_.scope = scope_e'(current_scope[copy]);
      if (entry.op == OP_LOAD) results.loads[entry.register_index] = event_;
      env.cu[cu_index].issue(event_);
    end
    env.cu[cu_index].wait_thread(env.model.thread(cu_index, ctx, wave));
    env.cu[cu_index].exec(one_lane(
                          env, cu_index, ctx, wave, OP_STORE, done_flag, round, SIZE_4B, 1'b0, 1'b1, SCOPE_DEVICE));
  endtask

  function int decode(logic [63:0] value, int loc, int copy, int round, bit older[logic [31:0]]);
    if (value[63:32] != 0) return -1;
    if (value[31:24] == {4'hA, 4'(loc)} && value[23:16] == 8'(copy) && value[15:4] == 12'(round))
      return int'(value[3:0]);
    if (older.exists(value[31:0])) return 0;
    return -1;
  endfunction

  task automatic run_instance(tb_env env, int copy, int scope, int place);
    int cu_of[5], ctx_of[5], wave_of[5];
    int first_cu = (copy * 3) % env.num_cu;
    baddr_t address[$];
    bit older[4][logic [31:0]];
    int serial = 0;
    bit effective = scope == SCOPE_DEVICE || (scope == SCOPE_WORKGROUP && place == PLACE_SAME);
    current_scope[copy] = scope;
    for (int thread = 0; thread <= threads; thread++) begin
      cu_of[thread]   = (place == PLACE_SAME && thread < threads) ? first_cu : (first_cu + thread) % env.num_cu;
      ctx_of[thread]  = (place == PLACE_CTX && thread < threads) ? (copy + thread * 3) % NumCtx : copy % NumCtx;
      wave_of[thread] = copy * 5 + thread;
    end

    for (int round = 1; round <= rounds; round++) begin
      litmus_round results = new();
      int remaining = threads;
      int value[$], final_value[$];
      string text = "", final_text = "";
      bit bad = 1'b0;
      bit is_forbidden;

      // Fresh lines, on one line or several, or the previous round's words
      if (round == 1 || shared_writes || chance(50)) begin
        baddr_t base = 48'h6000_0000 + baddr_t'(copy) * 48'h40_0000 + baddr_t'(serial++) * 48'h400;
        bit one_line = chance(25);
        address.delete();
        for (int loc = 0; loc < locations; loc++) begin
          baddr_t addr = one_line ? base + (loc * 8 + urange(0, 7)) * 4 : base + loc * 48'h80 + urange(0, 31) * 4;
          address.push_back(addr);
          older[loc].delete();
          older[loc][env.model.init_lane(addr, SIZE_4B)] = 1'b1;
        end
      end
      for (int index = 0; index < registers; index++) results.loads.push_back(null);

      for (int thread = 0; thread < threads; thread++) begin
        automatic int index = thread;
        fork
          begin
            run_thread(env, index, cu_of[index], ctx_of[index], wave_of[index], address, copy, round,
                       48'h7000_0000 + baddr_t'(copy) * 48'h1000 + baddr_t'(index) * 48'h80, results);
            remaining--;
          end
        join_none
      end
      while (remaining != 0) env.cycles(1);

      // Device-scope observer of the final values
      for (int thread = 0; thread < threads; thread++)
      wait_flag(env, cu_of[threads], ctx_of[threads], wave_of[threads],
                48'h7000_0000 + baddr_t'(copy) * 48'h1000 + baddr_t'(thread) * 48'h80, round);
      for (int loc = 0; loc < locations; loc++) begin
        tb_event event_ = one_lane(env, cu_of[threads], ctx_of[threads], wave_of[threads], OP_LOAD, address[loc]);
        env.cu[cu_of[threads]].exec(event_);
        final_value.push_back(decode(lane_value(event_), loc, copy, round, older[loc]));
        final_text = {final_text, $sformatf(" f%0d=%0d", loc, final_value[loc])};
        if (final_value[loc] < 0) bad = 1'b1;
      end
      foreach (results.loads[index]) begin
        int loc = register_loc[index];
        value.push_back(decode(lane_value(results.loads[index]), loc, copy, round, older[loc]));
        text = {text, $sformatf(" r%0d=%0d", index, value[index])};
        if (value[index] < 0) bad = 1'b1;
      end
      text = {$sformatf("%s %s", scope_text(scope), place_text(place)), text, " |", final_text};
      for (int loc = 0; loc < locations; loc++) begin
        for (int thread = 0; thread < threads; thread++)
        foreach (steps[thread][op])
        if (steps[thread][op].op == OP_STORE && steps[thread][op].loc == loc)
          older[loc][store_value(loc, copy, round, steps[thread][op].value)] = 1'b1;
      end

      is_forbidden = bad || forbidden(value, final_value, effective);
      if (!outcomes.exists(text)) outcomes[text] = 0;
      outcomes[text]++;
      outcome_forbidden[text] = is_forbidden;
      round_count++;
      if (is_forbidden) begin
        forbidden_count++;
        tb_error($sformatf("litmus %s copy %0d round %0d: forbidden outcome%s", pattern, copy, round, text));
      end
    end
  endtask

  task run(tb_env env);
    int remaining = 0;
    int copy = 0;
    max_cycles = 3000000;
    void'($value$plusargs("rounds=%d", rounds));
    random_backpressure(env, 10, 250);
    for (int scope = 0; scope < 3; scope++) begin
      for (int place = 0; place < 3; place++) begin
        int copies = (scope_filter >= 0) ? 4 : 1;
        if (scope_filter >= 0 && (scope != scope_filter || place != place_filter)) continue;
        repeat (copies) begin
          automatic int index = copy++;
          automatic int scope_index = scope;
          automatic int place_index = place;
          remaining++;
          fork
            begin
              run_instance(env, index, scope_index, place_index);
              remaining--;
            end
          join_none
        end
      end
    end
    while (remaining != 0) env.cycles(1);

    tb_note($sformatf("litmus %s: %0d runs, %0d forbidden outcomes", pattern, round_count, forbidden_count));
    foreach (outcomes[text])
      $display("  outcome %-40s %5d %s", text, outcomes[text], outcome_forbidden[text] ? "FORBIDDEN" : "allowed");
    device_read_back(env);
  endtask
endclass
