// System-scope atomics, LR and SC on lines dirty in the L2

class test_atomic_system_dirty extends tb_atomic_test;
  int unsigned serial;

  function logic [31:0] next_value(int tag);
    serial++;
    return {8'(tag), 24'(serial * 32'h9E37_79B1)};
  endfunction

  function logic [63:0] memory_word(tb_env env, baddr_t addr, size_e size);
    logic [63:0] value = '0;
    for (int offset = 0; offset < ((size == SIZE_8B) ? 8 : 4); offset++)
    value[8*offset+:8] = env.axi.store.read(addr + offset);
    return value;
  endfunction

  task automatic device_release(tb_env env, int cu_index, int ctx, baddr_t flag, int round);
    env.cu[cu_index].exec(
        one_lane(env, cu_index, ctx, 0, OP_STORE, flag, round, SIZE_4B, 1'b0, 1'b1, SCOPE_DEVICE));
  endtask

  task run(tb_env env);
    longint reads_before, writes_before;
    int pairs = 0;
    max_cycles = 2000000;
    random_backpressure(env, 20, 200);
    reads_before  = env.axi.excl_reads_exokay;
    writes_before = env.axi.excl_writes_exokay;
    for (int round = 1; round <= 12; round++) begin
      baddr_t x = 48'hC400_0000 + baddr_t'(round) * 48'h1080 + urange(0, 7) * 8;
      baddr_t neighbour_addr = (x & ~48'h7F) + 48'h78 - (x & 48'h40);
      size_e size = size_e'(round % 2);
      logic [63:0] value = {next_value(8'h5A), next_value(8'hA5)};
      logic [63:0] neighbour = next_value(8'h3C);
      int writer = round % env.num_cu;
      int issuer = (round + 1) % env.num_cu;
      tb_event event_;
      atomic_record record;
      if (size == SIZE_4B) value[63:32] = '0;

      // Dirty in the L2 only: written through by a device-scope release
      env.store_word(writer, 1, 0, x, value, size);
      env.store_word(writer, 1, 0, neighbour_addr, neighbour);
      device_release(env, writer, 1, 48'hC500_0000, round);
      remember(x, size, value);
      if (memory_word(env, neighbour_addr, SIZE_4B) == {32'b0, neighbour})
        tb_error($sformatf("round %0d: the neighbour reached memory before the atomic", round));

      if (round % 3 != 0) begin
        event_ = one_lane(
            env,
            issuer,
            2,
            1,
            OP_ATOMIC,
            x,
            64'(round) * 64'h1_0000_0003,
            size,
            chance(
                50
            ),
            chance(
                50
            ),
            SCOPE_SYSTEM
        );
        event_.amo = (round % 2 == 0) ? AMO_ADD : AMO_XOR;
        record = new(event_);
        env.cu[issuer].exec(event_);
        check_lanes(env, record, $sformatf("round %0d system %s", round, event_.amo.name()));
        pairs++;
      end else begin
        tb_event conditional;
        logic [63:0] update = {next_value(8'h77), next_value(8'h88)};
        if (size == SIZE_4B) update[63:32] = '0;
        event_ = one_lane(env, issuer, 2, 1, OP_LR, x, '0, size, 1'b0, 1'b0, SCOPE_SYSTEM);
        env.cu[issuer].exec(event_);
        if (event_.err != 0) tb_error($sformatf("round %0d: system LR in error", round));
        if (lane_value(event_) !== current(env, x, size))
          tb_error($sformatf(
                   "round %0d: system LR returned %h, expected %h",
                   round,
                   lane_value(
                       event_
                   ),
                   current(
                       env, x, size
                   )
                   ));
        conditional = one_lane(env, issuer, 2, 1, OP_SC, x, update, size, 1'b0, 1'b0, SCOPE_SYSTEM);
        env.cu[issuer].exec(conditional);
        if (conditional.err != 0 || conditional.sc_fail != 0)
          tb_error($sformatf("round %0d: system SC right after its LR failed", round));
        else remember(x, size, update);
        pairs++;
      end

      // Performed at memory, after the dirty words were written back
      if (memory_word(env, x, size) !== current(env, x, size))
        tb_error($sformatf(
                 "round %0d: memory at %h holds %h, expected %h",
                 round,
                 x,
                 memory_word(
                     env, x, size
                 ),
                 current(
                     env, x, size
                 )
                 ));
      if (memory_word(env, neighbour_addr, SIZE_4B) !== {32'b0, neighbour})
        tb_error($sformatf("round %0d: dirty neighbour %h not written back", round, neighbour_addr
                 ));
      read_back(env, writer, 3, 2, x, size, $sformatf("round %0d read back", round));
    end

    if (env.axi.excl_reads_exokay - reads_before < pairs)
      tb_error($sformatf(
               "%0d exclusive reads answered EXOKAY for %0d system-scope requests",
               env.axi.excl_reads_exokay - reads_before,
               pairs
               ));
    if (env.axi.excl_writes_exokay - writes_before < pairs)
      tb_error($sformatf(
               "%0d exclusive writes answered EXOKAY for %0d system-scope requests",
               env.axi.excl_writes_exokay - writes_before,
               pairs
               ));
    tb_note($sformatf(
            "exclusive reads %0d, writes %0d",
            env.axi.excl_reads_exokay - reads_before,
            env.axi.excl_writes_exokay - writes_before
            ));
    device_read_back(env);
  endtask
endclass

function automatic tb_test create_sysatomic_smoke_test(string name);
  if (name == "atomic_system_dirty") begin
    test_atomic_system_dirty test = new();
    return test;
  end
  return null;
endfunction
