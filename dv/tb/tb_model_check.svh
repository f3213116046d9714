// Hand-made executions that the model must accept or reject

class test_model_check extends tb_test;
  tb_model model;
  longint  now;

  function tb_event step(tb_thread thread, op_e op, baddr_t addr, logic [63:0] value,
                         bit acq = 1'b0, bit rel = 1'b0, scope_e scope = SCOPE_WAVEFRONT,
                         size_e size = SIZE_4B);
    tb_event event_ = new();
    event_.thread = thread;
    event_.op = op;
    event_.size = size;
    event_.acq = acq;
    event_.rel = rel;
    event_.scope = scope;
    if (op != OP_FENCE) begin
      event_.lanes   = 1;
      event_.addr[0] = addr;
      if (op == OP_LOAD) event_.rdata[0] = value;
      else event_.wdata[0] = value;
    end
    now += 10;
    model.issue(event_, now);
    now += 10;
    model.complete(event_, now);
    return event_;
  endfunction

  function tb_event fence(tb_thread thread, bit releasing, bit acquiring, scope_e scope);
    tb_event event_ = new();
    event_.thread = thread;
    event_.op = OP_FENCE;
    event_.pred = '{r: 1'b1, w: releasing};
    event_.succ = '{r: acquiring, w: 1'b1};
    event_.scope = scope;
    now += 10;
    model.issue(event_, now);
    now += 10;
    model.complete(event_, now);
    return event_;
  endfunction

  function void fresh();
    tb_store store = new();
    model = new(store);
    now   = 0;
  endfunction

  function void expect_failures(string name, int expected, int actual);
    if (expected != actual)
      tb_error($sformatf("model check %s: %0d rejected values, expected %0d", name, actual, expected
               ));
    else $display("model check %s: %0d rejected as expected", name, actual);
  endfunction

  function int count_load_failures();
    int earlier = error_count;
    int failures;
    quiet = 1'b1;
    failures = model.check_loads();
    failures += model.check_atomic_chains();
    quiet = 1'b0;
    error_count = earlier;
    return failures;
  endfunction

  // Message passing; flag_seen and data_seen choose the outcome
  function int message_passing(scope_e release_scope, scope_e acquire_scope, int consumer_cu,
                               bit flag_seen, bit data_seen, bit fences);
    tb_thread producer, consumer;
    logic [31:0] init_data = {
      tb_store::init_byte(3), tb_store::init_byte(2), tb_store::init_byte(1), tb_store::init_byte(0)
    };
    logic [31:0] init_flag = {
      tb_store::init_byte(48'h83),
      tb_store::init_byte(48'h82),
      tb_store::init_byte(48'h81),
      tb_store::init_byte(48'h80)
    };
    fresh();
    model.check_memory = 1'b0;
    producer = model.thread(0, 1, 0);
    consumer = model.thread(consumer_cu, 1, 1);
    void'(step(producer, OP_STORE, 0, 32'h1111_1111));
    if (fences) begin
      void'(fence(producer, 1'b1, 1'b0, release_scope));
      void'(step(producer, OP_STORE, 48'h80, 32'h2222_2222));
      void'(step(consumer, OP_LOAD, 48'h80, flag_seen ? 32'h2222_2222 : init_flag));
      void'(fence(consumer, 1'b0, 1'b1, acquire_scope));
    end else begin
      void'(step(producer, OP_STORE, 48'h80, 32'h2222_2222, 1'b0, 1'b1, release_scope));
      void'(step(
          consumer,
          OP_LOAD,
          48'h80,
          flag_seen ? 32'h2222_2222 : init_flag,
          1'b1,
          1'b0,
          acquire_scope
      ));
    end
    void'(step(consumer, OP_LOAD, 0, data_seen ? 32'h1111_1111 : init_data));
    return count_load_failures();
  endfunction

  task run(tb_env env);
    tb_thread writer, reader, other;
    tb_event first, second, host;
    max_cycles = 1000;

    // Message passing at device scope across CUs
    expect_failures("mp device forbidden", 1, message_passing(SCOPE_DEVICE, SCOPE_DEVICE, 1, 1, 0, 0
                    ));
    expect_failures("mp device new data", 0, message_passing(SCOPE_DEVICE, SCOPE_DEVICE, 1, 1, 1, 0
                    ));
    expect_failures("mp device flag old data old", 0, message_passing(
                    SCOPE_DEVICE, SCOPE_DEVICE, 1, 0, 0, 0));
    expect_failures("mp device flag old data new", 0, message_passing(
                    SCOPE_DEVICE, SCOPE_DEVICE, 1, 0, 1, 0));
    expect_failures("mp device fences forbidden", 1, message_passing(
                    SCOPE_DEVICE, SCOPE_DEVICE, 1, 1, 0, 1));
    expect_failures("mp device fences allowed", 0, message_passing(
                    SCOPE_DEVICE, SCOPE_DEVICE, 1, 1, 1, 1));
    expect_failures("mp system forbidden", 1, message_passing(SCOPE_SYSTEM, SCOPE_DEVICE, 1, 1, 0, 0
                    ));

    // Workgroup scope joins threads of one CU only
    expect_failures("mp workgroup same cu forbidden", 1, message_passing(
                    SCOPE_WORKGROUP, SCOPE_WORKGROUP, 0, 1, 0, 0));
    expect_failures("mp workgroup across cus allowed", 0, message_passing(
                    SCOPE_WORKGROUP, SCOPE_WORKGROUP, 1, 1, 0, 0));
    expect_failures("mp mixed scope across cus allowed", 0, message_passing(
                    SCOPE_DEVICE, SCOPE_WORKGROUP, 1, 1, 0, 0));
    expect_failures("mp wavefront scope allowed", 0, message_passing(
                    SCOPE_WAVEFRONT, SCOPE_WAVEFRONT, 0, 1, 0, 0));

    // A thread sees its own completed store, and not a value nobody wrote
    fresh();
    writer = model.thread(0, 0, 0);
    void'(step(writer, OP_STORE, 48'h100, 32'hAAAA_0001));
    void'(step(writer, OP_LOAD, 48'h100, 32'hAAAA_0001));
    void'(step(writer, OP_STORE, 48'h100, 32'hAAAA_0002));
    void'(step(writer, OP_LOAD, 48'h100, 32'hAAAA_0001));
    void'(step(writer, OP_LOAD, 48'h104, 32'h0BAD_0BAD));
    expect_failures("own stores", 2, count_load_failures());

    // Another thread without synchronization may see any write
    reader = model.thread(1, 0, 0);
    void'(step(reader, OP_LOAD, 48'h100, 32'hAAAA_0001));
    void'(step(reader, OP_LOAD, 48'h100, 32'hAAAA_0002));
    expect_failures("unsynchronized reader", 2, count_load_failures());

    // Final memory must hold the last of two ordered writes
    fresh();
    writer = model.thread(0, 0, 0);
    void'(step(writer, OP_STORE, 48'h200, 32'h0000_0001));
    void'(step(writer, OP_STORE, 48'h200, 32'h0000_0002));
    model.store.write(48'h200, 8'h01);
    for (int offset = 1; offset < 4; offset++) model.store.write(48'h200 + offset, 8'h00);
    begin
      int earlier = error_count;
      int failures;
      quiet = 1'b1;
      failures = model.check_final_memory();
      quiet = 1'b0;
      error_count = earlier;
      expect_failures("lost store", 1, failures);
      model.store.write(48'h200, 8'h02);
      failures = model.check_final_memory();
      expect_failures("kept store", 0, failures);
    end

    // Memory writes: a newer value replaced by an older one
    begin
      int earlier = error_count;
      quiet = 1'b1;
      model.mem_write(48'h200, 8'h02, 1'b1);
      model.mem_write(48'h200, 8'h01, 1'b1);
      model.mem_write(48'h201, 8'h77, 1'b1);
      quiet = 1'b0;
      expect_failures("memory write older and unknown", 2, error_count - earlier);
      error_count = earlier;
    end

    // Host data released through an acknowledged invalidation and a flag
    fresh();
    reader = model.thread(0, 0, 0);
    other  = model.thread(1, 0, 0);
    host   = model.host_write(48'h300, 64'h1234_5678_9ABC_DEF0, now);
    void'(step(reader, OP_LOAD, 48'h300, model.init_lane(48'h300, SIZE_4B)));
    model.host_visible(host, now);
    void'(step(reader, OP_LOAD, 48'h300, model.init_lane(48'h300, SIZE_4B)));
    void'(model.host_write(48'h380, 64'h1, now));
    void'(step(reader, OP_LOAD, 48'h380, 64'h1, 1'b1, 1'b0, SCOPE_SYSTEM, SIZE_8B));
    void'(step(reader, OP_LOAD, 48'h300, model.init_lane(48'h300, SIZE_4B)));
    void'(step(reader, OP_LOAD, 48'h304, 32'h1234_5678));
    void'(step(other, OP_LOAD, 48'h380, 64'h1, 1'b1, 1'b0, SCOPE_DEVICE, SIZE_8B));
    void'(step(other, OP_LOAD, 48'h300, model.init_lane(48'h300, SIZE_4B)));
    expect_failures("host release", 1, count_load_failures());

    // A second load of one word never goes back in coherence order
    fresh();
    writer = model.thread(0, 0, 0);
    reader = model.thread(1, 0, 0);
    void'(step(writer, OP_STORE, 48'h500, 32'h0000_0001));
    void'(step(writer, OP_STORE, 48'h500, 32'h0000_0002));
    void'(step(reader, OP_LOAD, 48'h500, 32'h0000_0002));
    void'(step(reader, OP_LOAD, 48'h500, 32'h0000_0002));
    void'(step(reader, OP_LOAD, 48'h500, 32'h0000_0001));
    expect_failures("read read coherence", 1, count_load_failures());

    // A system-scope release responds only with its context's data in memory
    fresh();
    writer = model.thread(0, 2, 0);
    other  = model.thread(1, 3, 0);
    void'(step(writer, OP_STORE, 48'h600, 32'h0000_0006));
    void'(step(other, OP_STORE, 48'h640, 32'h0000_0007));
    begin
      int earlier = error_count;
      quiet = 1'b1;
      void'(fence(writer, 1'b1, 1'b0, SCOPE_SYSTEM));
      for (int offset = 0; offset < 4; offset++)
      model.store.write(48'h600 + offset, offset == 0 ? 8'h06 : 8'h00);
      void'(fence(writer, 1'b1, 1'b0, SCOPE_SYSTEM));
      quiet = 1'b0;
      expect_failures("system release data in memory", 1, error_count - earlier);
      error_count = earlier;
    end

    // Two adds may not read the same old value
    fresh();
    writer = model.thread(0, 0, 0);
    other = model.thread(1, 0, 0);
    first = new();
    first.thread = writer;
    first.op = OP_ATOMIC;
    first.amo = AMO_ADD;
    first.scope = SCOPE_DEVICE;
    first.lanes = 1;
    first.addr[0] = 48'h400;
    first.wdata[0] = 1;
    second = new();
    second.thread = other;
    second.op = OP_ATOMIC;
    second.amo = AMO_ADD;
    second.scope = SCOPE_DEVICE;
    second.lanes = 1;
    second.addr[0] = 48'h400;
    second.wdata[0] = 1;
    model.issue(first, 10);
    model.issue(second, 11);
    first.rdata[0]  = model.init_lane(48'h400, SIZE_4B);
    second.rdata[0] = model.init_lane(48'h400, SIZE_4B);
    model.complete(first, 20);
    model.complete(second, 21);
    expect_failures("atomic add chain", 1, count_load_failures());
  endtask
endclass
