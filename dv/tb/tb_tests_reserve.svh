// Reservations below system scope against system-scope atomics on the word

// Context A of cu0 loads X reserved, a system-scope atomic on X completes,
// and A's SC on X follows. The atomic writes the line, so by "Atomics and
// reservations" of the interface specification A's reservation is lost and
// the SC must fail and write nothing, which keeps the atomic's result.
class test_lrsc_sysatomic extends tb_atomic_test;
  scope_e reserve_scope = SCOPE_DEVICE;
  amo_e   amo           = AMO_ADD;
  bit     same_cu;
  bit     race;
  bit     neighbour;
  int     rounds        = 8;
  baddr_t base          = 48'hC900_0000;
  int     between;
  int     failed_sc;
  int     overlapped;

  function tb_event reserve_op(tb_env env, int ctx, op_e op, baddr_t addr, size_e size, logic [63:0] data = '0);
    tb_event event_ = env.make(0, ctx, 10, op, size);
    event_.scope = reserve_scope;
    env.add_lane(event_, urange(0, NumLane - 1), addr, data);
    return event_;
  endfunction

  task run(tb_env env);
    int other_cu = same_cu ? 0 : 1;
    max_cycles = 2000000;
    random_backpressure(env, 20, 200);
    if (env.num_cu < 2 && !same_cu) tb_error("the test needs a second CU");
    for (int round = 0; round < rounds; round++) begin
      size_e size = size_e'(round % 2);
      baddr_t addr = base + baddr_t'(round) * 48'h2080 + urange(0, 7) * 8;
      int ctx = round % 4;
      int other_ctx = same_cu ? ctx + 4 : ctx + 8;
      string what = $sformatf("round %0d %s LR, system %s from cu%0d ctx%0d, %s SC", round,
                              scope_name(reserve_scope), amo.name(), other_cu, other_ctx,
                              scope_name(reserve_scope));
      tb_event reserve_event, atomic_event, conditional;
      atomic_record record;
      logic [63:0] expected;
      longint pairs_before;
      logic [63:0] value = {$urandom, $urandom};
      if (size == SIZE_4B) value[63:32] = '0;

      // Reserve
      reserve_event = reserve_op(env, ctx, OP_LR, addr, size);
      expected = current(env, addr, size);
      env.cu[0].exec(reserve_event);
      if (lane_value(reserve_event) !== expected)
        tb_error($sformatf("%s: LR %h returned %h, expected %h", what, addr, lane_value(reserve_event), expected));

      // System-scope atomic on the word
      atomic_event = env.make(other_cu, other_ctx, 12, OP_ATOMIC, size);
      atomic_event.amo   = amo;
      atomic_event.scope = SCOPE_SYSTEM;
      env.add_lane(atomic_event, urange(0, NumLane - 1), neighbour ? addr ^ 48'h40 : addr, {$urandom, $urandom} | 64'h1);
      record = new(atomic_event);
      pairs_before = env.axi.excl_writes_exokay;
      conditional = reserve_op(env, ctx, OP_SC, addr, size, value);
      if (race) begin
        // Atomic and SC together: whichever order the slice picks, the
        // atomic's result must survive
        fork
          begin
            env.cycles(urange(0, 40));
            env.cu[other_cu].exec(atomic_event);
          end
          begin
            env.cycles(urange(0, 40));
            env.cu[0].exec(conditional);
          end
        join
        if (atomic_event.issue_cycle < conditional.done_cycle && conditional.issue_cycle < atomic_event.done_cycle)
          overlapped++;
        if (conditional.sc_fail == 0) remember(addr, size, value);
        else failed_sc++;
        check_lanes(env, record, {what, conditional.sc_fail == 0 ? " (SC succeeded, so first)" : " (SC failed)"});
        if (env.axi.excl_writes_exokay > pairs_before) between++;
      end else begin
        env.cu[other_cu].exec(atomic_event);
        check_lanes(env, record, what);
        if (env.axi.excl_writes_exokay > pairs_before && reserve_event.done_cycle < atomic_event.issue_cycle)
          between++;

        // Store-conditional after the atomic's last beat
        env.cu[0].exec(conditional);
        if (conditional.sc_fail == 0) begin
          tb_error($sformatf("%s: SC %h succeeded over the atomic's write, it must fail", what, addr));
          remember(addr, size, value);
        end else failed_sc++;
        if (atomic_event.done_cycle >= conditional.issue_cycle)
          tb_error($sformatf("%s: the SC transferred before the atomic completed", what));
      end

      read_back(env, other_cu, other_ctx, 13, addr, size, what);
      if (neighbour) read_back(env, other_cu, other_ctx, 13, addr ^ 48'h40, size, what);
    end
    tb_note($sformatf("evidence: system-scope atomic performed in memory between the LR and the SC, %0d times (at least %0d needed), %0d SCs failed",
                      between, rounds, failed_sc));
    if (between < rounds)
      tb_error($sformatf("system-scope atomic performed in memory between the LR and the SC %0d times, fewer than the %0d the test needs",
                         between, rounds));
    if (race) begin
      tb_note($sformatf("evidence: SC and atomic in flight together, %0d times (at least %0d needed)", overlapped,
                        rounds / 2));
      if (overlapped < rounds / 2)
        tb_error($sformatf("SC and atomic in flight together %0d times, fewer than the %0d the test needs", overlapped,
                           rounds / 2));
    end
    device_read_back(env);
  endtask
endclass

function automatic tb_test create_reserve_test(string name);
  test_lrsc_sysatomic test;
  case (name)
    "lrsc_sysadd_device": test = new();
    "lrsc_sysadd_workgroup": begin
      test = new();
      test.reserve_scope = SCOPE_WORKGROUP;
    end
    "lrsc_sysadd_race": begin
      test = new();
      test.race   = 1'b1;
      test.rounds = 16;
    end
    "lrsc_sysadd_neighbour": begin
      test = new();
      test.neighbour = 1'b1;
    end
    "lrsc_sysswap_same_cu": begin
      test = new();
      test.amo = AMO_SWAP;
      test.same_cu = 1'b1;
    end
    default: return null;
  endcase
  return test;
endfunction
