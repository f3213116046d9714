// Top-level testbench for tg_top

module tb_top
  import tg_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned NumCu = 16,
    parameter int unsigned NumSlice = 8
);
  localparam int unsigned NumPort = NumSlice / 2;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  always @(posedge clk) tb_pkg::cycle++;

  // Design ports
  logic             [  NumCu-1:0]             cu_req_valid;
  logic             [  NumCu-1:0][NumCtx-1:0] cu_req_ready;
  cu_req_t          [  NumCu-1:0]             cu_req;
  logic             [  NumCu-1:0]             cu_rsp_valid;
  logic             [  NumCu-1:0]             cu_rsp_ready;
  cu_rsp_t          [  NumCu-1:0]             cu_rsp;
  logic             [NumPort-1:0]             aw_valid;
  logic             [NumPort-1:0]             aw_ready;
  axi_ax_t          [NumPort-1:0]             aw;
  logic             [NumPort-1:0]             w_valid;
  logic             [NumPort-1:0]             w_ready;
  axi_w_t           [NumPort-1:0]             w;
  logic             [NumPort-1:0]             b_valid;
  logic             [NumPort-1:0]             b_ready;
  axi_b_t           [NumPort-1:0]             b;
  logic             [NumPort-1:0]             ar_valid;
  logic             [NumPort-1:0]             ar_ready;
  axi_ax_t          [NumPort-1:0]             ar;
  logic             [NumPort-1:0]             r_valid;
  logic             [NumPort-1:0]             r_ready;
  axi_r_t           [NumPort-1:0]             r;

  virtual tb_cu_if                            cu_vif       [  NumCu];
  virtual tb_axi_if                           axi_vif      [NumPort];

  for (genvar index = 0; index < NumCu; index++) begin : g_cu
    tb_cu_if cu_if (.clk(clk));
    assign cu_req_valid[index] = cu_if.req_valid;
    assign cu_req[index] = cu_if.req;
    assign cu_rsp_ready[index] = cu_if.rsp_ready;
    assign cu_if.req_ready = cu_req_ready[index];
    assign cu_if.rsp_valid = cu_rsp_valid[index];
    assign cu_if.rsp = cu_rsp[index];
    initial cu_vif[index] = cu_if;
  end

  for (genvar index = 0; index < NumPort; index++) begin : g_port
    tb_axi_if axi_if (.clk(clk));
    assign axi_if.aw_valid = aw_valid[index];
    assign axi_if.aw = aw[index];
    assign aw_ready[index] = axi_if.aw_ready;
    assign axi_if.w_valid = w_valid[index];
    assign axi_if.w = w[index];
    assign w_ready[index] = axi_if.w_ready;
    assign b_valid[index] = axi_if.b_valid;
    assign b[index] = axi_if.b;
    assign axi_if.b_ready = b_ready[index];
    assign axi_if.ar_valid = ar_valid[index];
    assign axi_if.ar = ar[index];
    assign ar_ready[index] = axi_if.ar_ready;
    assign r_valid[index] = axi_if.r_valid;
    assign r[index] = axi_if.r;
    assign axi_if.r_ready = r_ready[index];
    initial axi_vif[index] = axi_if;
  end

  tb_host_if host_if (.clk(clk));
  tb_apb_if apb_if (.clk(clk));

  tg_top #(
      .NumCu   (NumCu),
      .NumSlice(NumSlice)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cu_req_valid_i  (cu_req_valid),
      .cu_req_ready_o  (cu_req_ready),
      .cu_req_i        (cu_req),
      .cu_rsp_valid_o  (cu_rsp_valid),
      .cu_rsp_ready_i  (cu_rsp_ready),
      .cu_rsp_o        (cu_rsp),
      .m_axi_aw_valid_o(aw_valid),
      .m_axi_aw_ready_i(aw_ready),
      .m_axi_aw_o      (aw),
      .m_axi_w_valid_o (w_valid),
      .m_axi_w_ready_i (w_ready),
      .m_axi_w_o       (w),
      .m_axi_b_valid_i (b_valid),
      .m_axi_b_ready_o (b_ready),
      .m_axi_b_i       (b),
      .m_axi_ar_valid_o(ar_valid),
      .m_axi_ar_ready_i(ar_ready),
      .m_axi_ar_o      (ar),
      .m_axi_r_valid_i (r_valid),
      .m_axi_r_ready_o (r_ready),
      .m_axi_r_i       (r),
      .hinv_req_valid_i(host_if.req_valid),
      .hinv_req_ready_o(host_if.req_ready),
      .hinv_req_i      (host_if.req),
      .hinv_ack_valid_o(host_if.ack_valid),
      .hinv_ack_ready_i(host_if.ack_ready),
      .hinv_ack_id_o   (host_if.ack_id),
      .apb_psel_i      (apb_if.psel),
      .apb_penable_i   (apb_if.penable),
      .apb_pwrite_i    (apb_if.pwrite),
      .apb_paddr_i     (apb_if.paddr),
      .apb_pwdata_i    (apb_if.pwdata),
      .apb_pstrb_i     (apb_if.pstrb),
      .apb_pprot_i     (apb_if.pprot),
      .apb_prdata_o    (apb_if.prdata),
      .apb_pready_o    (apb_if.pready),
      .apb_pslverr_o   (apb_if.pslverr),
      .irq_o           (apb_if.irq)
  );

  `include "tb_iso_cover.svh"
  `include "tb_slicein_cover.svh"
  `include "tb_cov_points.svh"
  `include "tb_order_cover.svh"
  `include "tb_queue_probe.svh"
  `include "tb_mshr_cover.svh"

  // Reset behaviour at the ports
  longint first_high_edge = -1;
  always @(posedge clk) begin
    logic any_valid, any_ready, all_ready;
    #8;
    any_valid = |{cu_rsp_valid, aw_valid, w_valid, ar_valid, host_if.ack_valid, apb_if.irq};
    any_ready = |{cu_req_ready, host_if.req_ready, r_ready, b_ready, apb_if.pready};
    all_ready = &{cu_req_ready, host_if.req_ready, r_ready, b_ready};
    if (!rst_n && cycle > 1 && (any_valid !== 1'b0 || any_ready !== 1'b0))
      reset_findings.push_back(
          $sformatf("cycle %0d: a valid or ready output is not low during reset", cycle));
    if (rst_n && first_high_edge < 0) first_high_edge = cycle;
    if (rst_n && !reset_ready_seen) begin
      if (all_ready === 1'b1) begin
        reset_ready_seen = 1'b1;
        if (cycle - first_high_edge > 256)
          reset_findings.push_back(
              $sformatf("ready outputs rose %0d cycles after reset", cycle - first_high_edge));
      end else if (any_ready !== 1'b0 && !(apb_if.pready === 1'b1 && apb_if.penable === 1'b1)) begin
        reset_findings.push_back($sformatf("cycle %0d: ready outputs did not rise together", cycle
                                 ));
        reset_ready_seen = 1'b1;
      end
    end
  end

  // Victims of a walking context's data, for the SR-1 test
  for (genvar slice = 0; slice < NumSlice; slice++) begin : g_walk_victims
    always @(posedge clk) begin
      if (rst_n && dut.g_l2[slice].u_l2.s2_valid && dut.g_l2[slice].u_l2.u_decide.evict
          && dut.g_l2[slice].u_l2.u_decide.evict_dirty) begin
        for (int ctx = 0; ctx < NumCtx; ctx++) begin
          if (dut.g_l2[slice].u_l2.walk_busy[ctx] && (dut.g_l2[slice].u_l2.wb_owner == ctx_t'(ctx)
              || dut.g_l2[slice].u_l2.wb_multi)) begin
            tb_pkg::walk_victims[ctx]++;
            tb_pkg::walk_victim_lines[tb_pkg::baddr_t'(dut.g_l2[slice].u_l2.wb_line)] = 1'b1;
          end
        end
      end
    end
  end

  // Device and system releases held behind an older store in P1
  for (genvar cu = 0; cu < NumCu; cu++) begin : g_release_behind_store
    always @(posedge clk) begin
      if (rst_n && dut.g_l1[cu].u_l1.u_syncreq.wait_valid_q && dut.g_l1[cu].u_l1.u_syncreq.wait_release
          && !dut.g_l1[cu].u_l1.u_syncreq.writes_clear
          && dut.g_l1[cu].u_l1.u_pipe.p1_q.valid && !dut.g_l1[cu].u_l1.u_pipe.p1_q.inst
          && dut.g_l1[cu].u_l1.u_pipe.p1_q.req.kind == tg_l1_pkg::LREQ_STORE
          && dut.g_l1[cu].u_l1.u_pipe.p1_q.req.ctx == dut.g_l1[cu].u_l1.u_syncreq.wait_q.ctx) begin
        tb_pkg::release_behind_store++;
      end
    end
  end

  // Range flushes that find the context's lines in an L1 write cache
  for (genvar cu = 0; cu < NumCu; cu++) begin : g_range_l1_dirty
    always @(posedge clk) begin
      if (rst_n && dut.l1_range_flush_valid
          && dut.g_l1[cu].u_l1.u_write.u_l1wr.u_room.used_q[dut.l1_range_flush_ctx] != '0) begin
        tb_pkg::range_l1_dirty++;
      end
    end
  end

  // Watchdog over every phase: the test's max_cycles, the phase's own limit,
  // and the age of the oldest request waiting for the design
  task automatic watchdog(tb_test test, tb_env env);
    string what, reason;
    longint oldest;
    forever begin
      @(posedge clk);
      if (cycle >= test.max_cycles) begin
        reason = $sformatf("test did not finish within %0d cycles", test.max_cycles);
        break;
      end
      if (phase_limit != 0 && cycle - phase_start >= phase_limit) begin
        reason = $sformatf("phase did not finish within %0d cycles", phase_limit);
        break;
      end
      if (in_reset || cycle % 1000 != 0) continue;
      oldest = env.oldest_waiting(what);
      if (oldest >= 0 && longint'(cycle) - oldest >= test.wait_cycles) begin
        reason = $sformatf("%s since cycle %0d, over %0d cycles", what, oldest, test.wait_cycles);
        break;
      end
    end
    tb_error($sformatf("watchdog in phase %s (from cycle %0d): %s; outstanding:", phase_name, phase_start, reason));
    env.report_outstanding();
  endtask

  initial begin
    tb_env env;
    tb_test test;
    int unsigned seed = 1;
    int latency;
    string name;

    // Reset starts with a falling edge so that asynchronous resets act at once
    rst_n = 1'b1;
    if (!$value$plusargs("test=%s", name)) name = "reset_idle";
    void'($value$plusargs("seed=%d", seed));
    test_name = name;
    void'($urandom(seed));
    test = create_test(name);
    #1 rst_n = 1'b0;
    env = new(NumCu, NumSlice);
    foreach (cu_vif[index]) env.cu_vif.push_back(cu_vif[index]);
    foreach (axi_vif[index]) env.axi_vif.push_back(axi_vif[index]);
    env.host_vif = host_if;
    env.apb_vif  = apb_if;
    env.build();
    if ($value$plusargs("latency=%d", latency)) begin
      env.axi.latency_min = latency;
      env.axi.latency_max = latency;
    end
    trace = $test$plusargs("trace");
    if ($test$plusargs("no_sync_bound")) env.check_bounds = 1'b0;
    if ($test$plusargs("no_monitor")) env.axi.monitor_enabled = 1'b0;
    $display("tb_top: test %s seed %0d NumCu %0d NumSlice %0d", name, seed, NumCu, NumSlice);
    if (test == null) begin
      $display("TEST FAILED %s: no such test", name);
      $fatal(1);
    end
    env.start();

    fork
      begin
        // Reset with random design state
        set_phase("reset", 1000);
        repeat (20) @(posedge clk);
        #2 rst_n = 1'b1;
        in_reset = 1'b0;
        @(posedge clk);
        set_phase("run");
        test.run(env);
      end
      watchdog(test, env);
    join_any
    set_phase("final checks");

    if (!env.all_idle()) begin
      tb_error("test ended with instructions or invalidations outstanding");
      env.report_outstanding();
    end
    void'(env.model.check_loads());
    void'(env.model.check_atomic_chains());
    env.check_sync_bounds();
    $display("tb_top: %0d instructions, %0d AXI reads, %0d AXI writes, %0d cycles",
             env.model.events.size(), env.axi.read_bursts, env.axi.write_bursts, cycle);
    if (error_count == 0) begin
      $display("TEST PASSED %s", name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", name, error_count);
      $fatal(1);
    end
  end
endmodule
