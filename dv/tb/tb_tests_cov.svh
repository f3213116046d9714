// Directed tests for code the suite leaves unreached on the measured builds

// Load misses whose fill gets SLVERR or DECERR. Every active lane must come
// back in error with AXI_READ logged, and the line must be installed in
// neither cache, so the same load after the fault is lifted reads memory
// again and returns what the model holds.
class test_cov_fill_read_error extends tb_directed_test;
  task automatic check_log(tb_env env, baddr_t addr, int ctx, string what);
    env.cycles(40);
    expect_register(env, 16'h0010, addr[31:0] & ~32'h7F, {what, ": ERR_ADDR_LO"});
    expect_register(env, 16'h0014, 32'(addr[47:32]), {what, ": ERR_ADDR_HI"});
    expect_register(env, 16'h0018, 32'h8000_0300 | 32'(ctx), {what, ": ERR_INFO"});
    expect_register(env, 16'h001C, 32'h1, {what, ": ERR_COUNT"});
  endtask

  task run(tb_env env);
    baddr_t base = 48'hC500_0000;
    int faults_seen = 0;
    max_cycles = 400000;
    random_backpressure(env, 10, 200);

    for (int round = 0; round < 8; round++) begin
      int cu_index = round % env.num_cu;
      int ctx = (3 * round + 1) % NumCtx;
      baddr_t addr = base + round * 48'h2000 + 48'h40;
      baddr_t line = addr >> LineOffW;
      axi_resp_e resp = (round % 2 == 0) ? AXI_SLVERR : AXI_DECERR;
      lane_mask_t lanes = '0;
      longint reads_before;
      tb_event event_;

      // Rearm the log
      write_register(env, 16'h0018, 32'h8000_0000);
      write_register(env, 16'h001C, 32'h0);

      // Faulted fill, two lanes of the line
      env.axi.fault[line] = resp;
      event_ = env.make(cu_index, ctx, round, OP_LOAD);
      env.add_lane(event_, 3, addr);
      env.add_lane(event_, 9, addr + 48'h20);
      event_.expect_err = 1'b1;
      reads_before = env.axi.read_bursts;
      env.cu[cu_index].exec(event_);
      lanes[3] = 1'b1;
      lanes[9] = 1'b1;
      if (event_.err != lanes)
        tb_error($sformatf("round %0d: lane_err %h after a %s fill, expected %h", round, event_.err, resp.name(),
                           lanes));
      if (env.axi.read_bursts == reads_before) tb_error($sformatf("round %0d: the load sent no AXI read", round));
      else faults_seen++;
      check_log(env, addr, ctx, $sformatf("round %0d", round));

      // The line was not kept: the load reads memory again, from another CU as well
      env.axi.fault.delete(line);
      for (int reader = 0; reader < 2; reader++) begin
        int reader_cu = (cu_index + reader) % env.num_cu;
        event_ = env.make(reader_cu, ctx, round + 8 * (reader + 1), OP_LOAD);
        env.add_lane(event_, 5, addr);
        reads_before = env.axi.read_bursts;
        env.cu[reader_cu].exec(event_);
        if (event_.err != '0) tb_error($sformatf("round %0d: lane_err %h once the fault is lifted", round, event_.err));
        if (reader == 0 && env.axi.read_bursts == reads_before)
          tb_error($sformatf("round %0d: line %h was kept after its fill failed", round, line));
      end
    end
    if (faults_seen != 8) tb_error($sformatf("%0d of 8 faulted fills reached memory", faults_seen));
    tb_note($sformatf("%0d fills met a read error", faults_seen));
  endtask
endclass

function automatic tb_test create_cov_test(string name);
  case (name)
    "cov_fill_read_error": begin
      test_cov_fill_read_error test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
