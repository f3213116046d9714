// Testbench classes: agents, reference model and tests
package tb_pkg;
  import tg_pkg::*;

  `include "tb_base.svh"
  `include "tb_model.svh"
  `include "tb_cu.svh"
  `include "tb_axi.svh"
  `include "tb_host.svh"
  `include "tb_apb.svh"
  `include "tb_env.svh"
  `include "tb_bound.svh"
  `include "tb_tests.svh"
  `include "tb_model_check.svh"
  `include "tb_tests_directed.svh"
  `include "tb_tests_targets.svh"
  `include "tb_tests_model.svh"
  `include "tb_tests_sysatomic_smoke.svh"
  `include "tb_tests_sysatomic.svh"
  `include "tb_tests_regulator.svh"
  `include "tb_tests_isolation.svh"
  `include "tb_tests_slicein.svh"
  `include "tb_tests_atomlanes.svh"
  `include "tb_tests_cov.svh"
  `include "tb_tests_hunt.svh"
  `include "tb_tests_fix_l1.svh"
  `include "tb_tests_fix_l2.svh"
  `include "tb_tests_syslines.svh"
  `include "tb_tests_wbwait.svh"
  `include "tb_tests_walkwait.svh"

  function automatic tb_test create_test(string name);
    test_message_passing message_passing;
    test_random_device   random_device;
    case (name)
      "reset_idle": begin
        test_reset_idle test = new();
        return test;
      end
      "single_access": begin
        test_single_access test = new();
        return test;
      end
      "mp_workgroup": begin
        message_passing = new(SCOPE_WORKGROUP);
        return message_passing;
      end
      "mp_device": begin
        message_passing = new(SCOPE_DEVICE);
        return message_passing;
      end
      "mp_device_write_through": begin
        message_passing = new(SCOPE_DEVICE, MODE_WRITE_THROUGH);
        return message_passing;
      end
      "mp_device_streaming": begin
        message_passing = new(SCOPE_DEVICE, MODE_STREAMING);
        return message_passing;
      end
      "random_device_modes": begin
        random_device = new();
        foreach (random_device.modes[ctx]) random_device.modes[ctx] = ctx % 3;
        return random_device;
      end
      "random_device": begin
        test_random_device test = new();
        return test;
      end
      "random_system": begin
        random_device = new();
        random_device.drain_scope = SCOPE_SYSTEM;
        return random_device;
      end
      "mp_device_system_drain": begin
        message_passing = new(SCOPE_DEVICE);
        message_passing.drain_scope = SCOPE_SYSTEM;
        return message_passing;
      end
      "host_invalidate": begin
        test_host_invalidate test = new();
        return test;
      end
      "apb_reset": begin
        test_apb_reset test = new();
        return test;
      end
      "load_then_store": begin
        test_load_then_store test = new();
        return test;
      end
      "system_release": begin
        test_system_release test = new();
        return test;
      end
      "model_check": begin
        test_model_check test = new();
        return test;
      end
      default: begin
        if (create_fix_l1_test(name) != null) return create_fix_l1_test(name);
        if (create_sysatomic_smoke_test(name) != null) return create_sysatomic_smoke_test(name);
        if (create_atomlanes_test(name) != null) return create_atomlanes_test(name);
        if (name.substr(0, 6) == "target_") return create_target_test(name);
        if (name.substr(0, 5) == "model_") return create_model_test(name);
        if (name.substr(0, 9) == "sysatomic_") return create_sysatomic_test(name);
        if (name.substr(0, 9) == "regulator_") return create_regulator_test(name);
        if (name.substr(0, 3) == "iso_") return create_isolation_test(name);
        if (name.substr(0, 7) == "slicein_") return create_slicein_test(name);
        if (name.substr(0, 3) == "cov_") return create_cov_test(name);
        if (name.substr(0, 4) == "hunt_") return create_hunt_test(name);
        if (name.substr(0, 6) == "fix_l2_") return create_fix_l2_test(name);
        if (name.substr(0, 8) == "syslines_") return create_syslines_test(name);
        if (name.substr(0, 6) == "wbwait_") return create_wbwait_test(name);
        if (name.substr(0, 4) == "walk_") return create_walkwait_test(name);
        return create_directed_test(name);
      end
    endcase
  endfunction
endpackage
