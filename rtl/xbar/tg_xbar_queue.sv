// Shared flit buffer with one linked list per queue
//
// Flits sit in a 1R1W RAM and each queue is a linked list through a next-pointer array
// in flops. A queue offers its head only once the whole message is buffered, so the
// consumer can send the beats back to back. Every queue keeps its head and the entry after
// it in registers, so a pop moves the second entry up at once and the queue can be popped
// again in the next cycle. The new second entry is looked up one cycle after the pop.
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
    output logic [NumList-1:0]             head_last_o,

    // The queue as it will be once its single-beat head has left
    output logic [NumList-1:0]             next_ready_o,
    output logic [NumList-1:0][RouteW-1:0] next_route_o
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
  logic [NumList-1:0][RouteW-1:0] head_route_q, head_route_d;
  logic [NumList-1:0] head_last_q, head_last_d;
  logic [NumList-1:0][PtrW-1:0] second_q, second_d;
  logic [NumList-1:0][RouteW-1:0] second_route_q, second_route_d;
  logic [NumList-1:0] second_last_q, second_last_d;
  logic [NumList-1:0][PtrW-1:0] tail_q, tail_d;
  logic [NumList-1:0][CountW-1:0] count_q, count_d;
  logic [NumList-1:0][CountW-1:0] msgs_q, msgs_d;
  logic [CountW-1:0] total_q, total_d;

  // Second entry as it stands, with the lookup after a pop of the previous cycle
  logic [NumList-1:0][PtrW-1:0] second;
  logic [NumList-1:0][RouteW-1:0] second_route;
  logic [NumList-1:0] second_last;

  // List popped in the previous cycle, whose second entry is looked up now
  logic pend_valid_q, pend_valid_d;
  logic [ListW-1:0] pend_list_q;
  logic [PtrW-1:0] pend_slot_q;

  logic [PtrW-1:0] push_slot;
  logic [PtrW-1:0] pop_slot;
  logic pop_last;
  logic pop_same;
  logic push_head;
  logic push_second;

  // Free slot
  always_comb begin
    push_slot = '0;
    for (int index = Depth - 1; index >= 0; index--) begin
      if (free_q[index]) begin
        push_slot = PtrW'(index);
      end
    end
  end

  always_comb begin
    second = second_q;
    second_route = second_route_q;
    second_last = second_last_q;
    if (pend_valid_q) begin
      second[pend_list_q] = next_q[pend_slot_q];
      second_route[pend_list_q] = next_route_q[pend_slot_q];
      second_last[pend_list_q] = next_last_q[pend_slot_q];
    end
  end

  assign pop_slot = head_q[pop_list_i];
  assign pop_last = head_last_q[pop_list_i];

  // Where a push lands, worked out from the count before this cycle. The pop
  // arrives late from the consumer's accept, so it meets the head and second
  // registers in one gate instead of through the count update.
  assign pop_same = pop_valid_i && (pop_list_i == push_list_i);
  assign push_head = (count_q[push_list_i] == '0) ||
      ((count_q[push_list_i] == CountW'(1)) && pop_same);
  assign push_second = (count_q[push_list_i] == CountW'(1)) && !pop_same;

  // List updates
  always_comb begin
    free_d = free_q;
    head_d = head_q;
    head_route_d = head_route_q;
    head_last_d = head_last_q;
    second_d = second;
    second_route_d = second_route;
    second_last_d = second_last;
    tail_d = tail_q;
    count_d = count_q;
    msgs_d = msgs_q;
    total_d = total_q;
    pend_valid_d = 1'b0;

    // The entry after the new head is linked by now, or is linked by this cycle's push
    if (pop_valid_i) begin
      free_d[pop_slot] = 1'b1;
      head_d[pop_list_i] = second[pop_list_i];
      head_route_d[pop_list_i] = second_route[pop_list_i];
      head_last_d[pop_list_i] = second_last[pop_list_i];
      pend_valid_d = (count_q[pop_list_i] >= CountW'(2));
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
      if (push_head) begin
        head_d[push_list_i] = push_slot;
        head_route_d[push_list_i] = push_route_i;
        head_last_d[push_list_i] = push_last_i;
      end else if (push_second) begin
        second_d[push_list_i] = push_slot;
        second_route_d[push_list_i] = push_route_i;
        second_last_d[push_list_i] = push_last_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      head_q <= '0;
      head_route_q <= '0;
      head_last_q <= '0;
      second_q <= '0;
      second_route_q <= '0;
      second_last_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      msgs_q <= '0;
      total_q <= '0;
      pend_valid_q <= 1'b0;
      pend_list_q <= '0;
      pend_slot_q <= '0;
    end else begin
      free_q <= free_d;
      head_q <= head_d;
      head_route_q <= head_route_d;
      head_last_q <= head_last_d;
      second_q <= second_d;
      second_route_q <= second_route_d;
      second_last_q <= second_last_d;
      tail_q <= tail_d;
      count_q <= count_d;
      msgs_q <= msgs_d;
      total_q <= total_d;
      pend_valid_q <= pend_valid_d;
      pend_list_q <= pop_list_i;
      pend_slot_q <= second[pop_list_i];
    end
  end

  // Links are payload, so they are not reset. A push behind a tail that is being popped in
  // the same cycle still links it, which the lookup then follows.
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
      msg_ready_o[list]  = (count_q[list] != '0) && (msgs_q[list] != '0);
      next_ready_o[list] = head_last_q[list] && (msgs_q[list] >= CountW'(2));
    end
  end

  assign head_route_o  = head_route_q;
  assign head_last_o   = head_last_q;
  assign next_route_o  = second_route;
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
  // The push cases agree with the updated count, the second place only while
  // no lookup for the same list is pending
  `TG_ASSERT(QueuePushHeadFromCount,
             push_valid_i |-> push_head == (count_d[push_list_i] == CountW'(1)))
  `TG_ASSERT(
      QueuePushSecondFromCount,
      push_valid_i |-> push_second == (count_d[push_list_i] == CountW'(2) && !(pend_valid_d && pop_list_i == push_list_i)))

  for (genvar list = 0; list < NumList; list++) begin : g_list_check
    `TG_ASSERT(QueueMessagesWithinCount, msgs_q[list] <= count_q[list])
  end

endmodule
