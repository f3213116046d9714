// Register map: access types, strobes, refused writes, error log, counters

typedef enum int {
  REG_RO,
  REG_RW,
  REG_W1C,
  REG_W1S
} reg_kind_e;

// One register of the map with the checks its writes must pass
class tb_register;
  string            name;
  logic      [15:0] addr;
  reg_kind_e        kind;
  logic      [31:0] reset;
  logic      [31:0] writable;
  logic      [31:0] value;
  int               ctx       = -1;

  function new(string name, logic [15:0] addr, reg_kind_e kind, logic [31:0] reset, logic [31:0] writable,
               int ctx = -1);
    this.name = name;
    this.addr = addr;
    this.kind = kind;
    this.reset = reset;
    this.writable = writable;
    this.value = reset;
    this.ctx = ctx;
  endfunction

  // Whether a write of the formed value is refused by the register rules
  function bit refuses(logic [31:0] formed);
    logic [31:0] field = formed & writable;
    if (kind == REG_RO) return 1'b1;
    case (name)
      "WAY_MASK":   return field[15:0] == 0;
      "QUOTA":      return field[5:0] == 0 || field[5:0] > 32 || field[19:16] == 0 || field[19:16] > 12;
      "WEIGHT":     return field[3:0] == 0;
      "MISS_CAP":   return field[5:0] < 4 || field[5:0] > 32;
      "RATE":       return field[11:0] == 0;
      "MODE":       return field[1:0] == 3;
      "RANGE_CTRL": return formed[16] && field[9:8] == 0;
      default:      return 1'b0;
    endcase
  endfunction
endclass

