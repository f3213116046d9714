// Every outcome of every litmus shape fed to a fresh model at every scope

class litmus_step;
  int         thread;
  op_e        op;
  int         loc;
  int         value;
  bit         acq;
  bit         rel;
  fence_set_t pred;
  fence_set_t succ;
  bit         fixed_scope;
  int         reads;
  tb_event    event_;
  longint     issue_at;
  longint     done_at;
endclass

// Expected results come from the ordering rules of the memory model, worked
// out per shape below and independent of the model's clocks. Each thread
// ends with a device-scope release of its own flag, and an observer on
// another CU and context acquires every flag and then reads every location,
// which gives the final values.
class test_litmus_model_check extends tb_test;
  tb_model    model;
  litmus_step steps           [$];
  int         threads;
  int         locations;
  int         load_steps      [$];
  int         store_count     [4];
  int         case_count;
  int         rejected_count;
  int         accepted_count;
  int         unreachable_count;
  int         wrong_count;
  int         shape_forbidden [string];

  function void add(int thread, op_e op, int loc = 0, int value = 0, bit acq = 1'b0, bit rel = 1'b0,
                    fence_set_t pred = '0, fence_set_t succ = '0);
    litmus_step step = new();
    step.thread = thread;
    step.op = op;
    step.loc = loc;
    step.value = value;
    step.acq = acq;
    step.rel = rel;
    step.pred = pred;
    step.succ = succ;
    if (op == OP_LOAD) load_steps.push_back(steps.size());
    if (op == OP_STORE && value > store_count[loc]) store_count[loc] = value;
    if (thread + 1 > threads) threads = thread + 1;
    if (op != OP_FENCE && loc + 1 > locations) locations = loc + 1;
    steps.push_back(step);
  endfunction

  // Locations x, y, z are 0, 1, 2, and stored values count from 1 per location
  function bit build(string shape);
    fence_set_t r = '{r: 1'b1, w: 1'b0};
    fence_set_t w = '{r: 1'b0, w: 1'b1};
    steps.delete();
    load_steps.delete();
    threads = 0;
    locations = 0;
    foreach (store_count[loc]) store_count[loc] = 0;
    case (shape)
      "mp": begin
        add(0, OP_STORE, 0, 1);
        add(0, OP_STORE, 1, 1, 0, 1);
        add(1, OP_LOAD, 1, 0, 1);
        add(1, OP_LOAD, 0);
      end
      "mpfence": begin
        add(0, OP_STORE, 0, 1);
        add(0, OP_FENCE, 0, 0, 0, 0, w, w);
        add(0, OP_STORE, 1, 1);
        add(1, OP_LOAD, 1);
        add(1, OP_FENCE, 0, 0, 0, 0, r, r);
        add(1, OP_LOAD, 0);
      end
      "sb": begin
        add(0, OP_STORE, 0, 1);
        add(0, OP_FENCE, 0, 0, 0, 0, w, r);
        add(0, OP_LOAD, 1);
        add(1, OP_STORE, 1, 1);
        add(1, OP_FENCE, 0, 0, 0, 0, w, r);
        add(1, OP_LOAD, 0);
      end
      "lb": begin
        add(0, OP_LOAD, 0, 0, 1);
        add(0, OP_STORE, 1, 1, 0, 1);
        add(1, OP_LOAD, 1, 0, 1);
        add(1, OP_STORE, 0, 1, 0, 1);
      end
      "wrc", "wrcplain": begin
        add(0, OP_STORE, 0, 1, 0, shape == "wrc");
        add(1, OP_LOAD, 0, 0, 1);
        add(1, OP_STORE, 1, 1, 0, 1);
        add(2, OP_LOAD, 1, 0, 1);
        add(2, OP_LOAD, 0);
      end
      "isa2": begin
        add(0, OP_STORE, 0, 1);
        add(0, OP_STORE, 1, 1, 0, 1);
        add(1, OP_LOAD, 1, 0, 1);
        add(1, OP_STORE, 2, 1, 0, 1);
        add(2, OP_LOAD, 2, 0, 1);
        add(2, OP_LOAD, 0);
      end
      "iriw": begin
        add(0, OP_STORE, 0, 1, 0, 1);
        add(1, OP_STORE, 1, 1, 0, 1);
        add(2, OP_LOAD, 0, 0, 1);
        add(2, OP_LOAD, 1, 0, 1);
        add(3, OP_LOAD, 1, 0, 1);
        add(3, OP_LOAD, 0, 0, 1);
      end
      "2p2w": begin
        add(0, OP_STORE, 0, 1);
        add(0, OP_STORE, 1, 2, 0, 1);
        add(1, OP_STORE, 1, 1);
        add(1, OP_STORE, 0, 2, 0, 1);
      end
      "corr": begin
        add(0, OP_STORE, 0, 1);
        add(0, OP_STORE, 0, 2);
        add(1, OP_LOAD, 0);
        add(1, OP_LOAD, 0);
      end
      "cowr": begin
        add(0, OP_STORE, 0, 1);
        add(0, OP_LOAD, 0);
        add(1, OP_STORE, 0, 2);
        add(1, OP_LOAD, 0);
      end
      "corw": begin
        add(0, OP_LOAD, 0);
        add(0, OP_STORE, 0, 1);
        add(1, OP_LOAD, 0);
        add(1, OP_STORE, 0, 2);
      end
      "coww": begin
        add(0, OP_STORE, 0, 1);
        add(0, OP_STORE, 0, 2);
        add(1, OP_STORE, 0, 3);
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Wavefront scope joins one wavefront, workgroup scope the wavefronts of
  // one context on one CU, and device and system scope every wavefront
  static function bit joins(int scope, int place, int left, int right);
    if (left == right) return 1'b1;
    if (scope == SCOPE_WAVEFRONT) return 1'b0;
    if (scope == SCOPE_WORKGROUP) return place == PLACE_SAME;
    return 1'b1;
  endfunction

  // Loads are numbered in program text order, and a value is the number of
  // the store it reads, 0 for the initial content
  function bit forbidden(string shape, int scope, int place, int value[$], int final_value[$]);
    case (shape)
      "mp", "mpfence":
      return (joins(scope, place, 0, 1) && value[0] == 1 && value[1] == 0) || final_value[0] != 1 ||
          final_value[1] != 1;
      "lb":
      return (joins(scope, place, 0, 1) && value[0] == 1 && value[1] == 1) || final_value[0] != 1 ||
          final_value[1] != 1;
      "wrc":
      return (joins(scope, place, 0, 1) && joins(scope, place, 1, 2) && value[0] == 1 && value[1] == 1 &&
              value[2] == 0) || final_value[0] != 1 || final_value[1] != 1;
      "isa2":
      return (joins(scope, place, 0, 1) && joins(scope, place, 1, 2) && value[0] == 1 && value[1] == 1 &&
              value[2] == 0) || final_value[0] != 1 || final_value[1] != 1 || final_value[2] != 1;
      "wrcplain", "sb", "iriw": return final_value[0] != 1 || final_value[1] != 1;
      "2p2w": return final_value[0] == 0 || final_value[1] == 0;
      // Coherence: 1 before 2 by program order, a load never goes back
      "corr": return value[1] < value[0] || final_value[0] != 2;
      // Either 1 or 2 is last in coherence order, and each thread reads
      // nothing older than its own store
      "cowr":
      return !((value[0] != 0 && value[1] == 2 && final_value[0] == 2) ||
               (value[0] == 1 && value[1] != 0 && final_value[0] == 1));
      // A load never reads its own later store, and a store follows what its
      // thread read
      "corw":
      return !((value[0] == 0 && value[1] != 2 && final_value[0] == 2) ||
               (value[0] != 1 && value[1] == 0 && final_value[0] == 1));
      "coww": return final_value[0] != 2 && final_value[0] != 3;
      default: return 1'b1;
    endcase
  endfunction

  static function logic [31:0] stored(int loc, int value);
    return 32'hC0DE_0000 | (loc << 8) | value;
  endfunction

  static function baddr_t location(int loc);
    return 48'h100 + baddr_t'(loc) * 48'h80;
  endfunction

  // Release flags and observer loads, all at device scope
  function void add_observer();
    int program_threads = threads;
    int program_locations = locations;
    for (int thread = 0; thread < program_threads; thread++) add(thread, OP_STORE, 4 + thread, 1, 0, 1);
    for (int thread = 0; thread < program_threads; thread++) begin
      add(program_threads, OP_LOAD, 4 + thread, 0, 1);
      steps[steps.size()-1].reads = 1;
    end
    for (int loc = 0; loc < program_locations; loc++) add(program_threads, OP_LOAD, loc);
    threads = program_threads;
    locations = program_locations;
    foreach (steps[index]) steps[index].fixed_scope = steps[index].loc >= 4 || steps[index].thread == threads;
  endfunction

  // Earliest times under the wait-count contract, with every load completing
  // after the store it reads was issued. No fixed point means the outcome
  // needs a store issued after the load that reads it had completed.
  function bit schedule();
    bit moved = 1'b1;
    int source[int];
    foreach (steps[index]) begin
      steps[index].issue_at = 10;
      steps[index].done_at  = 15;
      if (steps[index].op == OP_LOAD && steps[index].reads != 0)
        foreach (steps[other])
        if (steps[other].op == OP_STORE && steps[other].loc == steps[index].loc &&
            steps[other].value == steps[index].reads)
          source[index] = other;
    end
    for (int round = 0; round < 64 && moved; round++) begin
      moved = 1'b0;
      foreach (steps[index]) begin
        longint issue_at = 10, done_at;
        for (int earlier = index - 1; earlier >= 0; earlier--) begin
          litmus_step previous = steps[earlier];
          if (previous.thread != steps[index].thread) continue;
          issue_at = previous.issue_at + 1;
          if (previous.acq || previous.rel || previous.op == OP_FENCE) issue_at = previous.done_at + 1;
          break;
        end
        done_at = issue_at + 5;

        // A release or fence responds after the thread's earlier accesses
        if (steps[index].rel || steps[index].op == OP_FENCE)
          for (int earlier = 0; earlier < index; earlier++)
          if (steps[earlier].thread == steps[index].thread && steps[earlier].done_at + 1 > done_at)
            done_at = steps[earlier].done_at + 1;
        if (source.exists(index) && steps[source[index]].issue_at + 1 > done_at)
          done_at = steps[source[index]].issue_at + 1;
        if (issue_at != steps[index].issue_at || done_at != steps[index].done_at) moved = 1'b1;
        steps[index].issue_at = issue_at;
        steps[index].done_at  = done_at;
      end
    end
    return !moved;
  endfunction

  // Feeds one outcome to a fresh model; returns the rejected load lanes
  function int replay(int scope, int place);
    tb_store store = new();
    longint times[$];
    int earlier = error_count;
    int failures;
    model = new(store);
    model.check_memory = 1'b0;
    foreach (steps[index]) begin
      litmus_step step = steps[index];
      tb_event event_ = new();
      int thread = step.thread;
      int cu = (thread == threads) ? 7 : (place == PLACE_SAME) ? 0 : thread;
      int ctx = (thread == threads) ? 9 : (place == PLACE_CTX) ? 1 + thread : 1;
      event_.thread = model.thread(cu, ctx, 10 + thread);
      event_.op = step.op;
      event_.acq = step.acq;
      event_.rel = step.rel;
      event_.pred = step.pred;
      event_.succ = step.succ;
      event_.scope = step.fixed_scope ? SCOPE_DEVICE : scope_e'(scope);
      if (step.op != OP_FENCE) begin
        event_.lanes   = 1;
        event_.addr[0] = location(step.loc);
        if (step.op == OP_STORE) event_.wdata[0] = stored(step.loc, step.value);
        else if (step.reads == 0) event_.rdata[0] = model.init_lane(location(step.loc), SIZE_4B);
        else event_.rdata[0] = stored(step.loc, step.reads);
      end
      step.event_ = event_;
      times.push_back(step.issue_at);
      times.push_back(step.done_at);
    end
    times.sort();
    foreach (times[index]) begin
      if (index > 0 && times[index] == times[index-1]) continue;
      foreach (steps[other]) if (steps[other].issue_at == times[index]) model.issue(steps[other].event_, times[index]);
      foreach (steps[other]) if (steps[other].done_at == times[index]) model.complete(steps[other].event_, times[index]);
    end
    quiet = 1'b1;
    failures = model.check_loads();
    quiet = 1'b0;
    error_count = earlier;
    return failures;
  endfunction

  // Every combination of load values and final values of one shape
  function void run_shape(string shape, int scope, int place);
    int choices[$];
    int total = 1;
    int forbidden_here = 0, allowed_here = 0, unreachable_here = 0;
    void'(build(shape));
    add_observer();
    foreach (load_steps[index]) begin
      litmus_step step = steps[load_steps[index]];
      if (step.loc < 4) choices.push_back(store_count[step.loc] + 1);
    end
    foreach (choices[index]) total *= choices[index];
    for (int combination = 0; combination < total; combination++) begin
      int value[$], final_value[$];
      int rest = combination;
      int pick = 0;
      bit expect_rejected, reachable;
      int failures;
      string text = "";
      foreach (load_steps[index]) begin
        litmus_step step = steps[load_steps[index]];
        if (step.loc >= 4) continue;
        step.reads = rest % choices[pick];
        rest /= choices[pick];
        pick++;
        if (step.thread == threads) final_value.push_back(step.reads);
        else value.push_back(step.reads);
      end
      foreach (value[index]) text = {text, $sformatf(" r%0d=%0d", index, value[index])};
      text = {text, " |"};
      foreach (final_value[index]) text = {text, $sformatf(" f%0d=%0d", index, final_value[index])};
      expect_rejected = forbidden(shape, scope, place, value, final_value);
      reachable = schedule();
      failures = replay(scope, place);
      case_count++;

      // Needs a store issued after its reader completed, so only rejection fits
      if (!reachable) begin
        unreachable_here++;
        unreachable_count++;
        if (failures == 0) begin
          wrong_count++;
          tb_error($sformatf("model accepts %s %s %s%s, which reads a store issued after the load completed",
                             shape, scope_name(scope_e'(scope)), test_litmus::place_text(place), text));
        end
        continue;
      end
      if (expect_rejected) begin
        forbidden_here++;
        rejected_count++;
      end else begin
        allowed_here++;
        accepted_count++;
      end
      if (expect_rejected != (failures != 0)) begin
        wrong_count++;
        tb_error($sformatf("model %s the %s outcome %s %s %s%s", expect_rejected ? "accepts" : "rejects",
                           expect_rejected ? "forbidden" : "allowed", shape, scope_name(scope_e'(scope)),
                           test_litmus::place_text(place), text));
      end
    end
    if (!shape_forbidden.exists(shape)) shape_forbidden[shape] = 0;
    shape_forbidden[shape] += forbidden_here;
    $display("model check %-8s %-3s %-4s: %3d forbidden rejected, %3d allowed accepted, %2d not reachable",
             shape, scope_name(scope_e'(scope)), test_litmus::place_text(place), forbidden_here, allowed_here,
             unreachable_here);
  endfunction

  // Lanes of one atomic on one word see each other in lane order
  function void atomic_lanes(string name, bit second_sees_first, bit expect_rejected);
    tb_store store = new();
    tb_event event_ = new();
    logic [63:0] start;
    int earlier = error_count;
    int failures;
    model = new(store);
    start = model.init_lane(48'h400, SIZE_4B);
    event_.thread = model.thread(0, 1, 0);
    event_.op = OP_ATOMIC;
    event_.amo = AMO_ADD;
    event_.scope = SCOPE_DEVICE;
    event_.lanes = 32'h0000_0013;
    foreach (event_.addr[lane]) event_.addr[lane] = 48'h400;
    event_.addr[4] = 48'h480;
    event_.wdata[0] = 5;
    event_.wdata[1] = 7;
    event_.wdata[4] = 9;
    model.issue(event_, 10);
    event_.rdata[0] = start;
    event_.rdata[1] = second_sees_first ? {32'b0, start[31:0] + 32'd5} : start;
    event_.rdata[4] = model.init_lane(48'h480, SIZE_4B);
    model.complete(event_, 20);
    quiet = 1'b1;
    failures = model.check_loads() + model.check_atomic_chains();
    quiet = 1'b0;
    error_count = earlier;
    case_count++;
    if (expect_rejected) rejected_count++;
    else accepted_count++;
    if (expect_rejected != (failures != 0)) begin
      wrong_count++;
      tb_error($sformatf("model %s %s", expect_rejected ? "accepts" : "rejects", name));
    end else $display("model check %s: %s as expected", name, expect_rejected ? "rejected" : "accepted");
  endfunction

  task run(tb_env env);
    string shapes[$] = '{
        "mp", "mpfence", "sb", "lb", "wrc", "wrcplain", "isa2", "iriw", "2p2w", "corr", "cowr", "corw", "coww"
    };
    max_cycles = 1000;
    foreach (shapes[index])
    for (int scope = 0; scope < 4; scope++) for (int place = 0; place < 3; place++) run_shape(shapes[index], scope, place);
    atomic_lanes("atomic lane reading the earlier lane's result", 1'b1, 1'b0);
    atomic_lanes("atomic lane skipping the earlier lane on its word", 1'b0, 1'b1);

    // Every shape must have had forbidden outcomes to reject
    foreach (shape_forbidden[shape])
      if (shape_forbidden[shape] == 0) tb_error($sformatf("no forbidden outcome of %s was checked", shape));
    tb_note($sformatf("litmus model check: %0d cases, %0d forbidden rejected, %0d allowed accepted, %0d not reachable, %0d wrong",
                      case_count, rejected_count, accepted_count, unreachable_count, wrong_count));
    if (case_count == 0) tb_error("no model check case ran");
  endtask
endclass
