// AXI4 memory model over one backing store, with protocol checks on the master

class tb_axi_read;
  int                id;
  longint            offered;
  baddr_t            addr;
  int                len;
  bit                lock;
  longint            ready_cycle;
  axi_resp_e         resp;
  logic      [255:0] beat_data   [$];
  int                beat;
endclass

class tb_axi_write;
  int        id;
  longint    offered;
  baddr_t    addr;
  int        len;
  bit        lock;
  longint    ready_cycle;
  axi_resp_e resp;
endclass

// State every port shares: line occupancy, exclusive monitors, faults
class tb_axi_shared;
  tb_store          store;
  tb_model          model;
  int               read_lines             [baddr_t];
  int               write_lines            [baddr_t];
  baddr_t           monitor_addr[int];
  int               monitor_len[int];
  bit               monitor_enabled                   = 1'b1;
  axi_resp_e        fault                  [baddr_t];
  int               latency_min                       = 100;
  int               latency_max                       = 400;

  // Write response latency from the last W beat, when above zero; reads
  // keep latency_min and latency_max
  int               write_latency_min;
  int               write_latency_max;
  int               ready_percent                     = 70;
  longint           read_bursts;
  longint           write_bursts;
  longint           longest;
  int               slice_bits;

  // Write addresses of these lines are refused for aw_hold_cycles from the
  // cycle they are first offered, once per arming (entry -1 while armed,
  // then the cycle of the first offer)
  int               aw_hold_cycles;
  longint           aw_hold                [baddr_t];
  longint           aw_holds_done;

  // One error response for the next write of each of these lines
  axi_resp_e        fault_next_write       [baddr_t];

  // B transfers of the watched lines in the order they were taken
  bit               b_watch                [baddr_t];
  baddr_t           b_lines                [      $];
  longint           b_cycles               [      $];
  axi_resp_e        b_resps                [      $];

  // Exclusive-access knobs: exclusive writes to answer OKAY although the
  // monitor holds, and one error response for the next exclusive reads or
  // writes (neither is performed)
  int               excl_write_failures;
  axi_resp_e        excl_read_error                   = AXI_SLVERR;
  int               excl_read_errors;
  axi_resp_e        excl_write_error                  = AXI_SLVERR;
  int               excl_write_errors;

  // Host writer that breaks exclusive pairs: once an exclusive read of the
  // queued word's line has taken its data with EXOKAY, the host writes the
  // word in memory and the line's monitors are cleared
  baddr_t           break_addr             [      $];
  logic      [63:0] break_value            [      $];

  // Exclusive traffic seen, for the tests' coverage checks
  longint           excl_reads;
  longint           excl_reads_exokay;
  longint           excl_writes;
  longint           excl_writes_exokay;
  longint           excl_writes_okay;
  longint           excl_writes_error;
  longint           excl_failures_injected;
  longint           excl_errors_injected;
  longint           excl_breaks;

  function new(tb_store store, tb_model model);
    this.store = store;
    this.model = model;
  endfunction

  function int latency();
    return urange(latency_min, latency_max);
  endfunction

  function int write_latency();
    if (write_latency_min <= 0) return latency();
    return urange(write_latency_min, write_latency_max);
  endfunction

  function void clear_monitors(baddr_t line);
    int keys[$];
    foreach (monitor_addr[key]) if ((monitor_addr[key] >> LineOffW) == line) keys.push_back(key);
    foreach (keys[index]) begin
      monitor_addr.delete(keys[index]);
      monitor_len.delete(keys[index]);
    end
  endfunction

  // Called once the exclusive read's data is taken
  function void host_break(baddr_t line);
    for (int index = 0; index < break_addr.size(); index++) begin
      if ((break_addr[index] >> LineOffW) != line) continue;
      void'(model.host_write(break_addr[index], break_value[index], cycle));
      clear_monitors(line);
      break_addr.delete(index);
      break_value.delete(index);
      excl_breaks++;
      return;
    end
  endfunction
endclass

