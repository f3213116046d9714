// APB4 register file. An access is decoded and checked in its setup cycle,
// where the read data and the error are registered, and completes in its
// access cycle with no wait state. The per-context configuration drives cfg_o
// directly from the registers; counters and the error log live in submodules.
module tg_csr
  import tg_pkg::*;
#(
    parameter int unsigned NumCu = 16,
    parameter int unsigned NumSlice = 8,
    localparam int unsigned NumPort = NumSlice / 2
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                apb_psel_i,
    input  logic                apb_penable_i,
    input  logic                apb_pwrite_i,
    input  logic [ApbAddrW-1:0] apb_paddr_i,
    input  logic [ApbDataW-1:0] apb_pwdata_i,
    input  logic [         3:0] apb_pstrb_i,
    input  logic [         2:0] apb_pprot_i,
    output logic [ApbDataW-1:0] apb_prdata_o,
    output logic                apb_pready_o,
    output logic                apb_pslverr_o,

    output cfg_t cfg_o,

    // Range operation
    output range_cmd_t                 range_cmd_o,
    input  range_done_t [NumSlice-1:0] sl_range_done_i,
    output logic                       l1_range_flush_valid_o,
    output ctx_t                       l1_range_flush_ctx_o,
    input  logic        [   NumCu-1:0] l1_range_flush_done_i,

    // Context activity of every L1
    input ctx_mask_t [NumCu-1:0] l1_ctx_busy_i,
    input ctx_mask_t [NumCu-1:0] l1_ctx_stall_i,
    input ctx_mask_t [NumCu-1:0] l1_ctx_request_i,

    // Events
    input rel_evt_t [   NumCu-1:0] l1_rel_evt_i,
    input err_evt_t [   NumCu-1:0] l1_err_evt_i,
    input err_evt_t [NumSlice-1:0] sl_err_evt_i,
    input bw_evt_t  [ NumPort-1:0] mem_bw_evt_i,

    output logic irq_o
);
  `include "tg_assert.svh"

  localparam int unsigned NumCounter = 6;
  localparam int unsigned CounterIdxW = $clog2(NumCounter);
  localparam int unsigned HalfW = CounterW - ApbDataW;
  localparam int unsigned RangeLineW = AddrW - LineOffW;
  localparam int unsigned Version = 1;

  // Global register indices (offset / 4)
  typedef enum logic [3:0] {
    G_ID             = 4'd0,
    G_EXCL_RETRY     = 4'd1,
    G_IRQ_ENABLE     = 4'd2,
    G_IRQ_STATUS     = 4'd3,
    G_ERR_ADDR_LO    = 4'd4,
    G_ERR_ADDR_HI    = 4'd5,
    G_ERR_INFO       = 4'd6,
    G_ERR_COUNT      = 4'd7,
    G_RANGE_BASE_LO  = 4'd8,
    G_RANGE_BASE_HI  = 4'd9,
    G_RANGE_LIMIT_LO = 4'd10,
    G_RANGE_LIMIT_HI = 4'd11,
    G_RANGE_CTRL     = 4'd12,
    G_RANGE_STATUS   = 4'd13
  } global_reg_e;

  // Per-context register indices (offset / 4); counters follow in LO/HI pairs
  typedef enum logic [4:0] {
    C_MODE      = 5'd0,
    C_WAY_MASK  = 5'd1,
    C_QUOTA     = 5'd2,
    C_WEIGHT    = 5'd3,
    C_RATE      = 5'd4,
    C_DEPTH     = 5'd5,
    C_STATUS    = 5'd6,
    C_CNT_CLEAR = 5'd7,
    C_MISS_CAP  = 5'd20
  } ctx_reg_e;

  localparam logic [4:0] CounterBase = 5'd8;
  localparam logic [4:0] CounterLast = 5'd19;
  localparam logic [4:0] CtxRegLast = 5'd20;
  localparam logic [3:0] GlobalRegLast = 4'd13;

  // Counter order within a context block
  localparam int unsigned CntRdBytes = 0;
  localparam int unsigned CntWrBytes = 1;
  localparam int unsigned CntReleases = 2;
  localparam int unsigned CntLatTotal = 3;
  localparam int unsigned CntLatMax = 4;
  localparam int unsigned CntStall = 5;

  // Field positions
  localparam int unsigned ErrInfoValidBit = 31;
  localparam int unsigned RangeStartBit = 16;
  localparam int unsigned RateEnableBit = 31;
  localparam int unsigned QuotaWbLsb = 16;
  localparam int unsigned QuotaTxnMax = CfgQuotaTxnReset;
  localparam int unsigned QuotaWbMax = CfgQuotaWbReset;
  localparam int unsigned MissCapMax = L1MissEntries;
  localparam int unsigned RangeOpLsb = 8;

  typedef struct packed {
    logic is_global;
    logic [3:0] global_index;
    ctx_t ctx;
    logic [4:0] ctx_index;
    logic is_counter;
  } decode_t;

  logic active_q;

  // Global registers
  logic [7:0] excl_limit_q;
  logic [1:0] irq_enable_q;
  logic [1:0] irq_status_q;
  logic [RangeLineW-1:0] range_base_q;
  logic [RangeLineW-1:0] range_limit_q;
  ctx_t range_ctx_q;
  logic [1:0] range_op_q;

  // Per-context registers
  mode_e [NumCtx-1:0] mode_q;
  logic [NumCtx-1:0][L2Ways-1:0] way_mask_q;
  logic [NumCtx-1:0][QuotaW-1:0] quota_q;
  logic [NumCtx-1:0][WbQuotaW-1:0] wb_quota_q;
  logic [NumCtx-1:0][WeightW-1:0] weight_q;
  logic [NumCtx-1:0][RegRateW-1:0] rate_q;
  logic [NumCtx-1:0] rate_enable_q;
  logic [NumCtx-1:0][RegDepthW-1:0] depth_q;
  logic [NumCtx-1:0][MissCapW-1:0] miss_cap_q;
  ctx_mask_t drained_q;
  ctx_mask_t release_q;
  ctx_mask_t busy_any, stall_any, request_any, release_any;
  logic [NumCtx-1:0][NumCounter-1:0][HalfW-1:0] high_latch_q;
  logic [NumCtx-1:0][NumCounter-1:0][CounterW-1:0] counter;
  logic [NumCtx-1:0] counter_clear;
  logic [NumCtx-1:0][CounterW-1:0] rd_bytes, wr_bytes, releases, lat_total, lat_max, stalls;

  // Range operation state
  logic range_busy;
  logic range_error;
  logic range_start;
  logic range_start_q;
  logic [NumSlice-1:0] range_pending_q;
  logic [NumSlice-1:0] range_done;
  logic range_failed;
  logic range_finish;
  logic range_error_q;

  // Error log
  logic err_valid;
  addr_t err_addr;
  ctx_t err_ctx;
  err_kind_e err_kind;
  logic [15:0] err_count;
  logic err_logged;
  logic err_clear;
  logic err_count_write;

  // APB access
  logic setup, access;
  logic captured_q;
  decode_t decode, decode_q;
  logic mapped;
  logic [ApbDataW-1:0] strobe_mask;
  logic [ApbDataW-1:0] current;
  logic [ApbDataW-1:0] merged;
  logic [ApbDataW-1:0] written;
  logic [CounterW-1:0] counter_value;
  logic write_error;
  logic error_q;
  logic [ApbDataW-1:0] rdata_q;
  logic [HalfW-1:0] high_q;
  logic do_write, do_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // The access is decoded in the first cycle of the transfer. A transfer that
  // began before reset ended is decoded late and completes one cycle later.
  assign setup  = apb_psel_i && !captured_q;
  assign access = active_q && apb_psel_i && apb_penable_i && captured_q;

  // Address decode
  always_comb begin
    decode = '0;
    mapped = 1'b0;
    decode.global_index = apb_paddr_i[5:2];
    decode.ctx = apb_paddr_i[11:8];
    decode.ctx_index = apb_paddr_i[6:2];
    decode.is_counter = (apb_paddr_i[6:2] >= CounterBase) && (apb_paddr_i[6:2] <= CounterLast);
    if (apb_paddr_i[1:0] == 2'b00) begin
      if (apb_paddr_i[15:12] == 4'h0) begin
        decode.is_global = 1'b1;
        mapped = (apb_paddr_i[11:6] == '0) && (apb_paddr_i[5:2] <= GlobalRegLast);
      end else if (apb_paddr_i[15:12] == 4'h1) begin
        mapped = (apb_paddr_i[7] == 1'b0) && (apb_paddr_i[6:2] <= CtxRegLast);
      end
    end
  end

  assign counter_value = decode.is_counter ?
      counter[decode.ctx][CounterIdxW'((decode.ctx_index-CounterBase)>>1)] : '0;

  // Current contents of the addressed register, as a read returns them
  always_comb begin
    current = '0;
    if (decode.is_global) begin
      unique case (decode.global_index)
        G_ID: current = {8'(Version), 8'(NumCtx), 8'(NumSlice), 8'(NumCu)};
        G_EXCL_RETRY: current = 32'(excl_limit_q);
        G_IRQ_ENABLE: current = 32'(irq_enable_q);
        G_IRQ_STATUS: current = 32'(irq_status_q);
        G_ERR_ADDR_LO: current = err_addr[31:0];
        G_ERR_ADDR_HI: current = 32'(err_addr[AddrW-1:32]);
        G_ERR_INFO: current = {err_valid, 19'd0, 4'(err_kind), 4'd0, err_ctx};
        G_ERR_COUNT: current = 32'(err_count);
        G_RANGE_BASE_LO: current = {range_base_q[31-LineOffW:0], {LineOffW{1'b0}}};
        G_RANGE_BASE_HI: current = 32'(range_base_q[RangeLineW-1:32-LineOffW]);
        G_RANGE_LIMIT_LO: current = {range_limit_q[31-LineOffW:0], {LineOffW{1'b0}}};
        G_RANGE_LIMIT_HI: current = 32'(range_limit_q[RangeLineW-1:32-LineOffW]);
        G_RANGE_CTRL: current = 32'({range_op_q, 4'd0, range_ctx_q});
        G_RANGE_STATUS: current = 32'({range_error, range_busy});
        default: current = '0;
      endcase
    end else if (decode.is_counter) begin
      if (decode.ctx_index[0]) begin
        current = 32'(high_latch_q[decode.ctx][CounterIdxW'((decode.ctx_index-CounterBase)>>1)]);
      end else begin
        current = counter_value[ApbDataW-1:0];
      end
    end else begin
      unique case (decode.ctx_index)
        C_MODE: current = 32'(mode_q[decode.ctx]);
        C_WAY_MASK: current = 32'(way_mask_q[decode.ctx]);
        C_QUOTA: current = (32'(wb_quota_q[decode.ctx]) << QuotaWbLsb) | 32'(quota_q[decode.ctx]);
        C_WEIGHT: current = 32'(weight_q[decode.ctx]);
        C_RATE: current = {rate_enable_q[decode.ctx], 31'(rate_q[decode.ctx])};
        C_DEPTH: current = 32'(depth_q[decode.ctx]);
        C_STATUS: current = 32'(drained_q[decode.ctx]);
        C_MISS_CAP: current = 32'(miss_cap_q[decode.ctx]);
        default: current = '0;
      endcase
    end
  end

  // Bytes without their strobe keep the current value; action bits (W1C, W1S)
  // count only in strobed bytes.
  always_comb begin
    for (int byte_index = 0; byte_index < ApbDataW / 8; byte_index++) begin
      strobe_mask[byte_index*8+:8] = {8{apb_pstrb_i[byte_index]}};
    end
  end

  assign merged  = (current & ~strobe_mask) | (apb_pwdata_i & strobe_mask);
  assign written = apb_pwdata_i & strobe_mask;

  // Write checks
  always_comb begin
    write_error = 1'b0;
    if (decode.is_global) begin
      unique case (decode.global_index)
        G_ID, G_ERR_ADDR_LO, G_ERR_ADDR_HI, G_RANGE_STATUS: write_error = 1'b1;
        G_RANGE_BASE_LO, G_RANGE_BASE_HI, G_RANGE_LIMIT_LO, G_RANGE_LIMIT_HI:
        write_error = range_busy;
        G_RANGE_CTRL:
        write_error = range_busy || (written[RangeStartBit] && (merged[RangeOpLsb+:2] == 2'd0));
        default: write_error = 1'b0;
      endcase
    end else if (decode.is_counter) begin
      write_error = 1'b1;
    end else begin
      unique case (decode.ctx_index)
        C_MODE:
        write_error = (merged[1:0] == 2'd3) ||
            ((merged[1:0] != 2'(mode_q[decode.ctx])) && !drained_q[decode.ctx]);
        C_WAY_MASK: write_error = (merged[L2Ways-1:0] == '0);
        C_QUOTA:
        write_error = (merged[QuotaW-1:0] == '0) || (merged[QuotaW-1:0] > QuotaW'(QuotaTxnMax)) ||
            (merged[QuotaWbLsb+:WbQuotaW] == '0) ||
            (merged[QuotaWbLsb+:WbQuotaW] > WbQuotaW'(QuotaWbMax));
        C_WEIGHT: write_error = (merged[WeightW-1:0] == '0);
        C_RATE: write_error = (merged[RegRateW-1:0] == '0);
        C_STATUS: write_error = 1'b1;
        C_MISS_CAP:
        write_error = (merged[MissCapW-1:0] < MissCapW'(MissCapMin)) ||
            (merged[MissCapW-1:0] > MissCapW'(MissCapMax));
        default: write_error = 1'b0;
      endcase
    end
  end

  // Setup cycle: register the outcome
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_q <= 1'b0;
      decode_q   <= '0;
      error_q    <= 1'b0;
      rdata_q    <= '0;
      high_q     <= '0;
    end else if (setup) begin
      captured_q <= 1'b1;
      decode_q   <= decode;
      error_q    <= !mapped || (apb_pwrite_i && write_error);
      rdata_q    <= (mapped && !apb_pwrite_i) ? current : '0;
      high_q     <= counter_value[CounterW-1:ApbDataW];
    end else if (access) begin
      captured_q <= 1'b0;
    end
  end

  // Access cycle: no wait state
  assign apb_pready_o = access;
  assign apb_pslverr_o = access && error_q;
  assign apb_prdata_o = (access && !apb_pwrite_i && !error_q) ? rdata_q : '0;
  assign do_write = access && apb_pwrite_i && !error_q;
  assign do_read = access && !apb_pwrite_i && !error_q;

  // Global register writes
  assign err_clear = do_write && decode_q.is_global && (decode_q.global_index == G_ERR_INFO) &&
      written[ErrInfoValidBit];
  assign err_count_write = do_write && decode_q.is_global && (decode_q.global_index == G_ERR_COUNT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excl_limit_q  <= CfgReset.retry_limit;
      irq_enable_q  <= '0;
      irq_status_q  <= '0;
      range_base_q  <= '0;
      range_limit_q <= '0;
      range_ctx_q   <= '0;
      range_op_q    <= '0;
    end else begin
      if (do_write && decode_q.is_global) begin
        unique case (decode_q.global_index)
          G_EXCL_RETRY: excl_limit_q <= merged[7:0];
          G_IRQ_ENABLE: irq_enable_q <= merged[1:0];
          G_IRQ_STATUS: irq_status_q <= irq_status_q & ~written[1:0];
          G_RANGE_BASE_LO: range_base_q[31-LineOffW:0] <= merged[31:LineOffW];
          G_RANGE_BASE_HI: range_base_q[RangeLineW-1:32-LineOffW] <= merged[AddrW-33:0];
          G_RANGE_LIMIT_LO: range_limit_q[31-LineOffW:0] <= merged[31:LineOffW];
          G_RANGE_LIMIT_HI: range_limit_q[RangeLineW-1:32-LineOffW] <= merged[AddrW-33:0];
          G_RANGE_CTRL: begin
            range_ctx_q <= merged[CtxW-1:0];
            range_op_q  <= merged[RangeOpLsb+:2];
          end
          default: ;
        endcase
      end
      // An event in the same cycle as its clear stays set
      if (err_logged) begin
        irq_status_q[0] <= 1'b1;
      end
      if (range_finish) begin
        irq_status_q[1] <= 1'b1;
      end
    end
  end

  // Range operation: every slice reports once, and the last report ends it
  assign range_start = do_write && decode_q.is_global && (decode_q.global_index == G_RANGE_CTRL) &&
      written[RangeStartBit];

  always_comb begin
    range_failed = 1'b0;
    for (int slice = 0; slice < NumSlice; slice++) begin
      range_done[slice] = sl_range_done_i[slice].done;
      range_failed = range_failed || (sl_range_done_i[slice].done && sl_range_done_i[slice].err);
    end
  end

  assign range_finish = range_pending_q != '0 && (range_pending_q & ~range_done) == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_start_q   <= 1'b0;
      range_pending_q <= '0;
      range_error_q   <= 1'b0;
    end else begin
      range_start_q   <= range_start;
      range_pending_q <= range_pending_q & ~range_done;
      if (range_failed) begin
        range_error_q <= 1'b1;
      end
      if (range_start) begin
        range_pending_q <= '1;
        range_error_q   <= 1'b0;
      end
    end
  end

  assign range_busy  = range_pending_q != '0;
  assign range_error = range_error_q;

  // A flush first has every L1 write its context's write-cache lines through
  // to the slices, so the walk finds them dirty there
  logic [NumCu-1:0] l1_wait_q;
  logic l1_finish;
  logic slice_start;

  assign l1_range_flush_valid_o = range_start_q && range_op_q[0];
  assign l1_range_flush_ctx_o = range_ctx_q;
  assign l1_finish = l1_wait_q != '0 && (l1_wait_q & ~l1_range_flush_done_i) == '0;
  assign slice_start = (range_start_q && !range_op_q[0]) || l1_finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_wait_q <= '0;
    end else if (l1_range_flush_valid_o) begin
      l1_wait_q <= '1;
    end else begin
      l1_wait_q <= l1_wait_q & ~l1_range_flush_done_i;
    end
  end

  // The slices start one cycle after the access, from the registers it
  // wrote, or once every L1 has flushed
  always_comb begin
    range_cmd_o = '0;
    range_cmd_o.start = slice_start;
    range_cmd_o.base = range_base_q;
    range_cmd_o.limit = range_limit_q;
    range_cmd_o.ctx = range_ctx_q;
    range_cmd_o.flush = range_op_q[0];
    range_cmd_o.invalidate = range_op_q[1];
  end

  // Per-context register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q        <= {NumCtx{CtxCfgReset.mode}};
      way_mask_q    <= {NumCtx{CtxCfgReset.way_mask}};
      quota_q       <= {NumCtx{CtxCfgReset.quota}};
      wb_quota_q    <= {NumCtx{CtxCfgReset.wb_quota}};
      weight_q      <= {NumCtx{CtxCfgReset.weight}};
      rate_q        <= {NumCtx{CtxCfgReset.reg_rate}};
      rate_enable_q <= {NumCtx{CtxCfgReset.reg_enable}};
      depth_q       <= {NumCtx{CtxCfgReset.reg_depth}};
      miss_cap_q    <= {NumCtx{CtxCfgReset.miss_cap}};
    end else if (do_write && !decode_q.is_global) begin
      unique case (decode_q.ctx_index)
        C_MODE:     mode_q[decode_q.ctx] <= mode_e'(merged[1:0]);
        C_WAY_MASK: way_mask_q[decode_q.ctx] <= merged[L2Ways-1:0];
        C_QUOTA: begin
          quota_q[decode_q.ctx]    <= merged[QuotaW-1:0];
          wb_quota_q[decode_q.ctx] <= merged[QuotaWbLsb+:WbQuotaW];
        end
        C_WEIGHT:   weight_q[decode_q.ctx] <= merged[WeightW-1:0];
        C_RATE: begin
          rate_q[decode_q.ctx]        <= merged[RegRateW-1:0];
          rate_enable_q[decode_q.ctx] <= merged[RateEnableBit];
        end
        C_DEPTH:    depth_q[decode_q.ctx] <= merged[RegDepthW-1:0];
        C_MISS_CAP: miss_cap_q[decode_q.ctx] <= merged[MissCapW-1:0];
        default:    ;
      endcase
    end
  end

  // Context activity summed over the L1s
  always_comb begin
    busy_any    = '0;
    stall_any   = '0;
    request_any = '0;
    release_any = '0;
    for (int cu = 0; cu < NumCu; cu++) begin
      busy_any    = busy_any | l1_ctx_busy_i[cu];
      stall_any   = stall_any | l1_ctx_stall_i[cu];
      request_any = request_any | l1_ctx_request_i[cu];
      if (l1_rel_evt_i[cu].valid && l1_rel_evt_i[cu].system) begin
        release_any[l1_rel_evt_i[cu].ctx] = 1'b1;
      end
    end
  end

  // Drained flag. The L1 stops counting the releasing instruction as busy in
  // the cycle after its release event, so we look at the busy bits one cycle
  // late. A request in either cycle wins over the release.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= '1;
      release_q <= '0;
    end else begin
      release_q <= release_any & ~request_any;
      drained_q <= (drained_q | (release_q & ~busy_any)) & ~request_any;
    end
  end

  // Counter clear and high-half latches
  always_comb begin
    counter_clear = '0;
    if (do_write && !decode_q.is_global && (decode_q.ctx_index == C_CNT_CLEAR) && written[0]) begin
      counter_clear[decode_q.ctx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_latch_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (counter_clear[ctx]) begin
          high_latch_q[ctx] <= '0;
        end
      end
      if (do_read && !decode_q.is_global && decode_q.is_counter && !decode_q.ctx_index[0]) begin
        high_latch_q[decode_q.ctx][CounterIdxW'((decode_q.ctx_index-CounterBase)>>1)] <= high_q;
      end
    end
  end

  tg_csr_stats #(
      .NumCu  (NumCu),
      .NumPort(NumPort)
  ) u_stats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rel_evt_i  (l1_rel_evt_i),
      .bw_evt_i   (mem_bw_evt_i),
      .clear_i    (counter_clear),
      .rd_bytes_o (rd_bytes),
      .wr_bytes_o (wr_bytes),
      .releases_o (releases),
      .lat_total_o(lat_total),
      .lat_max_o  (lat_max),
      .stall_i    (stall_any),
      .stalls_o   (stalls)
  );

  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      counter[ctx][CntRdBytes]  = rd_bytes[ctx];
      counter[ctx][CntWrBytes]  = wr_bytes[ctx];
      counter[ctx][CntReleases] = releases[ctx];
      counter[ctx][CntLatTotal] = lat_total[ctx];
      counter[ctx][CntLatMax]   = lat_max[ctx];
      counter[ctx][CntStall]    = stalls[ctx];
    end
  end

  tg_csr_errlog #(
      .NumCu   (NumCu),
      .NumSlice(NumSlice)
  ) u_errlog (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .l1_err_evt_i (l1_err_evt_i),
      .sl_err_evt_i (sl_err_evt_i),
      .clear_i      (err_clear),
      .count_write_i(err_count_write),
      .count_wdata_i(merged[15:0]),
      .valid_o      (err_valid),
      .addr_o       (err_addr),
      .ctx_o        (err_ctx),
      .kind_o       (err_kind),
      .count_o      (err_count),
      .logged_o     (err_logged)
  );

  // Configuration
  always_comb begin
    cfg_o = '0;
    cfg_o.retry_limit = excl_limit_q;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      cfg_o.ctx[ctx].mode       = mode_q[ctx];
      cfg_o.ctx[ctx].way_mask   = way_mask_q[ctx];
      cfg_o.ctx[ctx].quota      = quota_q[ctx];
      cfg_o.ctx[ctx].wb_quota   = wb_quota_q[ctx];
      cfg_o.ctx[ctx].weight     = weight_q[ctx];
      cfg_o.ctx[ctx].reg_enable = rate_enable_q[ctx];
      cfg_o.ctx[ctx].reg_rate   = rate_q[ctx];
      cfg_o.ctx[ctx].reg_depth  = depth_q[ctx];
      cfg_o.ctx[ctx].miss_cap   = miss_cap_q[ctx];
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // pprot carries nothing the block checks
  logic unused_prot;
  assign unused_prot = ^apb_pprot_i;

  `TG_ASSERT(ApbAccessAfterSetup, access |-> $past(apb_psel_i))
  `TG_ASSERT(ApbEnableAfterSetup, apb_psel_i && apb_penable_i && active_q && $past(active_q)
                                  |-> captured_q)
  `TG_ASSERT_STABLE(ApbAddrStable, apb_psel_i, apb_pready_o, {apb_paddr_i, apb_pwrite_i,
                                                              apb_pwdata_i, apb_pstrb_i})
  `TG_ASSERT(ApbErrorOnlyInAccess, apb_pslverr_o |-> access)
  `TG_ASSERT(ApbNoReadyInReset, !active_q |-> !apb_pready_o)
  `TG_ASSERT_KNOWN(ApbReadyKnown, apb_pready_o)
  `TG_ASSERT_KNOWN(CsrRequestKnown, request_any)
  `TG_ASSERT(CsrRequestClearsDrained, request_any != '0 |=> (drained_q & $past(request_any)) == '0)
  `TG_ASSERT(CfgWeightNonZero, cfg_o.ctx[0].weight != '0)
  `TG_ASSERT(CfgMissCapLow, cfg_o.ctx[NumCtx-1].miss_cap >= MissCapW'(MissCapMin))
  `TG_ASSERT(CfgMissCapHigh, cfg_o.ctx[NumCtx-1].miss_cap <= MissCapW'(MissCapMax))
  `TG_ASSERT(CsrRangeDoneExpected, (range_done & ~range_pending_q) == '0)
  `TG_ASSERT(CsrRangeStartIdle, range_start |-> !range_busy)
  `TG_ASSERT(CsrRangeL1DoneExpected, (l1_range_flush_done_i & ~l1_wait_q) == '0)
  `TG_ASSERT(CsrRangeL1Idle, l1_range_flush_valid_o |-> l1_wait_q == '0)
  `TG_ASSERT_INIT(CsrSliceRange, (NumSlice >= 2) && (NumSlice <= NumSliceMax))
  `TG_ASSERT_INIT(CsrCuRange, (NumCu >= 1) && (NumCu <= NumCuMax))

endmodule