virtual class tb_register_test extends tb_directed_test;
  tb_register map[$];

  function void build_map();
    string context_names[20] = '{
        "MODE",
        "WAY_MASK",
        "QUOTA",
        "WEIGHT",
        "RATE",
        "DEPTH",
        "STATUS",
        "CNT_CLEAR",
        "RD_BYTES_LO",
        "RD_BYTES_HI",
        "WR_BYTES_LO",
        "WR_BYTES_HI",
        "RELEASES_LO",
        "RELEASES_HI",
        "REL_LAT_TOTAL_LO",
        "REL_LAT_TOTAL_HI",
        "REL_LAT_MAX_LO",
        "REL_LAT_MAX_HI",
        "STALL_LO",
        "STALL_HI"
    };
    logic [31:0] context_reset[8] = '{
        32'h0,
        32'h0000_FFFF,
        32'h000C_0020,
        32'h1,
        32'h0000_0800,
        32'h0000_1000,
        32'h1,
        32'h0
    };
    logic [31:0] context_writable[8] = '{32'h3, 32'hFFFF, 32'h000F_003F, 32'hF, 32'h8000_0FFF, 32'hFFFF, 32'h0, 32'h1};
    reg_kind_e context_kind[8] = '{REG_RW, REG_RW, REG_RW, REG_RW, REG_RW, REG_RW, REG_RO, REG_W1S};
    map.delete();
    add_register("ID", 16'h0000, REG_RO, {8'h01, 8'h10, 8'(num_slice), 8'(num_cu)}, 32'h0);
    add_register("EXCL_RETRY", 16'h0004, REG_RW, 32'h3, 32'hFF);
    add_register("IRQ_ENABLE", 16'h0008, REG_RW, 32'h0, 32'h3);
    add_register("IRQ_STATUS", 16'h000C, REG_W1C, 32'h0, 32'h3);
    add_register("ERR_ADDR_LO", 16'h0010, REG_RO, 32'h0, 32'h0);
    add_register("ERR_ADDR_HI", 16'h0014, REG_RO, 32'h0, 32'h0);
    add_register("ERR_INFO", 16'h0018, REG_W1C, 32'h0, 32'h8000_0000);
    add_register("ERR_COUNT", 16'h001C, REG_RW, 32'h0, 32'hFFFF);
    add_register("RANGE_BASE_LO", 16'h0020, REG_RW, 32'h0, 32'hFFFF_FF80);
    add_register("RANGE_BASE_HI", 16'h0024, REG_RW, 32'h0, 32'hFFFF);
    add_register("RANGE_LIMIT_LO", 16'h0028, REG_RW, 32'h0, 32'hFFFF_FF80);
    add_register("RANGE_LIMIT_HI", 16'h002C, REG_RW, 32'h0, 32'hFFFF);
    add_register("RANGE_CTRL", 16'h0030, REG_RW, 32'h0, 32'h0000_030F);
    add_register("RANGE_STATUS", 16'h0034, REG_RO, 32'h0, 32'h0);
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      for (int index = 0; index < 20; index++)
      add_register(context_names[index], context_register(ctx, index * 4), (index < 8) ? context_kind[index] : REG_RO,
                   (index < 8) ? context_reset[index] : 32'h0, (index < 8) ? context_writable[index] : 32'h0, ctx);
      add_register("MISS_CAP", context_register(ctx, 16'h50), REG_RW, 32'h11, 32'h3F, ctx);
    end
  endfunction

  function void add_register(string name, logic [15:0] addr, reg_kind_e kind, logic [31:0] reset, logic [31:0] writable,
                             int ctx = -1);
    tb_register target = new(name, addr, kind, reset, writable, ctx);
    map.push_back(target);
  endfunction

  int num_cu;
  int num_slice;

  function tb_register find(string name, int ctx = -1);
    foreach (map[index]) if (map[index].name == name && map[index].ctx == ctx) return map[index];
    return null;
  endfunction

  static function logic [31:0] strobe_mask(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // Writes and checks the response and the value read back, for registers
  // that no traffic changes
  task automatic write_checked(tb_env env, tb_register target, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] formed = (target.value & ~strobe_mask(strobe)) | (data & strobe_mask(strobe));
    bit refused = target.refuses(formed);
    write_register(env, target.addr, data, refused, strobe);
    if (!refused) begin
      case (target.kind)
        REG_RW:  target.value = formed & target.writable;
        REG_W1C: target.value = target.value & ~(formed & target.writable);
        default: ;
      endcase
    end
    expect_register(env, target.addr, target.value, $sformatf(
                    "%s ctx %0d after writing %h with strobes %b", target.name, target.ctx, data, strobe));
  endtask
endclass

// Reset values, then random writes with random strobes to every writable
// register, refused ones included, and writes to every read-only one
class test_apb_registers extends tb_register_test;
  task run(tb_env env);
    max_cycles = 400000;
    num_cu = env.num_cu;
    num_slice = env.num_slice;
    build_map();
    foreach (map[index]) expect_register(env, map[index].addr, map[index].reset, {map[index].name, " reset"});
    repeat (3) begin
      foreach (map[index]) begin
        tb_register target = map[index];
        logic [31:0] data;
        if (target.name inside {"RANGE_CTRL", "CNT_CLEAR", "ERR_INFO", "IRQ_STATUS"}) continue;
        data = $urandom;
        case (urange(
            0, 3
        ))
          0: data &= 32'h0000_00FF;
          1: data &= target.writable;
          default: ;
        endcase
        write_checked(env, target, data, chance(50) ? 4'hF : 4'($urandom));
      end
    end

    // RANGE_CTRL without START keeps CTX and OP
    repeat (8) write_checked(env, find("RANGE_CTRL"), $urandom & ~32'h0001_0000, 4'($urandom));
    // W1C and W1S registers with nothing pending read zero
    write_checked(env, find("IRQ_STATUS"), '1, 4'hF);
    write_checked(env, find("ERR_INFO"), '1, 4'hF);
    write_checked(env, find("ERR_INFO"), '0, 4'hF);
    for (int ctx = 0; ctx < NumCtx; ctx++) write_checked(env, find("CNT_CLEAR", ctx), 32'h1, 4'hF);
    if (env.apb_vif.irq !== 1'b0) tb_error("irq_o set without any status bit");
  endtask
endclass

// Every refused write of the register rules, each leaving the register as it was
class test_apb_errors extends tb_register_test;
  task run(tb_env env);
    tb_register target;
    logic [31:0] value;
    logic [15:0] unmapped[$] = '{
        16'h0038,
        16'h003C,
        16'h0100,
        16'h0FFC,
        16'h1054,
        16'h10FC,
        16'h1F54,
        16'h1FFC,
        16'h2000,
        16'h8000,
        16'hFFFC
    };
    logic [15:0] misaligned[$] = '{16'h0001, 16'h0006, 16'h0033, 16'h1002, 16'h1005, 16'h150F, 16'h1F4D};
    logic [31:0] quota_values[$] = '{
        32'h000C_0000,
        32'h000C_0021,
        32'h000C_003F,
        32'h000C_0040,
        32'h0000_0020,
        32'h000D_0020,
        32'h000F_0020,
        32'h0010_0020,
        32'h0001_0001,
        32'h000C_0020,
        32'h0001_0001
    };
    max_cycles = 400000;
    num_cu = env.num_cu;
    num_slice = env.num_slice;
    build_map();

    // Unmapped and misaligned addresses
    foreach (unmapped[index]) begin
      read_register(env, unmapped[index], value, 1'b1);
      if (value !== 0) tb_error($sformatf("refused read of %h returned %h", unmapped[index], value));
      write_register(env, unmapped[index], '1, 1'b1);
    end
    foreach (misaligned[index]) begin
      read_register(env, misaligned[index], value, 1'b1);
      if (value !== 0) tb_error($sformatf("refused read of %h returned %h", misaligned[index], value));
      write_register(env, misaligned[index], 32'h0000_0001, 1'b1);
    end
    foreach (map[index]) expect_register(env, map[index].addr, map[index].value, {map[index].name, " unchanged"});

    // Read-only registers, whatever the strobes
    foreach (map[index]) if (map[index].kind == REG_RO) write_checked(env, map[index], $urandom | 32'h1, 4'($urandom));

    for (int ctx = 0; ctx < NumCtx; ctx += 5) begin
      target = find("WAY_MASK", ctx);
      write_checked(env, target, 32'h0, 4'hF);
      write_checked(env, target, 32'hFFFF_0000, 4'hF);
      write_checked(env, target, 32'h0000_0000, 4'b0001);
      write_checked(env, target, 32'h0000_0000, 4'b0011);
      write_checked(env, target, 32'h0000_0001, 4'b0001);
      write_checked(env, target, 32'h0000_0000, 4'b0000);

      target = find("QUOTA", ctx);
      foreach (quota_values[index]) write_checked(env, target, quota_values[index], 4'hF);
      write_checked(env, target, 32'h0000_0000, 4'b0001);
      write_checked(env, target, 32'h0000_0021, 4'b0001);
      write_checked(env, target, 32'h000C_0020, 4'b0101);

      target = find("MISS_CAP", ctx);
      write_checked(env, target, 32'h0, 4'hF);
      write_checked(env, target, 32'h3, 4'hF);
      write_checked(env, target, 32'h21, 4'hF);
      write_checked(env, target, 32'h40, 4'hF);
      write_checked(env, target, 32'h0, 4'b0001);
      write_checked(env, target, 32'h4, 4'hF);
      write_checked(env, target, 32'h20, 4'hF);
      write_checked(env, target, 32'h11, 4'hF);

      target = find("WEIGHT", ctx);
      write_checked(env, target, 32'h0, 4'hF);
      write_checked(env, target, 32'h10, 4'hF);
      write_checked(env, target, 32'hF, 4'hF);
      write_checked(env, target, 32'h0, 4'b1110);
      write_checked(env, target, 32'h1, 4'hF);

      target = find("RATE", ctx);
      write_checked(env, target, 32'h0, 4'hF);
      write_checked(env, target, 32'h8000_0000, 4'hF);
      write_checked(env, target, 32'h8000_1000, 4'hF);
      write_checked(env, target, 32'h8000_0001, 4'hF);
      write_checked(env, target, 32'h0000_0000, 4'b0011);
      write_checked(env, target, 32'h0000_0800, 4'hF);

      target = find("DEPTH", ctx);
      write_checked(env, target, 32'h0, 4'hF);
      write_checked(env, target, 32'h1234_5678, 4'b0010);

      target = find("MODE", ctx);
      write_checked(env, target, 32'h3, 4'hF);
      write_checked(env, target, 32'h7, 4'hF);
      write_checked(env, target, 32'h2, 4'hF);
      write_checked(env, target, 32'h3, 4'b0001);
      write_checked(env, target, 32'h0, 4'hF);
    end

    // START with OP 0 starts nothing and keeps CTX and OP
    target = find("RANGE_CTRL");
    write_checked(env, target, 32'h0000_0205, 4'hF);
    write_checked(env, target, 32'h0001_0003, 4'hF);
    write_checked(env, target, 32'h0000_0005, 4'hF);
    write_checked(env, target, 32'h0001_0000, 4'b0100);
    expect_register(env, 16'h0034, 32'h0, "RANGE_STATUS after refused START");
    expect_register(env, 16'h000C, 32'h0, "IRQ_STATUS after refused START");

    // Unmapped writes near a register do not reach it
    target = find("WAY_MASK", 2);
    write_checked(env, target, 32'h0000_00F0, 4'hF);
    write_register(env, target.addr + 1, 32'h0000_FFFF, 1'b1);
    write_register(env, target.addr + 2, 32'h0000_FFFF, 1'b1);
    expect_register(env, target.addr, 32'h0000_00F0, "WAY_MASK after misaligned writes");
  endtask
endclass

// Error log, error count and interrupt from refused and misaligned instructions
class test_apb_error_log extends tb_register_test;
  task automatic refused(tb_env env, int cu_index, int ctx, int wave, baddr_t addr, bit no_lanes = 1'b0);
    tb_event event_ = env.make(cu_index, ctx, wave, op_e'(3'd6));
    if (!no_lanes) begin
      env.add_lane(event_, 9, addr + 48'h100);
      env.add_lane(event_, 3, addr);
    end
    event_.expect_refusal = 1'b1;
    env.cu[cu_index].exec(event_);
  endtask

  task automatic misaligned(tb_env env, int cu_index, int ctx, int wave, baddr_t addr);
    tb_event event_ = env.make(cu_index, ctx, wave, OP_LOAD);
    env.add_lane(event_, 4, addr + 48'h2);
    env.add_lane(event_, 7, addr + 48'h8);
    env.add_lane(event_, 2, addr + 48'h1C);
    event_.expect_err = 1'b1;
    env.cu[cu_index].exec(event_);
    if (event_.err != 32'h0000_0010) tb_error($sformatf("misaligned load: lane_err %h, expected 00000010", event_.err));
  endtask

  task automatic expect_log(tb_env env, baddr_t addr, int ctx, int kind, int count, bit valid, string what);
    env.cycles(40);
    expect_register(env, 16'h0010, addr[31:0], {what, " ERR_ADDR_LO"});
    expect_register(env, 16'h0014, 32'(addr[47:32]), {what, " ERR_ADDR_HI"});
    expect_register(env, 16'h0018, {valid, 19'b0, 4'(kind), 4'b0, 4'(ctx)}, {what, " ERR_INFO"});
    expect_register(env, 16'h001C, count, {what, " ERR_COUNT"});
  endtask

  task run(tb_env env);
    baddr_t first = 48'h9A00_1234_5600;
    max_cycles = 200000;
    num_cu = env.num_cu;
    num_slice = env.num_slice;
    random_backpressure(env, 20, 100);

    refused(env, 0, 5, 1, first);
    expect_log(env, first, 5, 2, 1, 1'b1, "refused instruction");
    expect_register(env, 16'h000C, 32'h1, "IRQ_STATUS after an error");
    if (env.apb_vif.irq !== 1'b0) tb_error("irq_o set with IRQ_ENABLE clear");
    write_register(env, 16'h0008, 32'h1);
    env.cycles(2);
    if (env.apb_vif.irq !== 1'b1) tb_error("irq_o clear with ERROR set and enabled");

    // A second error is counted and not logged
    misaligned(env, env.num_cu - 1, 9, 2, 48'h9A00_0000_0400);
    expect_log(env, first, 5, 2, 2, 1'b1, "second error");

    // W1C of IRQ_STATUS and of ERR_INFO.VALID, which rearms the log
    write_register(env, 16'h000C, 32'h0);
    expect_register(env, 16'h000C, 32'h1, "IRQ_STATUS after writing 0");
    write_register(env, 16'h000C, 32'h1);
    expect_register(env, 16'h000C, 32'h0, "IRQ_STATUS after writing 1");
    env.cycles(2);
    if (env.apb_vif.irq !== 1'b0) tb_error("irq_o still set after IRQ_STATUS was cleared");
    write_register(env, 16'h0018, 32'h7FFF_FFFF);
    expect_log(env, first, 5, 2, 2, 1'b1, "ERR_INFO after writing 0 to VALID");
    write_register(env, 16'h0018, 32'h8000_0000);
    expect_log(env, 0, 0, 0, 2, 1'b0, "cleared log");

    misaligned(env, env.num_cu - 1, 9, 2, 48'h9A00_0000_0400);
    expect_log(env, 48'h9A00_0000_0402, 9, 1, 3, 1'b1, "misaligned lane");
    write_register(env, 16'h001C, 32'h0000_FFFE);
    write_register(env, 16'h0018, 32'h8000_0000);
    refused(env, 0, 11, 1, first, 1'b1);
    expect_log(env, 0, 11, 2, 32'hFFFF, 1'b1, "refused instruction without lanes");
    refused(env, 0, 11, 1, first);
    expect_log(env, 0, 11, 2, 32'hFFFF, 1'b1, "saturated count");
    expect_register(env, 16'h000C, 32'h1, "IRQ_STATUS after more errors");
    write_register(env, 16'h0008, 32'h0);
    env.cycles(2);
    if (env.apb_vif.irq !== 1'b0) tb_error("irq_o set after IRQ_ENABLE was cleared");
    device_read_back(env);
  endtask
endclass

// A mode change needs a drained context; writing the current mode does not
class test_apb_mode_drained extends tb_register_test;
  task run(tb_env env);
    logic [63:0] value;
    baddr_t addr = 48'h9B00_0000;
    max_cycles = 400000;
    random_backpressure(env, 20, 150);
    expect_register(env, context_register(3, 16'h18), 32'h1, "STATUS of ctx 3 after reset");

    env.load(0, 3, 1, addr, value);
    env.cycles(5);
    expect_register(env, context_register(3, 16'h18), 32'h0, "STATUS of ctx 3 after a load");
    write_register(env, context_register(3, 0), 32'h1, 1'b1);
    write_register(env, context_register(3, 0), 32'h2, 1'b1);
    expect_register(env, context_register(3, 0), 32'h0, "MODE after refused changes");
    write_register(env, context_register(3, 0), 32'h0);
    expect_register(env, context_register(4, 16'h18), 32'h1, "STATUS of an idle context");
    write_register(env, context_register(4, 0), 32'h2);
    write_register(env, context_register(4, 0), 32'h0);

    for (int mode = 1; mode <= 3; mode++) begin
      int next = mode % 3;
      env.store_word(0, 3, 1, addr + mode * 4, {32'hD0D0_0000 | mode});
      env.fence(0, 3, 1, 1'b1, 1'b0, SCOPE_SYSTEM);
      env.cycles(5);
      expect_register(env, context_register(3, 16'h18), 32'h1, $sformatf(
                      "STATUS after a system release, mode %0d", mode - 1));
      write_register(env, context_register(3, 0), next);
      expect_register(env, context_register(3, 0), next, "MODE after a drained change");
      env.store_word(0, 3, 1, addr + 48'h80 + mode * 4, {32'hD1D1_0000 | mode});
      env.load(0, 3, 1, addr + mode * 4, value);
      env.cycles(5);
      expect_register(env, context_register(3, 16'h18), 32'h0, "STATUS after traffic");
      write_register(env, context_register(3, 0), (next + 1) % 3, 1'b1);
    end
    device_read_back(env);
  endtask
endclass

// Range operations: empty range, refused writes while busy, flushed data and
// the done interrupt
class test_apb_range extends tb_register_test;
  task automatic program_range(tb_env env, baddr_t base, baddr_t limit);
    write_register(env, 16'h0020, base[31:0]);
    write_register(env, 16'h0024, 32'(base[47:32]));
    write_register(env, 16'h0028, limit[31:0]);
    write_register(env, 16'h002C, 32'(limit[47:32]));
  endtask

  task automatic wait_idle_range(tb_env env, int limit_cycles, string what);
    logic [31:0] status;
    longint start = cycle;
    do begin
      read_register(env, 16'h0034, status);
      if (cycle - start > limit_cycles) begin
        tb_error($sformatf("%s: range operation still busy after %0d cycles", what, limit_cycles));
        break;
      end
    end while (status[0]);
  endtask

  task run(tb_env env);
    logic [31:0] status;
    baddr_t base = 48'h0001_9C00_0000;
    logic [31:0] written[baddr_t];
    max_cycles = 600000;
    random_backpressure(env, 20, 100);
    write_register(env, 16'h0008, 32'h2);

    // Empty range
    program_range(env, base + 48'h80, base);
    write_register(env, 16'h0030, 32'h0001_0101);
    wait_idle_range(env, 200, "empty range");
    expect_register(env, 16'h000C, 32'h2, "IRQ_STATUS after an empty range");
    env.cycles(2);
    if (env.apb_vif.irq !== 1'b1) tb_error("irq_o clear with RANGE_DONE set and enabled");
    write_register(env, 16'h000C, 32'h2);
    env.cycles(2);
    if (env.apb_vif.irq !== 1'b0) tb_error("irq_o set after RANGE_DONE was cleared");

    // Dirty lines of ctx 6 in the L2, then a flush against slow write responses
    for (int line = 0; line < 4; line++) begin
      baddr_t addr = base + line * 48'h80 + 48'h10;
      written[addr] = 32'hF1F1_0000 | line;
      env.store_word(1 % env.num_cu, 6, 1, addr, written[addr]);
    end
    env.fence(1 % env.num_cu, 6, 1, 1'b1, 1'b0, SCOPE_DEVICE);
    env.axi.latency_min = 3000;
    env.axi.latency_max = 3000;
    program_range(env, base, base + 48'h180);
    write_register(env, 16'h0030, 32'h0001_0106);
    read_register(env, 16'h0034, status);
    if (status !== 32'h1) tb_error($sformatf("RANGE_STATUS %h right after START, expected BUSY", status));
    write_register(env, 16'h0020, 32'h0000_0000, 1'b1);
    write_register(env, 16'h002C, 32'h0000_0001, 1'b1);
    write_register(env, 16'h0030, 32'h0001_0201, 1'b1);
    write_register(env, 16'h0030, 32'h0000_0000, 1'b1);
    expect_register(env, 16'h0020, base[31:0], "RANGE_BASE_LO after a refused write");
    expect_register(env, 16'h002C, 32'(base[47:32] + 0), "RANGE_LIMIT_HI after a refused write");
    expect_register(env, 16'h0030, 32'h0000_0106, "RANGE_CTRL after refused writes");
    wait_idle_range(env, 20000, "flush");
    expect_register(env, 16'h0034, 32'h0, "RANGE_STATUS after the flush");
    expect_register(env, 16'h000C, 32'h2, "IRQ_STATUS after the flush");
    foreach (written[addr]) begin
      logic [31:0] memory;
      for (int offset = 0; offset < 4; offset++) memory[8*offset+:8] = env.store.read(addr + offset);
      if (memory !== written[addr])
        tb_error($sformatf("flush: memory %h holds %h, expected %h", addr, memory, written[addr]));
    end
    env.axi.latency_min = 20;
    env.axi.latency_max = 100;

    // A write error of the flush
    begin
      baddr_t addr = base + 48'h1000;
      env.store_word(1 % env.num_cu, 6, 1, addr, 32'hE77E_0001);
      env.fence(1 % env.num_cu, 6, 1, 1'b1, 1'b0, SCOPE_DEVICE);
      env.axi.fault[addr>>LineOffW] = AXI_SLVERR;
      program_range(env, addr, addr);
      write_register(env, 16'h0030, 32'h0001_0106);
      wait_idle_range(env, 20000, "flush with a write error");
      expect_register(env, 16'h0034, 32'h2, "RANGE_STATUS after a failed flush");
      env.cycles(20);
      expect_register(env, 16'h0010, addr[31:0] & ~32'h7F, "ERR_ADDR_LO of the failed write-back");
      expect_register(env, 16'h0018, 32'h8000_0406, "ERR_INFO of the failed write-back");
      env.axi.fault.delete(addr >> LineOffW);
      program_range(env, base + 48'h80, base);
      write_register(env, 16'h0030, 32'h0001_0102);
      wait_idle_range(env, 2000, "empty range after a failure");
      expect_register(env, 16'h0034, 32'h0, "RANGE_STATUS ERROR cleared by START");
    end
    write_register(env, 16'h0008, 32'h0);
  endtask
endclass

// Counters of one context against the traffic the testbench sent
class test_apb_counters extends tb_register_test;
  longint stalls;
  bit     counting;

  task automatic watch_stalls(tb_env env, int ctx);
    forever begin
      @(posedge env.host_vif.clk);
      #8;
      if (!counting) continue;
      foreach (env.cu_vif[index]) begin
        if (env.cu_vif[index].req_valid === 1'b1 && env.cu_vif[index].req.ctx == ctx &&
            env.cu_vif[index].req_ready[ctx] !== 1'b1) begin
          stalls++;
          break;
        end
      end
    end
  endtask

  task automatic read_counter(tb_env env, int ctx, int offset, output longint value);
    logic [31:0] low, high;
    read_register(env, context_register(ctx, offset), low);
    read_register(env, context_register(ctx, offset + 4), high);
    if (high[31:16] != 0) tb_error($sformatf("counter %h high half %h has bits above 47", offset, high));
    value = {high[15:0], low};
  endtask

  task run(tb_env env);
    int ctx = 7;
    longint reads_before, writes_before, value;
    longint latency_total = 0, latency_max = 0, releases = 0;
    tb_event release_events[$];
    max_cycles = 600000;
    random_backpressure(env, 20, 200);
    fork
      watch_stalls(env, ctx);
    join_none

    // High halves read zero before any low half is read
    for (int offset = 16'h24; offset <= 16'h4C; offset += 8)
      expect_register(env, context_register(ctx, offset), 32'h0, "high half before any read");
    write_register(env, context_register(ctx, 16'h1C), 32'h1);
    env.cycles(5);
    reads_before = env.axi.read_bursts;
    writes_before = env.axi.write_bursts;
    counting = 1'b1;

    // Misses, stores and releases of ctx 7 alone on several CUs
    for (int round = 0; round < 6; round++) begin
      int cu_index = round % env.num_cu;
      tb_event event_ = env.make(cu_index, ctx, 2, OP_LOAD);
      for (int lane = 0; lane < 8; lane++) env.add_lane(event_, lane, 48'h9C00_0000 + (round * 8 + lane) * 48'h80);
      env.cu[cu_index].issue(event_);
      for (int lane = 0; lane < 4; lane++)
      env.store_word(cu_index, ctx, 2, 48'h9D00_0000 + (round * 4 + lane) * 48'h80, 32'h5700_0000 | round);
      event_ = one_lane(
          env,
          cu_index,
          ctx,
          2,
          OP_STORE,
          48'h9E00_0000 + round * 4,
          round,
          SIZE_4B,
          1'b0,
          1'b1,
          (round % 3 == 2) ? SCOPE_SYSTEM : SCOPE_DEVICE
      );
      release_events.push_back(event_);
      env.cu[cu_index].exec(event_);
      event_ = env.make(cu_index, ctx, 2, OP_FENCE);
      event_.pred = '{r: 1'b1, w: 1'b1};
      event_.scope = SCOPE_WORKGROUP;
      env.cu[cu_index].exec(event_);
    end
    env.wait_idle();
    env.cycles(200);
    counting = 1'b0;
    foreach (release_events[index]) begin
      longint latency = release_events[index].done_cycle - release_events[index].issue_cycle + 1;
      latency_total += latency;
      if (latency > latency_max) latency_max = latency;
      releases++;
    end

    read_counter(env, ctx, 16'h20, value);
    if (value != 128 * (env.axi.read_bursts - reads_before))
      tb_error($sformatf("RD_BYTES %0d, expected %0d", value, 128 * (env.axi.read_bursts - reads_before)));
    read_counter(env, ctx, 16'h28, value);
    if (value != 128 * (env.axi.write_bursts - writes_before))
      tb_error($sformatf("WR_BYTES %0d, expected %0d", value, 128 * (env.axi.write_bursts - writes_before)));
    read_counter(env, ctx, 16'h30, value);
    if (value != releases) tb_error($sformatf("RELEASES %0d, expected %0d", value, releases));
    read_counter(env, ctx, 16'h38, value);
    if (value < latency_total - releases || value > latency_total + releases)
      tb_error($sformatf("REL_LAT_TOTAL %0d, expected %0d within %0d", value, latency_total, releases));
    read_counter(env, ctx, 16'h40, value);
    if (value < latency_max - 1 || value > latency_max + 1)
      tb_error($sformatf("REL_LAT_MAX %0d, expected %0d within 1", value, latency_max));
    read_counter(env, ctx, 16'h48, value);
    if (value != stalls) tb_error($sformatf("STALL %0d, expected %0d", value, stalls));
    for (int other = 0; other < NumCtx; other += 3)
      if (other != ctx) begin
        read_counter(env, other, 16'h30, value);
        if (value != 0) tb_error($sformatf("RELEASES of idle ctx %0d is %0d", other, value));
      end

    // Clearing zeroes the counters and the latched high halves
    write_register(env, context_register(ctx, 16'h1C), 32'h1);
    for (int offset = 16'h20; offset <= 16'h48; offset += 8) begin
      expect_register(env, context_register(ctx, offset + 4), 32'h0, "high half after CNT_CLEAR");
      read_counter(env, ctx, offset, value);
      if (value != 0) tb_error($sformatf("counter %h is %0d after CNT_CLEAR", offset, value));
    end
    device_read_back(env);
  endtask
endclass

// MISS_CAP bounds one context's reads in flight from one CU. A raised cap lets
// more of them go at once, and a lowered one holds new misses back until the
// context holds fewer entries than the new cap. Every line is read once and
// only this context runs, so each AXI read in flight is one of its entries.
class test_apb_miss_cap extends tb_register_test;
  localparam int Ctx = 3;
  localparam int Cu = 0;
  // Cycles from the lowering write until the reads are checked against the
  // new cap, so that requests reserved under the old cap have reached memory
  localparam int Settle = 200;
  int in_flight;
  int worst;
  int late_reads;
  int late_worst;
  int held_at_lowering;
  longint lowered_at = -1;

  // Sampled after the agents have taken the transfers of the cycle
  task automatic watch(tb_env env);
    forever begin
      @(posedge env.host_vif.clk);
      #9;
      foreach (env.axi_vif[port]) begin
        if (env.axi_vif[port].r_valid === 1'b1 && env.axi_vif[port].r_ready === 1'b1 &&
            env.axi_vif[port].r.last === 1'b1)
          in_flight--;
      end
      foreach (env.axi_vif[port]) begin
        if (env.axi_vif[port].ar_valid === 1'b1 && env.axi_vif[port].ar_ready === 1'b1) begin
          in_flight++;
          if (in_flight > worst) worst = in_flight;
          if (lowered_at >= 0 && longint'(cycle) >= lowered_at + Settle) begin
            late_reads++;
            if (in_flight > late_worst) late_worst = in_flight;
          end
        end
      end
    end
  endtask

  // Four wavefronts of the context each load 64 new lines
  task automatic burst(tb_env env, int round);
    int remaining = 4;
    for (int wave = 0; wave < 4; wave++) begin
      automatic int wave_index = wave;
      fork
        begin
          for (int part = 0; part < 2; part++) begin
            tb_event event_ = env.make(Cu, Ctx, wave_index, OP_LOAD);
            int first = ((round * 4 + wave_index) * 2 + part) * NumLane;
            for (int lane = 0; lane < NumLane; lane++)
            env.add_lane(event_, lane, 48'h3000_0000 + baddr_t'(first + lane) * 48'h80);
            env.cu[Cu].exec(event_);
          end
          remaining--;
        end
      join_none
    end
    while (remaining != 0) env.cycles(1);
    env.wait_idle();
  endtask

  task automatic set_cap(tb_env env, int cap);
    write_register(env, context_register(Ctx, 16'h50), 32'(cap));
  endtask

  task run(tb_env env);
    max_cycles = 400000;
    env.axi.latency_min = 300;
    env.axi.latency_max = 300;
    env.axi.ready_percent = 100;
    fork
      watch(env);
    join_none

    set_cap(env, 4);
    worst = 0;
    burst(env, 0);
    tb_note($sformatf("cap 4: at most %0d reads in flight", worst));
    if (worst != 4) tb_error($sformatf("cap 4: %0d reads in flight at most, expected exactly 4", worst));

    set_cap(env, 12);
    worst = 0;
    burst(env, 1);
    tb_note($sformatf("cap 12: at most %0d reads in flight", worst));
    if (worst > 12 || worst < 10)
      tb_error($sformatf("cap 12: %0d reads in flight at most, expected 10 to 12", worst));

    // Lowered from 17 to 5 while the context holds at least 12 entries
    set_cap(env, 17);
    worst = 0;
    fork
      burst(env, 2);
      begin
        while (in_flight < 12) env.cycles(1);
        held_at_lowering = in_flight;
        set_cap(env, 5);
        lowered_at = longint'(cycle);
      end
    join
    tb_note($sformatf("cap lowered to 5 with %0d reads in flight; %0d reads sent afterwards, at most %0d in flight",
                      held_at_lowering, late_reads, late_worst));
    if (late_reads < 100) tb_error($sformatf("only %0d reads after the lowered cap applied", late_reads));
    if (late_worst > 5) tb_error($sformatf("%0d reads in flight under a cap of 5", late_worst));
    set_cap(env, 17);
  endtask
endclass
