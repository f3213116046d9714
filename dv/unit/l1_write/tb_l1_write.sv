// Unit testbench for tg_l1_write: write cache, tracking FIFO and synchronization
module tb_l1_write;
  import tg_pkg::*;

  localparam int NumTestCtx = 4;
  localparam int NumTestLines = 24;
  localparam int NumTestWaves = 32;
  localparam int RandomCycles = 60000;
  localparam int FocusCycles = 10000;
  localparam int DirectedLines = 8;
  localparam int DirectedAckDelay = 20;
  localparam int DirectedReleaseBound = 60;
  localparam int WatchdogCycles = 200000;
  localparam int SyncBound = 4000;
  localparam int CuIndex = 5;
  localparam line_addr_t LineBase = line_addr_t'('h5000);

  // Lines each context stores to. Context 0 alone drives the first phase and
  // reaches its cap. Context 3 drives the second phase and never releases
  // before the end, so its FIFO fills with records of lines already written.
  localparam int LinePool[NumTestCtx] = '{24, 12, 6, 3};

  logic clk_i;
  logic rst_ni;
  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // DUT ports
  logic wc_req_valid, wc_req_ready, wc_rsp_valid;
  wc_req_t wc_req;
  wc_rsp_t wc_rsp;
  ctx_mask_t wt_busy;
  logic wt_start_valid;
  line_addr_t wt_start_line;
  logic wt_flit_valid, wt_flit_ready;
  ctx_t wt_start_ctx;
  ctx_mask_t store_room;
  req_flit_t wt_flit;
  logic sync_req_valid, sync_req_ready, sync_done_valid;
  sync_req_t sync_req;
  sync_done_t sync_done;
  logic wr_issue_valid;
  wr_issue_t wr_issue;
  epoch_t [NumCtx-1:0] open_epoch;
  logic wr_ack_valid;
  wr_ack_t wr_ack;
  logic [L1MissEntries-1:0] miss_busy, miss_free;
  ctx_t [L1MissEntries-1:0] miss_ctx;
  logic [InvCountW-1:0] inv_enq, inv_deq;
  logic atomic_done_valid;
  wave_t atomic_done_wave;
  rel_evt_t rel_evt;
  cfg_t cfg;

  ctx_mask_t write_busy;

  tg_l1_write #(
      .NumSlice(2)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cu_id_i          (cu_id_t'(CuIndex)),
      .cfg_i            (cfg),
      .wc_req_valid_i   (wc_req_valid),
      .wc_req_ready_o   (wc_req_ready),
      .wc_req_i         (wc_req),
      .wc_system_i      (1'b0),
      .wc_rel_i         (wc_req.through),
      .wc_rsp_valid_o   (wc_rsp_valid),
      .wc_rsp_o         (wc_rsp),
      .wt_busy_o        (wt_busy),
      .wt_start_valid_o (wt_start_valid),
      .wt_start_line_o  (wt_start_line),
      .wt_start_ctx_o   (wt_start_ctx),
      .promise_valid_i  (1'b0),
      .promise_ctx_i    ('0),
      .evict_req_i      ('0),
      .store_room_o     (store_room),
      .wt_room_i        ('1),
      .wt_flit_valid_o  (wt_flit_valid),
      .wt_flit_ready_i  (wt_flit_ready),
      .wt_flit_o        (wt_flit),
      .sync_req_valid_i (sync_req_valid),
      .sync_req_ready_o (sync_req_ready),
      .sync_req_i       (sync_req),
      .sync_done_valid_o(sync_done_valid),
      .sync_done_o      (sync_done),
      .wr_issue_valid_i (wr_issue_valid),
      .wr_issue_i       (wr_issue),
      .open_epoch_o     (open_epoch),
      .wr_ack_valid_i   (wr_ack_valid),
      .wr_ack_i         (wr_ack),
      .miss_busy_i      (miss_busy),
      .miss_ctx_i       (miss_ctx),
      .miss_free_i      (miss_free),
      .atomic_done_valid_i(atomic_done_valid),
      .atomic_done_wave_i (atomic_done_wave),
      .inv_enq_count_i  (inv_enq),
      .inv_deq_count_i  (inv_deq),
      .range_flush_valid_i(1'b0),
      .range_flush_ctx_i  ('0),
      .range_flush_done_o (),
      .rel_evt_o        (rel_evt),
      .ctx_busy_o       (write_busy)
  );

  // Checks
  localparam int unsigned FailLimit = 1000;
  int unsigned passed;
  int unsigned failed;
  int cycle;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) $display("FAIL cycle %0d: %s", cycle, what);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
      // A broken design fails thousands of byte checks, so stop early
      if (failed == FailLimit) begin
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "tb_l1_write stopped at %0d failed checks", FailLimit);
      end
    end
  endfunction

  // Reference model of stores: latest value and sequence number per byte
  byte unsigned model_val[NumTestCtx][NumTestLines][LineBytes];
  int model_seq[NumTestCtx][NumTestLines][LineBytes];
  int acked_seq[NumTestLines][LineBytes];
  byte unsigned sent_val[NumTestLines][LineBytes];
  int sent_seq[NumTestLines][LineBytes];
  int store_seq;

  function automatic line_addr_t line_of(int index);
    return LineBase + line_addr_t'(index);
  endfunction

  function automatic int index_of(line_addr_t line);
    return int'(line - LineBase);
  endfunction

  // A byte belongs to the context that owns its word, so contexts never
  // store to the same byte and the final image is defined.
  function automatic int owner_of(int byte_index);
    return (byte_index / 4) % NumTestCtx;
  endfunction

  // Expected write-cache responses
  class WcExpect;
    int due;
    int accept_cycle;
    wc_op_e op;
    int ctx;
    int index;
    byte unsigned val[LineBytes];
    int seq[LineBytes];
    bit flushed;
  endclass
  WcExpect wc_expect[$];

  // Write-through issues, matched to WRITE messages in order
  class WtIssue;
    int issue_cycle;
    int index;
    byte unsigned val[NumTestCtx][LineBytes];
    int seq[NumTestCtx][LineBytes];
    epoch_t epoch[NumTestCtx];
    int ctx;
    line_mask_t mask;
  endclass
  WtIssue wt_issued[$];
  int wt_count;
  int arrived_seq[NumTestCtx][NumTestLines][LineBytes];

  // Bytes a lookup did not return, to be covered by an earlier write-through
  class Missing;
    int ctx;
    int index;
    int byte_index;
    int seq;
    int lookup_cycle;
    bit flushed;
  endclass
  Missing missing[$];

  // Last atomic write-through request of each context and line, and the last
  // write-through start of each line. A line asked for is hidden from lookups
  // until its write-through starts.
  int flushed_at[NumTestCtx][NumTestLines];
  int started_at[NumTestCtx][NumTestLines];

  // Acknowledgments waiting to be sent
  class Ack;
    int due;
    int ctx;
    epoch_t epoch;
    int index;
    int atomic_id;
    int seq[LineBytes];
    line_mask_t mask;
  endclass
  Ack acks[$];
  Ack ack_sent;
  bit atomic_acked[int];
  int atomic_ctx[int];
  int atomic_count;

  // Synchronization expectations
  class SyncExpect;
    int accept_cycle;
    sync_req_t req;
    bit device;
    int rel_index[$];
    int rel_byte[$];
    int rel_seq[$];
    int atomics[$];
    logic [L1MissEntries-1:0] reads;
    int read_gen[L1MissEntries];
    int atomic_waves[$];
    int atomic_gen[$];
    logic [InvCountW-1:0] inv_target;
  endclass
  SyncExpect sync_expect[NumWave];
  int span_start[NumWave];
  bit span_open[NumWave];
  int rel_evt_latency;
  int rel_evt_ctx;
  int syncs_done;
  int releases_done;

  // Atomics with rel: open from the acceptance of their release step until
  // their last beat, which the driver signals some cycles after completion
  bit atomic_open[NumWave];
  int atomic_ctx_of[NumWave];
  int atomic_gen[NumWave];
  int atomic_due[NumWave];
  int drains_behind_atomics;
  int empty_atomics;
  int atomic_waits_checked;

  // Miss entries and invalidation queue
  bit miss_busy_model[L1MissEntries];
  int miss_ctx_model[L1MissEntries];
  int miss_gen[L1MissEntries];

  // Driver state
  bit wc_accepted;
  bit sync_accepted;
  bit random_phase;
  bit final_phase;
  bit directed_phase;
  bit directed_sync;
  wc_req_t script[$];
  int directed_beats;
  int directed_first_beat;
  int directed_last_beat;
  bit force_request;
  int final_next_ctx;
  int flit_beat;
  req_flit_t flit_beat0;
  int through_cycle[NumTestCtx];

  function automatic wc_req_t random_wc_req();
    wc_req_t req;
    int ctx;
    int pick;
    req = '0;
    ctx = $urandom_range(NumTestCtx - 1);
    if (cycle < FocusCycles && $urandom_range(4) != 0) begin
      ctx = 0;
    end else if (cycle < 2 * FocusCycles && $urandom_range(4) != 0) begin
      ctx = 3;
    end
    pick = $urandom_range(99);
    if (pick < 40) begin
      req.op = WC_LOOKUP;
    end else if (pick < ((ctx == 3) ? 70 : 92)) begin
      req.op = WC_STORE;
    end else begin
      req.op = WC_WRITE_THROUGH;
    end
    req.ctx  = ctx_t'(ctx);
    req.line = line_of($urandom_range(LinePool[ctx] - 1));
    for (int word = 0; word < LineWords; word++) begin
      if ((word % NumTestCtx == ctx) && ($urandom_range(2) == 0)) begin
        req.mask[4*word+:4] = 4'hf;
      end
    end
    if (req.mask == '0) begin
      req.mask[4*ctx+:4] = 4'hf;
    end
    if (req.op == WC_LOOKUP) begin
      req.mask = '1;
    end
    for (int chunk = 0; chunk < LineBits / 32; chunk++) begin
      req.data[32*chunk+:32] = $urandom();
    end
    req.through = (req.op == WC_STORE) && ($urandom_range(19) == 0);
    return req;
  endfunction

  function automatic sync_req_t random_sync_req(int wave);
    sync_req_t req;
    int pick;
    req = '0;
    req.wave = wave_t'(wave);
    req.ctx = ctx_t'(wave % NumTestCtx);
    req.tag = instr_tag_t'($urandom());
    pick = $urandom_range(9);
    req.scope = (pick == 0) ? SCOPE_WAVEFRONT : (pick == 1) ? SCOPE_WORKGROUP :
        (pick == 2) ? SCOPE_SYSTEM : SCOPE_DEVICE;
    req.rel = (wave % NumTestCtx != 3) && ($urandom_range(9) < 7);
    req.drain_reads = ($urandom_range(2) == 0);
    req.acq = ($urandom_range(2) == 0);
    req.last = ($urandom_range(1) == 0);
    req.op = req.rel ? OP_STORE : OP_FENCE;
    // An atomic's release step, as the coalescer sends it. One without
    // lanes is answered like a fence and has no last beat to wait for.
    if (req.rel && $urandom_range(2) == 0) begin
      req.op = OP_ATOMIC;
      req.drain_reads = 1'b1;
      req.last = ($urandom_range(7) == 0);
      req.acq = req.last && ($urandom_range(1) == 0);
    end
    return req;
  endfunction

  // Monitor: everything sampled at the clock edge
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycle <= cycle + 1;
      wc_accepted   = 1'b0;
      sync_accepted = 1'b0;

      // Write-through start, before this edge's store joins the model
      if (wt_start_valid) begin
        WtIssue issue;
        issue = new();
        issue.issue_cycle = cycle;
        issue.index = index_of(wt_start_line);
        check(issue.index >= 0 && issue.index < NumTestLines, "write-through of a known line");
        if (issue.index >= 0 && issue.index < NumTestLines && int'(wt_start_ctx) < NumTestCtx)
          started_at[int'(wt_start_ctx)][issue.index] = cycle;
        for (int ctx = 0; ctx < NumTestCtx; ctx++) begin
          issue.epoch[ctx] = open_epoch[ctx];
          for (int b = 0; b < LineBytes; b++) begin
            issue.val[ctx][b] = model_val[ctx][issue.index][b];
            issue.seq[ctx][b] = model_seq[ctx][issue.index][b];
          end
        end
        wt_issued.push_back(issue);
      end

      // Write-cache responses
      if (wc_rsp_valid) begin
        check(wc_expect.size() > 0, "response without request");
        if (wc_expect.size() > 0) begin
          WcExpect expect_rsp;
          expect_rsp = wc_expect.pop_front();
          check(expect_rsp.due == cycle, "response exactly two cycles after acceptance");
          if (expect_rsp.op == WC_LOOKUP) begin
            check((wc_rsp.mask == '0) || wc_rsp.hit, "lookup with dirty bytes reports hit");
            for (int b = 0; b < LineBytes; b++) begin
              if (wc_rsp.mask[b]) begin
                check(owner_of(b) == expect_rsp.ctx, "lookup returns only own bytes");
                check(wc_rsp.data[8*b+:8] == expect_rsp.val[b], $sformatf(
                      "lookup data ctx %0d line %0d byte %0d: got %02x expected %02x",
                      expect_rsp.ctx,
                      expect_rsp.index,
                      b,
                      wc_rsp.data[8*b+:8],
                      expect_rsp.val[b]
                      ));
              end else if (expect_rsp.seq[b] != 0 &&
                           arrived_seq[expect_rsp.ctx][expect_rsp.index][b] < expect_rsp.seq[b])
              begin
                // Not yet seen on its way out; a write-through started no later
                // than the lookup must carry it.
                Missing item;
                item = new();
                item.ctx = expect_rsp.ctx;
                item.index = expect_rsp.index;
                item.byte_index = b;
                item.seq = expect_rsp.seq[b];
                item.lookup_cycle = expect_rsp.accept_cycle;
                item.flushed = expect_rsp.flushed;
                missing.push_back(item);
              end
            end
          end
        end
      end else begin
        check(wc_expect.size() == 0 || wc_expect[0].due != cycle, "response missing");
      end

      // Write-cache acceptance
      if (wc_req_valid && wc_req_ready) begin
        WcExpect expect_rsp;
        int index;
        int ctx;
        wc_accepted = 1'b1;
        ctx = int'(wc_req.ctx);
        index = index_of(wc_req.line);
        expect_rsp = new();
        expect_rsp.due = cycle + 2;
        expect_rsp.accept_cycle = cycle;
        expect_rsp.flushed = flushed_at[ctx][index] >= 0 && flushed_at[ctx][index] > started_at[ctx][index];
        if (wc_req.op == WC_WRITE_THROUGH && wc_req.mask != '0) flushed_at[ctx][index] = cycle;
        expect_rsp.op = wc_req.op;
        expect_rsp.ctx = ctx;
        expect_rsp.index = index;
        for (int b = 0; b < LineBytes; b++) begin
          expect_rsp.val[b] = model_val[ctx][index][b];
          expect_rsp.seq[b] = model_seq[ctx][index][b];
        end
        wc_expect.push_back(expect_rsp);
        if (wc_req.op == WC_STORE) begin
          store_seq++;
          for (int b = 0; b < LineBytes; b++) begin
            if (wc_req.mask[b]) begin
              model_val[ctx][index][b] = wc_req.data[8*b+:8];
              model_seq[ctx][index][b] = store_seq;
            end
          end
        end
        if (wc_req.op == WC_WRITE_THROUGH || (wc_req.op == WC_STORE && wc_req.through)) begin
          through_cycle[ctx] = cycle + 1;
        end
      end
      for (int ctx = 0; ctx < NumTestCtx; ctx++) begin
        if (through_cycle[ctx] == cycle) begin
          check(wt_busy[ctx], "wt_busy rises the cycle after a write-through request");
        end
      end

      // WRITE beats
      if (wt_flit_valid && wt_flit_ready) begin
        check(wt_busy[wt_flit.hdr.ctx], "wt_busy high while a write-through is on its way");
        check(wt_flit.hdr.kind == REQ_WRITE && wt_flit.hdr.src == cu_id_t'(CuIndex),
              "WRITE header");
        check(int'(wt_flit.hdr.beat) == flit_beat && wt_flit.hdr.last == (flit_beat == 1),
              "WRITE beat numbering");
        if (flit_beat == 0) begin
          if (directed_phase && directed_beats == 0) directed_first_beat = cycle;
          flit_beat0 = wt_flit;
          flit_beat  = 1;
        end else begin
          WtIssue issue;
          Ack ack;
          int ctx;
          line_mask_t mask;
          flit_beat = 0;
          check(
              flit_beat0.hdr.ctx == wt_flit.hdr.ctx && flit_beat0.hdr.line == wt_flit.hdr.line
                && flit_beat0.hdr.epoch == wt_flit.hdr.epoch,
              "both beats of one line");
          check(wt_issued.size() > 0, "WRITE message after a write-through start");
          if (wt_issued.size() > 0) begin
            issue = wt_issued.pop_front();
            ctx   = int'(wt_flit.hdr.ctx);
            mask  = {wt_flit.mask, flit_beat0.mask};
            check(issue.index == index_of(wt_flit.hdr.line), "WRITE messages in start order");
            check(ctx < NumTestCtx, "WRITE of a known context");
            check(wt_flit.hdr.epoch == issue.epoch[ctx], "WRITE stamped with the open epoch");
            check(mask != '0, "WRITE carries bytes");
            ack = new();
            ack.due = cycle + (directed_phase ? DirectedAckDelay : $urandom_range(4, 80));
            if (directed_phase) begin
              directed_beats += 2;
              directed_last_beat = cycle;
            end
            ack.ctx = ctx;
            ack.epoch = wt_flit.hdr.epoch;
            ack.index = issue.index;
            ack.atomic_id = -1;
            ack.mask = mask;
            issue.ctx = ctx;
            issue.mask = mask;
            for (int b = 0; b < LineBytes; b++) begin
              byte unsigned value;
              value = (b < BeatBytes) ? flit_beat0.data[8*b+:8] : wt_flit.data[8*(b-BeatBytes)+:8];
              ack.seq[b] = 0;
              if (mask[b]) begin
                check(owner_of(b) == ctx, "WRITE carries only own bytes");
                check(issue.seq[ctx][b] != 0, "WRITE byte was stored");
                check(value == issue.val[ctx][b], $sformatf(
                      "WRITE data ctx %0d line %0d byte %0d: got %02x expected %02x",
                      ctx,
                      issue.index,
                      b,
                      value,
                      issue.val[ctx][b]
                      ));
                check(issue.seq[ctx][b] >= sent_seq[issue.index][b], "WRITE never goes backwards");
                sent_val[issue.index][b] = value;
                sent_seq[issue.index][b] = issue.seq[ctx][b];
                ack.seq[b] = issue.seq[ctx][b];
              end
            end
            for (int b = 0; b < LineBytes; b++) begin
              if (mask[b] && issue.seq[ctx][b] > arrived_seq[ctx][issue.index][b]) begin
                arrived_seq[ctx][issue.index][b] = issue.seq[ctx][b];
              end
            end
            for (int k = missing.size() - 1; k >= 0; k--) begin
              if (missing[k].ctx == ctx && missing[k].index == issue.index &&
                  (missing[k].lookup_cycle >= issue.issue_cycle || missing[k].flushed) &&
                  mask[missing[k].byte_index] &&
                  issue.seq[ctx][missing[k].byte_index] >= missing[k].seq) begin
                missing.delete(k);
              end
            end
            wt_count++;
            acks.push_back(ack);
          end
        end
      end

      // Synchronization completion, before this edge's acknowledgment
      if (!sync_done_valid) check(!rel_evt.valid, "no release event without a completion");
      if (sync_done_valid) begin
        int wave;
        SyncExpect item;
        wave = int'(sync_done.wave);
        item = sync_expect[wave];
        check(item != null, "completion of an outstanding request");
        if (item != null) begin
          check(
              sync_done.ctx == item.req.ctx && sync_done.op == item.req.op &&
                sync_done.tag == item.req.tag && sync_done.last == item.req.last &&
                !sync_done.err,
              "completion echoes the request");
          check(cycle - item.accept_cycle < SyncBound, "synchronization within its bound");
          if (!item.device) begin
            check(cycle - item.accept_cycle <= 4, "wavefront and workgroup scope complete at once");
          end
          for (int k = 0; k < item.rel_index.size(); k++) begin
            check(acked_seq[item.rel_index[k]][item.rel_byte[k]] >= item.rel_seq[k], $sformatf(
                  "release ctx %0d: line %0d byte %0d not acknowledged",
                  item.req.ctx,
                  item.rel_index[k],
                  item.rel_byte[k]
                  ));
          end
          foreach (item.atomics[k]) begin
            check(atomic_acked[item.atomics[k]], "release waits for earlier atomics");
          end
          foreach (item.atomic_waves[k]) begin
            check(atomic_gen[item.atomic_waves[k]] != item.atomic_gen[k], $sformatf(
                  "read drain of wave %0d waits for the atomic with rel of wave %0d", wave,
                  item.atomic_waves[k]));
            atomic_waits_checked++;
          end
          if (item.req.op == OP_ATOMIC && !item.req.last) atomic_due[wave] = cycle + $urandom_range(2, 60);
          for (int entry = 0; entry < L1MissEntries; entry++) begin
            if (item.reads[entry]) begin
              check(miss_gen[entry] != item.read_gen[entry], "read drain waits for its misses");
            end
          end
          if (item.device && item.req.acq) begin
            logic [InvCountW-1:0] distance;
            distance = item.inv_target - inv_deq;
            check(distance == 0 || distance[InvCountW-1], "acquire waits for the queue");
          end
          if (item.device && item.req.rel && item.req.last) begin
            rel_evt_ctx = int'(item.req.ctx);
            rel_evt_latency = cycle - span_start[wave];
            check(rel_evt.valid, "release event with a release completion");
            check(
                int'(rel_evt.ctx) == rel_evt_ctx && int'(rel_evt.latency) == rel_evt_latency &&
                      rel_evt.system == (item.req.scope == SCOPE_SYSTEM),
                $sformatf("release event latency %0d expected %0d", rel_evt.latency, rel_evt_latency
                ));
            span_open[wave] = 1'b0;
          end else begin
            check(!rel_evt.valid, "no release event for this completion");
          end
          if (item.device && item.req.rel) begin
            releases_done++;
          end
          syncs_done++;
          sync_expect[wave] = null;
        end
      end

      // Synchronization acceptance, after this edge's stores
      if (sync_req_valid && sync_req_ready) begin
        SyncExpect item;
        int ctx;
        sync_accepted = 1'b1;
        ctx = int'(sync_req.ctx);
        item = new();
        item.accept_cycle = cycle;
        item.req = sync_req;
        item.device = (sync_req.scope == SCOPE_DEVICE) || (sync_req.scope == SCOPE_SYSTEM);
        check(sync_expect[sync_req.wave] == null, "one request per wavefront");
        if (item.device && sync_req.rel) begin
          for (int index = 0; index < NumTestLines; index++) begin
            for (int b = 0; b < LineBytes; b++) begin
              if (model_seq[ctx][index][b] != 0) begin
                item.rel_index.push_back(index);
                item.rel_byte.push_back(b);
                item.rel_seq.push_back(model_seq[ctx][index][b]);
              end
            end
          end
          foreach (atomic_ctx[id]) begin
            if (atomic_ctx[id] == ctx && !atomic_acked[id]) begin
              item.atomics.push_back(id);
            end
          end
          if (!span_open[sync_req.wave]) begin
            span_open[sync_req.wave]  = 1'b1;
            span_start[sync_req.wave] = cycle;
          end
        end
        item.reads = '0;
        if (item.device && sync_req.drain_reads) begin
          for (int entry = 0; entry < L1MissEntries; entry++) begin
            if (miss_busy[entry] && miss_ctx[entry] == sync_req.ctx && !miss_free[entry]) begin
              item.reads[entry] = 1'b1;
              item.read_gen[entry] = miss_gen[entry];
            end
          end
        end
        if (item.device && sync_req.drain_reads) begin
          for (int other = 0; other < NumWave; other++) begin
            if (atomic_open[other] && atomic_ctx_of[other] == ctx) begin
              item.atomic_waves.push_back(other);
              item.atomic_gen.push_back(atomic_gen[other]);
            end
          end
          if (item.atomic_waves.size() != 0) drains_behind_atomics++;
        end
        if (sync_req.op == OP_ATOMIC && sync_req.last) empty_atomics++;
        if (sync_req.op == OP_ATOMIC && !sync_req.last) begin
          check(!atomic_open[sync_req.wave], "one atomic with rel per wavefront");
          atomic_open[sync_req.wave] = 1'b1;
          atomic_ctx_of[sync_req.wave] = ctx;
          atomic_due[sync_req.wave] = -1;
        end
        item.inv_target = inv_enq;
        sync_expect[sync_req.wave] = item;
      end

      // Atomics issued by the pipeline
      if (wr_issue_valid) begin
        Ack ack;
        check(wr_issue.epoch == open_epoch[wr_issue.ctx], "atomic stamped with the open epoch");
        ack = new();
        ack.due = cycle + $urandom_range(4, 120);
        ack.ctx = int'(wr_issue.ctx);
        ack.epoch = wr_issue.epoch;
        ack.index = 0;
        ack.atomic_id = atomic_count;
        ack.mask = '0;
        atomic_ctx[atomic_count] = int'(wr_issue.ctx);
        atomic_acked[atomic_count] = 1'b0;
        atomic_count++;
        acks.push_back(ack);
      end

      // Acknowledgment sent in this cycle
      if (wr_ack_valid) begin
        Ack ack;
        ack = ack_sent;
        if (ack.atomic_id >= 0) begin
          atomic_acked[ack.atomic_id] = 1'b1;
        end
        for (int b = 0; b < LineBytes; b++) begin
          if (ack.mask[b] && ack.seq[b] > acked_seq[ack.index][b]) begin
            acked_seq[ack.index][b] = ack.seq[b];
          end
        end
      end

      // Last beat of an atomic with rel
      if (atomic_done_valid) begin
        atomic_open[atomic_done_wave] = 1'b0;
        atomic_gen[atomic_done_wave]++;
      end

      // Miss entries change state at the edge
      for (int entry = 0; entry < L1MissEntries; entry++) begin
        if (miss_free[entry]) begin
          miss_busy_model[entry] = 1'b0;
          miss_gen[entry]++;
        end
      end
    end
  end

  // Driver: new inputs after each edge
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      wc_req_valid <= 1'b0;
      sync_req_valid <= 1'b0;
      wr_issue_valid <= 1'b0;
      wr_ack_valid <= 1'b0;
      wt_flit_ready <= 1'b0;
      miss_free <= '0;
      atomic_done_valid <= 1'b0;
    end else begin
      // Write-cache requests
      if (!wc_req_valid || wc_accepted) begin
        if (directed_phase) begin
          wc_req_valid <= (script.size() > 0);
          if (script.size() > 0) wc_req <= script.pop_front();
        end else if (random_phase && ($urandom_range(9) < 8 || force_request)) begin
          wc_req_valid <= 1'b1;
          wc_req <= random_wc_req();
        end else begin
          wc_req_valid <= 1'b0;
        end
      end

      // Synchronization requests
      if (!sync_req_valid || sync_accepted) begin
        sync_req_valid <= 1'b0;
        if (directed_sync) begin
          sync_req_t req;
          req = '0;
          req.scope = SCOPE_DEVICE;
          req.rel = 1'b1;
          req.last = 1'b1;
          req.op = OP_FENCE;
          sync_req_valid <= 1'b1;
          sync_req <= req;
          directed_sync = 1'b0;
        end else if (random_phase && ($urandom_range(19) == 0 || force_request)) begin
          int wave;
          wave = $urandom_range(NumTestWaves - 1);
          force_request = 1'b0;
          if (sync_expect[wave] == null && !atomic_open[wave] &&
              !(sync_req_valid && sync_req.wave == wave_t'(wave)))
          begin
            sync_req_valid <= 1'b1;
            sync_req <= random_sync_req(wave);
          end
        end else if (final_phase && final_next_ctx < NumTestCtx &&
                     sync_expect[final_next_ctx] == null && !atomic_open[final_next_ctx] && !sync_req_valid) begin
          sync_req_t req;
          req = '0;
          req.wave = wave_t'(final_next_ctx);
          req.ctx = ctx_t'(final_next_ctx);
          req.scope = SCOPE_DEVICE;
          req.rel = 1'b1;
          req.last = 1'b1;
          req.op = OP_FENCE;
          sync_req_valid <= 1'b1;
          sync_req <= req;
          final_next_ctx++;
        end
      end

      // Atomics
      wr_issue_valid <= 1'b0;
      if (random_phase && $urandom_range(49) == 0) begin
        ctx_t ctx;
        ctx = ctx_t'($urandom_range(NumTestCtx - 1));
        wr_issue_valid <= 1'b1;
        wr_issue.ctx   <= ctx;
        wr_issue.epoch <= open_epoch[ctx];
      end

      // Acknowledgments
      wr_ack_valid <= 1'b0;
      begin
        int found;
        found = -1;
        foreach (acks[k]) begin
          if (found < 0 && acks[k].due <= cycle) found = k;
        end
        if (found >= 0) begin
          ack_sent = acks[found];
          acks.delete(found);
          wr_ack_valid <= 1'b1;
          wr_ack.ctx   <= ctx_t'(ack_sent.ctx);
          wr_ack.epoch <= ack_sent.epoch;
          wr_ack.line  <= line_of(ack_sent.index);
        end
      end

      // Atomic beats, one a cycle
      atomic_done_valid <= 1'b0;
      for (int wave = 0; wave < NumWave; wave++) begin
        if (atomic_open[wave] && atomic_due[wave] >= 0 && atomic_due[wave] <= cycle) begin
          atomic_done_valid <= 1'b1;
          atomic_done_wave  <= wave_t'(wave);
          atomic_due[wave]  = -1;
          break;
        end
      end

      // Output queue backpressure
      wt_flit_ready <= directed_phase || ($urandom_range(3) != 0);

      // Miss entries
      miss_free <= '0;
      for (int entry = 0; entry < L1MissEntries; entry++) begin
        if (miss_busy_model[entry] && $urandom_range(29) == 0) begin
          miss_free[entry] <= 1'b1;
        end
      end
      if ($urandom_range(4) == 0) begin
        int entry;
        entry = $urandom_range(L1MissEntries - 1);
        if (!miss_busy_model[entry]) begin
          miss_busy_model[entry] = 1'b1;
          miss_ctx_model[entry]  = $urandom_range(NumTestCtx - 1);
        end
      end
      for (int entry = 0; entry < L1MissEntries; entry++) begin
        miss_busy[entry] <= miss_busy_model[entry];
        miss_ctx[entry]  <= ctx_t'(miss_ctx_model[entry]);
      end

      // Invalidation queue positions
      if ($urandom_range(6) == 0 && inv_enq - inv_deq < InvCountW'(InvQueueDepth)) begin
        inv_enq <= inv_enq + 1'b1;
      end
      if (inv_deq != inv_enq && $urandom_range(2) == 0) begin
        inv_deq <= inv_deq + 1'b1;
      end
    end
  end

  // Everything the write path holds is lost in a reset, so the models restart
  task automatic clear_models();
    foreach (through_cycle[ctx]) through_cycle[ctx] = -1;
    foreach (flushed_at[ctx, index]) flushed_at[ctx][index] = -1;
    foreach (started_at[ctx, index]) started_at[ctx][index] = -1;
    foreach (span_open[wave]) span_open[wave] = 1'b0;
    foreach (atomic_open[wave]) begin
      atomic_open[wave] = 1'b0;
      atomic_due[wave]  = -1;
    end
    for (int ctx = 0; ctx < NumTestCtx; ctx++) begin
      for (int index = 0; index < NumTestLines; index++) begin
        for (int b = 0; b < LineBytes; b++) begin
          model_val[ctx][index][b] = 0;
          model_seq[ctx][index][b] = 0;
        end
      end
    end
    for (int index = 0; index < NumTestLines; index++) begin
      for (int b = 0; b < LineBytes; b++) begin
        acked_seq[index][b] = 0;
        sent_seq[index][b]  = 0;
        for (int ctx = 0; ctx < NumTestCtx; ctx++) arrived_seq[ctx][index][b] = 0;
        sent_val[index][b] = 0;
      end
    end

    flit_beat = 0;
    wc_expect.delete();
    wt_issued.delete();
    missing.delete();
    acks.delete();
    foreach (sync_expect[wave]) sync_expect[wave] = null;
    atomic_ctx.delete();
    atomic_acked.delete();
  endtask

  initial begin
    void'($urandom(32'd20261220));
    cfg = '0;
    rst_ni = 1'b0;
    cycle = 0;
    store_seq = 0;
    atomic_count = 0;
    wt_count = 0;
    random_phase = 1'b0;
    final_phase = 1'b0;
    directed_phase = 1'b0;
    directed_sync = 1'b0;
    directed_beats = 0;
    force_request = 1'b0;
    final_next_ctx = 0;
    flit_beat = 0;
    syncs_done = 0;
    releases_done = 0;
    drains_behind_atomics = 0;
    empty_atomics = 0;
    atomic_waits_checked = 0;
    atomic_done_valid = 1'b0;
    atomic_done_wave = '0;
    foreach (atomic_gen[wave]) atomic_gen[wave] = 0;
    inv_enq = '0;
    inv_deq = '0;
    wc_req = '0;
    sync_req = '0;
    wr_issue = '0;
    wr_ack = '0;
    miss_busy = '0;
    miss_ctx = '0;
    foreach (miss_busy_model[entry]) begin
      miss_busy_model[entry] = 1'b0;
      miss_ctx_model[entry] = 0;
      miss_gen[entry] = 0;
    end
    clear_models();

    repeat (5) @(posedge clk_i);
    #1;
    check(!wc_req_ready && !sync_req_ready, "no ready while in reset");
    @(negedge clk_i);
    rst_ni = 1'b1;

    // Directed release of eight dirty lines with the output always ready
    directed_phase = 1'b1;
    for (int index = 0; index < DirectedLines; index++) begin
      wc_req_t req;
      req = '0;
      req.op = WC_STORE;
      req.line = line_of(index);
      for (int word = 0; word < LineWords; word += NumTestCtx) begin
        req.mask[4*word+:4]   = 4'hf;
        req.data[32*word+:32] = $urandom();
      end
      script.push_back(req);
    end
    while (script.size() > 0 || wc_req_valid || wc_expect.size() > 0) @(posedge clk_i);
    directed_sync = 1'b1;
    while (sync_expect[0] == null) @(posedge clk_i);
    begin
      int start;
      start = cycle;
      while (sync_expect[0] != null) @(posedge clk_i);
      $display("release of %0d lines: %0d cycles with acknowledgments after %0d", DirectedLines,
               cycle - start, DirectedAckDelay);
      check(cycle - start <= DirectedReleaseBound, "release of eight lines within its bound");
      check(
          directed_beats == 2 * DirectedLines &&
            directed_last_beat - directed_first_beat + 1 == 2 * DirectedLines,
          $sformatf(
          "eight lines leave back to back (%0d beats in %0d cycles)",
          directed_beats,
          directed_last_beat - directed_first_beat + 1
          ));
    end
    repeat (DirectedAckDelay + 5) @(posedge clk_i);
    directed_phase = 1'b0;
    random_phase   = 1'b1;
    repeat (RandomCycles / 2) @(posedge clk_i);

    // Reset in mid-traffic, then traffic from the first cycle after it
    @(negedge clk_i);
    rst_ni = 1'b0;
    clear_models();
    repeat (3) @(posedge clk_i);
    #1;
    check(
        !wc_req_ready && !sync_req_ready && !wc_rsp_valid && !wt_flit_valid &&
          !sync_done_valid && !wt_start_valid,
        "quiet while in reset");
    @(negedge clk_i);
    rst_ni = 1'b1;
    force_request = 1'b1;
    repeat (RandomCycles / 2) @(posedge clk_i);
    random_phase = 1'b0;

    // Drain: every context releases and every acknowledgment returns
    repeat (20) @(posedge clk_i);
    final_phase = 1'b1;
    while (cycle < WatchdogCycles && !(final_next_ctx == NumTestCtx &&
           sync_expect[0] == null && sync_expect[1] == null && sync_expect[2] == null &&
           sync_expect[3] == null && acks.size() == 0 && !wr_ack_valid && !wt_flit_valid &&
           wc_expect.size() == 0)) begin
      @(posedge clk_i);
    end
    repeat (5) @(posedge clk_i);
    check(cycle < WatchdogCycles, "watchdog: the final releases completed");
    foreach (sync_expect[wave]) begin
      check(sync_expect[wave] == null, $sformatf("wave %0d completed", wave));
    end

    // Nothing lost: every stored byte reached the acknowledged image
    for (int ctx = 0; ctx < NumTestCtx; ctx++) begin
      for (int index = 0; index < NumTestLines; index++) begin
        for (int b = 0; b < LineBytes; b++) begin
          if (model_seq[ctx][index][b] != 0) begin
            check(
                sent_val[index][b] == model_val[ctx][index][b] &&
                  acked_seq[index][b] == model_seq[ctx][index][b],
                $sformatf("byte lost: ctx %0d line %0d byte %0d", ctx, index, b));
          end
        end
      end
    end

    // Lookups that missed a byte: a write-through started no later carried it
    foreach (missing[k]) begin
      check(1'b0, $sformatf(
            "lookup at %0d missed ctx %0d line %0d byte %0d",
            missing[k].lookup_cycle,
            missing[k].ctx,
            missing[k].index,
            missing[k].byte_index
            ));
    end

    check(releases_done > 100, $sformatf("enough releases ran (%0d)", releases_done));
    check(drains_behind_atomics >= 50, $sformatf(
          "enough read drains behind open atomics with rel (%0d)", drains_behind_atomics));
    check(empty_atomics >= 20, $sformatf("enough atomics with rel and no lane (%0d)", empty_atomics));
    check(wt_count > 1000, $sformatf("enough write-throughs ran (%0d)", wt_count));
    $display("stores %0d, write-throughs %0d, synchronizations %0d, releases %0d", store_seq,
             wt_count, syncs_done, releases_done);
    $display("%0d read drains behind open atomics with rel, %0d waits checked, %0d atomics without lanes",
             drains_behind_atomics, atomic_waits_checked, empty_atomics);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_l1_write failed");
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * (WatchdogCycles + 1000));
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_l1_write watchdog");
  end

endmodule
