// Unit testbench for tg_mem_reg: token buckets against a cycle model
module tb_tg_mem_reg;
  import tg_pkg::*;

  localparam int unsigned Cycles = 200000;
  localparam int unsigned Watchdog = Cycles + 1000;
  localparam longint Frac = 64;
  localparam longint LineCost = 128 * Frac;
  localparam longint LevelMin = -(longint'(1) << 24);
  localparam longint FloorGuard = LevelMin + (longint'(1) << 16);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  `include "tb_checks.svh"

  logic [NumCtx-1:0] enable;
  logic [NumCtx-1:0][RegRateW-1:0] rate;
  logic [NumCtx-1:0][RegDepthW-1:0] depth;
  logic [1:0] ask_valid, grant, charge_valid;
  reg_req_t [1:0] ask;
  ctx_t [1:0] charge_ctx;
  logic [NumCtx-1:0] open;

  tg_mem_reg dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .enable_i      (enable),
      .rate_i        (rate),
      .depth_i       (depth),
      .ask_valid_i   (ask_valid),
      .ask_i         (ask),
      .grant_o       (grant),
      .charge_valid_i(charge_valid),
      .charge_ctx_i  (charge_ctx),
      .open_o        (open)
  );

  // Model: settings apply in the cycle they arrive, write charges a cycle
  // after their first beat, asks at once
  longint level[NumCtx];
  bit model_enable[NumCtx];
  longint model_rate[NumCtx];
  longint model_depth[NumCtx];
  bit first_slice;
  longint pending_charge[NumCtx];

  // Bound of the regulator section, from the last settings change of a context
  longint window_start[NumCtx];
  longint window_bytes[NumCtx];
  bit window_large[NumCtx];
  int cycle;
  int closed_seen;
  int grants_seen, refusals_seen, negative_seen, floor_seen, disabled_grants;
  // Asks whose grant turned on an enable written in the cycle before
  int switch_seen;
  bit previous_enable[NumCtx];

  function automatic bit model_grant(int slice);
    int ctx = int'(ask[slice].ctx);
    bit paired = ask_valid[0] && ask_valid[1] && ask[0].ctx == ask[1].ctx;
    longint need = (paired && first_slice != bit'(slice)) ? LineCost : 0;
    if (!model_enable[ctx]) return 1'b1;
    return level[ctx] >= need;
  endfunction

  task automatic model_step();
    longint cost[NumCtx];
    bit paired;
    // Settings seen in this cycle apply to its grants and its refill
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      previous_enable[ctx] = model_enable[ctx];
      if (model_enable[ctx] != enable[ctx] || model_rate[ctx] != longint'(rate[ctx]) ||
          model_depth[ctx] != longint'(depth[ctx])) begin
        // The level meets the new depth at the end of this cycle
        window_start[ctx] = longint'(cycle) + 1;
        window_bytes[ctx] = 0;
        window_large[ctx] = 1'b0;
      end
      model_enable[ctx] = enable[ctx];
      model_rate[ctx]   = longint'(rate[ctx]);
      model_depth[ctx]  = longint'(depth[ctx]);
    end
    // A context is open when a lone ask of it would be granted
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      bit want_open = !model_enable[ctx] || level[ctx] >= 0;
      check(open[ctx] == want_open, $sformatf(
            "cycle %0d ctx %0d open %0d, expected %0d (level %0d)", cycle, ctx, open[ctx], want_open, level[ctx]));
      if (!want_open) closed_seen++;
    end
    for (int ctx = 0; ctx < NumCtx; ctx++) cost[ctx] = pending_charge[ctx];
    for (int ctx = 0; ctx < NumCtx; ctx++) pending_charge[ctx] = 0;
    for (int slice = 0; slice < 2; slice++) begin
      bit want = model_grant(slice);
      check(grant[slice] == want, $sformatf(
            "cycle %0d slice %0d ctx %0d grant %0d, expected %0d (level %0d, enabled %0d)",
            cycle,
            slice,
            ask[slice].ctx,
            grant[slice],
            want,
            level[ask[slice].ctx],
            model_enable[ask[slice].ctx]
            ));
      if (ask_valid[slice] && want) begin
        cost[ask[slice].ctx] += longint'(ask[slice].bytes) * Frac;
        if (longint'(cycle) >= window_start[ask[slice].ctx]) begin
          window_bytes[ask[slice].ctx] += longint'(ask[slice].bytes);
          if (ask[slice].bytes > 8'd128) window_large[ask[slice].ctx] = 1'b1;
        end
        grants_seen++;
        if (!model_enable[ask[slice].ctx]) disabled_grants++;
      end
      if (ask_valid[slice] && !want) refusals_seen++;
      if (ask_valid[slice] && previous_enable[ask[slice].ctx] != model_enable[ask[slice].ctx] &&
          level[ask[slice].ctx] < 0)
        switch_seen++;
      if (charge_valid[slice]) pending_charge[charge_ctx[slice]] += LineCost;
    end
    paired = ask_valid[0] && ask_valid[1] && ask[0].ctx == ask[1].ctx;
    if (paired) first_slice = !first_slice;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      // Granted bytes never exceed the depth, one line and the refill. Asks
      // above a line can overshoot by two asks less the line kept spare.
      if (model_enable[ctx] && longint'(cycle) >= window_start[ctx]) begin
        longint limit = model_depth[ctx] + (window_large[ctx] ? 2 * 255 - 128 : 128) +
            (model_rate[ctx] * (longint'(cycle) - window_start[ctx] + 1)) / Frac;
        check(window_bytes[ctx] <= limit, $sformatf(
              "ctx %0d granted %0d bytes since cycle %0d, bound %0d",
              ctx,
              window_bytes[ctx],
              window_start[ctx],
              limit
              ));
      end
      if (!model_enable[ctx]) begin
        level[ctx] = model_depth[ctx] * Frac;
      end else begin
        longint refilled = level[ctx] + model_rate[ctx];
        if (refilled > model_depth[ctx] * Frac) refilled = model_depth[ctx] * Frac;
        if (level[ctx] < FloorGuard) begin
          floor_seen++;
          cost[ctx] = 0;
        end
        level[ctx] = refilled - cost[ctx];
        if (level[ctx] < 0) negative_seen++;
      end
    end
  endtask

  // Stimulus phases: each picks settings and traffic mixes
  int phase;

  task automatic new_settings();
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if ($urandom_range(2) == 0) begin
        enable[ctx] <= ($urandom_range(4) != 0);
        unique case ($urandom_range(
            3
        ))
          0: rate[ctx] <= RegRateW'(1 + $urandom_range(15));
          1: rate[ctx] <= RegRateW'(1 + $urandom_range(700));
          2: rate[ctx] <= RegRateW'(12'h800);
          default: rate[ctx] <= RegRateW'(1 + $urandom_range(4094));
        endcase
        unique case ($urandom_range(
            3
        ))
          0: depth[ctx] <= RegDepthW'($urandom_range(127));
          1: depth[ctx] <= RegDepthW'(128 + $urandom_range(1000));
          2: depth[ctx] <= RegDepthW'(16'h1000);
          default: depth[ctx] <= RegDepthW'($urandom);
        endcase
      end
    end
  endtask

  // Phase 7 drains context 3 towards the floor with charges and a tiny rate
  task automatic drive();
    int ask_odds = (phase % 4 == 0) ? 1 : 3;
    int charge_odds = (phase % 7 == 3) ? 0 : ((phase % 3 == 0) ? 2 : 9);
    for (int slice = 0; slice < 2; slice++) begin
      ask_valid[slice] <= ($urandom_range(ask_odds) == 0);
      ask[slice].ctx <= ($urandom_range(
          2
      ) == 0) ? ctx_t'(phase % 4) : ctx_t'($urandom_range(
          NumCtx - 1
      ));
      ask[slice].bytes <= (phase % 5 == 2) ? 8'($urandom) : (($urandom_range(
          1
      ) == 0) ? 8'd0 : 8'd128);
      charge_valid[slice] <= ($urandom_range(charge_odds) == 0);
      charge_ctx[slice] <= (phase % 7 == 3) ? ctx_t'(3) : ctx_t'($urandom_range(NumCtx - 1));
    end
    // Late in the phase context 3 is switched off for single cycles while
    // slice 0 asks for it, to see that a new enable decides the grant at once
    if (phase % 7 == 3) begin
      bit toggle = (cycle % 2500 == 2300) || (cycle % 2500 == 2400);
      enable[3] <= !toggle;
      rate[3]   <= RegRateW'(1);
      if (toggle) begin
        ask_valid[0] <= 1'b1;
        ask[0].ctx   <= ctx_t'(3);
      end
    end
  endtask

  initial begin
    void'($urandom(32'h72656731));
    enable = '0;
    rate   = '0;
    depth  = '0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      rate[ctx] = RegRateW'(12'h800);
      depth[ctx] = RegDepthW'(16'h1000);
      level[ctx] = 0;
      model_enable[ctx] = 1'b0;
      model_rate[ctx] = 0;
      model_depth[ctx] = 0;
      pending_charge[ctx] = 0;
      window_start[ctx] = 0;
      window_bytes[ctx] = 0;
      window_large[ctx] = 1'b0;
    end
    ask_valid = '0;
    ask = '0;
    charge_valid = '0;
    charge_ctx = '0;
    first_slice = 1'b0;
    phase = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Sampled before this edge's updates, driven after them
  always @(posedge clk) begin
    if (rst_n) begin
      model_step();
      cycle++;
      if (cycle % 2500 == 0) begin
        phase++;
        new_settings();
      end
      drive();
      if (cycle == Cycles) begin
        $display("grants %0d refusals %0d negative %0d floor %0d disabled grants %0d switches %0d",
                 grants_seen, refusals_seen, negative_seen, floor_seen, disabled_grants, switch_seen);
        check(refusals_seen > 1000, "asks refused");
        check(negative_seen > 1000, "levels below zero");
        check(closed_seen > 1000, "contexts shown closed");
        check(floor_seen > 0, "level held at the floor");
        check(disabled_grants > 1000, "disabled buckets grant");
        check(switch_seen > 0, "asks in the first cycle of a new enable");
        $display("%0d passed, %0d failed", passed, failed);
        if (failed != 0) $fatal(1, "tb_tg_mem_reg failed");
        $finish;
      end
    end
  end

  always @(negedge clk) begin
    if (cycle > Watchdog) $fatal(1, "tb_tg_mem_reg watchdog");
  end

endmodule
