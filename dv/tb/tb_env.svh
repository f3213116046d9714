// Testbench environment: agents, model and the helpers tests are written with

class tb_env;
  int                num_cu;
  int                num_slice;
  int                num_port;
  tb_store           store;
  tb_model           model;
  tb_axi_shared      axi;
  tb_cu_agent        cu          [     $];
  tb_axi_agent       port        [     $];
  tb_host_agent      host;
  tb_apb_driver      apb;
  virtual tb_cu_if   cu_vif      [     $];
  virtual tb_axi_if  axi_vif     [     $];
  virtual tb_host_if host_vif;
  virtual tb_apb_if  apb_vif;

  // Register state the completion bound depends on
  bit                check_bounds          = 1'b1;
  int                weight      [NumCtx];
  int                quota_txn   [NumCtx];
  int                quota_wb    [NumCtx];
  bit                regulated   [NumCtx];
  int                retry_limit           = 3;

  // Instructions the bound check is limited to (every one when empty), and
  // the bound found for each of them
  bit                bound_only  [int];
  real               bound_found [int];

  function new(int num_cu, int num_slice);
    this.num_cu = num_cu;
    this.num_slice = num_slice;
    num_port = num_slice / 2;
    store = new();
    model = new(store);
    axi = new(store, model);
    axi.slice_bits = $clog2(num_slice);
    foreach (weight[ctx]) begin
      weight[ctx] = 1;
      quota_txn[ctx] = 32;
      quota_wb[ctx] = 12;
      regulated[ctx] = 1'b0;
    end
  endfunction

  extern function void check_sync_bounds();

  function void build();
    for (int index = 0; index < num_cu; index++) begin
      tb_cu_agent agent = new(cu_vif[index], index, model);
      cu.push_back(agent);
    end
    for (int index = 0; index < num_port; index++) begin
      tb_axi_agent agent = new(axi_vif[index], index, axi);
      port.push_back(agent);
    end
    host = new(host_vif, model, axi);
    apb  = new(apb_vif);
  endfunction

  task automatic start();
    apb.drive_idle();
    foreach (cu[index]) begin
      automatic tb_cu_agent agent = cu[index];
      fork
        agent.run();
      join_none
    end
    foreach (port[index]) begin
      automatic tb_axi_agent agent = port[index];
      fork
        agent.run();
      join_none
    end
    fork
      host.run();
    join_none
  endtask

  task automatic cycles(int count);
    repeat (count) @(posedge host_vif.clk);
  endtask

  // Instruction construction
  function tb_event make(int cu_index, int ctx, int wave, op_e op, size_e size = SIZE_4B);
    tb_event event_ = new();
    event_.thread = model.thread(cu_index, ctx, wave);
    event_.op = op;
    event_.size = size;
    event_.scope = SCOPE_WAVEFRONT;
    return event_;
  endfunction

  function void add_lane(tb_event event_, int lane, baddr_t addr, logic [63:0] data = '0,
                         logic [63:0] compare = '0);
    event_.lanes[lane] = 1'b1;
    event_.addr[lane]  = addr;
    event_.wdata[lane] = data;
    event_.cmp[lane]   = compare;
  endfunction

  task automatic load(int cu_index, int ctx, int wave, baddr_t addr, output logic [63:0] value,
                      input size_e size = SIZE_4B, input bit acq = 1'b0,
                      input scope_e scope = SCOPE_WAVEFRONT);
    tb_event event_ = make(cu_index, ctx, wave, OP_LOAD, size);
    event_.acq   = acq;
    event_.scope = scope;
    add_lane(event_, $urandom % NumLane, addr);
    cu[cu_index].exec(event_);
    foreach (event_.lanes[lane]) if (event_.lanes[lane]) value = event_.rdata[lane];
    if (size == SIZE_4B) value[63:32] = '0;
  endtask

  task automatic store_word(int cu_index, int ctx, int wave, baddr_t addr, logic [63:0] value,
                            input size_e size = SIZE_4B, input bit rel = 1'b0,
                            input scope_e scope = SCOPE_WAVEFRONT);
    tb_event event_ = make(cu_index, ctx, wave, OP_STORE, size);
    event_.rel   = rel;
    event_.scope = scope;
    add_lane(event_, $urandom % NumLane, addr, value);
    cu[cu_index].issue(event_);
  endtask

  task automatic fence(int cu_index, int ctx, int wave, bit releasing, bit acquiring,
                       scope_e scope);
    tb_event event_ = make(cu_index, ctx, wave, OP_FENCE);
    event_.pred.r = 1'b1;
    event_.pred.w = releasing;
    event_.succ.r = acquiring;
    event_.succ.w = 1'b1;
    event_.scope  = scope;
    cu[cu_index].exec(event_);
  endtask

  function bit all_idle();
    foreach (cu[index]) if (!cu[index].idle()) return 1'b0;
    return host.idle();
  endfunction

  task automatic wait_idle();
    while (!all_idle()) cycles(1);
  endtask

  function bit memory_idle();
    foreach (port[index]) if (!port[index].idle()) return 1'b0;
    return 1'b1;
  endfunction

  // Every thread releases, then one reader acquires and reads all written
  // words back. At system scope the backing store must hold the last writes.
  task automatic drain_and_read_back(int reader_cu = 0, scope_e scope = SCOPE_SYSTEM);
    int remaining = 0;
    tb_thread reader;
    int words[baddr_t];
    baddr_t addresses[$];
    set_phase("drain");
    wait_idle();
    foreach (model.threads[key]) begin
      automatic tb_thread thread = model.threads[key];
      if (thread.host || thread.next_seq == 0) continue;
      remaining++;
      fork
        begin
          fence(thread.cu, thread.ctx, thread.wave, 1'b1, 1'b0, scope);
          remaining--;
        end
      join_none
    end
    while (remaining != 0) cycles(1);
    if (scope == SCOPE_SYSTEM) void'(model.check_final_memory());

    reader = model.thread(reader_cu, 0, NumWave - 1);
    model.join_drained(reader, scope);
    fence(reader_cu, 0, NumWave - 1, 1'b0, 1'b1, scope);
    foreach (model.writes[address]) words[address&~48'h3] = 1;
    foreach (words[address]) addresses.push_back(address);
    while (addresses.size() != 0) begin
      tb_event event_ = make(reader_cu, 0, NumWave - 1, OP_LOAD);
      for (int lane = 0; lane < NumLane && addresses.size() != 0; lane++)
      add_lane(event_, lane, addresses.pop_front());
      cu[reader_cu].issue(event_);
    end
    wait_idle();
  endtask

  // Oldest request still waiting for the design: an instruction without its
  // response, an invalidation without its acknowledgment, or a port that has
  // taken none of its queued requests. Returns the cycle it began waiting.
  // Called every thousand cycles, so the waits of queued requests are known
  // to that step.
  longint last_issued[int];
  longint issued_since[int];
  int     host_presented_id = -1;
  longint host_presented_since;

  function longint oldest_waiting(output string what);
    longint oldest = -1;
    what = "";
    foreach (cu[index]) begin
      foreach (cu[index].outstanding[key]) begin
        tb_event event_ = cu[index].outstanding[key];
        if (event_.issue_cycle >= 0 && (oldest < 0 || event_.issue_cycle < oldest)) begin
          oldest = event_.issue_cycle;
          what = $sformatf("cu%0d instruction %s without a response", index, event_.describe());
        end
      end
      if (!last_issued.exists(index) || last_issued[index] != cu[index].issued + cu[index].reissued
          || cu[index].pending.size() == 0) begin
        last_issued[index]  = cu[index].issued + cu[index].reissued;
        issued_since[index] = cycle;
      end else if (oldest < 0 || issued_since[index] < oldest) begin
        oldest = issued_since[index];
        what = $sformatf("cu%0d with %0d instructions queued and none taken", index, cu[index].pending.size());
      end
    end
    foreach (host.sent_cycle[id]) begin
      if (host.sent_cycle[id] >= 0 && (oldest < 0 || host.sent_cycle[id] < oldest)) begin
        oldest = host.sent_cycle[id];
        what = $sformatf("host invalidation %0d without an acknowledgment", id);
      end
    end
    if (!host.presenting) begin
      host_presented_id = -1;
    end else if (host_presented_id != int'(host.presented.id)) begin
      host_presented_id = int'(host.presented.id);
      host_presented_since = cycle;
    end else if (oldest < 0 || host_presented_since < oldest) begin
      oldest = host_presented_since;
      what = "host invalidation presented and not taken";
    end
    return oldest;
  endfunction

  function void report_outstanding();
    foreach (cu[index]) cu[index].report_outstanding();
    foreach (port[index]) port[index].report_outstanding();
    host.report_outstanding();
  endfunction
endclass

// A test is a class with a name; tb_top picks it with +test=NAME
virtual class tb_test;
  longint max_cycles = 200000;
  // Longest a single request may wait for the design in any phase
  longint wait_cycles = 100000;
  pure virtual task run(tb_env env);
endclass
