// Litmus, atomic, register, design-review and reset tests, and their factory

// Base of the tests below: backpressure, register and instruction helpers
virtual class tb_directed_test extends tb_test;
  // Random delays and backpressure on every agent, from the seed
  function void random_backpressure(tb_env env, int latency_low = 10, int latency_high = 400);
    int low = urange(latency_low, latency_high);
    env.axi.latency_min   = low;
    env.axi.latency_max   = urange(low, latency_high);
    env.axi.ready_percent = urange(40, 100);
    foreach (env.cu[index]) begin
      env.cu[index].rsp_ready_percent = urange(40, 100);
      env.cu[index].idle_percent = urange(0, 30);
    end
    env.host.ready_percent = urange(40, 100);
    tb_note(
        $sformatf(
        "memory latency %0d to %0d, AXI ready %0d%%", env.axi.latency_min, env.axi.latency_max, env.axi.ready_percent));
  endfunction

  // Registers
  task automatic write_register(tb_env env, logic [15:0] addr, logic [31:0] data, bit error_expected = 1'b0,
                                logic [3:0] strobe = 4'hF);
    bit slverr;
    env.apb.write(addr, data, slverr, strobe);
    if (slverr !== error_expected)
      tb_error($sformatf(
               "APB write %h data %h strobes %b: pslverr %b, expected %b", addr, data, strobe, slverr, error_expected));
  endtask

  task automatic read_register(tb_env env, logic [15:0] addr, output logic [31:0] value,
                               input bit error_expected = 1'b0);
    bit slverr;
    env.apb.read(addr, value, slverr);
    if (slverr !== error_expected)
      tb_error($sformatf("APB read %h: pslverr %b, expected %b", addr, slverr, error_expected));
  endtask

  task automatic expect_register(tb_env env, logic [15:0] addr, logic [31:0] expected, string what = "");
    logic [31:0] value;
    read_register(env, addr, value);
    if (value !== expected) tb_error($sformatf("APB read %h %s: %h, expected %h", addr, what, value, expected));
  endtask

  static function logic [15:0] context_register(int ctx, int offset);
    return 16'h1000 + 16'(ctx) * 16'h100 + 16'(offset);
  endfunction

  // Instructions
  function tb_event one_lane(tb_env env, int cu_index, int ctx, int wave, op_e op, baddr_t addr, logic [63:0] data = '0,
                             size_e size = SIZE_4B, bit acq = 1'b0, bit rel = 1'b0, scope_e scope = SCOPE_WAVEFRONT);
    tb_event event_ = env.make(cu_index, ctx, wave, op, size);
    event_.acq   = acq;
    event_.rel   = rel;
    event_.scope = scope;
    env.add_lane(event_, urange(0, NumLane - 1), addr, data);
    return event_;
  endfunction

  static function logic [63:0] lane_value(tb_event event_);
    foreach (event_.lanes[lane]) if (event_.lanes[lane]) return event_.rdata[lane];
    return '0;
  endfunction

  // Polls with device-scope acquires until the word holds the value
  task automatic wait_flag(tb_env env, int cu_index, int ctx, int wave, baddr_t flag, logic [31:0] value,
                           scope_e scope = SCOPE_DEVICE);
    tb_event event_;
    do begin
      event_ = one_lane(env, cu_index, ctx, wave, OP_LOAD, flag, '0, SIZE_4B, 1'b1, 1'b0, scope);
      env.cu[cu_index].exec(event_);
      if (lane_value(event_) != value) env.cycles(urange(0, 20));
    end while (lane_value(
        event_
    ) != value);
  endtask

  // Every writer releases at device scope and one reader acquires all of
  // them, then reads every written word; the model allows only the latest
  // values, so a lost byte shows as a rejected load.
  task automatic device_read_back(tb_env env, int reader_cu = 0);
    static int generation;
    int remaining = 0;
    tb_thread writers[$];
    tb_thread groups[int][$];
    bit words[baddr_t];
    baddr_t addresses[$];
    generation++;
    set_phase("drain");
    env.wait_idle();
    foreach (env.model.threads[key]) begin
      tb_thread thread = env.model.threads[key];
      if (!thread.host && thread.next_seq != 0 && !(thread.cu == reader_cu && thread.ctx == 0 && thread.wave == NumWave - 1))
        writers.push_back(thread);
    end
    // Wavefronts that share a CU and a wave number release one at a time
    foreach (writers[index]) groups[writers[index].cu*NumWave+writers[index].wave].push_back(writers[index]);
    foreach (groups[key]) begin
      automatic tb_thread members[$] = groups[key];
      remaining++;
      fork
        begin
          while (members.size() != 0) begin
            tb_thread thread = members.pop_front();
            env.cu[thread.cu].exec(one_lane(
                                   env,
                                   thread.cu,
                                   thread.ctx,
                                   thread.wave,
                                   OP_STORE,
                                   48'hF000_0000 + baddr_t'(thread.id) * 48'h80,
                                   generation,
                                   SIZE_4B,
                                   1'b0,
                                   1'b1,
                                   SCOPE_DEVICE
                                   ));
          end
          remaining--;
        end
      join_none
    end
    while (remaining != 0) env.cycles(1);
    foreach (writers[index])
      wait_flag(env, reader_cu, 0, NumWave - 1, 48'hF000_0000 + baddr_t'(writers[index].id) * 48'h80, generation);
    foreach (env.model.writes[address]) if (address < 48'hF000_0000) words[address&~48'h3] = 1'b1;
    foreach (words[address]) addresses.push_back(address);
    while (addresses.size() != 0) begin
      tb_event event_ = env.make(reader_cu, 0, NumWave - 1, OP_LOAD);
      for (int lane = 0; lane < NumLane && addresses.size() != 0; lane++)
      env.add_lane(event_, lane, addresses.pop_front());
      env.cu[reader_cu].issue(event_);
    end
    env.wait_idle();
  endtask

  // Same-thread store then load, value known
  task automatic expect_load(tb_env env, int cu_index, int ctx, int wave, baddr_t addr, logic [63:0] expected,
                             string what, size_e size = SIZE_4B, bit acq = 1'b0, scope_e scope = SCOPE_WAVEFRONT);
    tb_event event_ = one_lane(env, cu_index, ctx, wave, OP_LOAD, addr, '0, size, acq, 1'b0, scope);
    env.cu[cu_index].exec(event_);
    if (lane_value(event_) != expected)
      tb_error($sformatf(
               "%s: load %h returned %h, expected %h: %s", what, addr, lane_value(event_), expected, event_.describe()
               ));
  endtask
endclass

`include "tb_tests_litmus.svh"
`include "tb_tests_litmus_model.svh"
`include "tb_tests_atomic.svh"
`include "tb_tests_apb.svh"
`include "tb_tests_review.svh"
`include "tb_tests_range.svh"
`include "tb_tests_l1reset.svh"
`include "tb_tests_wave.svh"
`include "tb_tests_handback.svh"
`include "tb_tests_places.svh"
`include "tb_tests_reserve.svh"

function automatic tb_test create_directed_test(string name);
  if (name == "litmus_model_check") begin
    test_litmus_model_check test = new();
    return test;
  end
  if (name.substr(0, 6) == "litmus_") begin
    test_litmus test = test_litmus::by_name(name);
    return test;
  end
  case (name)
    "atomic_ops": begin
      test_atomic_ops test = new();
      return test;
    end
    "atomic_lane_order": begin
      test_atomic_lane_order test = new();
      return test;
    end
    "atomic_contended": begin
      test_atomic_contended test = new();
      return test;
    end
    "atomic_lr_sc": begin
      test_atomic_lr_sc test = new();
      return test;
    end
    "apb_registers": begin
      test_apb_registers test = new();
      return test;
    end
    "apb_errors": begin
      test_apb_errors test = new();
      return test;
    end
    "apb_error_log": begin
      test_apb_error_log test = new();
      return test;
    end
    "apb_mode_drained": begin
      test_apb_mode_drained test = new();
      return test;
    end
    "apb_range": begin
      test_apb_range test = new();
      return test;
    end
    "apb_counters": begin
      test_apb_counters test = new();
      return test;
    end
    "apb_miss_cap": begin
      test_apb_miss_cap test = new();
      return test;
    end
    default: begin
      tb_test test = create_review_test(name);
      if (test == null) test = create_range_test(name);
      if (test == null) test = create_l1reset_test(name);
      if (test == null) test = create_wave_test(name);
      if (test == null) test = create_handback_test(name);
      if (test == null) test = create_places_test(name);
      if (test == null) test = create_reserve_test(name);
      return test;
    end
  endcase
endfunction
