// Line and tracking-FIFO room of the write cache, per context. Every context
// keeps one line in reserve and holds at most WcCtxCap lines, a line promised
// to a store group leaving the coalescer counts as used until the store
// arrives, and a context short of room has its own oldest line written through.
module tg_l1wr_room
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Requests arriving
    input logic req_valid_i,
    input logic req_store_i,
    input ctx_t req_ctx_i,
    input logic accept_i,

    // Lines promised to store groups
    input logic promise_valid_i,
    input ctx_t promise_ctx_i,

    // Store in stage 1, and lines allocated and freed
    input logic s1_store_i,
    input ctx_t s1_ctx_i,
    input logic alloc_i,
    input logic free_i,
    input ctx_t free_ctx_i,

    input logic      [NumCtx-1:0][$clog2(WtFifoDepth+1)-1:0] fifo_count_i,
    input ctx_mask_t                                         inflight_i,
    input ctx_mask_t                                         evict_req_i,

    // Room for one more line, and for the arriving store
    output ctx_mask_t room_o,
    output logic      req_room_o,
    output ctx_mask_t evict_o,
    output ctx_mask_t held_o
);
  `include "tg_assert.svh"

  localparam int unsigned UseW = $clog2(WcCtxCap + 1);
  localparam int unsigned TotalW = $clog2(WcLines + 1);

  // FIFO room keeps one place for the context's release marker
  localparam int unsigned FifoRecordLimit = WtFifoDepth - 2;

  typedef logic [UseW-1:0] use_count_t;

  use_count_t [NumCtx-1:0] used_q;
  logic [TotalW-1:0] total_used_q;

  // A store in stage 1 is counted as an allocation and a FIFO push, and a
  // promised line as one more, so room seen here is never spent twice.
  // Evictions use the strict room only, which leaves stage 1 out.
  logic [NumCtx-1:0] line_room;
  logic [NumCtx-1:0] line_room_strict;
  logic [NumCtx-1:0] fifo_room;
  logic [NumCtx-1:0] fifo_room_strict;
  use_count_t [NumCtx-1:0] promised_q;
  logic [TotalW-1:0] promised_total_q;

  // Room without stage 1, from flops only
  logic [NumCtx-1:0] strict_empty, strict_below_cap, strict_below_last;
  logic [NumCtx-1:0] fifo_below_last;
  logic shared_one, shared_two;
  int unsigned free_lines_strict;

  always_comb begin
    int unsigned unreserved_strict;
    int unsigned used_strict;

    unreserved_strict = 0;
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      used_strict = int'(used_q[ctx]) + int'(promised_q[ctx]);
      strict_empty[ctx] = used_strict == 0;
      strict_below_cap[ctx] = used_strict < WcCtxCap;
      strict_below_last[ctx] = used_strict + 1 < WcCtxCap;
      fifo_room_strict[ctx] = int'(fifo_count_i[ctx]) + int'(promised_q[ctx]) <= FifoRecordLimit;
      fifo_below_last[ctx] = int'(fifo_count_i[ctx]) + int'(promised_q[ctx]) + 1 <= FifoRecordLimit;
      if (strict_empty[ctx]) unreserved_strict++;
    end
    free_lines_strict = WcLines - int'(total_used_q) - int'(promised_total_q);
    shared_one = free_lines_strict > unreserved_strict;
    shared_two = free_lines_strict > unreserved_strict + 1;
    line_room_strict = strict_below_cap & (strict_empty | {NumCtx{shared_one}});
  end

  // The store in stage 1 comes last. It takes a line from the shared pool
  // unless its context was still on its reserved one.
  always_comb begin
    logic shared;
    shared = (s1_store_i && !strict_empty[s1_ctx_i]) ? shared_two : shared_one;
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      if (s1_store_i && s1_ctx_i == ctx_t'(ctx)) begin
        line_room[ctx] = strict_below_last[ctx] && shared;
        fifo_room[ctx] = fifo_below_last[ctx];
      end else begin
        line_room[ctx] = strict_below_cap[ctx] && (strict_empty[ctx] || shared);
        fifo_room[ctx] = fifo_room_strict[ctx];
      end
    end
  end

  assign room_o = line_room & fifo_room;

  logic store_promised;

  assign store_promised = promised_q[req_ctx_i] != '0;
  assign req_room_o = store_promised || (line_room[req_ctx_i] && fifo_room[req_ctx_i]);

  // Promised lines, given back as their stores arrive
  logic promise_used;

  assign promise_used = accept_i && req_store_i && store_promised;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      promised_q <= '0;
      promised_total_q <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        promised_q[ctx] <= promised_q[ctx] +
            use_count_t'(promise_valid_i && promise_ctx_i == ctx_t'(ctx)) -
            use_count_t'(promise_used && req_ctx_i == ctx_t'(ctx));
      end
      promised_total_q <= promised_total_q + TotalW'(promise_valid_i) - TotalW'(promise_used);
    end
  end

  // Eviction of the context's own oldest line
  // A store short of a line asks for one only while none of its lines is on
  // the way out, because a line in flight frees an entry by itself.
  always_comb begin
    evict_o = '0;
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      if (evict_req_i[ctx]) begin
        evict_o[ctx] = !fifo_room_strict[ctx] || (!line_room_strict[ctx] && !inflight_i[ctx]);
      end
    end
    if (req_valid_i && req_store_i && !store_promised) begin
      evict_o[req_ctx_i] = !fifo_room_strict[req_ctx_i] ||
          (!line_room_strict[req_ctx_i] && !inflight_i[req_ctx_i]);
    end
  end

  // Lines in use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      total_used_q <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        used_q[ctx] <= used_q[ctx] +
            use_count_t'(alloc_i && (s1_ctx_i == ctx_t'(ctx))) -
            use_count_t'(free_i && (free_ctx_i == ctx_t'(ctx)));
      end
      total_used_q <= total_used_q + TotalW'(alloc_i) - TotalW'(free_i);
    end
  end

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) held_o[ctx] = used_q[ctx] != '0;
  end

  `TG_ASSERT(WcTotalInRange, int'(total_used_q) <= WcLines)
  `TG_ASSERT(WcStoreHasLine, s1_store_i |-> free_lines_strict >= 1)
  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx_assert
    `TG_ASSERT(WcCtxCapHeld, int'(used_q[ctx]) <= WcCtxCap)
    `TG_ASSERT(WcPromiseWithinCap, int'(used_q[ctx]) + int'(promised_q[ctx]) <= WcCtxCap)
  end

  // Every context without a line can still get its reserved one
  logic [TotalW-1:0] contexts_without_line;
  always_comb begin
    contexts_without_line = '0;
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      contexts_without_line = contexts_without_line + TotalW'(used_q[ctx] == '0);
    end
  end
  `TG_ASSERT(WcReservationHeld, int'(WcLines) - int'(total_used_q) >= int'(contexts_without_line))

endmodule
