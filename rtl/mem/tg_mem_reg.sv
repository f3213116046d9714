// Token buckets of one memory port, one per context, shared by its two slices.
// A level counts 1/64 bytes and is registered, so a grant is only a sign test
// of the asking context's level. A granted ask subtracts the bytes it asks for,
// and a write burst that did not ask is charged a line when its first beat
// arrives, which can drive the level below zero. A disabled bucket is held
// full. The settings are used as they arrive, so a register write applies in
// the next cycle.
module tg_mem_reg
  import tg_pkg::*;
  import tg_mem_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input logic [NumCtx-1:0]                enable_i,
    input logic [NumCtx-1:0][ RegRateW-1:0] rate_i,
    input logic [NumCtx-1:0][RegDepthW-1:0] depth_i,

    // Asks from the slices, granted in the same cycle
    input  logic     [MemSlices-1:0] ask_valid_i,
    input  reg_req_t [MemSlices-1:0] ask_i,
    output logic     [MemSlices-1:0] grant_o,

    // Write bursts whose first beat was accepted and that did not ask
    input logic [MemSlices-1:0] charge_valid_i,
    input ctx_t [MemSlices-1:0] charge_ctx_i,

    // Contexts whose next single ask would be granted
    output logic [NumCtx-1:0] open_o
);
  `include "tg_assert.svh"

  localparam int unsigned FracW = 6;
  localparam int unsigned LevelW = RegDepthW + FracW + 3;
  localparam int unsigned CostW = 8 + FracW + 2;
  // The second of two asks of one context in a cycle needs a line to spare
  localparam int unsigned SpareBit = $clog2(BurstBytes) + FracW;
  // Charges stop this close to the most negative level, so it cannot wrap
  localparam int unsigned FloorBit = CostW;

  typedef logic signed [LevelW-1:0] level_t;

  level_t [NumCtx-1:0] level_q, level_d;
  logic [NumCtx-1:0] open_ctx, spare_ctx, floor_ctx;
  logic [MemSlices-1:0] charge_valid_q;
  ctx_t [MemSlices-1:0] charge_ctx_q;
  logic same_ctx;
  logic first_q;
  logic [MemSlices-1:0] take;

  // Level flags
  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      open_ctx[ctx] = !enable_i[ctx] || !level_q[ctx][LevelW-1];
      spare_ctx[ctx] = !enable_i[ctx] || (!level_q[ctx][LevelW-1] && (level_q[ctx][LevelW-2:SpareBit] != '0));
      floor_ctx[ctx] = level_q[ctx][LevelW-1] && (level_q[ctx][LevelW-2:FloorBit] == '0);
    end
  end

  assign open_o = open_ctx;

  // Grants; two asks of one context take turns at being first
  assign same_ctx = ask_valid_i[0] && ask_valid_i[1] && (ask_i[0].ctx == ask_i[1].ctx);

  for (genvar slice = 0; slice < MemSlices; slice++) begin : g_grant
    assign grant_o[slice] = (same_ctx && (first_q != 1'(slice))) ? spare_ctx[ask_i[slice].ctx] :
        open_ctx[ask_i[slice].ctx];
    assign take[slice] = ask_valid_i[slice] && grant_o[slice];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q        <= 1'b0;
      charge_valid_q <= '0;
      charge_ctx_q   <= '0;
    end else begin
      if (same_ctx) begin
        first_q <= !first_q;
      end
      charge_valid_q <= charge_valid_i;
      charge_ctx_q   <= charge_ctx_i;
    end
  end

  // Refill up to the depth, then subtract this cycle's costs. The cap test
  // and the refilled sum come straight from flops and the settings, so only
  // the final subtraction waits for the grants.
  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      logic [CostW-1:0] cost;
      level_t cap;
      level_t refilled;
      cost = '0;
      for (int slice = 0; slice < MemSlices; slice++) begin
        if (take[slice] && (ask_i[slice].ctx == ctx_t'(ctx))) begin
          cost = cost + CostW'({ask_i[slice].bytes, {FracW{1'b0}}});
        end
        if (charge_valid_q[slice] && (charge_ctx_q[slice] == ctx_t'(ctx))) begin
          cost = cost + CostW'(BurstBytes << FracW);
        end
      end
      if (floor_ctx[ctx]) begin
        cost = '0;
      end
      cap = level_t'({depth_i[ctx], {FracW{1'b0}}});
      refilled = level_q[ctx] + level_t'(rate_i[ctx]);
      if (refilled > cap) begin
        refilled = cap;
      end
      level_d[ctx] = enable_i[ctx] ? refilled - level_t'(cost) : cap;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      level_q <= level_d;
    end
  end

  for (genvar slice = 0; slice < MemSlices; slice++) begin : g_assert
    `TG_ASSERT(RegGrantOpen, take[slice] |-> open_ctx[ask_i[slice].ctx])
    `TG_ASSERT_KNOWN(RegGrantKnown, grant_o[slice])
  end
  `TG_ASSERT(RegPairSpare, same_ctx && take[0] && take[1] |-> spare_ctx[ask_i[0].ctx])
  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_level
    `TG_ASSERT(RegDisabledFull,
               !enable_i[ctx] |=> level_q[ctx] == level_t'({$past(depth_i[ctx]), {FracW{1'b0}}}))
  end

endmodule
