// L2 slice park places
//
// A request that found no transaction entry within its context's quota waits
// in that context's park place, and the context's later messages wait in its
// places at the input. The read scheduler picks among the parked contexts
// with room under their quota by virtual time, and the winner goes to the
// pipeline once the pool has a free general entry. A read that waits for a
// write-back entry for its dirty victim is offered only once the write
// scheduler has kept one for it, and keeps its virtual time meanwhile. Every
// general entry taken for a read or atomic is charged one line to its
// context.
module tg_l2_park
  import tg_pkg::*;
  import tg_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the quotas and weights are used here
    input cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    // General entries held per context and whether one is free
    input  logic [NumCtx-1:0][GenCountW-1:0] used_i,
    input  logic                             gen_avail_i,
    output logic [NumCtx-1:0]                ctx_room_o,

    // Park places
    output logic                  park_valid_o,
    output pipe_op_t              park_op_o,
    input  logic                  park_take_i,
    input  logic                  charge_valid_i,
    input  ctx_t                  charge_ctx_i,
    input  logic                  park_put_i,
    input  txn_req_t              park_req_i,
    input  logic                  park_done_i,
    input  logic                  park_retry_i,
    input  logic                  park_way_wait_i,
    input  logic                  park_set_wait_i,
    input  logic                  park_wb_wait_i,
    input  ctx_t                  park_ctx_i,
    input  logic     [NumCtx-1:0] park_hold_i,
    output logic     [NumCtx-1:0] park_busy_o,
    output logic                  park_contended_o,

    // Write-back entries for the dirty victims of parked reads
    input  logic     [NumCtx-1:0] wb_kept_i,
    output logic     [NumCtx-1:0] wb_waiting_o,

    // Line unlocked in S2, registered
    input logic              line_event_i,
    input logic [L2SetW-1:0] line_event_set_i
);
  `include "tg_assert.svh"

  localparam int unsigned WaitTimerW = 5;

  for (genvar c = 0; c < NumCtx; c++) begin : g_room
    // A quota of zero is refused by the registers; treat it as one
    assign ctx_room_o[c] = used_i[c] < GenCountW'(cfg_i.ctx[c].quota)
        || (cfg_i.ctx[c].quota == '0 && used_i[c] == '0);
  end

  logic [NumCtx-1:0] park_q;
  logic [NumCtx-1:0] park_issued_q;
  logic [NumCtx-1:0] retried_q;
  logic [NumCtx-1:0] set_wait_q;
  logic [NumCtx-1:0] wb_wait_q;
  logic [WaitTimerW-1:0] wait_timer_q;
  txn_req_t [NumCtx-1:0] park_req_q;
  logic [NumCtx-1:0] park_eligible;
  // verilator lint_off UNUSEDSIGNAL
  // The scheduler's index output is used; its one-hot grant is not
  logic [NumCtx-1:0] park_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [CtxW-1:0] park_idx;
  logic park_any;
  logic park_accept;
  logic [NumCtx-1:0][WeightW-1:0] weights;

  for (genvar c = 0; c < NumCtx; c++) begin : g_park
    assign park_eligible[c] = park_q[c] && !park_issued_q[c] && ctx_room_o[c] && !park_hold_i[c]
        && !set_wait_q[c] && (!wb_wait_q[c] || wb_kept_i[c]);
    assign weights[c] = cfg_i.ctx[c].weight;
  end

  assign wb_waiting_o = wb_wait_q;

  // A granted park place is charged when the pipeline takes it, other entries
  // when they are allocated in S2. Both land a cycle late, because the take
  // follows the entry pool and the allocation the regulator's grant.
  assign park_accept = park_take_i && park_valid_o;

  tg_wfq #(
      .N         (NumCtx),
      .WeightW   (WeightW),
      .BytesW    (8),
      .BeatBytes (32),
      .MaxBeats  (4),
      .LateAccept(1'b1),
      .LateCharge(1'b1)
  ) u_read_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .eligible_i    (park_eligible),
      .waiting_i     (wb_wait_q & ~wb_kept_i),
      .weight_i      (weights),
      .grant_valid_o (park_any),
      .grant_o       (park_grant),
      .grant_ctx_o   (park_idx),
      .accept_i      (park_accept),
      .accept_bytes_i(retried_q[park_idx] ? 8'd0 : 8'(LineBytes)),
      .charge_valid_i(charge_valid_i),
      .charge_ctx_i  (charge_ctx_i),
      .charge_bytes_i(8'(LineBytes))
  );

  assign park_valid_o = park_any && gen_avail_i;
  assign park_contended_o = |park_eligible;
  assign park_busy_o = park_q;

  always_comb begin
    park_op_o = '0;
    park_op_o.kind = park_req_q[park_idx].kind;
    park_op_o.src = SRC_PARK;
    park_op_o.req = park_req_q[park_idx];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_q <= '0;
      park_issued_q <= '0;
    end else begin
      if (park_take_i && park_valid_o) begin
        park_issued_q[park_idx] <= 1'b1;
      end
      if (park_put_i) begin
        park_q[park_ctx_i] <= 1'b1;
        park_issued_q[park_ctx_i] <= 1'b0;
      end
      if (park_retry_i) begin
        park_issued_q[park_ctx_i] <= 1'b0;
      end
      if (park_done_i) begin
        park_q[park_ctx_i] <= 1'b0;
        park_issued_q[park_ctx_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (park_put_i) begin
      park_req_q[park_ctx_i] <= park_req_i;
    end
  end

  logic [NumCtx-1:0] set_event;

  for (genvar c = 0; c < NumCtx; c++) begin : g_set_event
    assign set_event[c] = line_event_i && line_event_set_i == l2_set_of(park_req_q[c].line);
  end

  // A try that found its set locked, or no write-back entry for its victim,
  // was charged when it was taken, so the next take of that context is free.
  // A locked set is offered again once a line of the set unlocks, or when
  // the timer wraps in case its way mask changed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retried_q <= '0;
      set_wait_q <= '0;
      wb_wait_q <= '0;
      wait_timer_q <= '0;
    end else begin
      wait_timer_q <= wait_timer_q + 1'b1;
      if (park_accept) begin
        retried_q[park_idx] <= 1'b0;
      end
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (wait_timer_q == '1 || set_event[c]) begin
          set_wait_q[c] <= 1'b0;
        end
      end
      if (park_retry_i && (park_way_wait_i || park_wb_wait_i)) begin
        retried_q[park_ctx_i] <= 1'b1;
      end
      if (park_retry_i && park_way_wait_i) begin
        set_wait_q[park_ctx_i] <= park_set_wait_i;
      end
      if (park_put_i || park_done_i) begin
        retried_q[park_ctx_i]  <= 1'b0;
        set_wait_q[park_ctx_i] <= 1'b0;
      end
      if (park_put_i || park_retry_i || park_done_i) begin
        wb_wait_q[park_ctx_i] <= park_wb_wait_i;
      end
    end
  end

  `TG_ASSERT(ParkHeldNotOffered, park_valid_o |-> !park_hold_i[park_idx])
  `TG_ASSERT(L2ParkPutEmpty, park_put_i |-> !park_q[park_ctx_i])
  `TG_ASSERT(L2ParkEndParked, park_done_i || park_retry_i |-> park_q[park_ctx_i])
  `TG_ASSERT(L2ParkOneEnd, $onehot0({park_put_i, park_done_i, park_retry_i}))
  `TG_ASSERT(L2ParkIssuedParked, (park_issued_q & ~park_q) == '0)
  `TG_ASSERT(L2ParkWaitParked, ((set_wait_q | retried_q) & ~park_q) == '0)
  `TG_ASSERT(L2ParkSetWaitOnRetry, park_set_wait_i |-> park_way_wait_i && park_retry_i)
  `TG_ASSERT(L2ParkWbWaitParked, (wb_wait_q & ~park_q) == '0)
  `TG_ASSERT(L2ParkWbWaitOnPark, park_wb_wait_i |-> (park_put_i || park_retry_i) && !park_way_wait_i)
  `TG_ASSERT(L2ParkWbWaitOffered, park_valid_o && wb_wait_q[park_idx] |-> wb_kept_i[park_idx])

endmodule
