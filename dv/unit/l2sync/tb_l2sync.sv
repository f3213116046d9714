// Unit testbench for tg_l2sync: ordering of acknowledgments behind probes
module tb_l2sync;
  import tg_pkg::*;

  localparam int unsigned NumCycles = 400000;
  localparam int unsigned NumRandom = 20000;
  localparam int unsigned NumTestLines = 3;
  localparam int unsigned NumTags = 64;

  logic clk_i;
  logic rst_ni;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  logic ack_req_valid, ack_req_ready, ack_done_valid, ack_done_ready;
  ack_req_t ack_req, ack_done;
  logic probe_valid, probe_ready, probe_done;
  probe_req_t probe;
  probe_id_t probe_done_id;
  logic dirty_set_valid;
  ctx_t dirty_set_ctx;
  logic [L2SetW-1:0] dirty_set_set;
  logic dirty_clear_valid;
  ctx_t dirty_clear_ctx;
  logic [L2SetW-1:0] dirty_clear_set;
  logic [NumCtx-1:0][L2Sets-1:0] dirty_sets;

  tg_l2sync #(
      .NumCu(16)
  ) dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .slice_id_i         (slice_id_t'(1)),
      .ack_req_valid_i    (ack_req_valid),
      .ack_req_ready_o    (ack_req_ready),
      .ack_req_i          (ack_req),
      .ack_done_valid_o   (ack_done_valid),
      .ack_done_ready_i   (ack_done_ready),
      .ack_done_o         (ack_done),
      .probe_valid_o      (probe_valid),
      .probe_o            (probe),
      .probe_ready_i      (probe_ready),
      .probe_done_i       (probe_done),
      .probe_done_id_i    (probe_done_id),
      .dirty_set_valid_i  (dirty_set_valid),
      .dirty_set_ctx_i    (dirty_set_ctx),
      .dirty_set_set_i    (dirty_set_set),
      .dirty_clear_valid_i(dirty_clear_valid),
      .dirty_clear_ctx_i  (dirty_clear_ctx),
      .dirty_clear_set_i  (dirty_clear_set),
      .dirty_sets_o       (dirty_sets)
  );

  `include "tb_checks.svh"

  // Every accepted job, in acceptance order
  typedef struct {
    ack_req_t req;
    int accept_cycle;
    bit probe_seen;
    bit probe_done;
    bit acked;
  } job_t;

  job_t jobs[$];
  int low_water;
  int tag_job[NumTags];
  bit tag_busy[NumTags];
  int probe_job[1 << ProbeIdW];
  int probe_due[1 << ProbeIdW];
  bit probe_in_flight[1 << ProbeIdW];
  bit [NumCtx-1:0][L2Sets-1:0] dirty_model;

  int cycle;
  int accepted;
  int acked;
  int probes_sent;
  int max_wait_jobs;
  int cover_waited;
  int cover_fast;
  int last_ack_latency;

  line_addr_t test_lines[NumTestLines];

  // Model update and checks at the clock edge
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycle++;
      check(!$isunknown({ack_req_ready, ack_done_valid, probe_valid}), "handshake outputs known");

      if (ack_done_valid && ack_done_ready) begin
        automatic int tag = int'(ack_done.txn);
        if (!tag_busy[tag]) begin
          check(0, $sformatf("ack of unknown job %0d", tag));
        end else begin
          automatic int index = tag_job[tag];
          check(ack_done == jobs[index].req, $sformatf("ack payload of job %0d", tag));
          check(jobs[index].req.groups == '0 || jobs[index].probe_done, $sformatf(
                "job %0d acked before its own probe was done", tag));
          for (int earlier = low_water; earlier < index; earlier++) begin
            if (jobs[earlier].req.line == jobs[index].req.line && jobs[earlier].req.groups != '0) begin
              check(jobs[earlier].probe_done, $sformatf(
                    "job %0d acked before the probe of earlier job %0d on its line",
                    tag,
                    jobs[earlier].req.txn
                    ));
            end
          end
          last_ack_latency = cycle - jobs[index].accept_cycle;
          jobs[index].acked = 1;
          tag_busy[tag] = 0;
          acked++;
        end
      end

      if (probe_done) begin
        automatic int id = int'(probe_done_id);
        check(probe_in_flight[id], $sformatf("done for probe %0d not in flight", id));
        if (probe_in_flight[id]) begin
          jobs[probe_job[id]].probe_done = 1;
          probe_in_flight[id] = 0;
        end
      end

      if (probe_valid && probe_ready) begin
        automatic int id = int'(probe.id);
        automatic int found = -1;
        check(!probe_in_flight[id], $sformatf("probe id %0d reused while in flight", id));
        for (int index = low_water; index < jobs.size(); index++) begin
          if (found < 0 && !jobs[index].acked && !jobs[index].probe_seen
              && jobs[index].req.groups != '0 && jobs[index].req.line == probe.line
              && jobs[index].req.groups == probe.groups
              && jobs[index].req.skip_valid == probe.skip_valid
              && jobs[index].req.skip_cu == probe.skip_cu) begin
            found = index;
          end
        end
        check(found >= 0, $sformatf("probe for line %h matches no job", probe.line));
        if (found >= 0) begin
          jobs[found].probe_seen = 1;
          probe_job[id] = found;
          probe_due[id] = cycle + $urandom_range(1, random_phase ? 40 : 4);
          probe_in_flight[id] = 1;
          probes_sent++;
        end
      end

      if (ack_req_valid && ack_req_ready) begin
        job_t job;
        job.req = ack_req;
        job.accept_cycle = cycle;
        job.probe_seen = 0;
        job.probe_done = 0;
        job.acked = 0;
        check(!tag_busy[int'(ack_req.txn)], "driver reused a busy tag");
        for (int earlier = low_water; earlier < jobs.size(); earlier++) begin
          if (jobs[earlier].req.line == ack_req.line && jobs[earlier].req.groups != '0
              && !jobs[earlier].probe_done) begin
            job.probe_seen = 0;
            cover_waited++;
            break;
          end
        end
        tag_job[int'(ack_req.txn)]  = jobs.size();
        tag_busy[int'(ack_req.txn)] = 1;
        jobs.push_back(job);
        accepted++;
      end

      if (dirty_sets != dirty_model) check(0, "dirty sets");
      else if (dirty_set_valid || dirty_clear_valid) passed++;
      // Jobs before low_water are acked with their probes done
      while (low_water < jobs.size() && jobs[low_water].acked
             && (jobs[low_water].req.groups == '0 || jobs[low_water].probe_done)) begin
        low_water++;
      end
      if (dirty_clear_valid) dirty_model[dirty_clear_ctx][dirty_clear_set] = 1'b0;
      if (dirty_set_valid) dirty_model[dirty_set_ctx][dirty_set_set] = 1'b1;

      if (cycle > NumCycles) begin
        check(0, "watchdog: run did not finish");
        finish_run();
      end
    end
  end

  // Driver
  bit random_phase;
  bit hold_probes;
  int done_ready_percent;

  function automatic ack_req_t random_job(int tag, ack_class_e ack_class, bit with_groups);
    ack_req_t job;
    job = '0;
    job.ack_class = ack_class;
    job.line = test_lines[$urandom_range(0, NumTestLines-1)];
    job.groups = with_groups ? group_mask_t'($urandom_range(1, 15)) : '0;
    job.skip_valid = $urandom_range(0, 1) != 0;
    job.skip_cu = cu_id_t'($urandom_range(0, 15));
    job.respond = ack_class != ACK_CLASS_PROBE;
    job.rsp.kind = RSP_WRITE_ACK;
    job.rsp.dst = job.skip_cu;
    job.rsp.ctx = ctx_t'($urandom_range(0, 15));
    job.rsp.line = job.line;
    job.rsp.epoch = epoch_t'($urandom_range(0, 3));
    job.rsp.id = l1_id_t'($urandom_range(0, 31));
    job.txn = txn_id_t'(tag);
    return job;
  endfunction

  function automatic int free_tag();
    int start = $urandom_range(0, NumTags - 1);
    for (int offset = 0; offset < NumTags; offset++) begin
      int tag = (start + offset) % NumTags;
      if (!tag_busy[tag] && !(ack_req_valid && int'(ack_req.txn) == tag)) return tag;
    end
    return -1;
  endfunction

  // Offer one job and wait for it to be taken, or give up after a while
  // Valid goes up only in a cycle where ready is already high for the job,
  // which ready allows because it never depends on valid.
  task automatic offer(ack_req_t job, int patience, output bit taken);
    ack_req = job;
    taken   = 0;
    #1;
    for (int wait_cycle = 0; wait_cycle < patience; wait_cycle++) begin
      if (ack_req_ready) begin
        ack_req_valid = 1;
        @(posedge clk_i);
        taken = 1;
        break;
      end
      @(negedge clk_i);
      #1;
    end
    @(negedge clk_i);
    ack_req_valid = 0;
  endtask

  // Probe responder: one done per cycle, any order
  always @(negedge clk_i) begin
    if (rst_ni) begin
      automatic int pick = -1;
      probe_ready = !hold_probes && ($urandom_range(0, 99) < 60);
      for (int id = 0; id < (1 << ProbeIdW); id++) begin
        if (pick < 0 && probe_in_flight[id] && probe_due[id] <= cycle && !hold_probes) pick = id;
      end
      // Start the scan somewhere else now and then, so dones come out of order
      if ($urandom_range(0, 1) != 0) begin
        automatic int start = $urandom_range(0, (1 << ProbeIdW) - 1);
        for (int offset = 0; offset < (1 << ProbeIdW); offset++) begin
          automatic int id = (start + offset) % (1 << ProbeIdW);
          if (probe_in_flight[id] && probe_due[id] <= cycle && !hold_probes) begin
            pick = id;
            break;
          end
        end
      end
      probe_done = pick >= 0;
      probe_done_id = probe_id_t'(pick >= 0 ? pick : 0);
      ack_done_ready = $urandom_range(0, 99) < done_ready_percent;
      // A clear mostly hits the bit set a cycle earlier
      dirty_clear_valid = $urandom_range(0, 3) == 0;
      dirty_clear_ctx = $urandom_range(0, 3) == 0 ? ctx_t'($urandom_range(0, 15)) : dirty_set_ctx;
      dirty_clear_set = dirty_set_set;
      dirty_set_valid = $urandom_range(0, 3) == 0;
      dirty_set_ctx = ctx_t'($urandom_range(0, 15));
      dirty_set_set = L2SetW'($urandom_range(0, L2Sets - 1));
    end
  end

  task automatic wait_drained();
    automatic int limit = cycle + 2000;
    while ((acked < accepted || probes_sent_pending()) && cycle < limit) @(negedge clk_i);
    check(acked == accepted, $sformatf("drained: %0d of %0d jobs acked", acked, accepted));
  endtask

  function automatic bit probes_sent_pending();
    foreach (probe_in_flight[id]) if (probe_in_flight[id]) return 1;
    return 0;
  endfunction

  task automatic finish_run();
    check(cover_waited > 100, "coverage: jobs that waited for an earlier probe");
    check(probes_sent > 1000, "coverage: probes");
    $display("%0d jobs, %0d probes, %0d waited behind earlier probes", accepted, probes_sent,
             cover_waited);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_l2sync failed");
    $finish;
  endtask

  initial begin
    bit taken;
    int count;
    void'($urandom(32'h5eed_25c));
    for (int index = 0; index < NumTestLines; index++) begin
      test_lines[index] = line_addr_t'({$urandom(), $urandom()});
    end
    passed = 0;
    failed = 0;
    cycle = 0;
    low_water = 0;
    accepted = 0;
    acked = 0;
    probes_sent = 0;
    cover_waited = 0;
    dirty_model = '0;
    foreach (tag_busy[tag]) tag_busy[tag] = 0;
    foreach (probe_in_flight[id]) probe_in_flight[id] = 0;
    rst_ni = 0;
    ack_req_valid = 0;
    ack_req = '0;
    probe_ready = 0;
    probe_done = 0;
    probe_done_id = '0;
    ack_done_ready = 0;
    dirty_set_valid = 0;
    dirty_clear_valid = 0;
    dirty_clear_ctx = '0;
    dirty_clear_set = '0;
    dirty_set_ctx = '0;
    dirty_set_set = '0;
    random_phase = 0;
    hold_probes = 0;
    done_ready_percent = 100;
    repeat (3) @(negedge clk_i);
    check(!ack_req_ready, "ready low in reset");
    rst_ni = 1;
    @(negedge clk_i);

    // A job with no probe and nothing on its line comes back two cycles after it is taken.
    offer(random_job(1, ACK_CLASS_GENERAL, 0), 10, taken);
    repeat (4) @(negedge clk_i);
    check(acked == 1 && last_ack_latency == 2, $sformatf("fast ack latency %0d", last_ack_latency));

    // Capacity of each class while probes are held
    hold_probes = 1;
    count = 0;
    for (int tag = 0; tag < 40; tag++) begin
      offer(random_job(tag, ACK_CLASS_GENERAL, 1), 4, taken);
      if (taken) count++;
    end
    check(count == L2TxnGeneral, $sformatf("general places %0d", count));
    count = 0;
    for (int tag = 40; tag < 46; tag++) begin
      offer(random_job(tag, ACK_CLASS_RELEASE, 1), 4, taken);
      if (taken) count++;
    end
    check(count == L2TxnReserved / 2, $sformatf("release places %0d", count));
    count = 0;
    for (int tag = 46; tag < 52; tag++) begin
      offer(random_job(tag, ACK_CLASS_PROBE, 1), 4, taken);
      if (taken) count++;
    end
    check(count == L2TxnReserved / 2, $sformatf("probe places %0d", count));
    repeat (20) @(negedge clk_i);
    check(acked == 1, "nothing acked while probes are held");
    hold_probes = 0;
    wait_drained();

    // Random traffic on a few lines
    random_phase = 1;
    for (int number = 0; number < NumRandom; number++) begin
      int tag;
      ack_class_e ack_class;
      done_ready_percent = ((number / 2000) % 2 == 0) ? 90 : 40;
      tag = free_tag();
      while (tag < 0) begin
        @(negedge clk_i);
        tag = free_tag();
      end
      case ($urandom_range(
          0, 9
      ))
        0: ack_class = ACK_CLASS_RELEASE;
        1: ack_class = ACK_CLASS_PROBE;
        default: ack_class = ACK_CLASS_GENERAL;
      endcase
      offer(random_job(tag, ack_class, $urandom_range(0, 1) != 0), 1000, taken);
      check(taken, "job taken within 1000 cycles");
      // Gaps now and then
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 3)) @(negedge clk_i);
    end
    done_ready_percent = 100;
    wait_drained();
    check(!probes_sent_pending(), "every probe done at the end");
    finish_run();
  end

endmodule
