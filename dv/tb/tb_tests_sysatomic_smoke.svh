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

// Exclusive pair outcomes: no monitor, failed and retried pairs, error
// responses, and a host write between the exclusive read and write
class test_atomic_system_errors extends test_atomic_system_dirty;
  typedef enum int {
    CASE_NOMON,
    CASE_RETRY_PASS,
    CASE_RETRY_LIMIT,
    CASE_LIMIT_ZERO,
    CASE_READ_ERROR,
    CASE_WRITE_ERROR,
    CASE_HOST_BREAK,
    CASE_SC_BREAK
  } case_e;

  int unsigned seen[case_e];

  task automatic clear_log(tb_env env);
    write_register(env, 16'h0018, 32'h8000_0000);
    write_register(env, 16'h000C, 32'h0000_0001);
  endtask

  task automatic expect_logged(tb_env env, int kind, int ctx, baddr_t line_addr, string what);
    expect_register(env, 16'h0018, {1'b1, 19'b0, 4'(kind), 4'b0, 4'(ctx)}, {what, " ERR_INFO"});
    expect_register(env, 16'h0010, line_addr[31:0], {what, " ERR_ADDR_LO"});
    expect_register(env, 16'h0014, {16'b0, line_addr[47:32]}, {what, " ERR_ADDR_HI"});
    expect_register(env, 16'h000C, 32'h0000_0001, {what, " IRQ_STATUS"});
    if (env.apb_vif.irq !== 1'b1)
      tb_error($sformatf("%s: irq_o clear with the error enabled", what));
  endtask

  task automatic expect_nothing_logged(tb_env env, string what);
    expect_register(env, 16'h0018, 32'h0, {what, " ERR_INFO"});
  endtask

  task automatic expect_lanes_in_error(tb_event event_, string what);
    for (int lane = 0; lane < NumLane; lane++) begin
      if (!event_.lanes[lane]) continue;
      if (!event_.err[lane]) tb_error($sformatf("%s: lane %0d not in error", what, lane));
      if (event_.rdata[lane] !== '0)
        tb_error($sformatf("%s: lane %0d in error returned data", what, lane));
      if (event_.sc_fail[lane])
        tb_error($sformatf("%s: lane %0d in error also reports sc_fail", what, lane));
    end
  endtask

  task run(tb_env env);
    max_cycles = 3000000;
    random_backpressure(env, 20, 200);
    write_register(env, 16'h0008, 32'h0000_0001);
    for (int round = 1; round <= 24; round++) begin
      case_e which = case_e'((round - 1) % 8);
      baddr_t x = 48'hC600_0000 + baddr_t'(round) * 48'h2080 + urange(0, 7) * 8;
      baddr_t line_addr = x & ~48'h7F;
      size_e size = size_e'(urange(0, 1));
      int issuer = round % env.num_cu;
      int ctx = 4 + round % 8;
      logic [63:0] prior;
      logic [63:0] operand = 64'h0000_0100_0000_0003 * round;
      longint writes_before = env.axi.excl_writes;
      longint okay_before = env.axi.excl_writes_okay;
      longint reads_before = env.axi.excl_reads;
      tb_event event_;
      atomic_record record;
      string what = $sformatf("round %0d %s", round, which.name());

      // Half the rounds start from a line dirty in the L2
      if (round % 2 == 0) begin
        logic [63:0] value = {next_value(8'h11), next_value(8'h22)};
        if (size == SIZE_4B) value[63:32] = '0;
        env.store_word(issuer, ctx, 0, x, value, size);
        device_release(env, issuer, ctx, 48'hC700_0000 + baddr_t'(ctx) * 48'h80, round);
        remember(x, size, value);
      end
      clear_log(env);
      prior = current(env, x, size);
      write_register(env, 16'h0004,
                     (which == CASE_RETRY_LIMIT) ? 1 : (which == CASE_LIMIT_ZERO) ? 0 : 3);

      case (which)
        CASE_NOMON: env.axi.monitor_enabled = 1'b0;
        CASE_RETRY_PASS: env.axi.excl_write_failures = 2;
        CASE_RETRY_LIMIT: env.axi.excl_write_failures = 2;
        CASE_LIMIT_ZERO: env.axi.excl_write_failures = 1;
        CASE_READ_ERROR: begin
          env.axi.excl_read_errors = 1;
          env.axi.excl_read_error  = (round % 3 == 0) ? AXI_DECERR : AXI_SLVERR;
        end
        CASE_WRITE_ERROR: begin
          env.axi.excl_write_errors = 1;
          env.axi.excl_write_error  = (round % 3 == 0) ? AXI_SLVERR : AXI_DECERR;
        end
        default: begin
          logic [63:0] host_value = {next_value(8'h99), next_value(8'h98)};
          env.axi.break_addr.push_back(x & ~48'h7);
          env.axi.break_value.push_back(host_value);
          // The host write lands on the whole 8-byte word
          remember(x & ~48'h7, SIZE_8B, host_value);
        end
      endcase

      if (which == CASE_SC_BREAK) begin
        tb_event conditional;
        logic [63:0] host_now;
        event_ = one_lane(env, issuer, ctx, 2, OP_LR, x, '0, size, 1'b0, 1'b0, SCOPE_SYSTEM);
        env.cu[issuer].exec(event_);
        host_now = current(env, x, size);
        if (event_.err != 0) tb_error({what, ": LR in error"});
        // The LR read memory before the host write
        if (lane_value(event_) !== prior)
          tb_error($sformatf("%s: LR returned %h, expected %h", what, lane_value(event_), prior));
        conditional =
            one_lane(env, issuer, ctx, 2, OP_SC, x, operand, size, 1'b0, 1'b0, SCOPE_SYSTEM);
        env.cu[issuer].exec(conditional);
        if (conditional.err != 0) tb_error({what, ": SC in error"});
        if (conditional.sc_fail == 0)
          tb_error({what, ": SC passed although the host wrote the line"});
        if (memory_word(env, x, size) !== host_now)
          tb_error($sformatf(
                   "%s: memory holds %h after the failed SC, expected %h",
                   what,
                   memory_word(
                       env, x, size
                   ),
                   host_now
                   ));
        expect_nothing_logged(env, what);
        if (env.axi.excl_writes_okay - okay_before != 1)
          tb_error({what, ": SC write not answered OKAY"});
        seen[which]++;
        continue;
      end

      event_ = one_lane(env, issuer, ctx, 1, OP_ATOMIC, x, operand, size, 1'b0, chance(50),
                        SCOPE_SYSTEM);
      event_.amo = (round % 3 == 0) ? AMO_XOR : AMO_ADD;
      event_.expect_err = !(which inside {CASE_RETRY_PASS, CASE_HOST_BREAK});
      record = new(event_);
      env.cu[issuer].exec(event_);

      case (which)
        CASE_RETRY_PASS, CASE_HOST_BREAK: begin
          check_lanes(env, record, what);
          if (memory_word(env, x, size) !== current(env, x, size))
            tb_error($sformatf(
                     "%s: memory holds %h, expected %h",
                     what,
                     memory_word(
                         env, x, size
                     ),
                     current(
                         env, x, size
                     )
                     ));
          expect_nothing_logged(env, what);
          if (env.axi.excl_writes - writes_before != ((which == CASE_RETRY_PASS) ? 3 : 2))
            tb_error($sformatf("%s: %0d exclusive writes", what, env.axi.excl_writes - writes_before
                     ));
        end
        default: begin
          int kind;
          expect_lanes_in_error(event_, what);
          if (memory_word(env, x, size) !== prior)
            tb_error($sformatf(
                     "%s: memory holds %h after the failed atomic, expected %h",
                     what,
                     memory_word(
                         env, x, size
                     ),
                     prior
                     ));
          case (which)
            CASE_NOMON: kind = 5;
            CASE_READ_ERROR: kind = 3;
            CASE_WRITE_ERROR: kind = 4;
            default: kind = 6;
          endcase
          expect_logged(env, kind, ctx, line_addr, what);
          case (which)
            CASE_NOMON, CASE_READ_ERROR: begin
              if (env.axi.excl_writes != writes_before)
                tb_error({what, ": exclusive write after a failed read"});
              if (env.axi.excl_reads - reads_before != 1)
                tb_error({what, ": exclusive read retried"});
            end
            CASE_RETRY_LIMIT:
            if (env.axi.excl_writes - writes_before != 2)
              tb_error($sformatf(
                       "%s: %0d exclusive writes with a limit of 1",
                       what,
                       env.axi.excl_writes - writes_before
                       ));
            default:
            if (env.axi.excl_writes - writes_before != 1)
              tb_error($sformatf(
                       "%s: %0d exclusive writes", what, env.axi.excl_writes - writes_before));
          endcase
        end
      endcase
      env.axi.monitor_enabled = 1'b1;
      seen[which]++;
    end
    clear_log(env);
    write_register(env, 16'h0004, 3);
    foreach (seen[which]) tb_note($sformatf("%s %0d", which.name(), seen[which]));
    if (seen.size() != 8) tb_error("an exclusive-pair case was not run");
    if (env.axi.excl_breaks < 6) tb_error($sformatf("host broke %0d pairs", env.axi.excl_breaks));
    if (env.axi.excl_failures_injected < 12) tb_error("exclusive write failures not injected");
    device_read_back(env);
  endtask
endclass

// Contended atomics of every scope: the system-scope ones must reach memory
class test_atomic_contended_system extends test_atomic_contended;
  function new();
    widest_scope = SCOPE_SYSTEM;
  endfunction

  task run(tb_env env);
    longint pairs_before = env.axi.excl_writes_exokay;
    int system_atomics = 0;
    super.run(env);
    foreach (issued[index]) if (issued[index].event_.scope == SCOPE_SYSTEM) system_atomics++;
    tb_note($sformatf(
            "%0d system-scope atomics, %0d exclusive pairs",
            system_atomics,
            env.axi.excl_writes_exokay - pairs_before
            ));
    if (system_atomics < 10 || env.axi.excl_writes_exokay - pairs_before < system_atomics)
      tb_error($sformatf(
               "%0d system-scope atomics but %0d exclusive pairs",
               system_atomics,
               env.axi.excl_writes_exokay - pairs_before
               ));
  endtask
endclass

function automatic tb_test create_sysatomic_smoke_test(string name);
  if (name == "atomic_system_dirty") begin
    test_atomic_system_dirty test = new();
    return test;
  end
  if (name == "atomic_contended_system") begin
    test_atomic_contended_system test = new();
    return test;
  end
  if (name == "atomic_system_errors") begin
    test_atomic_system_errors test = new();
    return test;
  end
  return null;
endfunction
