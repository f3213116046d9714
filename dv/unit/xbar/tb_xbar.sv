// Unit testbench for tg_xbar

module tb_xbar;
  import tg_pkg::*;

  parameter int unsigned NumCu = 16;
  parameter int unsigned NumSlice = 8;

  localparam int unsigned SliceBits = $clog2(NumSlice);
  localparam int unsigned MaxReqBeats = 8;
  localparam int unsigned MaxRspBeats = 4;
  localparam int unsigned InvPlaces = 4;
  // Flits granted before a stall was seen that may still reach the slice
  localparam int unsigned StallSlack = 3;
  localparam int unsigned WatchdogCycles = 200000;
  // With fewer CUs than slices the L1 ports, not the crossbar, limit each slice
  localparam real PortShare = (NumCu >= NumSlice) ? 1.0 : real'(NumCu) / real'(NumSlice);

  typedef enum int {
    PH_RESET,
    PH_RANDOM,
    PH_THROUGHPUT,
    PH_ISOLATION,
    PH_PROBE,
    PH_WEIGHT,
    PH_MID_RESET,
    PH_DRAIN
  } phase_e;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  cfg_t                                    cfg;
  logic       [   NumCu-1:0]               l1_req_valid;
  req_flit_t  [   NumCu-1:0]               l1_req_flit;
  logic       [   NumCu-1:0][  NumCtx-1:0] l1_req_ctx_ready;
  logic       [   NumCu-1:0]               l1_rsp_valid;
  rsp_flit_t  [   NumCu-1:0]               l1_rsp_flit;
  logic       [   NumCu-1:0]               l1_probe_valid;
  probe_t     [   NumCu-1:0]               l1_probe;
  logic       [   NumCu-1:0][NumSlice-1:0] l1_probe_credit;
  logic       [NumSlice-1:0]               sl_req_valid;
  req_flit_t  [NumSlice-1:0]               sl_req_flit;
  logic       [NumSlice-1:0]               sl_req_ready;
  logic       [NumSlice-1:0][  NumCtx-1:0] sl_ctx_stall;
  // verilator lint_off UNUSEDSIGNAL
  // The bench models its own stalls and ignores the claims
  logic       [NumSlice-1:0]               sl_claim;
  ctx_t       [NumSlice-1:0]               sl_claim_ctx;
  // verilator lint_on UNUSEDSIGNAL
  logic       [NumSlice-1:0]               sl_rsp_valid;
  rsp_flit_t  [NumSlice-1:0]               sl_rsp_flit;
  logic       [NumSlice-1:0]               sl_rsp_ready;
  logic       [NumSlice-1:0]               sl_probe_valid;
  probe_req_t [NumSlice-1:0]               sl_probe;
  logic       [NumSlice-1:0]               sl_probe_ready;
  logic       [NumSlice-1:0]               sl_probe_done;
  probe_id_t  [NumSlice-1:0]               sl_probe_done_id;

  tg_xbar #(
      .NumCu   (NumCu),
      .NumSlice(NumSlice)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .l1_req_valid_i    (l1_req_valid),
      .l1_req_flit_i     (l1_req_flit),
      .l1_req_ctx_ready_o(l1_req_ctx_ready),
      .l1_rsp_valid_o    (l1_rsp_valid),
      .l1_rsp_flit_o     (l1_rsp_flit),
      .l1_probe_valid_o  (l1_probe_valid),
      .l1_probe_o        (l1_probe),
      .l1_probe_credit_i (l1_probe_credit),
      .sl_req_valid_o    (sl_req_valid),
      .sl_req_flit_o     (sl_req_flit),
      .sl_req_ready_i    (sl_req_ready),
      .sl_claim_o        (sl_claim),
      .sl_claim_ctx_o    (sl_claim_ctx),
      .sl_ctx_stall_i    (sl_ctx_stall),
      .sl_rsp_valid_i    (sl_rsp_valid),
      .sl_rsp_flit_i     (sl_rsp_flit),
      .sl_rsp_ready_o    (sl_rsp_ready),
      .sl_probe_valid_i  (sl_probe_valid),
      .sl_probe_i        (sl_probe),
      .sl_probe_ready_o  (sl_probe_ready),
      .sl_probe_done_o   (sl_probe_done),
      .sl_probe_done_id_o(sl_probe_done_id)
  );

  // Results
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycle = 0;

  function automatic void fail(string msg);
    failed++;
    if (failed <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
    if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
  endfunction

  function automatic void check(bit ok, string msg);
    if (ok) passed++;
    else fail(msg);
  endfunction

  // Own model of the slice hash: bit b of the line folds into slice bit b mod SliceBits
  function automatic int unsigned model_slice(line_addr_t line);
    int unsigned result = 0;
    for (int unsigned b = 0; b < LineAddrW; b++) begin
      result = result ^ (int'(line[b]) << (b % SliceBits));
    end
    return result;
  endfunction

  function automatic logic [NumCuMax-1:0] model_targets(probe_req_t probe);
    logic [NumCuMax-1:0] result = '0;
    for (int unsigned cu = 0; cu < NumCu; cu++) begin
      result[cu] = probe.groups[cu/4] && !(probe.skip_valid && (int'(probe.skip_cu) == cu));
    end
    return result;
  endfunction

  function automatic line_addr_t random_line();
    return line_addr_t'({$urandom(), $urandom()});
  endfunction

  function automatic beat_data_t random_data();
    beat_data_t data;
    for (int word = 0; word < BeatBits / 32; word++) data[32*word+:32] = $urandom();
    return data;
  endfunction

  // Test controls
  phase_e phase = PH_RESET;
  bit generate_on = 1'b0;
  int unsigned req_rate = 0;  // percent of cycles an idle L1 starts a message
  bit reads_only = 1'b0;
  bit pause_after_message = 1'b0;
  int unsigned slice_ready_pct = 100;
  int unsigned stall_rise_pct = 0;
  int stalled_ctx = -1;  // held stalled at every slice
  int unsigned rsp_rate = 0;
  int unsigned probe_rate = 0;
  int unsigned inv_drain_pct = 100;
  int weight_slice = -1;  // when set, every request goes to this slice
  logic [NumCtx-1:0] ctx_enable = '1;

  // Request scoreboard: per (L1, context, slice) FIFO of expected flits
  req_flit_t req_expect[NumCu][NumCtx][NumSlice][$];
  req_flit_t req_msg[NumCu][MaxReqBeats];
  int unsigned req_len[NumCu];
  int unsigned req_pos[NumCu];
  bit req_busy[NumCu];
  int unsigned req_sent = 0;
  int unsigned req_seen = 0;
  bit slice_open[NumSlice];
  cu_id_t slice_open_src[NumSlice];
  ctx_t slice_open_ctx[NumSlice];
  int unsigned slice_open_beat[NumSlice];
  int unsigned stall_starts[NumSlice][NumCtx];
  int unsigned req_delivered_window = 0;
  int unsigned req_other_window = 0;
  int unsigned ctx_starts[NumCtx];

  // Response scoreboard: per (slice, CU) FIFO
  rsp_flit_t rsp_expect[NumSlice][NumCu][$];
  rsp_flit_t rsp_msg[NumSlice][MaxRspBeats];
  int unsigned rsp_len[NumSlice];
  int unsigned rsp_pos[NumSlice];
  bit rsp_busy[NumSlice];
  int unsigned rsp_sent = 0;
  int unsigned rsp_seen = 0;
  bit cu_open[NumCu];
  int unsigned cu_open_src[NumCu];
  int unsigned cu_open_beat[NumCu];
  int unsigned rsp_delivered_window = 0;

  // Probe scoreboard: outstanding probes per slice, and each L1's invalidation queue
  line_addr_t probe_line[NumSlice][$];
  probe_id_t probe_id[NumSlice][$];
  logic [NumCuMax-1:0] probe_targets[NumSlice][$];
  logic [NumCuMax-1:0] probe_got[NumSlice][$];
  int unsigned probe_start[NumSlice][$];
  probe_id_t probe_next_id[NumSlice];
  int unsigned probe_occupancy[NumCu][NumSlice];
  int unsigned inv_queue[NumCu][$];
  int unsigned probe_latency_max = 0;
  int unsigned probe_done_count = 0;

  // Request side: L1 models
  task automatic l1_request(int unsigned cu);
    req_flit_t flit;
    bit moved = 1'b0;
    if (l1_req_valid[cu] && l1_req_ctx_ready[cu][l1_req_flit[cu].hdr.ctx]) begin
      flit = l1_req_flit[cu];
      req_expect[cu][flit.hdr.ctx][model_slice(flit.hdr.line)].push_back(flit);
      req_sent++;
      req_pos[cu]++;
      moved = 1'b1;
      if (req_pos[cu] == req_len[cu]) req_busy[cu] = 1'b0;
    end

    if (!req_busy[cu] && generate_on && !(pause_after_message && moved) && ($urandom_range(
            99
        ) < req_rate)) begin
      int unsigned ready_count = 0;
      int unsigned ctx;
      int unsigned choice;
      line_addr_t  line;
      req_kind_e   kind;
      for (int c = 0; c < NumCtx; c++) ready_count += l1_req_ctx_ready[cu][c] & ctx_enable[c];
      if (ready_count != 0) begin
        choice = $urandom_range(ready_count - 1);
        ctx = 0;
        for (int c = 0; c < NumCtx; c++) begin
          if (l1_req_ctx_ready[cu][c] && ctx_enable[c]) begin
            if (choice == 0) ctx = c;
            choice--;
          end
        end
        choice = $urandom_range(99);
        if (reads_only || choice < 55) begin
          kind = REQ_READ;
          req_len[cu] = 1;
        end else if (choice < 85) begin
          kind = REQ_WRITE;
          req_len[cu] = 2;
        end else begin
          kind = REQ_ATOMIC;
          req_len[cu] = $urandom_range(1, MaxReqBeats);
        end
        do line = random_line(); while (weight_slice >= 0 && model_slice(line) != weight_slice);
        flit = '0;
        flit.hdr.kind = kind;
        flit.hdr.src = cu_id_t'(cu);
        flit.hdr.ctx = ctx_t'(ctx);
        flit.hdr.line = line;
        flit.hdr.id = l1_id_t'($urandom());
        flit.hdr.epoch = epoch_t'($urandom());
        for (int unsigned beat = 0; beat < req_len[cu]; beat++) begin
          flit.hdr.beat = ReqBeatW'(beat);
          flit.hdr.last = (beat == req_len[cu] - 1);
          flit.hdr.slot_valid = 4'($urandom());
          flit.mask = {$urandom(), $urandom()};
          flit.data = random_data();
          req_msg[cu][beat] = flit;
        end
        req_pos[cu]  = 0;
        req_busy[cu] = 1'b1;
      end
    end

    l1_req_valid[cu] <= req_busy[cu];
    if (req_busy[cu]) l1_req_flit[cu] <= req_msg[cu][req_pos[cu]];
  endtask

  // Request side: slice models
  task automatic slice_request(int unsigned slice);
    req_flit_t flit;
    req_flit_t expected;
    if (slice_open[slice] && !(sl_req_valid[slice])) begin
      fail($sformatf("slice %0d: gap inside a request message", slice));
    end
    if (sl_req_valid[slice] && sl_req_ready[slice]) begin
      flit = sl_req_flit[slice];
      req_seen++;
      req_delivered_window++;
      if (int'(flit.hdr.ctx) != stalled_ctx) req_other_window++;
      check(model_slice(flit.hdr.line) == slice, $sformatf(
            "slice %0d: flit for slice %0d", slice, model_slice(flit.hdr.line)));
      if (req_expect[flit.hdr.src][flit.hdr.ctx][slice].size() == 0) begin
        fail($sformatf(
             "slice %0d: unexpected flit from CU %0d ctx %0d", slice, flit.hdr.src, flit.hdr.ctx));
      end else begin
        expected = req_expect[flit.hdr.src][flit.hdr.ctx][slice].pop_front();
        check(expected == flit, $sformatf(
              "slice %0d: flit from CU %0d ctx %0d out of order", slice, flit.hdr.src, flit.hdr.ctx
              ));
      end
      if (slice_open[slice]) begin
        check(
            flit.hdr.src == slice_open_src[slice] && flit.hdr.ctx == slice_open_ctx[slice] &&
              int'(flit.hdr.beat) == slice_open_beat[slice] + 1,
            $sformatf("slice %0d: message interleaved", slice));
      end else begin
        check(flit.hdr.beat == '0, $sformatf("slice %0d: message starts mid-way", slice));
        ctx_starts[flit.hdr.ctx]++;
        if (sl_ctx_stall[slice][flit.hdr.ctx]) begin
          stall_starts[slice][flit.hdr.ctx]++;
          check(stall_starts[slice][flit.hdr.ctx] <= StallSlack, $sformatf(
                "slice %0d: ctx %0d started while stalled", slice, flit.hdr.ctx));
        end
      end
      slice_open[slice] = !flit.hdr.last;
      slice_open_src[slice] = flit.hdr.src;
      slice_open_ctx[slice] = flit.hdr.ctx;
      slice_open_beat[slice] = flit.hdr.beat;
    end

    sl_req_ready[slice] <= ($urandom_range(99) < slice_ready_pct);
    for (int c = 0; c < NumCtx; c++) begin
      bit stall;
      stall = sl_ctx_stall[slice][c];
      if (c == stalled_ctx) stall = 1'b1;
      else if (stall) stall = ($urandom_range(15) != 0);
      else stall = ($urandom_range(999) < stall_rise_pct * 10);
      if (stall && !sl_ctx_stall[slice][c]) stall_starts[slice][c] = 0;
      sl_ctx_stall[slice][c] <= stall;
    end
  endtask

  // Response side: slice models
  task automatic slice_response(int unsigned slice);
    rsp_flit_t flit;
    if (sl_rsp_valid[slice] && sl_rsp_ready[slice]) begin
      flit = sl_rsp_flit[slice];
      rsp_expect[slice][flit.hdr.dst].push_back(flit);
      rsp_sent++;
      rsp_pos[slice]++;
      if (rsp_pos[slice] == rsp_len[slice]) rsp_busy[slice] = 1'b0;
    end

    if (!rsp_busy[slice] && generate_on && ($urandom_range(99) < rsp_rate)) begin
      int unsigned choice = $urandom_range(99);
      int unsigned dst = $urandom_range(NumCu - 1);
      rsp_kind_e   kind;
      if (reads_only || choice < 60) begin
        kind = RSP_READ_DATA;
        rsp_len[slice] = 2;
      end else if (choice < 85) begin
        kind = RSP_WRITE_ACK;
        rsp_len[slice] = 1;
      end else begin
        kind = RSP_ATOMIC_RESULT;
        rsp_len[slice] = $urandom_range(1, MaxRspBeats);
      end
      flit = '0;
      flit.hdr.kind = kind;
      flit.hdr.dst = cu_id_t'(dst);
      flit.hdr.ctx = ctx_t'($urandom());
      flit.hdr.line = random_line();
      flit.hdr.id = l1_id_t'($urandom());
      for (int unsigned beat = 0; beat < rsp_len[slice]; beat++) begin
        flit.hdr.beat = 2'(beat);
        flit.hdr.last = (beat == rsp_len[slice] - 1);
        flit.data = random_data();
        // The source slice rides in the low data byte so the L1 side can find its queue
        flit.data[7:0] = 8'(slice);
        rsp_msg[slice][beat] = flit;
      end
      rsp_pos[slice]  = 0;
      rsp_busy[slice] = 1'b1;
    end

    sl_rsp_valid[slice] <= rsp_busy[slice];
    if (rsp_busy[slice]) sl_rsp_flit[slice] <= rsp_msg[slice][rsp_pos[slice]];
  endtask

  // Response side: L1 checks
  task automatic l1_response(int unsigned cu);
    rsp_flit_t   flit;
    rsp_flit_t   expected;
    int unsigned source;
    if (!l1_rsp_valid[cu]) begin
      if (cu_open[cu]) fail($sformatf("CU %0d: gap inside a response message", cu));
      return;
    end
    flit   = l1_rsp_flit[cu];
    source = flit.data[7:0];
    rsp_seen++;
    rsp_delivered_window++;
    check(flit.hdr.dst == cu_id_t'(cu), $sformatf("CU %0d: response for CU %0d", cu, flit.hdr.dst));
    if (source >= NumSlice || rsp_expect[source][cu].size() == 0) begin
      fail($sformatf("CU %0d: unexpected response", cu));
    end else begin
      expected = rsp_expect[source][cu].pop_front();
      check(expected == flit, $sformatf("CU %0d: response from slice %0d out of order", cu, source
            ));
    end
    if (cu_open[cu]) begin
      check(source == cu_open_src[cu] && int'(flit.hdr.beat) == cu_open_beat[cu] + 1, $sformatf(
            "CU %0d: response message interleaved", cu));
    end else begin
      check(flit.hdr.beat == '0, $sformatf("CU %0d: response starts mid-way", cu));
    end
    cu_open[cu] = !flit.hdr.last;
    cu_open_src[cu] = source;
    cu_open_beat[cu] = flit.hdr.beat;
  endtask

  // Probe side: slice models
  task automatic slice_probe(int unsigned slice);
    probe_req_t probe;
    if (sl_probe_valid[slice] && sl_probe_ready[slice]) begin
      probe = sl_probe[slice];
      probe_line[slice].push_back(probe.line);
      probe_id[slice].push_back(probe.id);
      probe_targets[slice].push_back(model_targets(probe));
      probe_got[slice].push_back('0);
      probe_start[slice].push_back(cycle);
      sl_probe_valid[slice] <= 1'b0;
    end

    if (sl_probe_done[slice]) begin
      if (probe_id[slice].size() == 0) begin
        fail($sformatf("slice %0d: probe done with nothing outstanding", slice));
      end else begin
        check(probe_id[slice][0] == sl_probe_done_id[slice], $sformatf(
              "slice %0d: done for id %0d, expected %0d",
              slice,
              sl_probe_done_id[slice],
              probe_id[slice][0]
              ));
        check((probe_targets[slice][0] & ~probe_got[slice][0]) == '0, $sformatf(
              "slice %0d: probe done before every target had it", slice));
        if (cycle - probe_start[slice][0] > probe_latency_max) begin
          probe_latency_max = cycle - probe_start[slice][0];
        end
        probe_done_count++;
        void'(probe_line[slice].pop_front());
        void'(probe_id[slice].pop_front());
        void'(probe_targets[slice].pop_front());
        void'(probe_got[slice].pop_front());
        void'(probe_start[slice].pop_front());
      end
    end

    if (!(sl_probe_valid[slice] && !sl_probe_ready[slice]) && generate_on && ($urandom_range(
            99
        ) < probe_rate)) begin
      probe = '0;
      probe.line = random_line();
      probe.groups = group_mask_t'($urandom_range(1, 15));
      probe.skip_valid = $urandom_range(1);
      probe.skip_cu = cu_id_t'($urandom());
      probe.id = probe_next_id[slice];
      // An empty group mask is legal here too
      if ($urandom_range(31) == 0) probe.groups = '0;
      probe_next_id[slice] = probe_next_id[slice] + 1'b1;
      sl_probe_valid[slice] <= 1'b1;
      sl_probe[slice] <= probe;
    end
  endtask

  // Probe side: L1 invalidation queues
  task automatic l1_probe_side(int unsigned cu);
    int unsigned slice;
    int found;
    logic [NumSlice-1:0] credit = '0;
    if (l1_probe_valid[cu]) begin
      slice = l1_probe[cu].slice;
      if (slice >= NumSlice) begin
        fail($sformatf("CU %0d: probe from slice %0d", cu, slice));
      end else begin
        check(probe_occupancy[cu][slice] < InvPlaces, $sformatf(
              "CU %0d: probe from slice %0d without a credit", cu, slice));
        probe_occupancy[cu][slice]++;
        inv_queue[cu].push_back(slice);
        found = -1;
        for (int k = 0; k < probe_id[slice].size(); k++) begin
          if (found < 0 && probe_targets[slice][k][cu] && !probe_got[slice][k][cu]) found = k;
        end
        if (found < 0) begin
          fail($sformatf("CU %0d: probe from slice %0d not owed", cu, slice));
        end else begin
          check(probe_line[slice][found] == l1_probe[cu].line, $sformatf(
                "CU %0d: probe line from slice %0d wrong", cu, slice));
          probe_got[slice][found][cu] = 1'b1;
        end
      end
    end

    if (inv_queue[cu].size() != 0 && $urandom_range(99) < inv_drain_pct) begin
      slice = inv_queue[cu].pop_front();
      probe_occupancy[cu][slice]--;
      credit[slice] = 1'b1;
    end
    l1_probe_credit[cu] <= credit;
  endtask

  // Every rising edge: check what moved, then drive the next cycle
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int unsigned cu = 0; cu < NumCu; cu++) l1_request(cu);
      for (int unsigned slice = 0; slice < NumSlice; slice++) slice_request(slice);
      for (int unsigned slice = 0; slice < NumSlice; slice++) slice_response(slice);
      for (int unsigned cu = 0; cu < NumCu; cu++) l1_response(cu);
      for (int unsigned cu = 0; cu < NumCu; cu++) l1_probe_side(cu);
      for (int unsigned slice = 0; slice < NumSlice; slice++) slice_probe(slice);
      if (cycle > WatchdogCycles) begin
        fail("watchdog expired");
        finish_test();
      end
    end
  end

  function automatic int unsigned outstanding();
    int unsigned count = 0;
    for (int cu = 0; cu < NumCu; cu++) begin
      count += req_busy[cu];
      for (int c = 0; c < NumCtx; c++) begin
        for (int s = 0; s < NumSlice; s++) count += req_expect[cu][c][s].size();
      end
    end
    for (int s = 0; s < NumSlice; s++) begin
      count += rsp_busy[s] + sl_probe_valid[s] + probe_id[s].size();
      for (int cu = 0; cu < NumCu; cu++) count += rsp_expect[s][cu].size();
    end
    return count;
  endfunction

  task automatic drain(string name);
    int unsigned waited = 0;
    phase = PH_DRAIN;
    generate_on = 1'b0;
    stalled_ctx = -1;
    stall_rise_pct = 0;
    slice_ready_pct = 100;
    inv_drain_pct = 100;
    while (outstanding() != 0 && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    check(outstanding() == 0, $sformatf(
          "%s: %0d items still outstanding after drain", name, outstanding()));
    // Every credit must be back once the invalidation queues are empty
    repeat (4) @(posedge clk);
    for (int cu = 0; cu < NumCu; cu++) begin
      for (int s = 0; s < NumSlice; s++) begin
        check(probe_occupancy[cu][s] == 0, $sformatf("%s: invalidation queue not empty", name));
      end
    end
  endtask

  // Reset in mid-traffic: every model forgets what was in flight
  task automatic mid_traffic_reset();
    @(negedge clk);
    rst_n = 1'b0;
    l1_req_valid = '0;
    l1_probe_credit = '0;
    sl_req_ready = '0;
    sl_ctx_stall = '0;
    sl_rsp_valid = '0;
    sl_probe_valid = '0;
    for (int cu = 0; cu < NumCu; cu++) begin
      req_busy[cu] = 1'b0;
      cu_open[cu]  = 1'b0;
      inv_queue[cu].delete();
      for (int s = 0; s < NumSlice; s++) probe_occupancy[cu][s] = 0;
      for (int c = 0; c < NumCtx; c++) begin
        for (int s = 0; s < NumSlice; s++) req_expect[cu][c][s].delete();
      end
    end
    for (int s = 0; s < NumSlice; s++) begin
      rsp_busy[s]   = 1'b0;
      slice_open[s] = 1'b0;
      probe_line[s].delete();
      probe_id[s].delete();
      probe_targets[s].delete();
      probe_got[s].delete();
      probe_start[s].delete();
      for (int cu = 0; cu < NumCu; cu++) rsp_expect[s][cu].delete();
    end
    repeat (3) begin
      @(posedge clk);
      check(l1_req_ctx_ready == '0 && sl_rsp_ready == '0 && sl_probe_ready == '0,
            "ready high during reset");
      check(sl_req_valid == '0 && l1_rsp_valid == '0 && l1_probe_valid == '0 && sl_probe_done == '0,
            "valid high during reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic finish_test();
    $display("requests %0d, responses %0d, probes %0d", req_seen, rsp_seen, probe_done_count);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  endtask

  initial begin
    real rate;
    int unsigned window;
    int unsigned heavy;
    int unsigned light;

    cfg = '0;
    for (int c = 0; c < NumCtx; c++) cfg.ctx[c].weight = WeightW'(1 + (c % 4));
    l1_req_valid = '0;
    l1_req_flit = '0;
    l1_probe_credit = '0;
    sl_req_ready = '0;
    sl_ctx_stall = '0;
    sl_rsp_valid = '0;
    sl_rsp_flit = '0;
    sl_probe_valid = '0;
    sl_probe = '0;
    for (int cu = 0; cu < NumCu; cu++) begin
      req_busy[cu] = 1'b0;
      cu_open[cu]  = 1'b0;
      for (int s = 0; s < NumSlice; s++) probe_occupancy[cu][s] = 0;
    end
    for (int s = 0; s < NumSlice; s++) begin
      rsp_busy[s] = 1'b0;
      slice_open[s] = 1'b0;
      probe_next_id[s] = '0;
    end
    void'($urandom(32'd20261220));
    if ($test$plusargs("dump")) begin
      $dumpfile("tb_xbar.vcd");
      $dumpvars(0, tb_xbar);
    end

    // No ready while in reset
    repeat (5) begin
      @(posedge clk);
      check(l1_req_ctx_ready == '0 && sl_rsp_ready == '0 && sl_probe_ready == '0,
            "ready high during reset");
    end
    @(negedge clk);
    rst_n = 1'b1;

    // Mixed traffic on all three networks
    phase = PH_RANDOM;
    generate_on = 1'b1;
    req_rate = 60;
    rsp_rate = 60;
    probe_rate = 20;
    slice_ready_pct = 75;
    stall_rise_pct = 2;
    inv_drain_pct = 40;
    repeat (20000) @(posedge clk);
    drain("random");

    // Saturating reads from every L1 and read data from every slice
    phase = PH_THROUGHPUT;
    generate_on = 1'b1;
    reads_only = 1'b1;
    req_rate = 100;
    rsp_rate = 100;
    probe_rate = 0;
    repeat (500) @(posedge clk);
    req_delivered_window = 0;
    rsp_delivered_window = 0;
    window = 5000;
    repeat (window) @(posedge clk);
    rate = real'(req_delivered_window) / real'(window * NumSlice) / PortShare;
    $display("request flits per slice per cycle, as a share of the port limit: %0.3f", rate);
    // 85% of the read bandwidth needs 0.425 one-beat reads per slice per cycle
    check(rate >= 0.6, "request network too slow for the read bandwidth target");
    rate = real'(rsp_delivered_window) / real'(window * NumSlice) / PortShare;
    $display("response beats per slice per cycle, as a share of the port limit: %0.3f", rate);
    check(rate >= 0.85, "response network below 85% of 64 bytes per slice per cycle");
    reads_only = 1'b0;
    drain("throughput");

    // The same with one context on every L1, so each input queue is a plain FIFO
    phase = PH_THROUGHPUT;
    generate_on = 1'b1;
    reads_only = 1'b1;
    ctx_enable = 16'h0001;
    req_rate = 100;
    rsp_rate = 0;
    repeat (500) @(posedge clk);
    req_delivered_window = 0;
    repeat (window) @(posedge clk);
    rate = real'(req_delivered_window) / real'(window * NumSlice) / PortShare;
    $display("request flits per slice per cycle, one context: %0.3f", rate);
    check(rate >= 0.5, "request network too slow for the read bandwidth target, one context");
    reads_only = 1'b0;
    ctx_enable = '1;
    drain("one context");

    // One context held stalled at every slice must not block the others
    phase = PH_ISOLATION;
    generate_on = 1'b1;
    stalled_ctx = 5;
    pause_after_message = 1'b1;
    req_rate = 80;
    rsp_rate = 30;
    probe_rate = 10;
    slice_ready_pct = 90;
    stall_rise_pct = 0;
    repeat (200) @(posedge clk);
    req_other_window = 0;
    window = 5000;
    repeat (window) @(posedge clk);
    rate = real'(req_other_window) / real'(window * NumSlice) / PortShare;
    $display("other contexts' request flits per slice per cycle with ctx 5 stalled: %0.3f", rate);
    check(rate >= 0.3, "a stalled context holds up the others");
    pause_after_message = 1'b0;
    drain("isolation");

    // Probes with the request side blocked and the response side saturated
    phase = PH_PROBE;
    generate_on = 1'b1;
    req_rate = 100;
    rsp_rate = 100;
    probe_rate = 100;
    slice_ready_pct = 0;
    inv_drain_pct = 100;
    probe_latency_max = 0;
    repeat (3000) @(posedge clk);
    $display("longest probe latency with requests blocked: %0d cycles", probe_latency_max);
    // Every CU applies one probe per cycle and each slice has two probes in flight
    check(probe_latency_max <= 4 * NumSlice + 8, "probes wait on other traffic");
    drain("probe");

    // Weighted round-robin: contexts 0 (weight 1) and 3 (weight 4) saturate slice 0
    phase = PH_WEIGHT;
    for (int c = 0; c < NumCtx; c++) ctx_starts[c] = 0;
    weight_slice = 0;
    generate_on = 1'b1;
    reads_only = 1'b1;
    req_rate = 100;
    rsp_rate = 0;
    probe_rate = 0;
    ctx_enable = '0;
    ctx_enable[0] = 1'b1;
    ctx_enable[3] = 1'b1;
    repeat (4000) @(posedge clk);
    heavy = ctx_starts[3];
    light = ctx_starts[0];
    $display("starts at slice 0: ctx 3 (weight 4) %0d, ctx 0 (weight 1) %0d", heavy, light);
    // A single L1 cannot oversubscribe a slice, so weights only show with two or more
    if (NumCu >= 2) begin
      check(2 * heavy >= 5 * light && heavy <= 5 * light,
            "weights not followed at the slice output");
    end
    ctx_enable   = '1;
    reads_only   = 1'b0;
    weight_slice = -1;
    drain("weight");

    // Reset under traffic, with traffic offered from the first cycle after it
    phase = PH_MID_RESET;
    generate_on = 1'b1;
    req_rate = 70;
    rsp_rate = 70;
    probe_rate = 30;
    slice_ready_pct = 80;
    stall_rise_pct = 2;
    inv_drain_pct = 50;
    repeat (1500) @(posedge clk);
    mid_traffic_reset();
    repeat (3000) @(posedge clk);
    drain("reset");

    finish_test();
  end

endmodule
