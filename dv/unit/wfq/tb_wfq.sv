// Unit testbench for tg_wfq against a cycle model of the scheduling rule
module tb_wfq #(
    parameter bit LateAccept = 1'b0,
    parameter bit LateCharge = 1'b0
);

  localparam int unsigned N = 16;
  localparam int unsigned WeightW = 4;
  localparam int unsigned VtW = 25;
  localparam longint BeatUnit = 8192;
  localparam longint AheadLimit = longint'(1) << 22;
  localparam longint Range = longint'(1) << VtW;

  // Phases and their lengths in cycles
  // The share phases run first, so that no context starts them with debt
  // left from the charges of the random phases
  typedef enum int {
    PH_SHARE_READ,
    PH_SHARE_MIXED,
    PH_SHARE_LATE_CHARGE,
    PH_SHARE_WAIT,
    PH_STARVE,
    PH_REJOIN,
    PH_RANDOM,
    PH_AHEAD,
    PH_RANDOM_WRAP,
    PH_DONE
  } phase_e;

  localparam int PhaseCycles[PH_DONE] = '{
      300000,
      300000,
      300000,
      300000,
      200000,
      200000,
      60000,
      30000,
      120000
  };
  // Share counts start after this many cycles of a share phase
  localparam int Warmup = 3000;
  // Grants of the fifteen weight-15 contexts between two grants of the
  // weight-1 context, 15 * ceil(Q(1) / Q(15))
  localparam int StarveBound = 15 * 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  `include "tb_checks.svh"

  logic [N-1:0] eligible;
  logic [N-1:0] waiting;
  logic [N-1:0][WeightW-1:0] weight;
  logic grant_valid;
  logic [N-1:0] grant;
  logic [3:0] grant_ctx;
  logic take_ok;
  logic accept;
  logic [7:0] accept_bytes;
  logic charge_valid;
  logic [3:0] charge_ctx;
  logic [7:0] charge_bytes;

  assign accept = grant_valid && take_ok;

  tg_wfq #(
      .N         (N),
      .WeightW   (WeightW),
      .VtW       (VtW),
      .LateAccept(LateAccept),
      .LateCharge(LateCharge)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .eligible_i    (eligible),
      .waiting_i     (waiting),
      .weight_i      (weight),
      .grant_valid_o (grant_valid),
      .grant_o       (grant),
      .grant_ctx_o   (grant_ctx),
      .accept_i      (accept),
      .accept_bytes_i(accept_bytes),
      .charge_valid_i(charge_valid),
      .charge_ctx_i  (charge_ctx),
      .charge_bytes_i(charge_bytes)
  );

  // Model. Virtual times are unbounded integers, so the design's wrap-safe
  // order is checked against plain comparisons.
  typedef struct {
    bit valid;
    int ctx;
    longint vt;
  } sample_t;

  longint vt[N];
  longint now;
  bit ahead[N];
  bit eligible1[N];
  bit charged1[N];
  bit charged2[N];
  sample_t sample1, sample2;
  bit sample_eligible1[N], sample_eligible2[N];
  longint sample_vt1[N], sample_vt2[N];

  // Charges of the port registers, which land in the next cycle
  typedef struct {
    bit valid;
    int ctx;
    int bytes;
    longint vt;
  } held_t;

  held_t held_accept, held_charge;
  longint late_blocks;

  function automatic longint beat_cost(int w);
    int divisor = (w == 0) ? 1 : w;
    return longint'($floor(real'(BeatUnit) / real'(divisor) + 0.5));
  endfunction

  function automatic longint quantum(int w);
    return 4 * beat_cost(w);
  endfunction

  // Lowest virtual time among the eligible contexts, the lowest index on a tie
  function automatic sample_t lowest();
    sample_t best;
    best.valid = 1'b0;
    best.ctx = 0;
    best.vt = 0;
    for (int ctx = 0; ctx < N; ctx++) begin
      if (eligible[ctx] && (!best.valid || vt[ctx] < best.vt)) begin
        best.valid = 1'b1;
        best.ctx = ctx;
        best.vt = vt[ctx];
      end
    end
    return best;
  endfunction

  // Observations
  int cycle, phase_cycle;
  phase_e phase;
  longint grants_seen, stale_drops, ties_seen, idle_raises, ahead_drops, wraps_seen;
  longint wait_keeps, wait_floors;
  longint grants_in_phase;
  longint share_count[N];
  longint share_total;
  int since_low;
  int starve_worst;
  int low_grants;
  int rejoins_checked, rejoin_worst_wait, rejoin_worst_run;
  bit rejoin_waiting;
  int rejoin_wait, rejoin_run;
  bit rejoin_running;
  int rejoin_idle;

  // Charges that arrive late through the charge port
  int late_ctx[$];
  int late_bytes[$];
  int late_due[$];

  task automatic model_step();
    sample_t pick, fresh;
    bit want;
    longint cost[N];
    longint now_next;
    bit charged[N];
    bit pending[N];
    held_t take_accept, take_charge;

    // Charges that land this cycle
    take_accept = held_accept;
    take_charge = held_charge;
    if (!LateAccept) take_accept = '{valid: accept, ctx: int'(grant_ctx), bytes: int'(accept_bytes),
                                     vt: sample2.vt};
    if (!LateCharge) take_charge = '{valid: charge_valid, ctx: int'(charge_ctx),
                                     bytes: int'(charge_bytes), vt: 0};
    for (int ctx = 0; ctx < N; ctx++) pending[ctx] = 1'b0;
    if (LateAccept && take_accept.valid) pending[take_accept.ctx] = 1'b1;
    if (LateCharge && take_charge.valid) pending[take_charge.ctx] = 1'b1;

    // Grant of the sample taken two cycles ago
    pick = sample2;
    want = pick.valid && eligible[pick.ctx] && eligible1[pick.ctx] && !charged1[pick.ctx] &&
        !charged2[pick.ctx] && !pending[pick.ctx];
    if (pick.valid && !want && eligible[pick.ctx]) stale_drops++;
    if (pick.valid && eligible[pick.ctx] && eligible1[pick.ctx] && !charged1[pick.ctx] &&
        !charged2[pick.ctx] && pending[pick.ctx]) begin
      late_blocks++;
    end
    check(grant_valid == want, $sformatf(
          "cycle %0d grant valid %0d, expected %0d (sampled ctx %0d)",
          cycle,
          grant_valid,
          want,
          pick.ctx
          ));
    if (want) begin
      check(grant_ctx == 4'(pick.ctx), $sformatf(
            "cycle %0d grant to %0d, expected %0d", cycle, grant_ctx, pick.ctx));
      check(grant == (N'(1) << pick.ctx), $sformatf("cycle %0d grant vector %h", cycle, grant));
    end else begin
      check(grant == '0, $sformatf("cycle %0d grant vector %h without a grant", cycle, grant));
    end

    // The rule itself, restated on the sample: nobody eligible then was lower
    if (grant_valid) begin
      for (int ctx = 0; ctx < N; ctx++) begin
        if (ctx != pick.ctx && sample_eligible2[ctx]) begin
          check(sample_vt2[ctx] > pick.vt || (sample_vt2[ctx] == pick.vt && ctx > pick.ctx),
                $sformatf(
                "cycle %0d ctx %0d at %0d beat granted ctx %0d at %0d",
                cycle,
                ctx,
                sample_vt2[ctx],
                pick.ctx,
                pick.vt
                ));
          if (sample_vt2[ctx] == pick.vt) ties_seen++;
        end
      end
    end

    // Next sample, from this cycle's times
    fresh   = lowest();
    sample2 = sample1;
    sample1 = fresh;
    for (int ctx = 0; ctx < N; ctx++) begin
      sample_eligible2[ctx] = sample_eligible1[ctx];
      sample_vt2[ctx] = sample_vt1[ctx];
      sample_eligible1[ctx] = eligible[ctx];
      sample_vt1[ctx] = vt[ctx];
    end

    // Charges
    for (int ctx = 0; ctx < N; ctx++) begin
      cost[ctx] = 0;
      charged[ctx] = 1'b0;
    end
    if (accept) begin
      grants_seen++;
      grants_in_phase++;
    end
    if (take_accept.valid) begin
      cost[take_accept.ctx] += longint'(take_accept.bytes / 32) *
          beat_cost(int'(weight[take_accept.ctx]));
      charged[take_accept.ctx] = 1'b1;
    end
    if (take_charge.valid) begin
      cost[take_charge.ctx] += longint'(take_charge.bytes / 32) *
          beat_cost(int'(weight[take_charge.ctx]));
      charged[take_charge.ctx] = 1'b1;
    end
    held_accept = '{valid: accept, ctx: int'(grant_ctx), bytes: int'(accept_bytes), vt: pick.vt};
    held_charge = '{valid: charge_valid, ctx: int'(charge_ctx), bytes: int'(charge_bytes), vt: 0};

    now_next = (take_accept.valid && take_accept.vt > now) ? take_accept.vt : now;
    if (now_next / Range != now / Range) wraps_seen++;

    for (int ctx = 0; ctx < N; ctx++) begin
      longint sum = vt[ctx];
      bit ahead_next = (vt[ctx] - now >= AheadLimit);
      if (ahead[ctx]) begin
        if (cost[ctx] != 0) ahead_drops++;
      end else begin
        sum += cost[ctx];
      end
      if (!eligible[ctx] && !waiting[ctx] && sum + quantum(int'(weight[ctx])) < now_next) begin
        sum = now_next - quantum(int'(weight[ctx]));
        idle_raises++;
      end else if (!eligible[ctx] && waiting[ctx] && sum + AheadLimit < now_next) begin
        sum = now_next - AheadLimit;
        wait_floors++;
      end else if (!eligible[ctx] && waiting[ctx] && sum + quantum(int'(weight[ctx])) < now_next) begin
        wait_keeps++;
      end
      vt[ctx] = sum;
      ahead[ctx] = ahead_next;
      charged2[ctx] = charged1[ctx];
      charged1[ctx] = charged[ctx];
      eligible1[ctx] = eligible[ctx];
    end
    now = now_next;
  endtask

  // Measurements on the design's grants
  task automatic measure();
    if (!accept) return;
    if (phase_cycle >= Warmup) begin
      unique case (phase)
        PH_SHARE_READ: begin
          share_count[grant_ctx] += 1;
          share_total += 1;
        end
        PH_SHARE_MIXED: begin
          share_count[grant_ctx] += longint'(accept_bytes);
          share_total += longint'(accept_bytes);
        end
        PH_SHARE_WAIT: begin
          if (grant_ctx % 2 == 1) begin
            share_count[grant_ctx] += 1;
            share_total += 1;
          end
        end
        default: ;
      endcase
    end
    if (phase == PH_STARVE) begin
      if (grant_ctx == 4'd0) begin
        if (low_grants > 0 && since_low > starve_worst) starve_worst = since_low;
        since_low = 0;
        low_grants++;
      end else begin
        since_low++;
      end
    end
  endtask

  // Late charges counted when they land
  task automatic measure_charge();
    if (charge_valid && phase == PH_SHARE_LATE_CHARGE && phase_cycle >= Warmup) begin
      share_count[charge_ctx] += longint'(charge_bytes);
      share_total += longint'(charge_bytes);
    end
  endtask

  // Rejoin phase: context 2 (weight 3) always has work, context 9 (weight 5)
  // comes and goes. On every return after a long idle period, context 9 must
  // be served before context 2 takes a second grant. It rejoins one quantum
  // behind, and one grant of context 2 already in flight can move the
  // scheduler on by Q(3), so context 9 then takes at most five grants in a
  // row: (k - 1) * Q(5) < 2 * Q(3) + Q(5).
  localparam int RejoinBusy = 2;
  localparam int RejoinBack = 9;
  localparam int RejoinRunBound = 5;
  localparam int RejoinWaitBound = 1;
  localparam int RejoinIdleMin = 1500;

  task automatic measure_rejoin();
    if (phase != PH_REJOIN || !accept) return;
    if (grant_ctx == 4'(RejoinBack)) begin
      if (rejoin_waiting) begin
        rejoin_waiting = 1'b0;
        rejoin_running = 1'b1;
        rejoin_run = 0;
        rejoins_checked++;
        if (rejoin_wait > rejoin_worst_wait) rejoin_worst_wait = rejoin_wait;
        check(rejoin_wait <= RejoinWaitBound, $sformatf(
              "cycle %0d context %0d waited for %0d grants of context %0d after rejoining",
              cycle,
              RejoinBack,
              rejoin_wait,
              RejoinBusy
              ));
      end
      if (rejoin_running) begin
        rejoin_run++;
        if (rejoin_run > rejoin_worst_run) rejoin_worst_run = rejoin_run;
        check(rejoin_run <= RejoinRunBound, $sformatf(
              "cycle %0d context %0d took %0d grants in a row after rejoining",
              cycle,
              RejoinBack,
              rejoin_run
              ));
      end
    end else begin
      rejoin_running = 1'b0;
      if (rejoin_waiting) rejoin_wait++;
    end
  endtask

  task automatic check_shares(input string what, input logic [N-1:0] judged = '1);
    longint weight_sum = 0;
    real worst = 0.0;
    int worst_ctx = 0;
    for (int ctx = 0; ctx < N; ctx++) if (judged[ctx]) weight_sum += longint'(weight[ctx]);
    for (int ctx = 0; ctx < N; ctx++) begin
      real expected;
      real error;
      if (!judged[ctx]) continue;
      expected = real'(share_total) * real'(weight[ctx]) / real'(weight_sum);
      error = (real'(share_count[ctx]) - expected) / expected;
      if (error < 0) error = -error;
      if (error > worst) begin
        worst = error;
        worst_ctx = ctx;
      end
      check(error <= 0.01, $sformatf(
            "%s: context %0d (weight %0d) got %0d of %0d, %.2f%% off its share",
            what,
            ctx,
            weight[ctx],
            share_count[ctx],
            share_total,
            100.0 * error
            ));
    end
    $display("%s: total %0d, worst context %0d (weight %0d) %.3f%% off its share", what,
             share_total, worst_ctx, weight[worst_ctx], 100.0 * worst);
    for (int ctx = 0; ctx < N; ctx++) share_count[ctx] = 0;
    share_total = 0;
  endtask

  task automatic end_phase();
    unique case (phase)
      PH_SHARE_READ: check_shares("saturated reads, grants");
      PH_SHARE_MIXED: check_shares("saturated, 32 to 128 bytes a grant, bytes");
      PH_SHARE_LATE_CHARGE:
      check_shares("charged 1 to 12 cycles late through the charge port, bytes");
      PH_SHARE_WAIT: check_shares("odd contexts waiting 64 cycles in 256, among themselves, grants", 16'haaaa);
      PH_STARVE: begin
        $display(
            "weight 1 against 15 at weight 15: %0d grants, at most %0d others between two (bound %0d)",
            low_grants, starve_worst, StarveBound);
        check(low_grants > 100, "weight-1 context served");
        check(starve_worst <= StarveBound, $sformatf(
              "weight-1 context waited %0d grants, bound %0d", starve_worst, StarveBound));
        check(starve_worst >= StarveBound - 30, "starvation bound approached");
      end
      PH_REJOIN: begin
        $display("rejoins: %0d checked, at most %0d grants waited, at most %0d in a row",
                 rejoins_checked, rejoin_worst_wait, rejoin_worst_run);
        check(rejoins_checked >= 20, "rejoins after an idle period");
      end
      default: ;
    endcase
    $display("phase %0d: %0d grants", int'(phase), grants_in_phase);
    check(grants_in_phase > longint'(PhaseCycles[phase] / 20), "grants in the phase");
    grants_in_phase = 0;
  endtask

  // Stimulus
  function automatic logic [7:0] random_bytes();
    return 8'(32 * $urandom_range(1, 4));
  endfunction

  task automatic set_weights();
    for (int ctx = 0; ctx < N; ctx++) begin
      unique case (phase)
        PH_SHARE_READ, PH_SHARE_MIXED, PH_SHARE_LATE_CHARGE:
        weight[ctx] <= WeightW'((ctx % 15) + 1);
        PH_SHARE_WAIT: weight[ctx] <= (ctx % 2 == 0) ? WeightW'(15) : WeightW'((ctx % 15) + 1);
        PH_STARVE: weight[ctx] <= (ctx == 0) ? WeightW'(1) : WeightW'(15);
        PH_REJOIN: weight[ctx] <= (ctx == RejoinBack) ? WeightW'(5) : WeightW'(3);
        PH_RANDOM_WRAP: weight[ctx] <= WeightW'(1 + $urandom_range(1));
        default: weight[ctx] <= WeightW'($urandom_range(15));
      endcase
    end
  endtask

  int random_bursts[N];

  task automatic drive();
    charge_valid <= 1'b0;
    charge_ctx   <= '0;
    charge_bytes <= '0;
    take_ok      <= 1'b1;
    accept_bytes <= 8'd128;
    waiting      <= '0;
    unique case (phase)
      PH_RANDOM, PH_RANDOM_WRAP: begin
        // Bursts of work and idle periods of random length per context
        for (int ctx = 0; ctx < N; ctx++) begin
          if (random_bursts[ctx] == 0) begin
            eligible[ctx] <= !eligible[ctx];
            random_bursts[ctx] = eligible[ctx] ? $urandom_range(1, 400) : $urandom_range(1, 60);
          end else begin
            random_bursts[ctx]--;
          end
          // Eligibility also flickers with quota and tokens, and an idle
          // context may be waiting for a shared resource
          if ($urandom_range(30) == 0) eligible[ctx] <= $urandom_range(1);
          waiting[ctx] <= (ctx % 3 == 0);
        end
        take_ok <= ($urandom_range(3) != 0);
        accept_bytes <= random_bytes();
        if ($urandom_range(3) == 0) begin
          charge_valid <= 1'b1;
          charge_ctx   <= 4'($urandom_range(N - 1));
          charge_bytes <= 8'(32 * $urandom_range(0, 4));
        end
        if ($urandom_range(20000) == 0) set_weights();

        // Context 6 waits through the whole wrap phase, which moves the
        // scheduler far enough to pull it up to the waiting floor
        if (phase == PH_RANDOM_WRAP) begin
          eligible[6] <= 1'b0;
          waiting[6]  <= 1'b1;
        end
      end
      PH_SHARE_READ: eligible <= '1;
      PH_SHARE_MIXED: begin
        eligible <= '1;
        accept_bytes <= random_bytes();
      end
      PH_SHARE_LATE_CHARGE: begin
        eligible <= '1;
        accept_bytes <= '0;
        if (late_ctx.size() != 0 && late_due[0] <= cycle) begin
          charge_valid <= 1'b1;
          charge_ctx   <= 4'(late_ctx.pop_front());
          charge_bytes <= 8'(late_bytes.pop_front());
          void'(late_due.pop_front());
        end
      end
      PH_SHARE_WAIT: begin
        // The odd contexts have work throughout but wait for a resource that
        // is taken for 64 cycles in every 256. They are judged among
        // themselves, while the even ones at weight 15 take the grants in
        // between.
        for (int ctx = 0; ctx < N; ctx++) begin
          eligible[ctx] <= (ctx % 2 == 0) || (cycle % 256 >= 64);
          waiting[ctx]  <= (ctx % 2 == 1);
        end
      end
      PH_STARVE: eligible <= '1;
      PH_REJOIN: begin
        logic [N-1:0] next = '0;
        next[RejoinBusy] = 1'b1;
        if (rejoin_idle > 0) begin
          rejoin_idle--;
          if (rejoin_idle == 0) begin
            next[RejoinBack] = 1'b1;
            rejoin_waiting = 1'b1;
            rejoin_wait = 0;
          end
        end else begin
          next[RejoinBack] = 1'b1;
          if ($urandom_range(150) == 0) rejoin_idle = RejoinIdleMin + $urandom_range(2000);
        end
        eligible <= next;
      end
      PH_AHEAD: begin
        // Context 5 never has work but takes a line a cycle at weight 1
        for (int ctx = 0; ctx < N; ctx++) eligible[ctx] <= (ctx != 5) && ($urandom_range(7) != 0);
        weight[5] <= WeightW'(1);
        charge_valid <= 1'b1;
        charge_ctx <= 4'd5;
        charge_bytes <= 8'd128;
      end
      default: eligible <= '0;
    endcase
  endtask

  initial begin
    void'($urandom(32'h77667131));
    eligible = '0;
    waiting = '0;
    weight = '0;
    take_ok = 1'b0;
    accept_bytes = '0;
    charge_valid = 1'b0;
    charge_ctx = '0;
    charge_bytes = '0;
    for (int ctx = 0; ctx < N; ctx++) begin
      vt[ctx] = 0;
      ahead[ctx] = 1'b0;
      eligible1[ctx] = 1'b0;
      charged1[ctx] = 1'b0;
      charged2[ctx] = 1'b0;
      sample_eligible1[ctx] = 1'b0;
      sample_eligible2[ctx] = 1'b0;
      sample_vt1[ctx] = 0;
      sample_vt2[ctx] = 0;
      share_count[ctx] = 0;
      random_bursts[ctx] = 0;
      weight[ctx] = WeightW'(1 + ctx % 15);
    end
    eligible = '1;
    now = 0;
    sample1 = '{valid: 1'b0, ctx: 0, vt: 0};
    sample2 = sample1;
    held_accept = '{valid: 1'b0, ctx: 0, bytes: 0, vt: 0};
    held_charge = held_accept;
    late_blocks = 0;
    phase = PH_SHARE_READ;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Sampled before this edge's updates, driven after them
  always @(posedge clk) begin
    if (rst_n) begin
      measure();
      measure_charge();
      measure_rejoin();
      if (accept && phase == PH_SHARE_LATE_CHARGE) begin
        late_ctx.push_back(int'(grant_ctx));
        late_bytes.push_back(int'(random_bytes()));
        late_due.push_back(cycle + $urandom_range(1, 12));
      end
      model_step();
      cycle++;
      phase_cycle++;
      if (phase_cycle == PhaseCycles[phase]) begin
        end_phase();
        phase = phase_e'(int'(phase) + 1);
        phase_cycle = 0;
        if (phase != PH_DONE) set_weights();
      end
      if (phase == PH_DONE) begin
        $display(
            "grants %0d, stale picks dropped %0d, ties %0d, idle raises %0d, ahead drops %0d, wraps %0d",
            grants_seen, stale_drops, ties_seen, idle_raises, ahead_drops, wraps_seen);
        $display("waiting contexts: %0d cycles kept more than a quantum behind, %0d raised to the floor",
                 wait_keeps, wait_floors);
        check(stale_drops > 1000, "stale picks dropped");
        check(ties_seen > 1000, "ties decided by index");
        check(idle_raises > 1000, "idle contexts pulled up");
        check(ahead_drops > 100, "charges dropped beyond the ahead limit");
        check(wraps_seen >= 2, "virtual time wrapped");
        check(wait_keeps > 1000, "waiting contexts kept their times");
        check(wait_floors > 100, "waiting contexts raised to the floor");
        if (LateAccept || LateCharge) begin
          $display("picks dropped only for a charge landing late: %0d", late_blocks);
          check(late_blocks > 1000, "picks dropped for a late charge");
        end
        $display("%0d passed, %0d failed", passed, failed);
        if (failed != 0) $fatal(1, "tb_wfq failed");
        $finish;
      end
      drive();
    end
  end

  always @(negedge clk) begin
    if (cycle > 2000000) $fatal(1, "tb_wfq watchdog");
  end

endmodule
