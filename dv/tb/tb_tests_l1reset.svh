// Synchronizations offered in the first cycle after a reset ends

// Every CU offers a release fence in the first cycle after the initial reset
// and again after a reset in mid-traffic, holds it until it transfers, and a
// message passed behind it is read back.
class test_l1_reset_first_sync extends test_reset_mid_traffic;
  tb_event fences[$];

  // Offers one fence per CU, device scope on even CUs and system scope on odd
  // ones, and counts the CUs presenting it in the first cycle
  task automatic offer_fences(tb_env env, int wave);
    fences.delete();
    foreach (env.cu[index]) begin
      tb_event event_ = env.make(index, index % NumCtx, wave, OP_FENCE);
      event_.pred = '{r: 1'b1, w: 1'b1};
      event_.succ = '{r: 1'b1, w: 1'b1};
      event_.scope = (index % 2 == 0) ? SCOPE_DEVICE : SCOPE_SYSTEM;
      env.cu[index].idle_percent = 0;
      env.cu[index].blocked_offer_percent = 100;
      fences.push_back(event_);
      fork
        env.cu[index].issue(event_);
      join_none
    end
    #3;
    foreach (env.cu_vif[index]) begin
      if (env.cu_vif[index].req_valid === 1'b1 && env.cu_vif[index].req.op == OP_FENCE &&
          env.cu_vif[index].req.wave == wave_t'(wave))
        count_evidence("fence offered in the first cycle after reset");
    end
    foreach (fences[index]) begin
      env.cu[index].wait_done(fences[index]);
      env.cu[index].blocked_offer_percent = 20;
      env.cu[index].idle_percent = 10;
      if (fences[index].issue_cycle < 0) tb_error($sformatf("cu%0d fence never transferred", index));
    end
  endtask

  // A store, then a store-release of a flag, read through an acquire on
  // another CU
  task automatic pass_message(tb_env env, int wave, baddr_t base);
    logic [31:0] data = next_value(wave);
    baddr_t flag = base + 48'h100;
    env.store_word(0, 2, wave, base + 48'h10, data);
    release_flag(env, 0, 2, wave, flag, 1);
    wait_flag(env, 1 % env.num_cu, 3, wave + 1, flag, 1);
    expect_load(env, 1 % env.num_cu, 3, wave + 1, base + 48'h10, data, "message after the fence");
  endtask

  task run(tb_env env);
    max_cycles = 400000;
    offer_fences(env, 40);
    pass_message(env, 41, 48'hBC00_0000);

    // Traffic, then a reset held for a while
    fork
      begin
        for (int cu_index = 0; cu_index < env.num_cu; cu_index++)
        for (int wave = 0; wave < 2; wave++) begin
          automatic int cu_copy = cu_index;
          automatic int wave_copy = 44 + wave;
          fork
            traffic(env, cu_copy, wave_copy, 48'hBC10_0000);
          join_none
        end
        env.cycles(urange(200, 1500));
        disable fork;
      end
    join
    tb_top.rst_n = 1'b0;
    in_reset = 1'b1;
    #1;
    check_quiet(env, "right after reset assertion");
    abandon(env);
    repeat (urange(
        3, 30
    )) begin
      env.cycles(1);
      #8;
      check_quiet(env, "during reset");
    end
    @(posedge env.host_vif.clk);
    #2;
    tb_top.rst_n = 1'b1;
    in_reset = 1'b0;
    @(posedge env.host_vif.clk);

    offer_fences(env, 50);
    pass_message(env, 51, 48'hBC20_0000);
    require_evidence("fence offered in the first cycle after reset", 2 * env.num_cu);
    env.wait_idle();
  endtask
endclass

function automatic tb_test create_l1reset_test(string name);
  case (name)
    "l1_reset_first_sync": begin
      test_l1_reset_first_sync test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