class tb_axi_agent;
  virtual tb_axi_if vif;
  int               port;
  tb_axi_shared     shared;

  tb_axi_read       reads                [$];
  tb_axi_read       active_read;
  axi_ax_t          aw_queue             [$];
  axi_w_t           w_queue              [$];
  tb_axi_write      responses            [$];
  tb_axi_write      active_write;
  int               read_ids[int];
  int               write_ids[int];
  baddr_t           exclusive_ready[int];
  longint           ar_offered;
  longint           aw_offered;
  longint           aw_offered_queue     [$];
  longint           aw_count;
  longint           w_count;
  bit               r_ready_seen;
  bit               b_ready_seen;

  // Previous cycle's master-side handshakes, for stability checks
  bit               ar_waiting;
  axi_ax_t          ar_held;
  bit               aw_waiting;
  axi_ax_t          aw_held;
  bit               w_waiting;
  axi_w_t           w_held;
  bit               ar_waiting_before;
  bit               aw_waiting_before;

  function new(virtual tb_axi_if vif, int port, tb_axi_shared shared);
    this.vif = vif;
    this.port = port;
    this.shared = shared;
  endfunction

  function bit idle();
    return reads.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0 &&
        responses.size() == 0 && active_write == null;
  endfunction

  function void drive_idle();
    vif.ar_ready = 1'b0;
    vif.aw_ready = 1'b0;
    vif.w_ready = 1'b0;
    vif.r_valid = 1'b0;
    vif.r = '0;
    vif.b_valid = 1'b0;
    vif.b = '0;
  endfunction

  function void check_burst(string channel, axi_ax_t ax);
    baddr_t last_byte = ax.addr + (ax.len + 1) * 32 - 1;
    if (ax.burst != AxiBurstIncr)
      tb_error($sformatf("port%0d %s burst type %0d", port, channel, ax.burst));
    if (ax.size != AxiSize32B) tb_error($sformatf("port%0d %s size %0d", port, channel, ax.size));
    if (ax.len != AxiBeatsPerLine - 1 || ax.addr[LineOffW-1:0] != 0)
      tb_error($sformatf(
               "port%0d %s not one aligned line: addr %h len %0d", port, channel, ax.addr, ax.len));
    if ((ax.addr >> 12) != (last_byte >> 12))
      tb_error($sformatf("port%0d %s crosses a 4 KB boundary: addr %h", port, channel, ax.addr));
    if (ax.cache != 4'b0011 || ax.prot != 3'b000 || ax.qos != 4'b0000)
      tb_error($sformatf(
               "port%0d %s cache %b prot %b qos %b", port, channel, ax.cache, ax.prot, ax.qos));
    if (home_port(ax.addr >> LineOffW) != port)
      tb_error($sformatf(
               "port%0d %s line %h belongs to port %0d",
               port,
               channel,
               ax.addr,
               home_port(
                   ax.addr >> LineOffW
               )
               ));
  endfunction

  // XOR fold of the line address into the slice number, two slices a port
  function int home_port(baddr_t line);
    int slice = 0;
    if (shared.slice_bits == 0) return 0;
    for (int position = 0; position < 41; position += shared.slice_bits)
    slice ^= int'((line >> position) & ((48'd1 << shared.slice_bits) - 1));
    return slice / 2;
  endfunction

  function void accept_read(axi_ax_t ar);
    tb_axi_read read = new();
    baddr_t line = ar.addr >> LineOffW;
    check_burst("AR", ar);
    if (read_ids.exists(ar.id))
      tb_error($sformatf("port%0d read ID %0d reused while outstanding", port, ar.id));
    if (shared.write_lines.exists(line))
      tb_error($sformatf("port%0d read of line %h while a write to it is outstanding", port, ar.addr
               ));
    if (shared.read_lines.exists(line))
      tb_error($sformatf("port%0d two reads of line %h outstanding", port, ar.addr));
    read_ids[ar.id] = 1;
    shared.read_lines[line] = shared.read_lines.exists(line) ? shared.read_lines[line] + 1 : 1;
    read.id = ar.id;
    read.offered = ar_offered;
    read.addr = ar.addr;
    read.len = ar.len;
    read.lock = ar.lock;
    read.ready_cycle = cycle + shared.latency();
    read.resp = AXI_OKAY;
    if (ar.lock) shared.excl_reads++;
    if (shared.fault.exists(line)) read.resp = shared.fault[line];
    else if (ar.lock && shared.excl_read_errors > 0) begin
      read.resp = shared.excl_read_error;
      shared.excl_read_errors--;
      shared.excl_errors_injected++;
    end else if (ar.lock && shared.monitor_enabled) begin
      read.resp = AXI_EXOKAY;
      shared.excl_reads_exokay++;
      shared.monitor_addr[port*256+ar.id] = ar.addr;
      shared.monitor_len[port*256+ar.id]  = ar.len;
    end
    for (int beat = 0; beat <= ar.len; beat++) begin
      logic [255:0] data;
      for (int offset = 0; offset < 32; offset++)
      data[8*offset+:8] = shared.store.read(ar.addr + beat * 32 + offset);
      read.beat_data.push_back(data);
    end
    if (read.resp == AXI_EXOKAY) shared.host_break(line);
    reads.push_back(read);
    shared.read_bursts++;
  endfunction

  function void check_strobes(axi_w_t w);
    for (int word = 0; word < 8; word++)
    if (w.strb[4*word+:4] != 4'b0000 && w.strb[4*word+:4] != 4'b1111)
      tb_error($sformatf("port%0d W strobes %h not in groups of four", port, w.strb));
  endfunction

  function void accept_write_address(axi_ax_t aw);
    baddr_t line = aw.addr >> LineOffW;
    check_burst("AW", aw);
    if (write_ids.exists(aw.id))
      tb_error($sformatf("port%0d write ID %0d reused while outstanding", port, aw.id));
    if (shared.write_lines.exists(line))
      tb_error($sformatf("port%0d two writes to line %h outstanding", port, aw.addr));
    if (shared.read_lines.exists(line))
      tb_error($sformatf("port%0d write of line %h while a read of it is outstanding", port, aw.addr
               ));
    if (aw.lock) begin
      if (!exclusive_ready.exists(aw.id) || exclusive_ready[aw.id] != aw.addr)
        tb_error($sformatf(
                 "port%0d exclusive write %h id %0d without an EXOKAY exclusive read",
                 port,
                 aw.addr,
                 aw.id
                 ));
      exclusive_ready.delete(aw.id);
    end
    aw_offered_queue.push_back(aw_offered);
    write_ids[aw.id] = 1;
    shared.write_lines[line] = 1;
    aw_queue.push_back(aw);
  endfunction

  // A write is performed once its address and all its data beats are in
  function void perform_writes();
    while (aw_queue.size() != 0) begin
      axi_ax_t aw = aw_queue[0];
      tb_axi_write write;
      baddr_t line = aw.addr >> LineOffW;
      int beats = -1;
      foreach (w_queue[index]) begin
        if (w_queue[index].last) begin
          beats = index + 1;
          break;
        end
      end
      if (beats < 0) begin
        if (w_queue.size() > aw.len + 1)
          tb_error($sformatf(
                   "port%0d write burst %h runs past its length without WLAST", port, aw.addr));
        return;
      end
      if (beats != aw.len + 1)
        tb_error($sformatf(
                 "port%0d write burst %h has %0d beats, AWLEN %0d", port, aw.addr, beats, aw.len));
      void'(aw_queue.pop_front());
      write = new();
      write.id = aw.id;
      write.offered = aw_offered_queue.pop_front();
      write.addr = aw.addr;
      write.len = aw.len;
      write.lock = aw.lock;
      write.ready_cycle = cycle + shared.write_latency();
      write.resp = AXI_OKAY;
      if (aw.lock) shared.excl_writes++;
      if (shared.fault.exists(line)) write.resp = shared.fault[line];
      else if (shared.fault_next_write.exists(line)) begin
        write.resp = shared.fault_next_write[line];
        shared.fault_next_write.delete(line);
      end else if (aw.lock && shared.excl_write_errors > 0) begin
        write.resp = shared.excl_write_error;
        shared.excl_write_errors--;
        shared.excl_errors_injected++;
      end else if (aw.lock && shared.monitor_enabled) begin
        int key = port * 256 + aw.id;
        if (shared.monitor_addr.exists(
                key
            ) && shared.monitor_addr[key] == aw.addr && shared.monitor_len[key] == aw.len)
          write.resp = AXI_EXOKAY;
        if (write.resp == AXI_EXOKAY && shared.excl_write_failures > 0) begin
          write.resp = AXI_OKAY;
          shared.excl_write_failures--;
          shared.excl_failures_injected++;
        end
      end
      if (aw.lock) begin
        if (write.resp == AXI_EXOKAY) shared.excl_writes_exokay++;
        else if (write.resp == AXI_OKAY) shared.excl_writes_okay++;
        else shared.excl_writes_error++;
      end
      for (int beat = 0; beat < beats; beat++) begin
        axi_w_t w = w_queue.pop_front();
        bit apply = write.resp == AXI_OKAY && !(aw.lock && shared.monitor_enabled) || write.resp == AXI_EXOKAY;
        if (!apply) continue;
        for (int offset = 0; offset < 32; offset++) begin
          if (!w.strb[offset]) continue;
          shared.model.mem_write(aw.addr + beat * 32 + offset, w.data[8*offset+:8], 1'b1);
          shared.store.write(aw.addr + beat * 32 + offset, w.data[8*offset+:8]);
        end
      end
      if (write.resp == AXI_OKAY && !(aw.lock && shared.monitor_enabled) || write.resp == AXI_EXOKAY)
        shared.clear_monitors(line);
      responses.push_back(write);
      shared.write_bursts++;
    end
  endfunction

  function void note_latency(longint latency);
    if (latency > shared.longest) shared.longest = latency;
  endfunction

  // Oldest ready entry of a random ID; same-ID order is kept
  function int pick_read();
    int choices[$];
    foreach (reads[index]) begin
      bit older_same_id = 1'b0;
      for (int earlier = 0; earlier < index; earlier++)
      if (reads[earlier].id == reads[index].id) older_same_id = 1'b1;
      if (!older_same_id && reads[index].ready_cycle <= cycle) choices.push_back(index);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom%choices.size()];
  endfunction

  function int pick_response();
    int choices[$];
    foreach (responses[index]) begin
      bit older_same_id = 1'b0;
      for (int earlier = 0; earlier < index; earlier++)
      if (responses[earlier].id == responses[index].id) older_same_id = 1'b1;
      if (!older_same_id && responses[index].ready_cycle <= cycle) choices.push_back(index);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom%choices.size()];
  endfunction

  function void check_held(string channel, bit waiting, bit valid_now,
                           logic [$bits(axi_ax_t)-1:0] held, logic [$bits(axi_ax_t)-1:0] now);
    if (!waiting) return;
    if (valid_now !== 1'b1)
      tb_error($sformatf("port%0d %s valid dropped earlier ready", port, channel));
    else if (held !== now)
      tb_error($sformatf("port%0d %s payload changed while waiting for ready", port, channel));
  endfunction

  task automatic run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      #1;
      if (in_reset) begin
        drive_idle();
        continue;
      end
      vif.ar_ready = chance(shared.ready_percent);
      vif.aw_ready = chance(shared.ready_percent);
      vif.w_ready  = chance(shared.ready_percent);
      if (vif.aw_valid === 1'b1 && shared.aw_hold.exists(vif.aw.addr >> LineOffW)) begin
        baddr_t line = vif.aw.addr >> LineOffW;
        if (shared.aw_hold[line] < 0) shared.aw_hold[line] = cycle;
        if (cycle - shared.aw_hold[line] < shared.aw_hold_cycles) begin
          vif.aw_ready = 1'b0;
        end else begin
          shared.aw_hold.delete(line);
          shared.aw_holds_done++;
        end
      end
      if (active_read == null) begin
        int index = pick_read();
        if (index >= 0) active_read = reads[index];
      end
      vif.r_valid = active_read != null;
      if (active_read != null) begin
        vif.r.id   = AxiIdW'(active_read.id);
        vif.r.data = active_read.beat_data[active_read.beat];
        vif.r.resp = active_read.resp;
        vif.r.last = active_read.beat == active_read.len;
      end
      if (active_write == null) begin
        int index = pick_response();
        if (index >= 0) begin
          active_write = responses[index];
          responses.delete(index);
        end
      end
      vif.b_valid = active_write != null;
      if (active_write != null) begin
        vif.b.id   = AxiIdW'(active_write.id);
        vif.b.resp = active_write.resp;
      end
      #7;
      if ($isunknown({vif.ar_valid, vif.aw_valid, vif.w_valid, vif.r_ready, vif.b_ready}))
        tb_error($sformatf("port%0d handshake signal unknown", port));
      ar_waiting_before = ar_waiting;
      aw_waiting_before = aw_waiting;
      check_held("AR", ar_waiting, vif.ar_valid, ar_held, vif.ar);
      check_held("AW", aw_waiting, vif.aw_valid, aw_held, vif.aw);
      if (w_waiting && (vif.w_valid !== 1'b1 || vif.w !== w_held))
        tb_error($sformatf("port%0d W valid dropped or payload changed earlier ready", port));
      ar_waiting = vif.ar_valid === 1'b1 && !vif.ar_ready;
      ar_held = vif.ar;
      aw_waiting = vif.aw_valid === 1'b1 && !vif.aw_ready;
      aw_held = vif.aw;
      w_waiting = vif.w_valid === 1'b1 && !vif.w_ready;
      w_held = vif.w;
      if (!ar_waiting_before && vif.ar_valid === 1'b1) ar_offered = cycle;
      if (!aw_waiting_before && vif.aw_valid === 1'b1) aw_offered = cycle;
      if (vif.r_ready === 1'b1) r_ready_seen = 1'b1;
      else if (r_ready_seen)
        tb_error($sformatf("port%0d R ready dropped after initialization", port));
      if (vif.b_ready === 1'b1) b_ready_seen = 1'b1;
      else if (b_ready_seen)
        tb_error($sformatf("port%0d B ready dropped after initialization", port));
      if (vif.w_valid === 1'b1 && w_count >= 4 * (aw_count + (vif.aw_valid === 1'b1 ? 1 : 0)))
        tb_error($sformatf("port%0d W beat presented before the AW of its burst", port));
      if (trace && vif.ar_valid === 1'b1 && vif.ar_ready)
        $display(
            "TRACE cycle %0d port%0d AR %h id %0d lock %b",
            cycle + 1,
            port,
            vif.ar.addr,
            vif.ar.id,
            vif.ar.lock
        );
      if (trace && vif.aw_valid === 1'b1 && vif.aw_ready)
        $display(
            "TRACE cycle %0d port%0d AW %h id %0d lock %b",
            cycle + 1,
            port,
            vif.aw.addr,
            vif.aw.id,
            vif.aw.lock
        );
      if (vif.ar_valid === 1'b1 && vif.ar_ready) accept_read(vif.ar);
      if (vif.aw_valid === 1'b1 && vif.aw_ready) begin
        accept_write_address(vif.aw);
        aw_count++;
      end
      if (vif.w_valid === 1'b1 && vif.w_ready) begin
        check_strobes(vif.w);
        w_queue.push_back(vif.w);
        w_count++;
      end
      perform_writes();
      if (active_read != null && vif.r_ready === 1'b1) begin
        active_read.beat++;
        if (active_read.beat > active_read.len) begin
          baddr_t line = active_read.addr >> LineOffW;
          read_ids.delete(active_read.id);
          shared.read_lines[line]--;
          if (shared.read_lines[line] == 0) shared.read_lines.delete(line);
          if (active_read.lock && active_read.resp == AXI_EXOKAY)
            exclusive_ready[active_read.id] = active_read.addr;
          note_latency(cycle + 1 - active_read.offered);
          foreach (reads[index])
          if (reads[index] == active_read) begin
            reads.delete(index);
            break;
          end
        end
        active_read = null;
      end
      if (active_write != null && vif.b_ready === 1'b1) begin
        baddr_t line = active_write.addr >> LineOffW;
        if (shared.b_watch.exists(line)) begin
          shared.b_lines.push_back(line);
          shared.b_cycles.push_back(cycle);
          shared.b_resps.push_back(active_write.resp);
        end
        write_ids.delete(active_write.id);
        shared.write_lines.delete(active_write.addr >> LineOffW);
        note_latency(cycle + 1 - active_write.offered);
        active_write = null;
      end
    end
  endtask

  function void report_outstanding();
    foreach (reads[index])
    $display(
        "  port%0d read id %0d addr %h waiting for R", port, reads[index].id, reads[index].addr
    );
    foreach (aw_queue[index])
    $display(
        "  port%0d write %h waiting for data (%0d W beats held)",
        port,
        aw_queue[index].addr,
        w_queue.size()
    );
    foreach (responses[index])
    $display(
        "  port%0d write id %0d addr %h waiting for B",
        port,
        responses[index].id,
        responses[index].addr
    );
    if (active_write != null) $display("  port%0d B id %0d not accepted", port, active_write.id);
  endfunction
endclass
