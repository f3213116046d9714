// Shared flit buffer with one linked list per queue
//
// Flits sit in a 1R1W RAM and each queue is a linked list through a next-pointer array
// in flops. A queue offers its head only once the whole message is buffered, so the
// consumer can send the beats back to back. A pop reads the RAM, and the popped queue's
// head pointer is refilled one cycle later. Every entry also keeps the route and last flag
// of its successor, so the popped queue can be popped again in the very next cycle.
module tg_xbar_queue #(
    parameter int unsigned NumList = 16,
    parameter int unsigned Depth = 32,
    parameter int unsigned RouteW = 1,
    parameter type T = logic,
    localparam int unsigned ListW = (NumList > 1) ? $clog2(NumList) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Write side
    input logic              push_valid_i,
    input logic [ ListW-1:0] push_list_i,
    input logic [RouteW-1:0] push_route_i,
    input logic              push_last_i,
    input T                  push_data_i,

    // Read side
    input  logic             pop_valid_i,
    input  logic [ListW-1:0] pop_list_i,
    output T                 pop_data_o,

    // Queue state
    output logic [NumList-1:0][CountW-1:0] list_count_o,
    output logic [ CountW-1:0]             total_count_o,
    output logic [NumList-1:0]             msg_ready_o,
    output logic [NumList-1:0][RouteW-1:0] head_route_o,
    output logic [NumList-1:0]             head_last_o
);
  `include "tg_assert.svh"

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  // Entry state
  logic [Depth-1:0] free_q, free_d;
  logic [Depth-1:0][PtrW-1:0] next_q;
  logic [Depth-1:0][RouteW-1:0] next_route_q;
  logic [Depth-1:0] next_last_q;

  // List state
  logic [NumList-1:0][PtrW-1:0] head_q, head_d;
  logic [NumList-1:0][PtrW-1:0] tail_q, tail_d;
  logic [NumList-1:0][CountW-1:0] count_q, count_d;
  logic [NumList-1:0][CountW-1:0] msgs_q, msgs_d;
  logic [NumList-1:0][RouteW-1:0] head_route_q, head_route_d;
  logic [NumList-1:0] head_last_q, head_last_d;
  logic [CountW-1:0] total_q, total_d;

  // Pop of the previous cycle, whose head is not refilled yet
  logic pend_valid_q;
  logic [ListW-1:0] pend_list_q;
  logic [PtrW-1:0] pend_slot_q;
  logic [PtrW-1:0] pend_next;
  logic [RouteW-1:0] pend_route;
  logic pend_last;
  logic pend_refill;

  logic [PtrW-1:0] push_slot;
  logic [PtrW-1:0] pop_slot;
  logic pop_last;
  logic pop_is_pend;

  // Free slot
  always_comb begin
    push_slot = '0;
    for (int index = Depth - 1; index >= 0; index--) begin
      if (free_q[index]) begin
        push_slot = PtrW'(index);
      end
    end
  end

  // Pending refill
  assign pend_next = next_q[pend_slot_q];
  assign pend_route = next_route_q[pend_slot_q];
  assign pend_last = next_last_q[pend_slot_q];
  assign pop_is_pend = pend_valid_q && (pend_list_q == pop_list_i);
  assign pend_refill = pend_valid_q && (count_q[pend_list_q] != '0) && !(pop_valid_i && pop_is_pend);

  assign pop_slot = pop_is_pend ? pend_next : head_q[pop_list_i];
  assign pop_last = head_last_o[pop_list_i];

  // List updates
  always_comb begin
    free_d = free_q;
    head_d = head_q;
    tail_d = tail_q;
    count_d = count_q;
    msgs_d = msgs_q;
    head_route_d = head_route_q;
    head_last_d = head_last_q;
    total_d = total_q;

    if (pend_refill) begin
      head_d[pend_list_q] = pend_next;
      head_route_d[pend_list_q] = pend_route;
      head_last_d[pend_list_q] = pend_last;
    end

    if (pop_valid_i) begin
      free_d[pop_slot] = 1'b1;
      count_d[pop_list_i] = count_d[pop_list_i] - 1'b1;
      total_d = total_d - 1'b1;
      if (pop_last) begin
        msgs_d[pop_list_i] = msgs_d[pop_list_i] - 1'b1;
      end
    end

    if (push_valid_i) begin
      free_d[push_slot] = 1'b0;
      tail_d[push_list_i] = push_slot;
      count_d[push_list_i] = count_d[push_list_i] + 1'b1;
      total_d = total_d + 1'b1;
      if (push_last_i) begin
        msgs_d[push_list_i] = msgs_d[push_list_i] + 1'b1;
      end
      if (count_q[push_list_i] == '0) begin
        head_d[push_list_i] = push_slot;
        head_route_d[push_list_i] = push_route_i;
        head_last_d[push_list_i] = push_last_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      msgs_q <= '0;
      head_route_q <= '0;
      head_last_q <= '0;
      total_q <= '0;
      pend_valid_q <= 1'b0;
      pend_list_q <= '0;
      pend_slot_q <= '0;
    end else begin
      free_q <= free_d;
      head_q <= head_d;
      tail_q <= tail_d;
      count_q <= count_d;
      msgs_q <= msgs_d;
      head_route_q <= head_route_d;
      head_last_q <= head_last_d;
      total_q <= total_d;
      pend_valid_q <= pop_valid_i;
      pend_list_q <= pop_list_i;
      pend_slot_q <= pop_slot;
    end
  end

  // Links are payload, so they are not reset. A push behind a tail that is being popped in
  // the same cycle still links it, which the refill then follows.
  always_ff @(posedge clk_i) begin
    if (push_valid_i && (count_q[push_list_i] != '0)) begin
      next_q[tail_q[push_list_i]] <= push_slot;
      next_route_q[tail_q[push_list_i]] <= push_route_i;
      next_last_q[tail_q[push_list_i]] <= push_last_i;
    end
  end

  // Flit storage
  tg_ram_1r1w #(
      .Depth(Depth),
      .Width($bits(T))
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (pop_valid_i),
      .raddr_i(pop_slot),
      .rdata_o(pop_data_o),
      .we_i   (push_valid_i),
      .waddr_i(push_slot),
      .wdata_i(push_data_i),
      .wmask_i('1)
  );

  // Outputs
  always_comb begin
    for (int list = 0; list < NumList; list++) begin
      msg_ready_o[list] = (count_q[list] != '0) && (msgs_q[list] != '0);
      if (pend_valid_q && (pend_list_q == ListW'(list))) begin
        head_route_o[list] = pend_route;
        head_last_o[list]  = pend_last;
      end else begin
        head_route_o[list] = head_route_q[list];
        head_last_o[list]  = head_last_q[list];
      end
    end
  end

  assign list_count_o  = count_q;
  assign total_count_o = total_q;

  // Assertions
  logic [CountW-1:0] count_sum;
  logic [CountW-1:0] free_sum;
  always_comb begin
    count_sum = '0;
    for (int list = 0; list < NumList; list++) begin
      count_sum = count_sum + count_q[list];
    end
    free_sum = '0;
    for (int index = 0; index < Depth; index++) begin
      free_sum = free_sum + CountW'(free_q[index]);
    end
  end

  `TG_ASSERT(QueuePushHasSlot, push_valid_i |-> free_q != '0)
  `TG_ASSERT(QueuePopNotEmpty, pop_valid_i |-> count_q[pop_list_i] != '0)
  `TG_ASSERT(QueuePopWholeMessage, pop_valid_i |-> msgs_q[pop_list_i] != '0)
  `TG_ASSERT(QueueListIndexInRange, push_valid_i |-> int'(push_list_i) < NumList)
  `TG_ASSERT(QueueTotalMatchesLists, total_q == count_sum)
  `TG_ASSERT(QueueNoFlitLost, total_q + free_sum == CountW'(Depth))
  `TG_ASSERT(QueuePoppedSlotUsed, pop_valid_i |-> !free_q[pop_slot])
  `TG_ASSERT_KNOWN(QueueControlKnown, {push_valid_i, pop_valid_i})

  for (genvar list = 0; list < NumList; list++) begin : g_list_check
    `TG_ASSERT(QueueMessagesWithinCount, msgs_q[list] <= count_q[list])
  end

endmodule
