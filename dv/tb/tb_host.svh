// Host model: back-door memory writes and line invalidations

class tb_host_agent;
  virtual tb_host_if vif;
  tb_model           model;
  tb_axi_shared      axi;

  hinv_req_t         queue            [$];
  bit                presenting;
  hinv_req_t         presented;
  longint            sent_cycle[int];
  longint            acked_cycle[int];
  int                next_id;
  int                ready_percent         = 70;
  int                max_outstanding       = 32;
  longint            busy_from        [$];
  longint            busy_to          [$];

  function new(virtual tb_host_if vif, tb_model model, tb_axi_shared axi);
    this.vif   = vif;
    this.model = model;
    this.axi   = axi;
  endfunction

  function bit idle();
    return queue.size() == 0 && !presenting && sent_cycle.size() == 0;
  endfunction

  // Queues an invalidation and returns its ID
  task automatic invalidate(baddr_t line, output int id);
    hinv_req_t request;
    while (sent_cycle.size() + queue.size() >= max_outstanding) @(posedge vif.clk);
    do begin
      id = next_id;
      next_id = (next_id + 1) % 256;
    end while (sent_cycle.exists(
        id
    ) || acked_cycle.exists(
        id
    ));
    request.line = line_addr_t'(line);
    request.id = hinv_id_t'(id);
    sent_cycle[id] = -1;
    queue.push_back(request);
  endtask

  task automatic wait_ack(int id, output longint when);
    while (!acked_cycle.exists(id)) @(posedge vif.clk);
    when = acked_cycle[id];
    acked_cycle.delete(id);
  endtask

  // Writes 8-byte words through the back door, invalidates their lines and
  // waits for every acknowledgment; returns the cycle of the last one.
  task automatic write_and_invalidate(baddr_t addr[$], logic [63:0] value[$],
                                      output longint released);
    tb_event written[$];
    int ids[$];
    bit lines[baddr_t];
    released = 0;
    foreach (addr[index]) begin
      written.push_back(model.host_write(addr[index], value[index], cycle));
      axi.clear_monitors(addr[index] >> LineOffW);
      lines[addr[index]>>LineOffW] = 1'b1;
    end
    foreach (lines[line]) begin
      int id;
      invalidate(line, id);
      ids.push_back(id);
    end
    foreach (ids[index]) begin
      longint when;
      wait_ack(ids[index], when);
      if (when > released) released = when;
    end
    foreach (written[index]) model.host_visible(written[index], released);
  endtask

  task automatic run();
    vif.req_valid = 1'b0;
    vif.req = '0;
    vif.ack_ready = 1'b0;
    forever begin
      @(posedge vif.clk);
      #1;
      if (in_reset) begin
        vif.req_valid = 1'b0;
        vif.ack_ready = 1'b0;
        continue;
      end
      if (!presenting && queue.size() != 0) begin
        presented  = queue.pop_front();
        presenting = 1'b1;
      end
      vif.req_valid = presenting;
      vif.req = presented;
      vif.ack_ready = chance(ready_percent);
      #7;
      if ($isunknown({vif.req_ready, vif.ack_valid})) tb_error("host port handshake unknown");
      if (vif.ack_valid === 1'b1 && vif.ack_ready) begin
        int id = vif.ack_id;
        if (!sent_cycle.exists(id) || sent_cycle[id] < 0)
          tb_error($sformatf("host acknowledgment for ID %0d, which is not outstanding", id));
        else begin
          busy_from.push_back(sent_cycle[id]);
          busy_to.push_back(cycle + 1);
          sent_cycle.delete(id);
          acked_cycle[id] = cycle;
        end
      end
      if (presenting && vif.req_ready === 1'b1) begin
        sent_cycle[presented.id] = cycle + 1;
        presenting = 1'b0;
      end
    end
  endtask

  function void report_outstanding();
    foreach (sent_cycle[id])
    $display("  host invalidation %0d sent at %0d not acknowledged", id, sent_cycle[id]);
  endfunction
endclass
