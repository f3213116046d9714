// Unit testbench for tg_csr; expected values follow the register map
module tb_tg_csr;
  import tg_pkg::*;

  localparam int unsigned NumCu = 16;
  localparam int unsigned NumSlice = 8;
  localparam int unsigned NumPort = NumSlice / 2;
  localparam int unsigned Watchdog = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  `include "tb_checks.svh"

  logic psel, penable, pwrite, pready, pslverr;
  logic [15:0] paddr;
  logic [31:0] pwdata, prdata;
  logic [3:0] pstrb;
  cfg_t cfg;
  rel_evt_t [NumCu-1:0] rel_evt;
  ctx_mask_t [NumCu-1:0] ctx_busy, ctx_stall, ctx_request;
  err_evt_t [NumCu-1:0] l1_err;
  err_evt_t [NumSlice-1:0] sl_err;
  bw_evt_t [NumPort-1:0] bw_evt;
  logic irq;
  range_cmd_t range_cmd;
  range_done_t [NumSlice-1:0] range_done;
  logic l1_flush_valid;
  ctx_t l1_flush_ctx;
  logic [NumCu-1:0] l1_flush_done;

  tg_csr #(
      .NumCu   (NumCu),
      .NumSlice(NumSlice)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .apb_psel_i      (psel),
      .apb_penable_i   (penable),
      .apb_pwrite_i    (pwrite),
      .apb_paddr_i     (paddr),
      .apb_pwdata_i    (pwdata),
      .apb_pstrb_i     (pstrb),
      .apb_pprot_i     (3'b000),
      .apb_prdata_o    (prdata),
      .apb_pready_o    (pready),
      .apb_pslverr_o   (pslverr),
      .cfg_o           (cfg),
      .range_cmd_o     (range_cmd),
      .sl_range_done_i (range_done),
      .l1_range_flush_valid_o(l1_flush_valid),
      .l1_range_flush_ctx_o  (l1_flush_ctx),
      .l1_range_flush_done_i (l1_flush_done),
      .l1_ctx_busy_i   (ctx_busy),
      .l1_ctx_stall_i  (ctx_stall),
      .l1_ctx_request_i(ctx_request),
      .l1_rel_evt_i    (rel_evt),
      .l1_err_evt_i    (l1_err),
      .sl_err_evt_i    (sl_err),
      .mem_bw_evt_i    (bw_evt),
      .irq_o           (irq)
  );

  // ---------------------------------------------------------------------------
  // Register map

  localparam logic [15:0] ID = 16'h0000, EXCL_RETRY = 16'h0004, IRQ_ENABLE = 16'h0008;
  localparam logic [15:0] IRQ_STATUS = 16'h000C, ERR_ADDR_LO = 16'h0010, ERR_ADDR_HI = 16'h0014;
  localparam logic [15:0] ERR_INFO = 16'h0018, ERR_COUNT = 16'h001C;
  localparam logic [15:0] RANGE_BASE_LO = 16'h0020, RANGE_BASE_HI = 16'h0024;
  localparam logic [15:0] RANGE_LIMIT_LO = 16'h0028, RANGE_LIMIT_HI = 16'h002C;
  localparam logic [15:0] RANGE_CTRL = 16'h0030, RANGE_STATUS = 16'h0034;
  localparam logic [7:0] MODE = 8'h00, WAY_MASK = 8'h04, QUOTA = 8'h08, WEIGHT = 8'h0C;
  localparam logic [7:0] RATE = 8'h10, DEPTH = 8'h14, STATUS = 8'h18, CNT_CLEAR = 8'h1C;
  localparam logic [7:0] RD_BYTES = 8'h20, WR_BYTES = 8'h28, RELEASES = 8'h30;
  localparam logic [7:0] REL_LAT_TOTAL = 8'h38, REL_LAT_MAX = 8'h40, STALL = 8'h48;
  localparam logic [7:0] MISS_CAP = 8'h50;

  function automatic logic [15:0] ctx_addr(int ctx, logic [7:0] offset);
    return 16'h1000 + 16'(ctx) * 16'h100 + 16'(offset);
  endfunction

  // Reset value and read mask of the RW registers
  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
  } rw_reg_t;

  rw_reg_t rw_regs[$];
  logic [31:0] model[logic [15:0]];

  task automatic build_map();
    rw_regs.push_back('{EXCL_RETRY, 32'h0000_0003, 32'h0000_00FF});
    rw_regs.push_back('{IRQ_ENABLE, 32'h0, 32'h0000_0003});
    rw_regs.push_back('{RANGE_BASE_LO, 32'h0, 32'hFFFF_FF80});
    rw_regs.push_back('{RANGE_BASE_HI, 32'h0, 32'h0000_FFFF});
    rw_regs.push_back('{RANGE_LIMIT_LO, 32'h0, 32'hFFFF_FF80});
    rw_regs.push_back('{RANGE_LIMIT_HI, 32'h0, 32'h0000_FFFF});
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      rw_regs.push_back('{ctx_addr(ctx, WAY_MASK), 32'h0000_FFFF, 32'h0000_FFFF});
      rw_regs.push_back('{ctx_addr(ctx, QUOTA), 32'h000C_0020, 32'h000F_003F});
      rw_regs.push_back('{ctx_addr(ctx, WEIGHT), 32'h0000_0001, 32'h0000_000F});
      rw_regs.push_back('{ctx_addr(ctx, RATE), 32'h0000_0800, 32'h8000_0FFF});
      rw_regs.push_back('{ctx_addr(ctx, DEPTH), 32'h0000_1000, 32'h0000_FFFF});
      rw_regs.push_back('{ctx_addr(ctx, MISS_CAP), 32'h0000_0011, 32'h0000_003F});
    end
    foreach (rw_regs[k]) model[rw_regs[k].addr] = rw_regs[k].reset;
  endtask

  // A value the register map accepts for each checked register
  function automatic bit legal(logic [15:0] addr, logic [31:0] value);
    if (addr < 16'h1000) return 1'b1;
    unique case (addr[7:0])
      WAY_MASK: return value[15:0] != 0;
      QUOTA: return value[5:0] >= 1 && value[5:0] <= 32 && value[19:16] >= 1 && value[19:16] <= 12;
      WEIGHT: return value[3:0] != 0;
      RATE: return value[11:0] != 0;
      MISS_CAP: return value[5:0] >= 4 && value[5:0] <= 32;
      default: return 1'b1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // APB driver; the number of wait states is not assumed

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits = 0;
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= write ? data : $urandom;
    pstrb <= write ? strb : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
      waits++;
    end while (!pready && waits < 8);
    check(waits <= 4, "at most three wait states");
    rdata = prdata;
    err   = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] want, input string name);
    logic [31:0] rdata;
    bit err;
    apb(1'b0, addr, '0, '0, rdata, err);
    check(!err, $sformatf("%s read has no error", name));
    check(rdata == want, $sformatf("%s at %h reads %h, expected %h", name, addr, rdata, want));
  endtask

  task automatic write_expect(input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input bit want_err, input string name);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, strb, rdata, err);
    check(err == want_err, $sformatf(
          "%s write to %h data %h strb %h: PSLVERR %0d, expected %0d",
          name,
          addr,
          data,
          strb,
          err,
          want_err
          ));
  endtask

  function automatic logic [31:0] strobe_merge(logic [31:0] old, logic [31:0] data,
                                               logic [3:0] strb);
    logic [31:0] result = old;
    for (int b = 0; b < 4; b++) if (strb[b]) result[b*8+:8] = data[b*8+:8];
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Event drivers and the counter model

  logic [47:0] exp_rd[NumCtx], exp_wr[NumCtx], exp_rel[NumCtx], exp_lat[NumCtx], exp_max[NumCtx];

  // An event counts once the block has registered it outside reset
  rel_evt_t [  NumCu-1:0] rel_sent;
  bw_evt_t  [NumPort-1:0] bw_sent;

  task automatic settle_events();
    if (rst_n) begin
      foreach (rel_sent[cu]) begin
        if (rel_sent[cu].valid) begin
          exp_rel[rel_sent[cu].ctx] += 1;
          exp_lat[rel_sent[cu].ctx] += 48'(rel_sent[cu].latency);
          if (48'(rel_sent[cu].latency) > exp_max[rel_sent[cu].ctx]) begin
            exp_max[rel_sent[cu].ctx] = 48'(rel_sent[cu].latency);
          end
        end
      end
      foreach (bw_sent[port]) begin
        if (bw_sent[port].valid && bw_sent[port].write)
          exp_wr[bw_sent[port].ctx] += 48'(bw_sent[port].bytes);
        if (bw_sent[port].valid && !bw_sent[port].write)
          exp_rd[bw_sent[port].ctx] += 48'(bw_sent[port].bytes);
      end
    end
    rel_sent = '0;
    bw_sent  = '0;
  endtask

  task automatic pulse_events(int cycles, bit big_latency);
    repeat (cycles) begin
      @(posedge clk);
      settle_events();
      for (int cu = 0; cu < NumCu; cu++) begin
        if (big_latency || $urandom_range(2) == 0) begin
          rel_sent[cu].valid = 1'b1;
          rel_sent[cu].ctx = big_latency ? 4'd0 : ctx_t'($urandom_range(3));
          rel_sent[cu].latency = big_latency ? 24'hFF_FFFF - 24'($urandom_range(255)) :
              24'($urandom_range(5000));
        end
      end
      for (int port = 0; port < NumPort; port++) begin
        if ($urandom_range(1) == 0) begin
          bw_sent[port].valid = 1'b1;
          bw_sent[port].ctx   = ctx_t'($urandom_range(NumCtx - 1));
          bw_sent[port].write = 1'($urandom_range(1));
          bw_sent[port].bytes = ($urandom_range(1) == 0) ? 8'd128 : 8'($urandom_range(255));
        end
      end
      rel_evt <= rel_sent;
      bw_evt  <= bw_sent;
    end
    @(posedge clk);
    settle_events();
    rel_evt <= '0;
    bw_evt  <= '0;
    repeat (8) @(posedge clk);
  endtask

  task automatic clear_expected();
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      exp_rd[ctx]  = 0;
      exp_wr[ctx]  = 0;
      exp_rel[ctx] = 0;
      exp_lat[ctx] = 0;
      exp_max[ctx] = 0;
    end
  endtask

  task automatic read_counter(int ctx, logic [7:0] offset, output logic [47:0] value);
    logic [31:0] lo, hi;
    bit err;
    apb(1'b0, ctx_addr(ctx, offset), '0, '0, lo, err);
    check(!err, "counter low read");
    apb(1'b0, ctx_addr(ctx, offset + 8'h4), '0, '0, hi, err);
    check(!err, "counter high read");
    check(hi[31:16] == 0, "counter high reserved bits");
    value = {hi[15:0], lo};
  endtask

  task automatic check_counters(string when);
    logic [47:0] value;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      read_counter(ctx, RD_BYTES, value);
      check(value == exp_rd[ctx], $sformatf(
            "%s RD_BYTES ctx %0d %h expected %h", when, ctx, value, exp_rd[ctx]));
      read_counter(ctx, WR_BYTES, value);
      check(value == exp_wr[ctx], $sformatf(
            "%s WR_BYTES ctx %0d %h expected %h", when, ctx, value, exp_wr[ctx]));
      read_counter(ctx, RELEASES, value);
      check(value == exp_rel[ctx], $sformatf(
            "%s RELEASES ctx %0d %h expected %h", when, ctx, value, exp_rel[ctx]));
      read_counter(ctx, REL_LAT_TOTAL, value);
      check(value == exp_lat[ctx], $sformatf(
            "%s REL_LAT_TOTAL ctx %0d %h expected %h", when, ctx, value, exp_lat[ctx]));
      read_counter(ctx, REL_LAT_MAX, value);
      check(value == exp_max[ctx], $sformatf(
            "%s REL_LAT_MAX ctx %0d %h expected %h", when, ctx, value, exp_max[ctx]));
    end
  endtask

  task automatic error_event(int source, err_kind_e kind, ctx_t ctx, addr_t addr);
    err_evt_t evt;
    evt = '{valid: 1'b1, kind: kind, ctx: ctx, addr: addr};
    @(posedge clk);
    if (source < NumCu) l1_err[source] <= evt;
    else sl_err[source-NumCu] <= evt;
    @(posedge clk);
    l1_err  <= '0;
    sl_err  <= '0;
    repeat (4) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Context activity: the drained flag follows the request and release history

  int unsigned activity_cycle;
  longint last_request[NumCtx];
  longint last_clean_release[NumCtx];
  longint release_at[NumCtx];
  longint expect_stall[NumCtx];
  logic [NumCtx-1:0] busy_level[NumCu];

  function automatic void clear_history();
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      last_request[ctx] = -1;
      last_clean_release[ctx] = -1;
      release_at[ctx] = -10;
      expect_stall[ctx] = 0;
    end
    for (int cu = 0; cu < NumCu; cu++) busy_level[cu] = '0;
  endfunction

  function automatic bit expect_drained(int ctx);
    if (last_request[ctx] < 0) return 1'b1;
    return last_clean_release[ctx] > last_request[ctx] &&
        longint'(activity_cycle) >= last_clean_release[ctx] + 2;
  endfunction

  // Account for what the block saw in the cycle that just ended
  task automatic account_activity();
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      bit busy = 1'b0, stall = 1'b0, request = 1'b0, release_ = 1'b0;
      for (int cu = 0; cu < NumCu; cu++) begin
        busy = busy | ctx_busy[cu][ctx];
        stall = stall | ctx_stall[cu][ctx];
        request = request | ctx_request[cu][ctx];
        release_ = release_ | (rel_evt[cu].valid && rel_evt[cu].system && rel_evt[cu].ctx == ctx);
      end
      if (stall) expect_stall[ctx]++;
      // The releasing instruction no longer counts as busy one cycle later
      if (release_at[ctx] == longint'(activity_cycle) - 1 && !busy && !request &&
          last_request[ctx] < release_at[ctx]) begin
        last_clean_release[ctx] = longint'(activity_cycle) - 1;
      end
      if (request) last_request[ctx] = activity_cycle;
      if (release_) release_at[ctx] = activity_cycle;
    end
    activity_cycle++;
  endtask

  // Random busy levels, stalls, requests and releases of contexts 0 to 5
  // In the second half no request arrives and the L1s go idle, so releases
  // can drain contexts again
  task automatic activity(int cycles, int request_odds);
    for (int step = 0; step < cycles; step++) begin
      bit tail;
      tail = (step >= cycles / 2);
      @(posedge clk);
      account_activity();
      for (int cu = 0; cu < NumCu; cu++) begin
        rel_evt_t evt = '0;
        if (!tail && $urandom_range(40) == 0) busy_level[cu][$urandom_range(5)] ^= 1'b1;
        if (tail && $urandom_range(30) == 0) busy_level[cu] = '0;
        ctx_busy[cu] <= busy_level[cu];
        ctx_stall[cu] <= ($urandom_range(
            3
        ) == 0) ? ctx_mask_t'(1 << $urandom_range(
            NumCtx - 1
        )) : '0;
        ctx_request[cu] <= (!tail && $urandom_range(
            request_odds
        ) == 0) ? ctx_mask_t'(1 << $urandom_range(
            5
        )) : '0;
        if ($urandom_range(10) == 0) begin
          evt.valid = 1'b1;
          evt.ctx = ctx_t'($urandom_range(5));
          evt.system = ($urandom_range(3) != 0);
          evt.latency = 24'($urandom_range(100));
        end
        rel_evt[cu] <= evt;
      end
    end
    // Quiet: busy levels stay, nothing else happens
    @(posedge clk);
    account_activity();
    ctx_stall <= '0;
    ctx_request <= '0;
    rel_evt <= '0;
    repeat (3) begin
      @(posedge clk);
      account_activity();
    end
  endtask

  int drained_seen, undrained_seen;

  task automatic check_drained(string when);
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (ctx < 6 && expect_drained(ctx)) drained_seen++;
      if (ctx < 6 && !expect_drained(ctx)) undrained_seen++;
      read_expect(ctx_addr(ctx, STATUS), 32'(expect_drained(ctx)), $sformatf(
                  "%s STATUS ctx %0d", when, ctx));
    end
  endtask

  // One instruction of ctx on cu: request, then a release event some cycles later
  task automatic directed_release(int ctx, int request_cu, int release_cu, bit system, int busy_cu,
                                  string when, bit want);
    @(posedge clk);
    account_activity();
    ctx_request[request_cu][ctx] <= 1'b1;
    @(posedge clk);
    account_activity();
    ctx_request <= '0;
    if (busy_cu >= 0) ctx_busy[busy_cu][ctx] <= 1'b1;
    repeat (3) begin
      @(posedge clk);
      account_activity();
    end
    rel_evt[release_cu] <= '{valid: 1'b1, ctx: ctx_t'(ctx), system: system, latency: 24'd5};
    @(posedge clk);
    account_activity();
    rel_evt <= '0;
    repeat (3) begin
      @(posedge clk);
      account_activity();
    end
    check(expect_drained(ctx) == want, $sformatf("model agrees on %s", when));
    read_expect(ctx_addr(ctx, STATUS), 32'(want), when);
    ctx_busy <= '0;
    @(posedge clk);
    account_activity();
  endtask

  task automatic stall_counters(string when);
    logic [47:0] value;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      read_counter(ctx, STALL, value);
      check(value == 48'(expect_stall[ctx]), $sformatf(
            "%s STALL ctx %0d %0d expected %0d", when, ctx, value, expect_stall[ctx]));
    end
  endtask

  // ---------------------------------------------------------------------------

  // Slices answer every range start after a few cycles each, one of them
  // with a write error when asked to
  int unsigned range_wait[NumSlice];
  int unsigned range_starts;
  range_cmd_t range_started;
  bit range_fail;

  always @(posedge clk) begin
    for (int slice = 0; slice < NumSlice; slice++) begin
      range_done[slice] <= '0;
      if (range_cmd.start) begin
        range_wait[slice] = 2 + $urandom_range(40);
      end else if (range_wait[slice] == 1) begin
        range_done[slice] <= '{done: 1'b1, err: range_fail && slice == NumSlice - 1};
        range_wait[slice] = 0;
      end else if (range_wait[slice] > 1) begin
        range_wait[slice]--;
      end
    end
    if (range_cmd.start) begin
      range_starts++;
      range_started = range_cmd;
    end
  end

  // Every L1 answers a flush request after a few cycles, and the slices
  // must not start a flush before the last answer
  int unsigned l1_wait[NumCu];
  int unsigned l1_flushes;
  bit l1_answered;

  always @(posedge clk) begin
    for (int cu = 0; cu < NumCu; cu++) begin
      l1_flush_done[cu] <= 1'b0;
      if (l1_flush_valid) begin
        l1_wait[cu] = 1 + $urandom_range(30);
      end else if (l1_wait[cu] == 1) begin
        l1_flush_done[cu] <= 1'b1;
        l1_wait[cu] = 0;
      end else if (l1_wait[cu] > 1) begin
        l1_wait[cu]--;
      end
    end
    if (l1_flush_valid) begin
      l1_flushes++;
      l1_answered = 1'b0;
    end
    if (l1_flush_done != '0) begin
      l1_answered = 1'b1;
      for (int cu = 0; cu < NumCu; cu++) if (l1_wait[cu] != 0) l1_answered = 1'b0;
    end
    if (range_cmd.start && range_cmd.flush) begin
      check(l1_answered, "slices start a flush only after every L1 has flushed");
      check(l1_flush_ctx == range_cmd.ctx, "L1 flush context matches the range context");
    end
  end

  task automatic range_wait_idle(input string name);
    logic [31:0] rdata;
    bit err;
    int polls = 0;
    do begin
      apb(1'b0, RANGE_STATUS, '0, '0, rdata, err);
      polls++;
    end while (rdata[0] && polls < 100);
    check(!rdata[0], $sformatf("%s: BUSY clears", name));
  endtask

  int cycle;
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) check(!pready, "no PREADY in reset");
    if (pslverr) check(psel && penable && pready, "PSLVERR only in the access phase");
    if (cycle > Watchdog) begin
      check(1'b0, "watchdog");
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "tb_tg_csr watchdog");
    end
  end

  initial begin
    logic [31:0] rdata;
    logic [47:0] value, at_low_read;
    bit err;
    void'($urandom(32'h63737231));
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    rel_evt = '0;
    ctx_busy = '0;
    ctx_stall = '0;
    ctx_request = '0;
    l1_err = '0;
    sl_err = '0;
    bw_evt = '0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      exp_rd[ctx]  = 0;
      exp_wr[ctx]  = 0;
      exp_rel[ctx] = 0;
      exp_lat[ctx] = 0;
      exp_max[ctx] = 0;
    end
    build_map();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Reset values
    read_expect(ID, 32'h0110_0810, "ID");
    read_expect(IRQ_STATUS, 32'h0, "IRQ_STATUS");
    read_expect(ERR_ADDR_LO, 32'h0, "ERR_ADDR_LO");
    read_expect(ERR_ADDR_HI, 32'h0, "ERR_ADDR_HI");
    read_expect(ERR_INFO, 32'h0, "ERR_INFO");
    read_expect(ERR_COUNT, 32'h0, "ERR_COUNT");
    read_expect(RANGE_CTRL, 32'h0, "RANGE_CTRL");
    read_expect(RANGE_STATUS, 32'h0, "RANGE_STATUS");
    foreach (rw_regs[k]) read_expect(rw_regs[k].addr, rw_regs[k].reset, "reset value");
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      read_expect(ctx_addr(ctx, MODE), 32'h0, "MODE");
      read_expect(ctx_addr(ctx, STATUS), 32'h1, "STATUS");
      read_expect(ctx_addr(ctx, CNT_CLEAR), 32'h0, "CNT_CLEAR");
      for (logic [7:0] offset = 8'h20; offset <= 8'h4C; offset += 4) begin
        read_expect(ctx_addr(ctx, offset), 32'h0, "counter");
      end
    end
    check(!irq, "no interrupt after reset");
    check(
        cfg.retry_limit == 8'd3 && cfg.ctx[7].weight == 4'd1 && cfg.ctx[3].way_mask == 16'hFFFF &&
          cfg.ctx[0].quota == 6'd32 && cfg.ctx[0].wb_quota == 4'd12 && cfg.ctx[9].reg_rate == 12'h800 &&
          !cfg.ctx[9].reg_enable && cfg.ctx[15].reg_depth == 16'h1000 &&
          cfg.ctx[2].mode == MODE_RELEASE_TRACKED && cfg.ctx[11].miss_cap == 6'd17,
        "configuration after reset");

    // Unmapped addresses and misaligned ones
    begin
      logic [15:0] bad[$] = '{
          16'h0038,
          16'h003C,
          16'h0040,
          16'h0100,
          16'h0FFC,
          16'h1054,
          16'h107C,
          16'h1080,
          16'h10FC,
          16'h1F80,
          16'h2000,
          16'h8000,
          16'hFFFC,
          16'h0005,
          16'h1002,
          16'h1103,
          16'h0022
      };
      foreach (bad[k]) begin
        apb(1'b0, bad[k], '0, '0, rdata, err);
        check(err && rdata == 0, $sformatf("read of unmapped %h errs and returns zero", bad[k]));
        apb(1'b1, bad[k], 32'hFFFF_FFFF, 4'hF, rdata, err);
        check(err, $sformatf("write of unmapped %h errs", bad[k]));
      end
    end
    read_expect(EXCL_RETRY, 32'h3, "EXCL_RETRY untouched by unmapped writes");
    read_expect(ctx_addr(0, WAY_MASK), 32'hFFFF, "WAY_MASK untouched by unmapped writes");

    // Read-only registers
    write_expect(ID, 32'h1234_5678, 4'hF, 1'b1, "ID");
    write_expect(ERR_ADDR_LO, 32'h1, 4'hF, 1'b1, "ERR_ADDR_LO");
    write_expect(ERR_ADDR_HI, 32'h1, 4'hF, 1'b1, "ERR_ADDR_HI");
    write_expect(RANGE_STATUS, 32'h3, 4'hF, 1'b1, "RANGE_STATUS");
    for (int ctx = 0; ctx < NumCtx; ctx += 5) begin
      write_expect(ctx_addr(ctx, STATUS), 32'h0, 4'hF, 1'b1, "STATUS");
      for (logic [7:0] offset = 8'h20; offset <= 8'h4C; offset += 4) begin
        write_expect(ctx_addr(ctx, offset), 32'hFFFF_FFFF, 4'hF, 1'b1, "counter");
      end
    end
    read_expect(ID, 32'h0110_0810, "ID after write");
    read_expect(ctx_addr(0, STATUS), 32'h1, "STATUS after write");

    // Read and write of every RW register with random strobes
    repeat (4) begin
      foreach (rw_regs[k]) begin
        logic [31:0] data;
        logic [3:0] strb;
        logic [31:0] value_new;
        bit want_err;
        data = $urandom;
        strb = 4'($urandom_range(15));
        value_new = strobe_merge(model[rw_regs[k].addr], data, strb) & rw_regs[k].mask;
        want_err = !legal(rw_regs[k].addr, value_new);
        write_expect(rw_regs[k].addr, data, strb, want_err, "RW register");
        if (!want_err) model[rw_regs[k].addr] = value_new;
        read_expect(rw_regs[k].addr, model[rw_regs[k].addr], "RW readback");
      end
    end

    // Configuration follows the registers
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      check(cfg.ctx[ctx].way_mask == model[ctx_addr(ctx, WAY_MASK)][15:0], "cfg way mask");
      check(cfg.ctx[ctx].quota == model[ctx_addr(ctx, QUOTA)][5:0], "cfg quota");
      check(cfg.ctx[ctx].wb_quota == model[ctx_addr(ctx, QUOTA)][19:16], "cfg write-back quota");
      check(cfg.ctx[ctx].weight == model[ctx_addr(ctx, WEIGHT)][3:0], "cfg weight");
      check(cfg.ctx[ctx].reg_rate == model[ctx_addr(ctx, RATE)][11:0], "cfg rate");
      check(cfg.ctx[ctx].reg_enable == model[ctx_addr(ctx, RATE)][31], "cfg enable");
      check(cfg.ctx[ctx].reg_depth == model[ctx_addr(ctx, DEPTH)][15:0], "cfg depth");
      check(cfg.ctx[ctx].miss_cap == model[ctx_addr(ctx, MISS_CAP)][5:0], "cfg miss-entry cap");
    end
    check(cfg.retry_limit == model[EXCL_RETRY][7:0], "cfg retry limit");

    // Value checks
    write_expect(ctx_addr(3, WAY_MASK), 32'h0, 4'hF, 1'b1, "WAY_MASK of 0");
    write_expect(ctx_addr(3, WAY_MASK), 32'hFFFF_0000, 4'hF, 1'b1, "WAY_MASK of 0 in its field");
    write_expect(ctx_addr(3, WAY_MASK), 32'h0000_0100, 4'hF, 1'b0, "WAY_MASK of one way");
    write_expect(ctx_addr(3, WAY_MASK), 32'h0, 4'h1, 1'b0, "WAY_MASK low byte 0, high byte kept");
    read_expect(ctx_addr(3, WAY_MASK), 32'h0000_0100, "WAY_MASK merged");
    write_expect(ctx_addr(3, WAY_MASK), 32'h0, 4'h2, 1'b1, "WAY_MASK strobed to 0");
    read_expect(ctx_addr(3, WAY_MASK), 32'h0000_0100, "WAY_MASK unchanged after PSLVERR");
    write_expect(ctx_addr(4, QUOTA), 32'h000C_0000, 4'hF, 1'b1, "QUOTA TXN 0");
    write_expect(ctx_addr(4, QUOTA), 32'h000C_0021, 4'hF, 1'b1, "QUOTA TXN 33");
    write_expect(ctx_addr(4, QUOTA), 32'h000C_003F, 4'hF, 1'b1, "QUOTA TXN 63");
    write_expect(ctx_addr(4, QUOTA), 32'h0000_0010, 4'hF, 1'b1, "QUOTA WB 0");
    write_expect(ctx_addr(4, QUOTA), 32'h000D_0010, 4'hF, 1'b1, "QUOTA WB 13");
    write_expect(ctx_addr(4, QUOTA), 32'h000F_0010, 4'hF, 1'b1, "QUOTA WB 15");
    write_expect(ctx_addr(4, QUOTA), 32'h0001_0001, 4'hF, 1'b0, "QUOTA minimum");
    read_expect(ctx_addr(4, QUOTA), 32'h0001_0001, "QUOTA minimum");
    write_expect(ctx_addr(4, QUOTA), 32'hFFFC_FFE0, 4'hF, 1'b0, "QUOTA maximum with reserved bits");
    read_expect(ctx_addr(4, QUOTA), 32'h000C_0020, "QUOTA maximum");
    write_expect(ctx_addr(8, MISS_CAP), 32'h0000_0000, 4'hF, 1'b1, "MISS_CAP of 0");
    write_expect(ctx_addr(8, MISS_CAP), 32'h0000_0003, 4'hF, 1'b1, "MISS_CAP of 3");
    write_expect(ctx_addr(8, MISS_CAP), 32'h0000_0021, 4'hF, 1'b1, "MISS_CAP of 33");
    write_expect(ctx_addr(8, MISS_CAP), 32'h0000_0040, 4'hF, 1'b1, "MISS_CAP of 0 in its field");
    write_expect(ctx_addr(8, MISS_CAP), 32'hFFFF_FF00, 4'h1, 1'b1, "MISS_CAP strobed to 0");
    read_expect(ctx_addr(8, MISS_CAP), model[ctx_addr(8, MISS_CAP)], "MISS_CAP unchanged after PSLVERR");
    write_expect(ctx_addr(8, MISS_CAP), 32'hFFFF_FFC4, 4'hF, 1'b0, "MISS_CAP of 4 with reserved bits");
    read_expect(ctx_addr(8, MISS_CAP), 32'h0000_0004, "MISS_CAP minimum");
    write_expect(ctx_addr(8, MISS_CAP), 32'h0000_0020, 4'hF, 1'b0, "MISS_CAP of 32");
    read_expect(ctx_addr(8, MISS_CAP), 32'h0000_0020, "MISS_CAP maximum");
    @(posedge clk);
    check(cfg.ctx[8].miss_cap == 6'd32, "miss-entry cap reaches cfg");
    model[ctx_addr(8, MISS_CAP)] = 32'h0000_0020;
    write_expect(ctx_addr(5, WEIGHT), 32'h0000_0010, 4'hF, 1'b1, "WEIGHT of 0");
    write_expect(ctx_addr(5, WEIGHT), 32'h0000_000F, 4'hF, 1'b0, "WEIGHT of 15");
    @(posedge clk);
    check(cfg.ctx[5].weight == 4'hF, "weight reaches cfg");
    write_expect(ctx_addr(6, RATE), 32'h8000_0000, 4'hF, 1'b1, "RATE of 0 enabled");
    write_expect(ctx_addr(6, RATE), 32'h0000_0000, 4'hF, 1'b1, "RATE of 0 disabled");
    write_expect(ctx_addr(6, RATE), 32'h8000_0001, 4'hF, 1'b0, "RATE of 1 enabled");
    @(posedge clk);
    check(cfg.ctx[6].reg_enable && cfg.ctx[6].reg_rate == 12'h1, "rate reaches cfg");
    write_expect(ctx_addr(7, MODE), 32'h3, 4'hF, 1'b1, "MODE of 3");
    read_expect(ctx_addr(7, MODE), 32'h0, "MODE unchanged");
    // Every context is drained after reset, so a mode change is accepted
    write_expect(ctx_addr(7, MODE), 32'h2, 4'hF, 1'b0, "MODE streaming while drained");
    read_expect(ctx_addr(7, MODE), 32'h2, "MODE streaming");
    @(posedge clk);
    check(cfg.ctx[7].mode == MODE_STREAMING, "mode reaches cfg");
    write_expect(ctx_addr(7, MODE), 32'h2, 4'hF, 1'b0, "MODE rewritten");
    write_expect(ctx_addr(7, MODE), 32'h1, 4'hF, 1'b0, "MODE write-through");
    read_expect(ctx_addr(7, MODE), 32'h1, "MODE write-through");
    write_expect(RANGE_CTRL, 32'h0001_0000, 4'hF, 1'b1, "RANGE_CTRL START with OP 0");
    read_expect(RANGE_CTRL, 32'h0, "RANGE_CTRL unchanged");
    write_expect(RANGE_CTRL, 32'h0000_0205, 4'hF, 1'b0, "RANGE_CTRL without START");
    read_expect(RANGE_CTRL, 32'h0000_0205, "RANGE_CTRL fields");
    write_expect(RANGE_CTRL, 32'h0001_0000, 4'h4, 1'b0, "RANGE_CTRL START keeping OP");
    read_expect(RANGE_CTRL, 32'h0000_0205, "START reads 0");
    write_expect(RANGE_CTRL, 32'h0001_0000, 4'hF, 1'b1, "RANGE_CTRL START clearing OP");
    range_wait_idle("START keeping OP");
    check(range_starts == 1, "one range start");
    check(range_started.ctx == 4'd5 && !range_started.flush && range_started.invalidate,
          "range start carries CTX and OP");
    read_expect(IRQ_STATUS, 32'h2, "RANGE_DONE after the operation");
    check(irq == model[IRQ_ENABLE][1], "interrupt follows the RANGE_DONE enable");
    write_expect(IRQ_STATUS, 32'h2, 4'hF, 1'b0, "RANGE_DONE cleared");

    // A range operation with a write error, refused writes while it runs
    write_expect(IRQ_ENABLE, 32'h2, 4'hF, 1'b0, "IRQ_ENABLE RANGE_DONE");
    write_expect(RANGE_BASE_LO, 32'h1234_5680, 4'hF, 1'b0, "RANGE_BASE_LO");
    write_expect(RANGE_LIMIT_HI, 32'h0000_00AB, 4'hF, 1'b0, "RANGE_LIMIT_HI");
    range_fail = 1'b1;
    write_expect(RANGE_CTRL, 32'h0001_0307, 4'hF, 1'b0, "RANGE_CTRL START flush and invalidate");
    read_expect(RANGE_STATUS, 32'h1, "BUSY right after START");
    write_expect(RANGE_BASE_LO, 32'h0, 4'hF, 1'b1, "RANGE_BASE_LO while busy");
    write_expect(RANGE_CTRL, 32'h0000_0101, 4'hF, 1'b1, "RANGE_CTRL while busy");
    range_wait_idle("failed operation");
    check(range_started.flush && range_started.invalidate && range_started.ctx == 4'd7
          && range_started.base[31-7:0] == 25'(32'h1234_5680 >> 7)
          && range_started.limit[47-7:32-7] == 16'h00AB, "range start carries the bounds");
    read_expect(RANGE_STATUS, 32'h2, "ERROR after a failed operation");
    read_expect(IRQ_STATUS, 32'h2, "RANGE_DONE after a failed operation");
    check(irq, "range-done interrupt");
    range_fail = 1'b0;
    write_expect(RANGE_CTRL, 32'h0001_0101, 4'hF, 1'b0, "RANGE_CTRL START flush");
    read_expect(RANGE_STATUS, 32'h1, "START clears ERROR");
    range_wait_idle("clean operation");
    read_expect(RANGE_STATUS, 32'h0, "no ERROR after a clean operation");
    check(range_starts == 3, "three range starts");
    check(l1_flushes == 2, "two L1 flush requests, none for the invalidation");
    write_expect(IRQ_STATUS, 32'h2, 4'hF, 1'b0, "RANGE_DONE cleared again");
    write_expect(IRQ_ENABLE, 32'h0, 4'hF, 1'b0, "IRQ_ENABLE cleared");

    // Error log, count and interrupt
    write_expect(IRQ_ENABLE, 32'h1, 4'hF, 1'b0, "IRQ_ENABLE");
    error_event(20, ERR_AXI_WRITE, 4'd9, 48'hABCD_1234_5680);
    read_expect(ERR_ADDR_LO, 32'h1234_5680, "ERR_ADDR_LO");
    read_expect(ERR_ADDR_HI, 32'h0000_ABCD, "ERR_ADDR_HI");
    read_expect(ERR_INFO, 32'h8000_0409, "ERR_INFO");
    read_expect(ERR_COUNT, 32'h1, "ERR_COUNT");
    read_expect(IRQ_STATUS, 32'h1, "IRQ_STATUS");
    check(irq, "interrupt raised");
    error_event(2, ERR_REQ_ALIGN, 4'd1, 48'h0000_0000_0044);
    read_expect(ERR_INFO, 32'h8000_0409, "first error kept");
    read_expect(ERR_COUNT, 32'h2, "second error counted");
    write_expect(ERR_INFO, 32'h8000_0000, 4'h7, 1'b0, "ERR_INFO write without the VALID byte");
    read_expect(ERR_INFO, 32'h8000_0409, "VALID kept without strobe");
    write_expect(IRQ_STATUS, 32'h1, 4'hF, 1'b0, "IRQ_STATUS clear");
    read_expect(IRQ_STATUS, 32'h0, "IRQ_STATUS cleared");
    check(!irq, "interrupt cleared");
    write_expect(ERR_INFO, 32'h8000_0000, 4'hF, 1'b0, "ERR_INFO clear");
    read_expect(ERR_INFO, 32'h0, "log cleared");
    read_expect(ERR_ADDR_LO, 32'h0, "address cleared");
    read_expect(ERR_COUNT, 32'h2, "count kept by the clear");
    write_expect(IRQ_ENABLE, 32'h0, 4'hF, 1'b0, "IRQ_ENABLE off");
    // Simultaneous errors: the log takes one of them and counts both
    fork
      error_event(NumCu + 1, ERR_AXI_READ, 4'd3, 48'h0000_0000_8000);
      error_event(NumCu + 2, ERR_EXCL_FAIL, 4'd12, 48'h0000_0001_0000);
    join
    read_expect(ERR_COUNT, 32'h4, "two errors in one cycle");
    apb(1'b0, ERR_INFO, '0, '0, rdata, err);
    check(rdata == 32'h8000_0303 || rdata == 32'h8000_060C,
          "one of the simultaneous errors logged");
    read_expect(IRQ_STATUS, 32'h1, "status set with the interrupt disabled");
    check(!irq, "no interrupt while disabled");
    write_expect(ERR_COUNT, 32'h0000_FFFE, 4'hF, 1'b0, "ERR_COUNT load");
    read_expect(ERR_COUNT, 32'hFFFE, "ERR_COUNT loaded");
    error_event(0, ERR_EXCL_NOMON, 4'd0, 48'h80);
    error_event(NumCu, ERR_REQ_FIELD, 4'd0, 48'h100);
    error_event(5, ERR_REQ_FIELD, 4'd0, 48'h100);
    read_expect(ERR_COUNT, 32'hFFFF, "ERR_COUNT saturates");
    write_expect(ERR_COUNT, 32'h0000_0012, 4'h1, 1'b0, "ERR_COUNT byte load");
    read_expect(ERR_COUNT, 32'hFF12, "ERR_COUNT merged load");

    // Counters
    pulse_events(400, 1'b0);
    check_counters("traffic");

    // High half latched by the low read: the low read is followed by more events
    pulse_events(40, 1'b1);
    check(exp_lat[0][47:32] != 0, "latency total above 2^32");
    apb(1'b0, ctx_addr(0, REL_LAT_TOTAL), '0, '0, rdata, err);
    at_low_read = exp_lat[0];
    check(rdata == at_low_read[31:0], "REL_LAT_TOTAL low");
    pulse_events(60, 1'b1);
    check(exp_lat[0][47:32] != at_low_read[47:32], "high half moved after the low read");
    apb(1'b0, ctx_addr(0, REL_LAT_TOTAL + 8'h4), '0, '0, rdata, err);
    check(rdata == 32'(at_low_read[47:32]), $sformatf(
          "REL_LAT_TOTAL high latched: %h expected %h", rdata, at_low_read[47:32]));
    apb(1'b0, ctx_addr(0, REL_LAT_TOTAL + 8'h4), '0, '0, rdata, err);
    check(rdata == 32'(at_low_read[47:32]), "high half holds until the next low read");
    check_counters("large");

    // Counter clear
    write_expect(ctx_addr(1, CNT_CLEAR), 32'h1, 4'hE, 1'b0, "CNT_CLEAR without its strobe");
    read_counter(1, RELEASES, value);
    check(value == exp_rel[1] && value != 0, "no clear without strobe");
    apb(1'b0, ctx_addr(0, RELEASES), '0, '0, rdata, err);
    write_expect(ctx_addr(0, CNT_CLEAR), 32'h1, 4'hF, 1'b0, "CNT_CLEAR");
    read_expect(ctx_addr(0, RELEASES + 8'h4), 32'h0, "latched high half cleared");
    exp_rd[0]  = 0;
    exp_wr[0]  = 0;
    exp_rel[0] = 0;
    exp_lat[0] = 0;
    exp_max[0] = 0;
    check_counters("after clear");
    read_counter(0, STALL, value);
    check(value == 0, "stall counter");

    // Reset in the middle of traffic and of an APB transfer
    fork
      pulse_events(30, 1'b0);
      begin
        repeat (10) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        clear_expected();
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
    join
    read_expect(ctx_addr(3, WAY_MASK), 32'hFFFF, "WAY_MASK reset again");
    read_expect(ERR_COUNT, 32'h0, "ERR_COUNT reset again");
    check_counters("after reset");

    // An access in the first cycle after reset, and one begun during reset
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    read_expect(ID, 32'h0110_0810, "ID in the first cycle after reset");
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    fork
      write_expect(ctx_addr(2, WEIGHT), 32'h5, 4'hF, 1'b0, "WEIGHT write begun in reset");
      begin
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end
    join
    read_expect(ctx_addr(2, WEIGHT), 32'h5, "WEIGHT written after reset");
    read_expect(ctx_addr(0, MODE), 32'h0, "no stray write");

    // Drained flag, mode changes and stall cycles; counters restart from here
    write_expect(ctx_addr(7, MODE), 32'h0, 4'hF, 1'b0, "MODE back to release-tracked");
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      write_expect(ctx_addr(ctx, CNT_CLEAR), 32'h1, 4'hF, 1'b0, "CNT_CLEAR before activity");
    end
    clear_history();
    @(posedge clk);
    account_activity();
    check_drained("after reset");
    directed_release(2, 3, 3, 1'b1, -1, "system release alone", 1'b1);
    directed_release(2, 3, 3, 1'b0, -1, "device release", 1'b0);
    directed_release(2, 1, 3, 1'b1, 6, "system release with another CU busy", 1'b0);
    directed_release(2, 1, 3, 1'b1, 3, "system release with its own CU busy", 1'b0);
    directed_release(4, 0, 5, 1'b1, -1, "system release on another CU", 1'b1);
    directed_release(9, 15, 0, 1'b1, 8, "system release of a busy context", 1'b0);
    write_expect(ctx_addr(9, MODE), 32'h2, 4'hF, 1'b1, "MODE change of a busy context");
    write_expect(ctx_addr(9, MODE), 32'h0, 4'hF, 1'b0, "current MODE of a busy context");
    write_expect(ctx_addr(4, MODE), 32'h2, 4'hF, 1'b0, "MODE change of a drained context");
    read_expect(ctx_addr(4, MODE), 32'h2, "MODE of a drained context");
    // A request in the cycle after the release wins
    @(posedge clk);
    account_activity();
    rel_evt[7] <= '{valid: 1'b1, ctx: ctx_t'(4), system: 1'b1, latency: 24'd9};
    @(posedge clk);
    account_activity();
    rel_evt <= '0;
    ctx_request[2][4] <= 1'b1;
    @(posedge clk);
    account_activity();
    ctx_request <= '0;
    repeat (3) begin
      @(posedge clk);
      account_activity();
    end
    read_expect(ctx_addr(4, STATUS), 32'h0, "request right after a release");
    check(!expect_drained(4), "model agrees on a request right after a release");
    begin
      int mode[NumCtx];
      for (int ctx = 0; ctx < NumCtx; ctx++) mode[ctx] = (ctx == 4) ? 2 : 0;
      for (int round = 0; round < 24; round++) begin
        activity(40 + $urandom_range(200), (round % 3 == 0) ? 200 : 12);
        check_drained($sformatf("round %0d", round));
        for (int ctx = 0; ctx < 6; ctx++) begin
          int next;
          bit want_err;
          next = (mode[ctx] + 1) % 3;
          want_err = !expect_drained(ctx);
          write_expect(ctx_addr(ctx, MODE), 32'(next), 4'hF, want_err,
                       "MODE change after activity");
          if (!want_err) mode[ctx] = next;
          read_expect(ctx_addr(ctx, MODE), 32'(mode[ctx]), "MODE after activity");
        end
      end
    end
    stall_counters("activity");
    check(drained_seen > 20 && undrained_seen > 20, $sformatf(
          "random rounds end drained %0d times and not drained %0d times",
          drained_seen,
          undrained_seen
          ));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_tg_csr failed");
    $finish;
  end

endmodule
