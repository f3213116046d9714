// The testbench's CU model against a stand-in L1 that hands lanes back

`include "tb_if.sv"
`include "tb_pkg.sv"

import tg_pkg::*;
import tb_pkg::*;

// A stand-in L1 that performs line groups on a flat memory, one per cycle,
// and now and then hands back the rest of an instruction and everything of
// its context behind it. A release store or atomic with lanes leaves for a
// release step of a few cycles and comes back in a reissue beat. The
// stand-in also checks that the CU issues handed-back instructions again
// unchanged, with the handed-back lanes, ahead of each wavefront's later
// instructions, and a reissued one marked released.
class tb_cu_handback_l1;
  typedef struct {
    cu_req_t request;
    lane_mask_t todo;
    bit taken;
  } work_t;

  typedef struct {
    cu_req_t request;
    longint due;
  } step_t;

  step_t      steps    [$];

  work_t      accepted [NumCtx][$];
  cu_rsp_t    out      [$];
  bit         blocked  [NumCtx];
  int         owed     [NumCtx];
  int         unblock  [NumCtx];
  cu_req_t    again    [int][$];
  int         origin   [int];
  int         serial;
  bit         halted;
  byte unsigned memory [baddr_t];
  int         next_ctx;
  virtual tb_cu_if cu_if;
  int         fault;

  function new(virtual tb_cu_if cu_if, int fault);
    this.cu_if = cu_if;
    this.fault = fault;
  endfunction

  function byte unsigned read_byte(baddr_t addr);
    if (memory.exists(addr)) return memory[addr];
    return tb_store::init_byte(addr);
  endfunction

  function cu_rsp_t beat_of(cu_req_t request);
    cu_rsp_t beat = '0;
    beat.op = request.op;
    beat.ctx = request.ctx;
    beat.wave = request.wave;
    beat.tag = request.tag;
    return beat;
  endfunction

  // Whole-instruction and rest-of-instruction hand-backs of one context
  function void hand_back(int ctx, lane_mask_t lanes);
    cu_rsp_t beats[$];
    foreach (accepted[ctx][index]) begin
      cu_rsp_t beat = beat_of(accepted[ctx][index].request);
      beat.retry = 1'b1;
      beat.lane_retry = (index == 0) ? lanes : accepted[ctx][index].request.lane_mask;
      if (fault == 2 && index == 1 && accepted[ctx][index].request.lane_mask != 0 &&
          accepted[ctx][index].request.op == OP_LOAD) begin
        beat.retry = 1'b0;
        beat.lane_retry = '0;
        beat.lane_done = accepted[ctx][index].request.lane_mask;
        for (int lane = 0; lane < NumLane; lane++)
        if (beat.lane_done[lane])
          for (int offset = 0; offset < 4; offset++)
          beat.data[lane][8*offset+:8] = read_byte(accepted[ctx][index].request.lane[lane].addr + offset);
        beats.push_back(beat);
        continue;
      end
      if (fault == 4 && index == 0) beat.data[0] = 64'h1;
      begin
        cu_req_t expected = accepted[ctx][index].request;
        int wave = int'(beat.wave);
        int place = again[wave].size();
        expected.lane_mask = beat.lane_retry;
        foreach (again[wave][other])
        if (origin[wave*256+int'(again[wave][other].tag)] > origin[wave*256+int'(expected.tag)]) begin
          place = other;
          break;
        end
        again[wave].insert(place, expected);
      end
      beats.push_back(beat);
      owed[ctx]++;
    end
    if (fault == 1 && beats.size() >= 2) beats = {beats[1], beats[0], beats[2:$]};
    foreach (beats[index]) out.push_back(beats[index]);
    accepted[ctx].delete();
    blocked[ctx] = fault != 5;
    unblock[ctx] = urange(0, 20);
  endfunction

  // The release step of the head instruction starts, and the instruction
  // leaves until its reissue beat
  function void start_step(int ctx);
    step_t started;
    started.request = accepted[ctx][0].request;
    started.due = cycle + urange(1, 30);
    steps.push_back(started);
    void'(accepted[ctx].pop_front());
  endfunction

  function void finish_steps();
    for (int index = 0; index < steps.size(); index++) begin
      cu_rsp_t beat;
      cu_req_t expected;
      int wave;
      if (steps[index].due > cycle) continue;
      beat = beat_of(steps[index].request);
      beat.reissue = 1'b1;
      if (fault == 7) beat.lane_done = steps[index].request.lane_mask;
      out.push_back(beat);
      expected = steps[index].request;
      expected.released = 1'b1;
      wave = int'(expected.wave);
      again[wave].push_back(expected);
      steps.delete(index);
      index--;
    end
  endfunction

  // One line group of the head instruction of a context
  function void step_context(int ctx);
    work_t work = accepted[ctx][0];
    bit releasing = work.request.rel && work.request.op inside {OP_STORE, OP_ATOMIC, OP_SC};
    if (work.request.lane_mask == 0) begin
      if (chance(10)) begin
        hand_back(ctx, '0);
        return;
      end
      begin
        cu_rsp_t beat = beat_of(work.request);
        beat.reissue = fault == 8 && releasing;
        out.push_back(beat);
      end
      void'(accepted[ctx].pop_front());
      return;
    end

    // Before its release step a release goes back whole or leaves for the step
    if (releasing && !work.request.released && fault != 3) begin
      if (chance(12)) hand_back(ctx, work.todo);
      else start_step(ctx);
      return;
    end
    begin
      int first = 0;
      lane_mask_t group = '0;
      cu_rsp_t beat = beat_of(work.request);
      while (first < NumLane - 1 && !work.todo[first]) first++;
      for (int lane = 0; lane < NumLane; lane++)
      if (work.todo[lane] && work.request.lane[lane].addr[47:LineOffW] == work.request.lane[first].addr[47:LineOffW])
        group[lane] = 1'b1;

      if (chance(12)) begin
        if (fault == 6 && work.taken) hand_back(ctx, work.todo | (work.request.lane_mask & ~work.todo));
        else hand_back(ctx, work.todo);
        return;
      end

      beat.lane_done = group;
      for (int lane = 0; lane < NumLane; lane++) begin
        baddr_t addr = baddr_t'(work.request.lane[lane].addr);
        logic [63:0] old_value = '0;
        if (!group[lane]) continue;
        for (int offset = 0; offset < 4; offset++) old_value[8*offset+:8] = read_byte(addr + offset);
        if (work.request.op inside {OP_LOAD, OP_ATOMIC}) beat.data[lane] = old_value;
        if (work.request.op == OP_STORE)
          for (int offset = 0; offset < 4; offset++) memory[addr+offset] = work.request.lane[lane].data[8*offset+:8];
        if (work.request.op == OP_ATOMIC) begin
          bit writes;
          logic [63:0] result = tb_model::amo_result(work.request.amo, work.request.size, old_value,
                                                     work.request.lane[lane].data, work.request.lane[lane].cmp, writes);
          for (int offset = 0; offset < 4; offset++) memory[addr+offset] = result[8*offset+:8];
        end
      end
      out.push_back(beat);
      accepted[ctx][0].todo &= ~group;
      accepted[ctx][0].taken = 1'b1;
      if (accepted[ctx][0].todo == 0) void'(accepted[ctx].pop_front());
    end
  endfunction

  // A wavefront with handed-back instructions must send them first, in the
  // order of their first transfers and unchanged apart from the lane mask
  function void check_again(cu_req_t request);
    int wave = int'(request.wave);
    cu_req_t expected;
    bit handed_back = 1'b0;
    if (again.exists(wave))
      foreach (again[wave][index]) if (again[wave][index].tag == request.tag) handed_back = 1'b1;
    if (!handed_back) origin[wave*256+int'(request.tag)] = serial++;
    if (request.released && !handed_back)
      tb_error($sformatf("stand-in L1: wave %0d sent tag %0d marked released without a reissue beat", wave,
                         request.tag));
    if (!again.exists(wave) || again[wave].size() == 0) return;
    expected = again[wave].pop_front();
    if (request !== expected)
      tb_error($sformatf(
               "stand-in L1: wave %0d sent tag %0d mask %h where its handed-back tag %0d mask %h was due",
               wave,
               request.tag,
               request.lane_mask,
               expected.tag,
               expected.lane_mask
               ));
  endfunction

  task automatic run();
    cu_if.req_ready = '0;
    cu_if.rsp_valid = 1'b0;
    cu_if.rsp = '0;
    forever begin
      logic [NumCtx-1:0] ready;
      @(posedge cu_if.clk);
      if (in_reset) continue;
      if (halted) begin
        cu_if.req_ready = '0;
        cu_if.rsp_valid = 1'b0;
        continue;
      end
      // Transfers of the cycle that ended
      if (cu_if.req_valid === 1'b1 && cu_if.req_ready[cu_if.req.ctx] === 1'b1) begin
        work_t work;
        work.request = cu_if.req;
        work.todo = cu_if.req.lane_mask;
        work.taken = 1'b0;
        check_again(cu_if.req);
        accepted[cu_if.req.ctx].push_back(work);
      end
      if (cu_if.rsp_valid === 1'b1 && cu_if.rsp_ready === 1'b1) begin
        if (out[0].retry) owed[out[0].ctx]--;
        void'(out.pop_front());
      end

      finish_steps();

      // One line group of one context a cycle
      for (int offset = 0; offset < NumCtx; offset++) begin
        int ctx = (next_ctx + offset) % NumCtx;
        if (accepted[ctx].size() == 0) continue;
        step_context(ctx);
        next_ctx = (ctx + 1) % NumCtx;
        break;
      end

      // Ready again once every retry beat is taken and the resource is back
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (blocked[ctx] && owed[ctx] == 0) begin
          if (unblock[ctx] == 0) blocked[ctx] = 1'b0;
          else unblock[ctx]--;
        end
        ready[ctx] = !blocked[ctx] && accepted[ctx].size() < 6;
      end
      cu_if.req_ready = ready;
      cu_if.rsp_valid = out.size() != 0;
      cu_if.rsp = (out.size() != 0) ? out[0] : '0;
    end
  endtask
endclass

// The bench is named tb_top because the testbench package drives
// tb_top.rst_n in its reset tests, which this bench never runs.
module tb_top;
  import tg_pkg::*;
  import tb_pkg::*;

  logic rst_n = 1'b1;

  localparam int NumPhase = 9;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  always @(posedge clk) tb_pkg::cycle++;

  // One stand-in L1 per phase; phase 0 keeps the rules, the others break one
  tb_cu_if cu_if[NumPhase] (.clk(clk));
  virtual tb_cu_if cu_vif[NumPhase];
  for (genvar phase = 0; phase < NumPhase; phase++) begin : g_phase
    initial cu_vif[phase] = cu_if[phase];
  end

  string fault_name[NumPhase] = '{
      "none",
      "retry beats out of transfer order",
      "a later instruction performed behind a hand-back",
      "a release performed before its reissue beat",
      "data on a retry beat",
      "ready high while a retry beat waits",
      "a done lane handed back again",
      "lanes completed by a reissue beat",
      "a reissue beat for a release without lanes"
  };

  int passed, failed;

  task automatic traffic(tb_cu_agent agent, tb_model model, int ctx, int wave, int count);
    for (int index = 0; index < count; index++) begin
      tb_event event_ = new();
      int kind = urange(0, 99);
      int lines = urange(1, 8);
      event_.thread = model.thread(0, ctx, wave);
      event_.size = SIZE_4B;
      event_.scope = SCOPE_DEVICE;
      if (kind < 40) event_.op = OP_LOAD;
      else if (kind < 72) event_.op = OP_STORE;
      else if (kind < 80) event_.op = OP_ATOMIC;
      else if (kind < 91) begin
        event_.op = (kind < 86) ? OP_STORE : OP_ATOMIC;
        event_.rel = 1'b1;
      end else if (kind < 94) begin
        event_.op = OP_LOAD;
        event_.acq = 1'b1;
      end else begin
        event_.op = OP_FENCE;
        event_.pred = 2'b11;
        event_.succ = 2'b11;
      end
      event_.amo = AMO_ADD;
      // Now and then a release without lanes, which is answered as a fence
      if (event_.op != OP_FENCE && !(event_.rel && chance(15)))
        for (int lane = 0; lane < NumLane; lane++) begin
          if (!chance(70)) continue;
          event_.lanes[lane] = 1'b1;
          event_.addr[lane] = 48'h1000 + baddr_t'(ctx) * 48'h10000 + baddr_t'(urange(0, lines - 1)) * 48'h80 + 4 * lane;
          event_.wdata[lane] = {32'h0, 8'(wave), 24'(urange(0, 'hFFFFFF))};
        end
      if (event_.is_sync()) agent.exec(event_);
      else agent.issue(event_);
    end
  endtask

  initial begin
    tb_store store = new();
    tb_model models[NumPhase];
    tb_cu_agent agents[NumPhase];
    tb_cu_handback_l1 responders[NumPhase];
    tb_model model;
    tb_cu_agent agent;
    int errors_before;
    bit ok;
    void'($urandom(1));
    trace = $test$plusargs("trace");
    releases_reissued = 1'b1;
    in_reset = 1'b1;
    #1;
    for (int phase = 0; phase < NumPhase; phase++) begin
      automatic tb_cu_agent started;
      automatic tb_cu_handback_l1 responder = new(cu_vif[phase], phase);
      responders[phase] = responder;
      models[phase] = new(store);
      models[phase].check_memory = 1'b0;
      agents[phase] = new(cu_vif[phase], 0, models[phase]);
      started = agents[phase];
      fork
        started.run();
        responder.run();
      join_none
    end
    repeat (4) @(posedge clk);
    in_reset = 1'b0;
    for (int phase = 0; phase < NumPhase; phase++) begin
      model = models[phase];
      agent = agents[phase];
      errors_before = error_count;
      error_print_limit = error_count + (phase == 0 ? 40 : 2);
      // A broken stand-in can leave instructions that never complete, so a
      // phase ends after a fixed time whatever its traffic has done
      fork
        begin
          fork
            traffic(agent, model, 1, 0, phase == 0 ? 400 : 60);
            traffic(agent, model, 1, 1, phase == 0 ? 400 : 60);
            traffic(agent, model, 2, 2, phase == 0 ? 400 : 60);
            traffic(agent, model, 2, 3, phase == 0 ? 400 : 60);
          join
        end
        repeat (phase == 0 ? 200000 : 5000) @(posedge clk);
      join_any
      for (int wait_cycles = 0; !agent.idle() && wait_cycles < 5000; wait_cycles++) @(posedge clk);
      if (!agent.idle()) begin
        tb_error($sformatf("phase %0d ended with instructions outstanding", phase));
        if (phase == 0) agent.report_outstanding();
      end
      responders[phase].halted = 1'b1;
      void'(model.check_loads());
      void'(model.check_atomic_chains());
      if (phase == 0) begin
        $display("phase 0: %0d instructions, %0d retry beats, %0d handed back whole, %0d lanes issued again, %0d reissue beats",
                 agent.issued, agent.retry_beats, agent.whole_handbacks, agent.lanes_reissued, agent.reissue_beats);
        if (agent.retry_beats < 100 || agent.whole_handbacks < 50 || agent.lanes_reissued < 500 ||
            agent.reissue_beats < 40)
          tb_error("phase 0 handed back less than 100 beats, 50 whole instructions, 500 lanes or 40 releases");
        ok = error_count == errors_before;
      end else begin
        ok = error_count > errors_before;
        $display("phase %0d (%s): %0d errors found", phase, fault_name[phase], error_count - errors_before);
      end
      if (ok) passed++;
      else failed++;
      if (!ok && phase != 0) $display("FAIL phase %0d: the CU model missed %s", phase, fault_name[phase]);
      if (!ok && phase == 0) $display("FAIL phase 0: errors with a stand-in L1 that keeps the rules");
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end
endmodule

