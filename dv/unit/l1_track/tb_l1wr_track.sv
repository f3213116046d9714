// Unit testbench for tg_l1wr_track: random records, lines and releases against per-context queues
module tb_l1wr_track;
  import tg_pkg::*;

  localparam int unsigned GenW = 2;
  localparam int unsigned FifoCountW = $clog2(WtFifoDepth + 1);
  localparam int unsigned RecordW = 1 + GenW + WcIdxW;
  localparam int unsigned WalkBound = NumCtx;
  localparam int unsigned WalkWaitW = $clog2(WalkBound + 2);
  localparam int NumCycles = 200000;

  typedef logic [RecordW-1:0] record_t;

  logic clk_i;
  logic rst_ni;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  logic push_valid;
  ctx_t push_ctx;
  logic [WcIdxW-1:0] push_idx;
  logic [GenW-1:0] push_gen;
  logic [NumCtx-1:0][FifoCountW-1:0] count;
  logic [WcLines-1:0] live;
  logic [WcLines-1:0] pending;
  ctx_t [WcLines-1:0] entry_ctx;
  logic [WcLines-1:0][GenW-1:0] entry_gen;
  ctx_mask_t evict;
  logic pend_valid;
  logic [WcIdxW-1:0] pend_idx;
  logic pend_rel;
  ctx_mask_t marker_req;
  ctx_mask_t marker_placed;
  ctx_mask_t lines_done;

  tg_l1wr_track #(
      .GenW(GenW)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_valid_i   (push_valid),
      .push_ctx_i     (push_ctx),
      .push_idx_i     (push_idx),
      .push_gen_i     (push_gen),
      .count_o        (count),
      .live_i         (live),
      .pending_i      (pending),
      .entry_ctx_i    (entry_ctx),
      .entry_gen_i    (entry_gen),
      .evict_i        (evict),
      .pend_valid_o   (pend_valid),
      .pend_idx_o     (pend_idx),
      .pend_rel_o     (pend_rel),
      .marker_req_i   (marker_req),
      .marker_placed_o(marker_placed),
      .lines_done_o   (lines_done)
  );

  // Record written and record leaving
  logic write_any;
  ctx_t write_ctx;
  record_t write_record;
  logic popped;
  ctx_t popped_ctx;
  record_t popped_record;
  logic popped_marker;
  logic [WcIdxW-1:0] popped_idx;
  logic [GenW-1:0] popped_gen;
  logic popped_live;

  always_comb begin
    write_ctx = push_ctx;
    if (!push_valid) begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        if (marker_placed[ctx]) begin
          write_ctx = ctx_t'(ctx);
        end
      end
    end
  end

  assign write_any = push_valid || marker_placed != '0;
  assign write_record = push_valid ? {1'b0, push_gen, push_idx} : {1'b1, GenW'(0), WcIdxW'(0)};
  assign popped = dut.pop;
  assign popped_ctx = dut.rd_ctx_q;
  assign popped_record = dut.ram_rdata;
  assign {popped_marker, popped_gen, popped_idx} = popped_record;
  assign popped_live = live[popped_idx] && entry_ctx[popped_idx] == popped_ctx &&
      entry_gen[popped_idx] == popped_gen;

  // Reference queues, one per context
  record_t model_q[NumCtx][WtFifoDepth];
  int unsigned model_head_q[NumCtx];
  int unsigned model_size_q[NumCtx];
  record_t model_front[NumCtx];

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      model_front[ctx] = model_q[ctx][model_head_q[ctx]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        model_head_q[ctx] <= 0;
        model_size_q[ctx] <= 0;
      end
    end else begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        int unsigned size;
        int unsigned head;
        size = model_size_q[ctx];
        head = model_head_q[ctx];
        if (popped && popped_ctx == ctx_t'(ctx) && size != 0) begin
          head = (head + 1) % WtFifoDepth;
          size--;
        end
        if (write_any && write_ctx == ctx_t'(ctx) && size < WtFifoDepth) begin
          model_q[ctx][(head+size)%WtFifoDepth] <= write_record;
          size++;
        end
        model_head_q[ctx] <= head;
        model_size_q[ctx] <= size;
      end
    end
  end

  // Release markers from placement to lines done, and the lines each waits for
  ctx_mask_t marker_busy_q;
  ctx_mask_t flushing_q;
  ctx_mask_t flush_started_q;
  logic [NumCtx-1:0][WcLines-1:0] waiting_q;
  logic [NumCtx-1:0][WalkWaitW-1:0] walk_wait_q;
  ctx_mask_t pop_ctx;
  ctx_mask_t marker_pop;
  ctx_mask_t empty;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      pop_ctx[ctx] = popped && popped_ctx == ctx_t'(ctx);
      marker_pop[ctx] = pop_ctx[ctx] && popped_marker;
      empty[ctx] = model_size_q[ctx] == 0;
    end
  end

  tg_l1wr_track_markers #(
      .WalkBound(WalkBound)
  ) u_markers (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .marker_placed_i(marker_placed),
      .lines_done_i   (lines_done),
      .pop_i          (pop_ctx),
      .marker_pop_i   (marker_pop),
      .empty_i        (empty),
      .pending_i      (pending),
      .entry_ctx_i    (entry_ctx),
      .marker_busy_o  (marker_busy_q),
      .flushing_o     (flushing_q),
      .flush_started_o(flush_started_q),
      .waiting_o      (waiting_q),
      .walk_wait_o    (walk_wait_q)
  );

  // Checks
  `include "tb_checks.svh"

  // Write-cache lines: a pushed line becomes live and pending for its context
  task automatic drive_lines();
    for (int unsigned entry = 0; entry < WcLines; entry++) begin
      if (pending[entry] && $urandom_range(99) < 3) begin
        pending[entry] = 1'b0;
      end
      if (live[entry] && !pending[entry] && $urandom_range(99) < 2) begin
        live[entry] = 1'b0;
      end
    end
  endtask

  int unsigned pops;
  int unsigned handed_out;
  int unsigned dropped;
  int unsigned markers_done;
  int unsigned full_cycles;
  int unsigned wrapped_pops;
  int unsigned walk_wait_max;
  int unsigned pops_per_ctx  [NumCtx];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pops <= 0;
      handed_out <= 0;
      dropped <= 0;
      markers_done <= 0;
      full_cycles <= 0;
      wrapped_pops <= 0;
      walk_wait_max <= 0;
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) pops_per_ctx[ctx] <= 0;
    end else begin
      if (popped) begin
        pops <= pops + 1;
        pops_per_ctx[popped_ctx] <= pops_per_ctx[popped_ctx] + 1;
        if (pops_per_ctx[popped_ctx] >= WtFifoDepth) wrapped_pops <= wrapped_pops + 1;
      end
      if (pend_valid) handed_out <= handed_out + 1;
      if (popped && !popped_marker && !popped_live) dropped <= dropped + 1;
      markers_done <= markers_done + $countones(lines_done);
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        if (int'(count[ctx]) == WtFifoDepth) full_cycles <= full_cycles + 1;
        if (int'(walk_wait_q[ctx]) > walk_wait_max) walk_wait_max <= int'(walk_wait_q[ctx]);
      end
    end
  end

  initial begin
    rst_ni = 1'b0;
    push_valid = 1'b0;
    push_ctx = '0;
    push_idx = '0;
    push_gen = '0;
    live = '0;
    pending = '0;
    entry_ctx = '0;
    entry_gen = '0;
    evict = '0;
    marker_req = '0;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;

    for (int cycle = 0; cycle < NumCycles; cycle++) begin
      int unsigned busy_percent;
      @(negedge clk_i);

      // Long phases of few releases let the FIFOs fill
      busy_percent = ((cycle / 5000) % 2 == 0) ? 1 : 10;
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        if (marker_placed[ctx]) begin
          marker_req[ctx] = 1'b0;
        end
      end
      drive_lines();
      evict = '0;
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        if (!marker_req[ctx] && $urandom_range(999) < busy_percent) marker_req[ctx] = 1'b1;
        if ($urandom_range(999) < busy_percent) evict[ctx] = 1'b1;
      end

      // The write cache keeps one place for the marker
      push_valid = $urandom_range(99) < 60;
      push_ctx = ctx_t'(($urandom_range(99) < 70) ? $urandom_range(3) : $urandom_range(NumCtx - 1));
      push_idx = WcIdxW'($urandom);
      push_gen = GenW'($urandom);
      if (int'(count[push_ctx]) >= WtFifoDepth - 1) push_valid = 1'b0;

      @(posedge clk_i);
      #1;
      if (push_valid) begin
        live[push_idx] = 1'b1;
        pending[push_idx] = 1'b1;
        entry_ctx[push_idx] = push_ctx;
        entry_gen[push_idx] = push_gen;
      end
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        check(int'(count[ctx]) == model_size_q[ctx], $sformatf(
              "context %0d count %0d with %0d records", ctx, count[ctx], model_size_q[ctx]));
      end
    end

    $display("%0d pops, %0d lines handed out, %0d dropped, %0d markers done", pops, handed_out,
             dropped, markers_done);
    $display("%0d full cycles, %0d pops past the first wrap, longest release wait %0d cycles",
             full_cycles, wrapped_pops, walk_wait_max);
    check(pops > 10000, "coverage: pops");
    check(handed_out > 1000, "coverage: lines handed out");
    check(dropped > 1000, "coverage: records of lines gone");
    check(markers_done > 500, "coverage: markers done");
    check(full_cycles > 100, "coverage: cycles with a full FIFO");
    check(wrapped_pops > 1000, "coverage: pops past pointer wrap-around");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_l1wr_track failed");
    $finish;
  end

  // Concurrent forms of the formal properties
  TrackTwinOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) popped |->
      model_size_q[popped_ctx] != 0 && popped_record == model_front[popped_ctx]);
  TrackTwinReadAtHead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dut.rd_valid_q |->
      dut.rd_ptr_q == dut.head_q[dut.rd_ctx_q]);
  TrackTwinLiveHandedOut :
  assert property (@(posedge clk_i) disable iff (!rst_ni) popped && !popped_marker && popped_live
      |-> pend_valid && pend_idx == popped_idx);
  TrackTwinPendOnlyPopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_valid |->
      popped && !popped_marker && pend_idx == popped_idx);
  TrackTwinMarkerAlone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid |-> marker_placed == '0);
  TrackTwinMarkerOneHot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(marker_placed));
  TrackTwinMarkerRequested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (marker_placed & ~marker_req) == '0);

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx
    TrackTwinCountExact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        int'(count[ctx]) == model_size_q[ctx] && model_size_q[ctx] <= WtFifoDepth);
    TrackTwinMarkerOnce :
    assert property (@(posedge clk_i) disable iff (!rst_ni) marker_placed[ctx] |->
        !marker_busy_q[ctx] || lines_done[ctx]);
    TrackTwinMarkerPopPlaced :
    assert property (@(posedge clk_i) disable iff (!rst_ni) marker_pop[ctx] |->
        marker_busy_q[ctx] && !flushing_q[ctx]);
    TrackTwinDoneExact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lines_done[ctx] == (flushing_q[ctx] && flush_started_q[ctx] && waiting_q[ctx] == '0));
    TrackTwinWalkProgress :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        walk_wait_q[ctx] <= WalkWaitW'(WalkBound));
  end

endmodule
