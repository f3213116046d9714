// Device-scope atomics and reservations with old values from the model

// Operands as issued; the model replaces an atomic's data with its result
class atomic_record;
  tb_event        event_;
  logic    [63:0] operand[NumLane];

  function new(tb_event event_);
    this.event_ = event_;
    foreach (operand[lane]) operand[lane] = event_.wdata[lane];
  endfunction
endclass

virtual class tb_atomic_test extends tb_directed_test;
  logic [63:0] shadow[baddr_t];

  function logic [63:0] current(tb_env env, baddr_t addr, size_e size);
    logic [63:0] value;
    if (size == SIZE_8B) begin
      value[31:0]  = shadow.exists(addr) ? shadow[addr][31:0] : env.model.init_lane(addr, SIZE_4B);
      value[63:32] = shadow.exists(addr + 4) ? shadow[addr+4][31:0] : env.model.init_lane(addr + 4, SIZE_4B);
    end else value = shadow.exists(addr) ? {32'b0, shadow[addr][31:0]} : env.model.init_lane(addr, SIZE_4B);
    return value;
  endfunction

  function void remember(baddr_t addr, size_e size, logic [63:0] value);
    shadow[addr] = {32'b0, value[31:0]};
    if (size == SIZE_8B) shadow[addr+4] = {32'b0, value[63:32]};
  endfunction

  // Applies the lanes of one line request in lane order and checks each old value
  function void check_lanes(tb_env env, atomic_record record, string what);
    tb_event event_ = record.event_;
    for (int lane = 0; lane < NumLane; lane++) begin
      logic [63:0] old_value, new_value;
      bit writes;
      if (!event_.lanes[lane]) continue;
      old_value = current(env, event_.addr[lane], event_.size);
      if (event_.err[lane]) tb_error($sformatf("%s: lane %0d in error", what, lane));
      if (event_.rdata[lane] !== old_value)
        tb_error($sformatf(
                 "%s: lane %0d %s at %h returned %h, expected %h",
                 what,
                 lane,
                 event_.amo.name(),
                 event_.addr[lane],
                 event_.rdata[lane],
                 old_value
                 ));
      new_value =
          tb_model::amo_result(event_.amo, event_.size, old_value, record.operand[lane], event_.cmp[lane], writes);
      if (writes) remember(event_.addr[lane], event_.size, new_value);
    end
  endfunction

  function logic [63:0] operand(amo_e amo, size_e size, logic [63:0] old_value);
    logic [63:0] value = {$urandom, $urandom};
    case (urange(
        0, 5
    ))
      0: value = '0;
      1: value = '1;
      2: value = {1'b1, 63'(value)};
      3: value = {33'b1, 31'(value)};
      4: value = old_value;
      default: ;
    endcase
    return value;
  endfunction

  // An atomic OR of zero reads the value the previous write in coherence
  // order left, which a plain load need not
  task automatic read_back(tb_env env, int cu_index, int ctx, int wave, baddr_t addr, size_e size, string what);
    tb_event event_ = env.make(cu_index, ctx, wave, OP_ATOMIC, size);
    event_.amo   = AMO_OR;
    event_.scope = SCOPE_DEVICE;
    env.add_lane(event_, urange(0, NumLane - 1), addr, '0);
    env.cu[cu_index].exec(event_);
    if (lane_value(event_) !== current(env, addr, size))
      tb_error($sformatf("%s: %h holds %h, expected %h", what, addr, lane_value(event_), current(env, addr, size)));
  endtask
endclass

// Every operation at both sizes, one at a time from rotating CUs
class test_atomic_ops extends tb_atomic_test;
  task run(tb_env env);
    max_cycles = 2000000;
    random_backpressure(env, 20, 200);
    for (int amo = 0; amo < 10; amo++) begin
      for (int size = 0; size < 2; size++) begin
        baddr_t addr = 48'h8000_0000 + baddr_t'(amo * 2 + size) * 48'h1080 + urange(0, 15) * 8;
        for (int step = 0; step < 8; step++) begin
          int cu_index = (step * 5 + amo) % env.num_cu;
          int ctx = (step + amo) % NumCtx;
          tb_event event_ = env.make(cu_index, ctx, 16 + ctx, OP_ATOMIC, size_e'(size));
          logic [63:0] old_value = current(env, addr, size_e'(size));
          atomic_record record;
          event_.amo   = amo_e'(amo);
          event_.scope = SCOPE_DEVICE;
          event_.acq   = chance(30);
          event_.rel   = chance(30);
          env.add_lane(event_, urange(0, NumLane - 1), addr, operand(amo_e'(amo), size_e'(size), old_value), chance(50
                       ) ? old_value ^ (size ? 64'h0 : 64'hFFFF_FFFF_0000_0000) : operand(
                       amo_e'(amo), size_e'(size), old_value));
          record = new(event_);
          env.cu[cu_index].exec(event_);
          check_lanes(env, record, $sformatf("%s size %0d step %0d", event_.amo.name(), size, step));
        end
        read_back(env, (amo + 3) % env.num_cu, 2, 2, addr, size_e'(size), $sformatf("amo %0d final", amo));
      end
    end
    device_read_back(env);
  endtask
endclass

// Several lanes on one word in one instruction, and lanes on several lines
class test_atomic_lane_order extends tb_atomic_test;
  task run(tb_env env);
    max_cycles = 2000000;
    random_backpressure(env, 20, 200);
    for (int round = 0; round < 6; round++) begin
      for (int amo = 0; amo < 10; amo++) begin
        size_e size = size_e'(urange(0, 1));
        int cu_index = (round + amo) % env.num_cu;
        tb_event event_ = env.make(cu_index, amo % NumCtx, 3, OP_ATOMIC, size);
        baddr_t base = 48'h8100_0000 + baddr_t'(round * 10 + amo) * 48'h4000;
        baddr_t words[4];
        logic [63:0] running[4];
        atomic_record record;
        for (int index = 0; index < 4; index++) begin
          // Two words on one line, two more on other lines
          words[index]   = base + ((index < 2) ? index * 8 : index * 48'h180 + 48'h10);
          running[index] = current(env, words[index], size);
        end
        event_.amo   = amo_e'(amo);
        event_.scope = SCOPE_DEVICE;
        for (int lane = 0; lane < NumLane; lane++) begin
          int pick;
          logic [63:0] compare;
          bit writes;
          if (!chance(60)) continue;
          pick = chance(60) ? 0 : urange(1, 3);
          compare = chance(50) ? running[pick] : operand(amo_e'(amo), size, running[pick]);
          env.add_lane(event_, lane, words[pick], operand(amo_e'(amo), size, running[pick]), compare);
          begin
            logic [63:0] result = tb_model::amo_result(
                amo_e'(amo), size, running[pick], event_.wdata[lane], compare, writes
            );
            if (writes) running[pick] = result;
          end
        end
        if (event_.lanes == 0) env.add_lane(event_, 0, words[0], 1);
        record = new(event_);
        env.cu[cu_index].exec(event_);
        check_lanes(env, record, $sformatf("lane order %s size %0d round %0d", event_.amo.name(), size, round));
        for (int index = 0; index < 4; index++)
        read_back(env, (cu_index + 1) % env.num_cu, 5, 4, words[index], size, $sformatf(
                  "lane order amo %0d word %0d", amo, index));
      end
    end
    device_read_back(env);
  endtask
endclass

// Every CU adds to and swaps a few words at once; the old values must form
// one chain per word and the final value must be its end
class test_atomic_contended extends tb_atomic_test;
  atomic_record issued[$];
  scope_e       widest_scope = SCOPE_DEVICE;

  // One lane per word, so each lane's old value has a single predecessor
  task automatic worker(tb_env env, int cu_index, int wave, baddr_t words[$], int steps);
    for (int step = 0; step < steps; step++) begin
      tb_event event_;
      size_e size = size_e'(urange(0, 1));
      bit swap = chance(40);
      int lane;
      event_ = env.make(cu_index, (cu_index + wave) % NumCtx, wave, OP_ATOMIC, size);
      event_.amo = swap ? AMO_SWAP : AMO_ADD;
      event_.scope = scope_e'(urange(0, int'(widest_scope)));
      foreach (words[pick]) begin
        if ((pick % 2) != size || !chance(70)) continue;
        do lane = urange(0, NumLane - 1); while (event_.lanes[lane]);
        env.add_lane(event_, lane, words[pick],
                     swap ? {16'(cu_index), 8'(wave), 8'(step), 8'(lane), 24'($urandom)} : 64'(urange(1, 1 << 20)));
      end
      if (event_.lanes == 0) env.add_lane(event_, urange(0, 31), words[size], swap ? {$urandom, $urandom} : 64'd7);
      begin
        atomic_record record = new(event_);
        issued.push_back(record);
      end
      env.cu[cu_index].issue(event_);
      if (chance(30)) env.cycles(urange(0, 20));
    end
    env.cu[cu_index].wait_thread(env.model.thread(cu_index, (cu_index + wave) % NumCtx, wave));
  endtask

  task run(tb_env env);
    baddr_t words[$];
    int remaining = 0;
    max_cycles = 3000000;
    random_backpressure(env, 20, 300);
    words.push_back(48'h8200_0000);
    words.push_back(48'h8200_0008);
    words.push_back(48'h8200_1090);
    words.push_back(48'h8200_2118);
    for (int cu_index = 0; cu_index < env.num_cu; cu_index++) begin
      for (int wave = 0; wave < 2; wave++) begin
        automatic int cu_copy = cu_index;
        automatic int wave_copy = wave;
        remaining++;
        fork
          begin
            worker(env, cu_copy, wave_copy, words, (env.num_cu > 4) ? 12 : 40);
            remaining--;
          end
        join_none
      end
    end
    while (remaining != 0) env.cycles(1);

    foreach (words[pick]) begin
      size_e size = (pick % 2) ? SIZE_8B : SIZE_4B;
      logic [63:0] value = current(env, words[pick], size);
      int lanes_left = 0;
      bit used[int][int];
      foreach (issued[index])
      for (int lane = 0; lane < NumLane; lane++)
      if (issued[index].event_.lanes[lane] && issued[index].event_.addr[lane] == words[pick]) lanes_left++;
      // Walk the chain from the initial value
      while (lanes_left != 0) begin
        int found_event = -1, found_lane = -1, match_count = 0;
        foreach (issued[index])
        for (int lane = 0; lane < NumLane; lane++)
        if (issued[index].event_.lanes[lane] && issued[index].event_.addr[lane] == words[pick] && !(used.exists(
                index
            ) && used[index].exists(
                lane
            )) && issued[index].event_.rdata[lane] == value) begin
          if (found_event < 0) begin
            found_event = index;
            found_lane  = lane;
          end
          match_count++;
        end
        if (found_event < 0) begin
          tb_error($sformatf(
                   "word %h: no atomic read %h, %0d lanes left out of the chain", words[pick], value, lanes_left));
          break;
        end
        if (match_count > 1)
          tb_error($sformatf("word %h: %0d atomics read the same old value %h", words[pick], match_count, value));
        used[found_event][found_lane] = 1'b1;
        begin
          bit writes;
          value = tb_model::amo_result(issued[found_event].event_.amo, size, value,
                                       issued[found_event].operand[found_lane], '0, writes);
        end
        lanes_left--;
      end
      remember(words[pick], size, value);
      read_back(env, 0, 9, 9, words[pick], size, $sformatf("contended word %0d final", pick));
    end
    device_read_back(env);
  endtask
endclass

// Reservations: success, loss to another CU's store or atomic, and SC without
// a matching reservation
class test_atomic_lr_sc extends tb_atomic_test;
  function tb_event reserve_op(tb_env env, int cu_index, int ctx, int wave, op_e op, baddr_t addr, size_e size,
                               logic [63:0] data = '0);
    tb_event event_ = env.make(cu_index, ctx, wave, op, size);
    event_.scope = SCOPE_DEVICE;
    env.add_lane(event_, urange(0, NumLane - 1), addr, data);
    return event_;
  endfunction

  task automatic load_reserved(tb_env env, int cu_index, int ctx, int wave, baddr_t addr, size_e size, string what);
    tb_event event_ = reserve_op(env, cu_index, ctx, wave, OP_LR, addr, size);
    env.cu[cu_index].exec(event_);
    if (lane_value(event_) !== current(env, addr, size))
      tb_error($sformatf("%s: LR %h returned %h, expected %h", what, addr, lane_value(event_), current(env, addr, size)
               ));
  endtask

  task automatic store_conditional(tb_env env, int cu_index, int ctx, int wave, baddr_t addr, size_e size,
                                   logic [63:0] data, int expect_success, string what);
    tb_event event_ = reserve_op(env, cu_index, ctx, wave, OP_SC, addr, size, data);
    bit failed;
    env.cu[cu_index].exec(event_);
    failed = event_.sc_fail != 0;
    if (expect_success == 1 && failed) tb_error($sformatf("%s: SC %h failed, it must succeed", what, addr));
    if (expect_success == 0 && !failed) tb_error($sformatf("%s: SC %h succeeded, it must fail", what, addr));
    if (!failed) remember(addr, size, data);
  endtask

  task run(tb_env env);
    int other = (env.num_cu > 1) ? 1 : 0;
    max_cycles = 2000000;
    random_backpressure(env, 20, 200);
    for (int round = 0; round < 8; round++) begin
      size_e size = size_e'(round % 2);
      baddr_t addr = 48'h8300_0000 + baddr_t'(round) * 48'h2080 + urange(0, 7) * 8;
      int ctx = round % 4;
      string what;

      what = $sformatf("round %0d LR then SC", round);
      load_reserved(env, 0, ctx, 10, addr, size, what);
      store_conditional(env, 0, ctx, 10, addr, size, {$urandom, $urandom}, 1, what);

      what = $sformatf("round %0d second SC", round);
      store_conditional(env, 0, ctx, 10, addr, size, {$urandom, $urandom}, 0, what);
      read_back(env, 0, ctx, 10, addr, size, what);

      what = $sformatf("round %0d store of another CU between LR and SC", round);
      load_reserved(env, 0, ctx, 10, addr, size, what);
      begin
        logic [63:0] value = {$urandom, $urandom};
        if (size == SIZE_4B) value[63:32] = '0;
        env.cu[other].exec(one_lane(env, other, ctx + 4, 12, OP_STORE, addr, value, size, 1'b0, 1'b1, SCOPE_DEVICE));
        remember(addr, size, value);
      end
      store_conditional(env, 0, ctx, 10, addr, size, {$urandom, $urandom}, 0, what);
      read_back(env, other, ctx + 4, 12, addr, size, what);

      what = $sformatf("round %0d atomic of another CU on the line", round);
      load_reserved(env, 0, ctx, 10, addr, size, what);
      begin
        tb_event event_ = env.make(other, ctx + 4, 13, OP_ATOMIC, SIZE_4B);
        atomic_record record;
        event_.amo   = AMO_ADD;
        event_.scope = SCOPE_DEVICE;
        env.add_lane(event_, 0, (addr & ~48'h7F) + 48'h7C, 1);
        record = new(event_);
        env.cu[other].exec(event_);
        check_lanes(env, record, what);
      end
      store_conditional(env, 0, ctx, 10, addr, size, {$urandom, $urandom}, 0, what);

      what = $sformatf("round %0d SC to another address", round);
      load_reserved(env, 0, ctx, 10, addr, size, what);
      store_conditional(env, 0, ctx, 10, addr ^ 48'h40, size, {$urandom, $urandom}, 0, what);

      what = $sformatf("round %0d SC without LR", round);
      store_conditional(env, 0, ctx, 14 + round, addr, size, {$urandom, $urandom}, 0, what);
      read_back(env, other, ctx + 4, 11, addr, size, what);
      read_back(env, other, ctx + 4, 11, addr ^ 48'h40, size, what);
    end

    // LR and SC with two lanes are refused
    begin
      tb_event event_ = env.make(0, 0, 30, OP_LR, SIZE_4B);
      env.add_lane(event_, 1, 48'h8300_8000);
      env.add_lane(event_, 2, 48'h8300_8004);
      event_.expect_refusal = 1'b1;
      env.cu[0].exec(event_);
      event_ = env.make(0, 0, 30, OP_SC, SIZE_4B);
      env.add_lane(event_, 1, 48'h8300_8000, 5);
      env.add_lane(event_, 2, 48'h8300_8004, 6);
      event_.expect_refusal = 1'b1;
      env.cu[0].exec(event_);
      read_back(env, other, 1, 11, 48'h8300_8000, SIZE_4B, "refused SC");
    end
    device_read_back(env);
  endtask
endclass
